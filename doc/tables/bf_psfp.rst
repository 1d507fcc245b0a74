Stream filter (``TBL_FILTER``, 8)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One entry per stream handle, indexes 0 to 1,023. Bits not listed read as 0
and are ignored on write.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - bits
     - field
     - meaning
   * - 0
     - valid
     - The filter applies to frames of this handle.
   * - 1
     - block on oversize
     - A frame longer than the maximum SDU sets blocked.
   * - 2
     - blocked
     - Every frame of the handle is dropped (``DROP_FILTER``). Software clears
       it by writing the entry.
   * - 3
     - priority override
     - The frame's internal priority is replaced by bits 6:4.
   * - 6:4
     - priority
     - Internal priority for the override.
   * - 26:16
     - maximum SDU
     - Largest frame length in bytes, without FCS.
   * - 41:32
     - meter
     - Meter that polices the stream.
   * - 47
     - meter enable
     - Frames that pass the filter, gate and SDU checks are metered.
   * - 57:48
     - ATS scheduler
     - ATS scheduler that gives the stream's frames their eligibility time.
   * - 63
     - ATS enable
     - Frames that pass the filter stage are given to the ATS scheduler.
   * - 68:64
     - stream gate
     - Stream gate of the stream.
   * - 79
     - gate enable
     - Frames are checked against the stream gate.

The checks are described in the Interface document, section Stream policing.
Frames of handles without a valid filter pass unchanged and are not counted.

Flow meter (``TBL_METER``, 9)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One entry per meter, indexes 0 to 1,023. Rates are in units of 2\ :sup:`-14`
bytes per local tick (3.2 ns), so one unit is 152.587890625 kb/s and 10 Gb/s
is 65,536. Burst sizes are in bytes. Bits 255:160 hold the meter's state:
a read returns it as stored after the meter's last frame, and a write ignores
them and fills both buckets. The last tick of a meter that has seen no frame
for 2\ :sup:`29` ticks or more can read as a later tick, which changes no
result because the refill time is limited to 2\ :sup:`28` ticks.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - bits
     - field
     - meaning
   * - 17:0
     - CIR
     - Committed information rate.
   * - 46:32
     - CBS
     - Committed burst size, bytes.
   * - 81:64
     - EIR
     - Excess information rate.
   * - 110:96
     - EBS
     - Excess burst size, bytes.
   * - 128
     - coupling flag
     - Tokens that overflow the committed bucket go to the excess bucket.
   * - 129
     - color aware
     - A frame received with DEI set enters the meter yellow. When clear,
       every frame enters green.
   * - 130
     - drop on yellow
     - Yellow frames are dropped instead of passed with DEI set.
   * - 131
     - mark all frames red enable
     - A red frame sets bit 132.
   * - 132
     - mark all frames red
     - While set, every frame of the meter is red. Software clears it by
       writing the entry with this bit clear.
   * - 188:160
     - committed bucket
     - Committed tokens in units of 2\ :sup:`-14` bytes (read only).
   * - 220:192
     - excess bucket
     - Excess tokens in units of 2\ :sup:`-14` bytes (read only).
   * - 255:224
     - last tick
     - Local tick of the last refill (read only).

Stream gate list (``TBL_SGATE_LIST``, 17)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The index is 32 g + 16 l + e for entry e (0 to 15) of list l of stream gate g
(0 to 31). List 0 is the administrative list and list 1 the operational one.
Writes to the operational list, writes to the administrative list while a
change of the gate is pending and entries below the shortest interval (Stream
gates) are refused with error. Reads of the operational list return the list
that is in force. The lists are not cleared after reset, so an entry that
was never written reads as an unknown value, and after a configuration change
the administrative list holds the list that was operational before it.

.. list-table::
   :header-rows: 1
   :widths: 15 25 60

   * - bits
     - field
     - meaning
   * - 0
     - open
     - The gate is open during the entry's interval.
   * - 4:1
     - IPV
     - Bit 4 set: frames that pass get internal priority bits 3:1. Bit 4
       clear: the priority is kept.
   * - 63:32
     - interval
     - Duration of the entry in nanoseconds.
   * - 95:64
     - octet budget
     - Bytes that frames may take during one pass of the entry. 0 means no
       limit.
