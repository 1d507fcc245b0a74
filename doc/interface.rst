Interface
=========

This document gives everything that is seen at the ports and the registers of
``bf_bridge``, the top of Bielefeld-TSN. It is written so that the block can
be verified from it alone. The internal boundaries between units are in the
Architecture document.

The bridge has eight 10 Gb/s ports with 64-bit XGMII, a host port with a
64-bit AXI4-Stream pair for frames and timestamps, and a 32-bit AXI4-Lite
register port. Frames received on a port or from the host are forwarded by
their VLAN and destination address, or by their stream handle, to one or more
ports and the host.

Parameters
----------

Every size is a parameter of ``bf_bridge``. The full-size values are the
defaults. Reduced values are used for synthesis trials and formal runs, and
keep every register and field layout.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``CELLS``
     - 32768
     - 64-byte cells in the shared buffer
   * - ``QUEUE_ENTRIES``
     - 4096
     - queue entries per destination (eight ports and the host)
   * - ``STREAMS``
     - 1024
     - stream handles
   * - ``MAC_BUCKETS``
     - 2048
     - MAC table buckets of four entries
   * - ``VLANS``
     - 4096
     - VLAN table entries
   * - ``SID_WAY_DEPTH``
     - 2048
     - entries per way of each stream identification table
   * - ``GCL_ENTRIES``
     - 256
     - entries per gate control list

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - clock
     - description
   * - ``clk_core``
     - in
     - 1
     -
     - core clock, 312.5 MHz
   * - ``rst_core``
     - in
     - 1
     - ``clk_core``
     - core reset, active high, synchronous
   * - ``xgmii_rx_clk``
     - in
     - 8
     -
     - receive clock of each port, 156.25 MHz
   * - ``xgmii_rx_rst``
     - in
     - 8
     - ``xgmii_rx_clk[p]``
     - receive reset of each port, active high, synchronous
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - in
     - 8 x 64, 8 x 8
     - ``xgmii_rx_clk[p]``
     - XGMII receive data and control, lane k in bits 8k+7:8k
   * - ``xgmii_tx_clk``
     - in
     - 8
     -
     - transmit clock of each port, 156.25 MHz
   * - ``xgmii_tx_rst``
     - in
     - 8
     - ``xgmii_tx_clk[p]``
     - transmit reset of each port, active high, synchronous
   * - ``xgmii_txd``, ``xgmii_txc``
     - out
     - 8 x 64, 8 x 8
     - ``xgmii_tx_clk[p]``
     - XGMII transmit data and control
   * - ``s_axis_tdata``, ``s_axis_tkeep``, ``s_axis_tlast``, ``s_axis_tvalid``, ``s_axis_tready``
     - in (``tready`` out)
     - 64, 8, 1, 1, 1
     - ``clk_core``
     - host frames into the bridge
   * - ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tlast``, ``m_axis_tvalid``, ``m_axis_tready``
     - out (``tready`` in)
     - 64, 8, 1, 1, 1
     - ``clk_core``
     - frame and timestamp records to the host
   * - ``s_axil_*``
     - in and out
     - 20-bit address, 32-bit data
     - ``clk_core``
     - AXI4-Lite register port (AW, W, B, AR and R channels)
   * - ``irq``
     - out
     - 1
     - ``clk_core``
     - interrupt, level, high while a masked-in status bit is set
   * - ``pps_out``
     - out
     - 1
     - ``clk_core``
     - periodic output of the PHC

Clocks and resets
-----------------

The seventeen clocks are asynchronous to each other. XGMII clocks may differ
from 156.25 MHz by up to 100 ppm. Every reset is active high, synchronous to
its own clock, and must be held for at least one cycle of that clock. At
power-up the resets of all domains must be asserted together for at least
four cycles of the slowest clock, because a few clock-crossing flops take
their first defined value only while both of their domains are in reset.

A reset of one domain alone behaves as a link event. No port accepts a
transfer while the logic behind it is in reset: ``s_axis_tready`` and the
AXI4-Lite ready signals are low at every ``clk_core`` edge at which
``rst_core`` is high, including the first. The first transfer after a reset
may come in the first cycle after the reset ends, because the bridge does not
take it until it is ready (XGMII input is ignored, AXI ready signals stay
low).

A frame counts as transmitted (``CNT_TX_FRAMES``) once its terminate
character has been placed on XGMII. A transmit reset one cycle later leaves
it whole, and it is not counted as discarded. For example, a transmit reset
of two cycles that cuts one frame on the wire while two more wait in the
transmit FIFO adds three to ``CNT_DROP_TX_RESET``, plus one for every copy
dequeued before the FIFO handshake ends.

.. list-table::
   :header-rows: 1

   * - reset
     - during reset
     - after reset
   * - receive reset of port p
     - XGMII input of port p is ignored. A frame that was being received is
       ended as truncated: its store-and-forward copies are dropped and its
       cut-through copies that have started are ended with one filler byte
       of any value and a stomped FCS. A
       frame whose terminate character came less than 100 ns before the
       reset may still be in the receive FIFO and is then lost.
     - The port's receive FIFOs complete their reset handshake with the core
       side, which takes up to 32 receive clock cycles after the reset ends.
       A frame whose start character comes during the reset or the handshake
       is ignored and not counted. The port receives normally from the next
       start character after that.
   * - transmit reset of port p
     - Port p drives idle from the first transmit clock edge at which the
       reset is high. A frame on XGMII at that edge stops there, with no FCS
       and no terminate character. Every copy for port p that has not reached
       XGMII whole is discarded and counted once in ``CNT_DROP_TX_RESET`` of
       port p: the frame cut on the wire, the frames in the port's transmit
       FIFOs, the frame being written to them, and every copy dequeued for
       port p until the transmit domain is out of reset and its FIFOs have
       completed their reset handshake. A copy counts also when its frame
       has ended bad or ends bad later. Selection of port p goes on by the
       Scheduling rules meanwhile, and a discarded copy is charged to its
       shaper like a sent one, so gates and shapers pace the discards as
       they pace transmission. Bytes that never reach the wire never count
       in the guard band backlog ``B``, so a copy that is discarded when it
       is dequeued (the last group above) adds nothing to ``B``, neither
       its wire bytes nor the 24 bytes of a cut. The frame cut on the wire and
       the frames in or being written to the transmit FIFOs were counted
       when they were selected, before the reset, and their bytes are
       taken off at 4 a cycle as usual. Without an operational list or a
       shaper, copies are discarded as fast as the contexts select.
     - Transmission resumes with the next queued frame, which starts with a
       full preamble.
   * - core reset
     - All core control state resets: queues, counters, learned addresses
       and table valid bits are lost. Receive MACs drop frames, transmit MACs
       send idle, ``s_axis_tready`` and the AXI4-Lite ready signals are low.
       The reset reaches each transmit clock domain through a synchronizer.
       A frame that a port is sending, or starts, in the first two transmit
       clock cycles (12.8 ns) after the reset is asserted is ended like an
       underrun, with an error character and a stomped FCS. It holds at least
       one data word, and none of its bytes reaches XGMII later than five
       transmit clock cycles (32 ns) after the assertion. The fifth cycle
       covers a first transmit edge inside the synchronizer's
       metastability window, as for ``hold``. A record being sent on
       ``m_axis`` ends without ``tlast``.
     - An initialization sweep clears the table valid bits. Until it ends,
       every received frame is dropped (``CNT_DROP_INIT``) and a table command
       is refused with SLVERR. The init status register shows the sweep.
       The first record on ``m_axis`` starts with its header, so the host
       discards a record cut by the reset.

Port configuration
------------------

The port registers of the global window and ``VERIFY_TIME`` may be written
while the port runs. The MAC keeps copies of the values below in the XGMII
clock domains. Each copy is loaded as a whole word, so the MAC never sees a
mix of an old and a new value, and it only ever holds a value that the
register has held.

.. list-table::
   :header-rows: 1

   * - register
     - copy in
     - a frame in progress
   * - ``PORT_MAX_FRAME[p]``
     - ``xgmii_rx_clk[p]``
     - keeps the limit it started with. An express frame takes it at its
       start character, a preemptable frame at its SMD-S.
   * - ``PORT_CTRL[p]`` bits 1, 3, 4 and 6:5, ``VERIFY_TIME``
     - ``xgmii_tx_clk[p]``
     - a preemptable frame keeps the ``addFragSize`` it started with for all
       of its fragments. The verify time is taken when a verify is sent.
       Transmit enable is below.

The bounds below count rising edges of the clock of the copy's side
(``xgmii_rx_clk[p]`` or ``xgmii_tx_clk[p]``). A frame is placed at the edge
at which the word holding its start character (or SMD-S) is presented on
``xgmii_rxd``, or is on ``xgmii_txd`` to be sampled, as for timestamps. A
write is placed at the rising edge of ``clk_core`` that begins the first
cycle in which ``s_axil_bvalid`` is high for it, whether or not
``s_axil_bready`` is high in that cycle. A reset ends at the first rising
edge of its own clock at which it is low.

.. list-table::
   :header-rows: 1

   * - frame placed
     - handled with
   * - at the 16th edge after the write or later, at the 32nd edge or later
       after the end of the last reset of its own side, and at the 24th
       edge or later after the end of the last core reset
     - the written value, or that of a later write
   * - receive: at the 4th edge before the write or earlier. Transmit:
       before the write.
     - the value from before the write
   * - otherwise
     - either of the two

For example, with receive edges at 0.8 ns, 7.2 ns, 13.6 ns and so on, and a
write placed at 100 ns long after any reset, a receive frame placed at
199.2 ns or later takes the new value, one placed at 77.6 ns or earlier the
old one, and one placed from 84.0 to 192.8 ns either. Several writes within 16 edges may skip the values in between, but
the copy always ends with the last value written. Changes of preemption
enable and verify enable take effect within the same bounds and then follow
the rules of Frame preemption.

A receive or transmit reset of port p keeps that side's copies, and a value
written during the reset reaches the copy after it, within the 32 edges of
the first row. A core reset returns the registers to their reset values as
if they were written when the core reset ends, with 24 edges in place of
16. Until then the XGMII copies keep the values from before the core reset.

``PORT_CTRL[p]`` bit 0 (receive enable) is a single bit and crosses to
``xgmii_rx_clk[p]`` through a two-flop synchronizer on its own.

Transmit enable
~~~~~~~~~~~~~~~

``PORT_CTRL[p]`` bit 1 (``tx_enable``) lets software stop a port's
transmission without losing frames. While it is low the port finishes the
frame or fragment on the wire and starts no new one. Queued frames wait in
their queues, or at the MAC if they were already selected, and none is
dropped or counted as discarded. When it is set again, transmission goes on
with the waiting frames.

The MAC acts on its copy in ``xgmii_tx_clk[p]``, with the bounds of the table
above. While the copy is low, the MAC starts no express frame, no preemptable
frame and no continuation. A preemptable frame on the wire (preemption
active) is cut at the first allowed point, as under ``hold`` (Frame
preemption), and its rest waits for the copy to rise. A frame that cannot be
cut, and every frame while preemption is not active, is sent to its end.
Verify and respond mPackets are still sent, so a verify handshake goes on
while the port is stopped. As placed above, a start character (or SMD-C of
a continuation) on ``xgmii_txd`` at the 16th edge after a write of 0 or
later is never seen until a write of 1. After a write of 1 an express frame
that waits at the MAC is placed no later than the 17th edge, unless a verify
or respond goes first.

The scheduler acts on the register in the core domain. Let ``w`` be the core
cycle in which a write is placed. After a write of 0 the port is stopped from
cycle ``w`` on. After a write of 1 it is stopped until cycle ``w + 63`` and
runs again from cycle ``w + 64``. The delay covers the MAC copy, so a frame
selected after it can never overtake, on the wire, a frame that waited at the
MAC. While the port is stopped, no frame of it is selected, its guard band
backlog and shapers stand still (Scheduling rules), and its gates, ``hold``
and configuration changes run on as usual. A write that leaves the bit
unchanged changes nothing. A core reset sets the bit and stops the port for
its first 64 core cycles out of reset, so it runs from the 65th.

For example, a port sending a 1,500-byte express frame that is written 0 while
the frame is on the wire ends that frame and then sends idle. A class 0
frame of 1,000 bytes that was selected just before ``w`` waits at the MAC,
and the queues keep their frames. After a write of 1 the class 0 frame starts
by the 17th transmit edge, and the scheduler selects again from ``w + 64``.

XGMII
-----

Receive. A frame starts with the start character (0xFB, control) on lane 0 or
lane 4, followed by six preamble bytes 0x55 and the SFD 0xD5, and ends with
the terminate character (0xFD, control) in any lane. Idle is 0x07. An error
character (0xFE, control) inside a frame makes it bad. The lanes after the
terminate are not part of the frame, so an error character there is ignored.
The FCS is checked and removed.
A frame is dropped and counted when its FCS is wrong, it contains an
error character, it is shorter than 64 bytes (runt) or it is longer than the
port's maximum frame length (oversize). Lengths here include the FCS. The
maximum frame length is a per-port register from 64 to 2,000 bytes, reset
1,522. A frame longer than its maximum frame length ``M`` is judged on its
first ``8 x floor(M / 8) + 8`` bytes, and the rest up to the terminate is
dropped unchecked. An error character among those bytes makes it count as an
XGMII error (Counters), and one after them is not seen. For example, with
``M`` at 1,522, a frame of 1,600 bytes whose byte 100 is an error character
counts in ``CNT_RX_XGMII_ERROR``, and one whose byte 1,580 is counts in
``CNT_RX_OVERSIZE``. A frame cut through before its end was known to be bad
leaves the egress ports with a stomped FCS (the correct CRC inverted).

Transmit. A frame starts on lane 0 or lane 4 with the start character, six
preamble bytes and the SFD, and ends with the FCS and a terminate character.
The bridge keeps a deficit idle count, so the average gap is 12 bytes and a
port sends at 10 Gb/s line rate at every frame length. The gap, counted from
the terminate character (included) to the start character (excluded), is never
shorter than 9 bytes. A frame that is ready when the gap after the previous
frame ends starts on the lane that the deficit idle count gives, lane 0 or
lane 4. A frame that is ready only later starts on lane 0 of the first word
in which it is ready, and the deficit count restarts from zero. For example, a frame that
reaches an idle port always starts on lane 0, and a lane 4 start needs a
frame that waits behind another. A cut-through copy that
runs out of data ends with an error character and a stomped FCS, and is
counted (``CNT_TX_UNDERRUN``).

Frame preemption
----------------

Each port has an express MAC and a preemptable MAC, joined by the IEEE
802.3br merge sublayer. While preemption is active on a port, the traffic
classes set in ``PORT_EXPRESS[p]`` are sent by the express MAC and the others
by the preemptable MAC, and an express frame can interrupt a preemptable
frame, which is then sent in fragments. On receive, express frames enter the
express context of the port (2p) and preemptable frames, reassembled from
their fragments, enter the preemptable context (2p+1). Nothing in this section
applies to the host port.

mPackets
~~~~~~~~

Every mPacket begins like a frame, with the start character on lane 0 or lane
4 followed by seven bytes that end in a start mPacket delimiter (SMD). Byte 1
is the first byte after the start character.

.. list-table::
   :header-rows: 1

   * - mPacket
     - bytes 1 to 7
     - contents after byte 7
   * - express frame
     - six 0x55, SMD-E 0xD5
     - frame bytes, FCS
   * - verify
     - six 0x55, SMD-V 0x07
     - 60 bytes of zero, mCRC
   * - respond
     - six 0x55, SMD-R 0x19
     - 60 bytes of zero, mCRC
   * - first or only fragment of a preemptable frame
     - six 0x55, SMD-S
     - frame bytes, then mCRC if the frame continues or FCS if it ends
   * - continuation fragment
     - five 0x55, SMD-C, fragment count
     - frame bytes, then mCRC if the frame continues or FCS if it ends

.. list-table::
   :header-rows: 1

   * - count
     - 0
     - 1
     - 2
     - 3
   * - SMD-S for frame count
     - 0xE6
     - 0x4C
     - 0x7F
     - 0xB3
   * - SMD-C for frame count
     - 0x61
     - 0x52
     - 0x9E
     - 0x2A
   * - fragment count
     - 0xE6
     - 0x4C
     - 0x7F
     - 0xB3

The FCS of a preemptable frame is computed over all its frame bytes, as for an
express frame, and sent after the last fragment. A fragment that is not the
last ends with the mCRC, which is the CRC of all frame bytes sent so far in
that frame, computed as the FCS, with the last two bytes on the wire inverted
(the FCS value XORed with 0x0000FFFF in the bit order of IEEE 802.3, where x31
is sent first). The mCRC of verify and respond is computed over their 60 zero
bytes in the same way. Frame bytes in this section are the bytes from the
destination MAC address to the end of the payload, without FCS or mCRC.

When preemption is active
~~~~~~~~~~~~~~~~~~~~~~~~~

Preemption is enabled by bit 3 of ``PORT_CTRL[p]`` and verification by bit 4.
With verification disabled, preemption is active as soon as it is enabled.
With verification enabled, the port first checks that its link partner has a
merge sublayer:

1. It sends a verify mPacket and waits ``VERIFY_TIME`` units of 409.6 ns for
   a respond.
2. A respond received while waiting makes preemption active and the verify
   status succeeded.
3. Without a respond, the next verify is sent at the first mPacket boundary
   after the wait. After the third verify has timed out, the status is failed
   and preemption stays inactive.

The wait starts when the start character of the verify is sent and ends
within one unit (409.6 ns) after ``VERIFY_TIME`` units. A respond that comes
while no verify is waiting is ignored. A failed or succeeded port stays so
until bit 3 or bit 4 of ``PORT_CTRL[p]`` is cleared (the status becomes 0 and
preemption inactive), the transmit side is reset, or the receive side restarts
verification (Restart from the receive side). Setting both bits again, or the
end of a transmit reset with both bits set, starts a new verification.

.. list-table:: Verify status (``PORT_STATUS`` bits 5:4)
   :header-rows: 1

   * - value
     - meaning
   * - 0
     - not verifying: preemption or verification disabled, or the transmit
       side in reset
   * - 1
     - verifying: a verify is waiting to be sent or waiting for its respond
   * - 2
     - succeeded
   * - 3
     - failed after three verifies

Preemption active is shown in ``PORT_STATUS`` bit 3. Every change of the verify
status sets bit p of ``PREEMPT_EVENT``, which raises bit 0 (MAC) of
``IRQ_STATUS``. Status and event reach the registers within 8 core cycles of
the change in the transmit domain.

A verify received with six 0x55 bytes, SMD-V, exactly 60 zero bytes, a good
mCRC and the terminate right behind it is answered with a respond, whatever
the port's configuration. Verifies that arrive while a respond is still
waiting to be sent are answered by that one respond. A verify or respond with
any other length, content or mCRC is ignored and not counted.

Restart from the receive side
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

As in IEEE 802.3br, a failed link starts verification over. With both bits
set, a receive reset of port p or a link fault seen on its receive side sets
the verify status to 1 and makes preemption inactive, whatever the status was
before, and the count of verifies restarts. No verify is sent until the reset
has ended or the fault has cleared. The first verify then follows within
160 ns, or after the mPacket on the wire and its gap, and verification goes on
as above. With verification disabled, neither changes the status or
preemption active.

A fault ordered set is the sequence character (0x9C, control) on lane 0 or
lane 4, followed by the data bytes 0x00, 0x00 and 0x01 (local fault) or 0x02
(remote fault). A link fault begins with the fourth fault ordered set of
either kind when each of the four comes no more than 64 XGMII words after the
one before it, and it ends when 64 words in a row carry none. Two sets in one
word count as two, and other sequence ordered sets are ignored. For example,
a partner that sends a fault ordered set every 64 words raises a link fault
with its fourth, while one that sends them every 65 words never does.

The status is 1 within 32 ns of the first ``xgmii_rx_clk[p]`` edge at which the
receive reset is high, or within 64 ns of the edge at which the port samples
the word holding the fourth fault ordered set. It then reaches the registers
within the 8 core cycles given above.

Transmit
~~~~~~~~

The transmit side chooses its next mPacket whenever the previous one has
ended and its gap has been sent, in this order: a respond, a verify, an
express frame, the next fragment of an interrupted preemptable frame, a new
preemptable frame. The gap after every mPacket follows the deficit idle count
of the XGMII section.

A preemptable frame that starts while preemption is active carries SMD-S with
the frame count. The frame count starts at 0 after a transmit reset and
advances by one (modulo 4) with every such frame, also one that is not cut.
A preemptable frame that starts while preemption is inactive is sent as an
express frame with SMD-E and is never cut. When preemption becomes inactive,
frames of the preemptable classes go to the express MAC once both contexts
are idle (Selection). A preemptable frame on the wire is sent to its end, and
a frame already interrupted is still completed with its continuations, which
are not cut again.

A preemptable frame is cut only while preemption is active and an express
frame waits, ``hold`` is asserted or the MAC's copy of ``tx_enable`` is low
(Transmit enable), and only at a point where all of the following hold:

* the point is a multiple of 8 frame bytes from the start of the frame;
* the current fragment already holds at least 60 + 64 x ``addFragSize``
  frame bytes, where ``addFragSize`` is ``PORT_CTRL[p]`` bits 6:5, so every
  fragment that is not the last, with its mCRC, is at least
  64 x (1 + ``addFragSize``) bytes long;
* at least 60 frame bytes are left, so the last fragment, with its FCS, is at
  least 64 bytes long.

The fragment then ends with the mCRC and the terminate. The next fragment of
the frame is sent as a continuation with the frame's own frame count in SMD-C
and the fragment count, which is 0 for the first continuation of a frame and
advances by one (modulo 4) with every further continuation. With
``addFragSize`` 0, a frame of 124 frame bytes (128 bytes with FCS) can be cut
after 64 frame bytes into fragments of 68 and 64 bytes, while a frame of 123
frame bytes is never cut. A frame can be cut any number of times. Once an
express frame waits, the preemptable frame on the wire is cut at the first
point allowed above, or ends if there is none.

``hold`` is an input of the MAC that the scheduler drives per port. While it is
asserted and preemption is active, the MAC starts no preemptable frame and no
continuation, and cuts a preemptable frame on the wire at the first allowed
point. Express frames, verify and respond are not affected.

``hold`` crosses to ``xgmii_tx_clk[p]`` through a two-flop synchronizer.
Count the rising edges of ``xgmii_tx_clk[p]`` after the core edge at which
``hold`` changes. The MAC acts on the new value for the word it launches at
the third edge (the fourth when the first edge falls inside the
synchronizer's metastability window) and for every later word, where a word
is launched one edge before it is on ``xgmii_txd`` to be sampled. That word
is the first that can be held back as a cut point, or as the start word of a
preemptable frame or continuation. In time, no word launched 12.8 ns or less
after the core edge sees the change, and every word launched more than
25.6 ns after it does. For example, with the first edge 2 ns after the
change of ``hold``, the first word that can be cut is launched at the third
edge, 14.8 ns after the change, and sampled on ``xgmii_txd`` at 21.2 ns.

Receive
~~~~~~~

An mPacket with SMD-E is an express frame, received on the express context as
described in the XGMII section. SMD-S opens a preemptable frame with its frame
count, and a fragment that ends with a good mCRC leaves the frame open for
its continuation. A continuation is taken into the open frame when its SMD-C
carries the frame's frame count and its fragment count is the next one
expected (0 for the first continuation). Express frames may arrive between
the fragments of a preemptable frame. A fragment that ends with a good FCS
completes the frame, which then goes to the preemptable context with the
usual checks of the XGMII section (runt, oversize) applied to the whole frame.
The receive capture of a reassembled frame is that of its SMD-S. Fragment sizes
are not checked on receive.

A preemptable frame is checked and counted exactly like an express frame with
the same frame bytes. With fewer than 60 frame bytes it is a runt and counts
in ``CNT_RX_RUNT``, also when it has no frame byte at all and however many
mPackets it came in. Its maximum frame length ``M`` is the value of
``PORT_MAX_FRAME[p]`` taken at its SMD-S. With more than ``M - 4`` frame bytes
it is oversize and counts in ``CNT_RX_OVERSIZE``, and the port does not wait
for its last fragment to decide. Once ``8 x floor(M / 8) + 4`` of its frame
bytes have arrived, the frame is ended as oversize at the byte where an
express frame of that length is ended, so no more than ``8 x floor(M / 8)``
bytes of it are taken in. The rest of that frame, its later continuations
included, is ignored without a count up to the next SMD-S, like the rest of a
discarded frame. Only continuations that start before that point are counted
in ``CNT_RX_FRAGMENTS``. Runt and oversize frames are dropped, and because a
preemptable context is store-and-forward no copy of them leaves the bridge.

For example, with ``M`` at its reset value of 1,522, a frame of 1,600 frame
bytes sent in fragments of 1,000 and 600 bytes is ended as oversize in its
second fragment and counts once in ``CNT_RX_OVERSIZE`` and once in
``CNT_RX_FRAGMENTS``. A frame of 1,520 frame bytes is oversize as well, but
it is decided only at its FCS. A frame of 10 frame bytes sent in fragments of
4 and 6 bytes counts once in ``CNT_RX_RUNT``.

Frames received on a preemptable context are always store-and-forward: none of
their copies leaves a port before the frame has ended good. An express frame
that arrives between the fragments of a preemptable frame may be cut through
on its express context under the rules of the Forwarding section.

A preemptable frame is discarded and counted once in
``CNT_RX_ASSEMBLY_ERR`` when any of the following happens while it is open:

* a continuation carries another frame count or an unexpected fragment count;
* a new SMD-S arrives (the open frame has lost its continuation);
* one of its mPackets ends with neither a good mCRC nor a good FCS, contains
  an error character before its terminate, or ends with a control character
  other than the terminate.

The continuations of a discarded frame (those with its frame count) are
ignored without a count, up to the next SMD-S. When an SMD-S discarded the
frame, that SMD-S ends the window, so a later continuation with the old frame
count counts in ``CNT_RX_SMD_ERROR`` when no frame is open. Any other
continuation that arrives while no frame is open is counted in
``CNT_RX_SMD_ERROR`` and ignored, as is
an mPacket whose bytes 1 to 5 are 0x55 and whose SMD is none of the codes
above. An mPacket with a bad byte among bytes 1 to 5 is a preamble error of the
XGMII section.

Counters
~~~~~~~~

The merge sublayer counts per port with the codes below (see Counters for the
addresses). A frame sent or received in fragments is counted once in
``CNT_TX_FRAMES`` or ``CNT_RX_FRAMES``, with its frame bytes and FCS in the byte
counters. Preambles, SMDs, fragment counts and mCRCs are not counted as bytes,
and verify and respond mPackets are not counted at all. Every preemptable frame
that reassembly drops counts once, in ``CNT_RX_ASSEMBLY_ERR`` or in the receive
counter of its error (Receive, Resets).

.. list-table::
   :header-rows: 1

   * - code
     - name
     - counts
   * - 19
     - ``CNT_TX_FRAGMENTS``
     - continuation mPackets sent
   * - 20
     - ``CNT_RX_FRAGMENTS``
     - continuation mPackets taken into an open frame
   * - 21
     - ``CNT_RX_ASSEMBLY_ERR``
     - preemptable frames discarded in reassembly, once per frame. Such a
       frame counts in no other receive counter. It counts once in
       ``CNT_DROP_BAD_FRAME`` as well, except that one discarded before 32
       of its frame bytes had arrived may count there or not.
   * - 23
     - ``CNT_RX_SMD_ERROR``
     - continuations with no open frame, and mPackets with an unknown SMD
   * - 24
     - ``CNT_RX_ASSEMBLY_OK``
     - frames received in two or more mPackets whose last ends with a good
       FCS, except oversize frames
   * - 25
     - ``CNT_TX_HOLD``
     - rising edges of ``hold`` at the MAC, counted in the core clock
       domain. A rise is in the value of every read of the counter whose
       address is accepted 64 core cycles or more after the rise.

Resets
~~~~~~

A transmit reset of port p in the middle of a preemptable frame, on the wire
or between fragments, ends that frame. Its remaining fragments are never
sent, so the link partner sees a frame without its last fragment. The frame
count restarts at 0, preemption is inactive, and with verification enabled a
new verification starts when the reset has ended.

A receive reset of port p ends an open preemptable frame as truncated
(``CNT_RX_TRUNCATED``), whether the reset comes during one of its fragments or
between them. Continuations of that frame whose start character comes after
the receive FIFOs have completed their reset handshake (see Clocks and resets)
are counted in ``CNT_RX_SMD_ERROR``, and those that come earlier are ignored.
With verification enabled, a receive reset also starts verification over
(Restart from the receive side).

A core reset ends a preemptable fragment on the wire like an underrun (error
character and stomped FCS), and a preemptable frame waiting between fragments
is never continued. The verify state and preemption active are kept, because
they live in the transmit domain. ``PREEMPT_EVENT`` and the counters are
cleared, and the verify status found after the reset raises no event.

Forwarding
----------

A frame received on port p is classified to a VLAN: its first tag's VID
(TPID 0x8100 or 0x88A8), or the port's PVID when it is untagged or
priority-tagged. The frame is dropped (``CNT_DROP_VLAN``) when the VLAN
entry is invalid or p is not in its member set. Its destination set is:

1. the port set of the static stream entry of its stream handle, when the
   frame was identified as a stream and that entry is valid;
2. otherwise, for a destination MAC found in the MAC table under the VLAN's
   FID, the entry's port or multicast set;
3. otherwise (unknown unicast, broadcast, unknown multicast) the VLAN's member
   set.

The destination set is then ANDed with the VLAN's member set and never
contains p. An empty set drops the frame (``CNT_DROP_NO_DEST``). Host frames
with the direct bit set skip classification and lookup and go to their port
set. A port in the set sends the frame untagged when it is in the VLAN's
untagged set, else tagged with the VLAN's VID and the PCP from the port's
remap table. The remap table is indexed by the frame's internal priority,
which is the received PCP (the ingress port's default PCP for an untagged
frame) unless a stream filter overrides it. A tagged copy keeps the TPID and
DEI of the received tag, and a tag added to an untagged frame has TPID 0x8100
and DEI 0. A copy that becomes shorter than 60 bytes without FCS by losing
its tag is padded with zero bytes to 60. The internal priority selects the
class through the egress port's priority-to-class map (reset: class equals
priority).

Frames of one receive context (port p express, port p preemptable, or the
host) and one class leave a port in the order they were received. For a
stream this is the order per stream within a class.

A host frame without the direct bit is classified and looked up as if
received on a port with the host's own PVID (reset 1) and default PCP 0, and
bit 8 of the VLAN's member set must be set. A direct frame keeps its tag
state (a tagged frame stays tagged with its VID, an untagged one stays
untagged), and its internal priority is the one given in the host
header.

Source learning puts (FID, source MAC) with port p into the MAC table once the
frame has ended good, for VLANs with learning enabled. Dynamic entries age out
one to two aging passes after their last frame. Static entries are written by
the host and never age or move.

Learn requests wait for a free management beat, which the pipeline gives at
least once in sixteen beats while frame headers wait. Requests of frames that
had ended at lookup share a queue of 16. A request of a cut-through frame
waits in one of two slots of its receive context until the frame's end is
known. A request is dropped and counted in ``CNT_LEARN_DROP`` of its ingress
port when its queue or both slots are full, or when the address's bucket
holds four other entries. For example, a sustained stream of minimum frames
from new source addresses on every port at line rate keeps headers waiting,
so its requests pile up faster than one in sixteen beats drains them, and
requests are dropped once the queue of 16 is full.

Aging visits the buckets of the MAC table in order, one per management beat,
and a pass visits all 2,048 buckets. A visit is due ``FDB_AGE_INTERVAL``
ticks after the one before it was due, or as soon as that one has left, if
it waited longer for its beat. Aging visits and learn requests take turns
when both wait, so neither stops the other. A pass therefore lasts
``FDB_AGE_INTERVAL`` x 2,048 ticks while every visit gets its beat within the
interval, and longer while visits wait. The pipeline takes a management beat
every second cycle at most, so at intervals 1 and 2 a visit takes at least two
ticks and a pass at least 4,096 ticks, more with learn requests, host table
commands or timer scan beats between the visits. For example, at interval 2
an address that sends a frame every 2,048 cycles is never aged out, and one
that stops sending is removed one to two passes later.

Cut-through applies to a frame received on an express context of a port with
cut-through enabled, when the frame carries no R-TAG, for each egress port
with cut-through enabled. Such a copy can start before the frame has ended.
Every other copy starts after its frame has ended good. From XGMII start to
XGMII start, a cut-through frame to an idle egress with an open gate takes at
most 400 ns at every length from 64 to 1,518 bytes.

Maximum SDU. A frame identified as a stream whose filter gives a maximum SDU
is dropped (``CNT_STREAM_SDU``) when its length without FCS exceeds the
maximum SDU, and the filter is blocked where configured. A cut-through frame
that ends longer than its maximum SDU after it was admitted is ended as bad:
copies that have started get a stomped FCS and the others are dropped. A
started copy ends with the stomped FCS somewhere past the maximum SDU, and
the point is free, so it need not be the frame's end. The
check is made exactly once per frame and never applies a limit to another
frame.

Admission. Each copy is charged in cells: the frame's cells when its length
is known at enqueue, else the cells of the ingress port's maximum frame
(rounded up to whole cells), trimmed to the actual count when the frame ends.
A copy of n cells is admitted when its (port, class) queue holds q cells and
q + n is within the class minimum, or q + n is within the class maximum, the
port's usage plus n is within the port maximum and the shared pool usage plus
n is within the pool size. All copies of one frame are judged against the
usage from before that frame, so a multicast frame can pass the pool size by
up to eight charges. A copy's charge is released when it is dequeued.
Refused copies are counted (``CNT_DROP_ADMISSION``, index the egress port),
and once more by the class of the copy (``CNT_DROP_CLASS0`` to
``CNT_DROP_CLASS7``, Counters).

Either class threshold may be 0, because a copy is at least one cell. A class
minimum of 0 gives the class no guaranteed cells, so it takes only shared
cells under its maximum. A class maximum of 0 leaves it only its minimum, and
with both at 0 every copy of the class is refused and counted. A minimum above
the maximum is allowed, and then the minimum decides.

Buffer cells. A frame takes its cells from the shared buffer as it is
received, one 64-byte cell at a time, and every receive context keeps up to
two free cells for its next frame. A frame that finds no cell for its first
word is dropped whole (``CNT_DROP_NO_CELL``). A frame that finds no cell
later is truncated after its last whole cell: copies that have not started
are dropped, cut-through copies that have started end with a stomped FCS,
and all of its cells are freed once its copies are done. For example, a
1,476-byte cut-through frame that runs out of cells after 8 cells reaches
its cut-through egress as 512 frame bytes and a stomped FCS.

Stream policing
---------------

A frame identified as a stream is checked by the stream filter of its
handle, then by the filter's stream gate, its maximum SDU and its meter, in
this order. The first check that fails drops the frame, and later checks do
not see it, so a frame dropped by its gate takes no tokens from the meter.
Frames that pass go on to FRER and, when the filter names an ATS scheduler,
get an eligibility time. Frames without a stream handle, of a handle whose
filter is not valid, and frames already found bad or dropped before the
filter are not policed and not counted.

Every policing decision uses the local tick, a count of core cycles (3.2 ns)
that is never stepped or trimmed, except the stream gates, which follow the
PHC. The arrival time of a frame is the local tick of its receive capture
(the start character), also for host frames. For a frame from a port, the
arrival tick is placed as its receive timestamp is (Timestamps), before the
lane offset and the latency register are added: it is the tick that the
capture samples plus ``RX_CAPTURE_DELAY``, rounded down to a whole tick. At
the reset value of ``RX_CAPTURE_DELAY`` (18 quarter ticks) this is the tick
of the core cycle in which the capture edge lies, within one cycle. With
another value d the arrival tick lies floor(d / 4) - 4 ticks after that
cycle. A host frame takes its tick in the core clock domain, without that
delay. A frame's length L is its length in bytes without FCS. When the
length is not known at the header pass (a cut-through frame), L is the
filter's maximum SDU, and nothing is refunded when the frame ends shorter.

.. list-table::
   :header-rows: 1

   * - check
     - frame is dropped when
     - drop counter
   * - filter
     - the filter is blocked
     - ``CNT_STREAM_FILTER``
   * - stream gate (gate enable set)
     - the gate was closed at the frame's arrival, or a latch holds it
       closed, or L exceeds the octets left in the current entry
     - ``CNT_STREAM_GATE``
   * - maximum SDU
     - the length is known and exceeds the maximum SDU
     - ``CNT_STREAM_SDU``
   * - meter (meter enable set)
     - the frame is red, or yellow with drop on yellow set
     - ``CNT_STREAM_METER``
   * - ATS (ATS enable set and scheduler valid)
     - the eligibility time lies beyond the maximum residence time
     - ``CNT_ATS_DISCARD``

Counters
~~~~~~~~

Every per-stream counter is indexed by the stream handle and counts exactly
one per event. ``CNT_STREAM_MATCH`` counts every frame identified as the
stream, at identification. A frame that reaches a valid filter then counts
exactly one of ``CNT_STREAM_PASS``, ``CNT_STREAM_FILTER``,
``CNT_STREAM_GATE``, ``CNT_STREAM_SDU`` and ``CNT_STREAM_METER``, and a frame
that passes yellow also counts ``CNT_STREAM_YELLOW``. A frame whose length is
checked against the maximum SDU only after it passed (a cut-through frame)
and fails counts ``CNT_STREAM_SDU`` a second time, after
``CNT_STREAM_PASS``. ``CNT_ATS_DISCARD`` counts frames that passed the filter
stage and were then discarded by their ATS scheduler. For example, 10 good
frames of a stream with a valid filter, of which 2 arrive at a closed gate
and 1 is red, count MATCH 10, GATE 2, METER 1 and PASS 7.

Priority
~~~~~~~~

A frame that passes keeps the internal priority from classification
(Forwarding), or gets the filter's priority when priority override is set.
This priority indexes the egress PCP remap table. The class at each egress
port is selected by the IPV of the stream gate entry in force at the frame's
arrival, when the gate is enabled and the entry has an IPV, and otherwise by
the same priority. An IPV therefore moves a frame to another class without
changing its PCP.

Flow meters
~~~~~~~~~~~

Each meter is a two-rate three-color meter after MEF 10.3 with the committed
bucket Tc, the excess bucket Te and the time of its last refill t0. Token
amounts are in units of 2\ :sup:`-14` bytes and L is charged as
L x 2\ :sup:`14`. The burst sizes give the bucket limits C = CBS x
2\ :sup:`14` and E = EBS x 2\ :sup:`14`. A frame of the meter arriving at
tick t is handled as follows, where dt = min(t - t0, 2\ :sup:`28`) and t -
t0 is the true number of ticks between the two, however long the meter was
idle. dt = 0 when the frame was captured before t0.

1. Refill. a = CIR x dt and b = EIR x dt. Tc' = min(C, Tc + a). The
   overflow is o = max(0, Tc + a - C) when the coupling flag is set, else
   0. Te' = min(E, Te + b + o). The new t0 is max(t0, t).
2. Input color. Green, unless the meter is color aware and the frame has DEI
   set, in which case it is yellow.
3. Color. While mark all frames red is set the frame is red. Otherwise a
   green frame with L x 2\ :sup:`14` <= Tc' is green and Tc' is reduced by
   L x 2\ :sup:`14`. Else a green or yellow frame with L x 2\ :sup:`14` <=
   Te' is yellow and Te' is reduced by L x 2\ :sup:`14`. Else the frame is
   red and no bucket is changed.
4. Result. A green frame passes unchanged. A yellow frame passes with DEI
   set, or is dropped when drop on yellow is set. A red frame is dropped,
   and sets mark all frames red when its enable is set.

The meter state is updated for every frame that reaches the meter, also
when it is dropped. Frames of one meter are metered in pipeline order, and
each sees the state that the previous one left, however close together they
come. A write of the entry sets Tc = C, Te = E and t0 to the tick of the
write. The 2\ :sup:`28` ticks (0.86 s) limit means that a bucket whose
burst takes longer than that to fill at its rate is not completely refilled
after an idle time, and software should keep CBS x 2\ :sup:`14` <= CIR x
2\ :sup:`28` where that matters.

For example, a meter with CIR 6,554 (about 1 Gb/s, 0.4 bytes per tick), CBS
1,600, EIR 0 and EBS 0, color blind, passes a burst of one 1,500-byte frame
green and marks a second one that follows at once red. A third 1,500-byte
frame is green again when it arrives at least 3,500 ticks (11.2 µs) after the
first, because the first left 100 bytes and 3,500 x 6,554 units are just
enough for the other 1,400.

The DEI of a yellow frame is set in every copy that leaves tagged. A copy
that leaves untagged carries no DEI.

Stream gates
~~~~~~~~~~~~

There are 32 stream gates. Each runs a list of up to 16 entries on the PHC,
with administrative and operational lists, base time, cycle time, cycle time
extension and configuration change, by the rules of the transmission gates
(Scheduling rules and the Scheduler registers): the same change time, the
same cycle extension, the same behavior after a phase step, and the same
swap of the two lists, so after a change the administrative list holds the
list that was operational before. An entry gives the gate state (open or
closed), an optional IPV and an octet budget. An entry with an interval below
160 ns is refused when written (``TABLE_STATUS`` error), and a change armed
with a cycle time below 160 ns is refused (``SGATE_STATUS`` bit 4). The
registers are in the Register map, section Stream filters.

The gates share one planner and one sequencer, which work for one gate at a
time, so a gate can wait for the others. The wait never moves a change:

* After a gate shows a change, its next change is planned within 48 core
  cycles (153.6 ns), also when all 32 gates change in the same cycle. A
  change at least 160 ns after the one before is therefore shown in the
  first cycle at or after its time at every gate. Where a cycle end or a
  configuration change cuts an entry short, a change that follows the one
  before by less than 160 ns is shown at the latest 48 core cycles after
  it.
* The change time of an armed configuration change, and the restart time
  after a phase step or time set, are found at most 1,536 core cycles
  (4.92 µs) after the arm or the step, also when all 32 gates wait. Both
  times lie at least 8,192 ns after the arm or step (Configuration change,
  Phase steps and time sets), so every rule there holds unchanged. Until
  it is found, ``SGATE_CHANGE_LO`` and ``SGATE_CHANGE_HI`` read the time of
  the previous change.

A phase step or time set while a change is pending finds its change time
again, as for the transmission gates. Stream gates have no change error
counter, and the step sets no bit of ``SGATE_STATUS``.

A gate whose enable is clear is open. An enabled gate shows its admin gate
state (``SGATE_CTRL`` bit 8) until its first configuration change, without
IPV or octet budget. After that a frame is judged by the state that its gate
showed in the core cycle of its arrival tick, whatever the gate did between
the frame's arrival and its check. A frame that meets a closed gate is
dropped and counted twice, per stream (``CNT_STREAM_GATE``) and per gate
(``SGATE_DROPS``).

The view of a gate is its running bit, the open state, the IPV valid bit
and, for an entry with IPV, the IPV. The views of all gates are recorded in
every core cycle and kept for 1,024 ticks (3.28 µs). A frame checked less
than 1,024 ticks after its arrival is judged by the view of its gate in the
core cycle of its arrival tick, however many changes lie in between and
however short the entries are (down to the shortest interval of 160 ns).
Frames of up to 2,000 bytes reach their check well within this time. For
example, a 1,518-byte frame takes 1.22 µs from its start character to its
end on the wire, so a store-and-forward frame of that length at a gate with
200 ns entries meets about 7 changes before its check and is still judged
exactly. Note that an entry can be shown for less than its interval when the
cycle ends inside it or a configuration change or phase step cuts it short.

A frame checked 1,024 ticks or more after its arrival (held up by
preemption or by the host port) is judged by the last change of its gate,
the latest core cycle whose view differs from the view of the cycle before.
When that change was shown at or before the frame's arrival tick, the frame
gets the view shown at its check, else the view shown before that change.
Such a frame is therefore judged exactly when its gate changed at most once
between its arrival and its check. The arrival is compared with the change in 16 bits:
a frame checked 16,384 ticks (52.4 µs) or more after its arrival counts as
arriving after a change more than 16,416 ticks old and before a change less
than 16,384 ticks old. A change stays usable however long ago it was, so a
gate that has not changed for seconds still judges every frame by its
present state. Until its first configuration change, every frame of a gate
is judged by the admin state.

Two latches close a gate until software clears them in ``SGATE_STATUS``:

* Closed due to invalid receive (enable in ``SGATE_CTRL``): a frame that
  arrives while the gate is closed sets the latch.
* Closed due to octets exceeded (enable in ``SGATE_CTRL``): every entry with
  a non-zero octet budget starts each pass with that budget, and each frame
  that arrives during the entry and passes the gate takes L from it. A frame
  with L larger than what is left is dropped as a gate drop and, with the
  enable set, sets the latch. A pass starts at every start of the entry,
  also when a cycle restarts the entry that was already shown (a list of
  one entry, or a cycle time shorter than entry 0). A frame that arrived
  before the current pass started takes nothing from any budget and is not
  compared with the octets left, so only the gate state at its arrival
  decides it.

While a latch is set every frame of the gate is dropped and counted as a gate
drop. Interrupt source 4 (``IRQ_STATUS``) is asserted while any latch or
configuration error bit of any gate is set.

ATS eligibility
~~~~~~~~~~~~~~~

Each ATS scheduler (802.1Qcr) keeps a bucket empty time B, and each of the
eight scheduler groups a group eligibility time G. Times are ticks with
eight fraction bits. For a frame of arrival time a, with R the inverse rate
(ticks per byte), LR = L x R and EF = CBS x R:

1. The scheduler update time is S = B + LR, and the eligibility time is
   E = max(a, G, S).
2. When E - a exceeds the maximum residence time, or L exceeds CBS, the
   frame is discarded (``DROP_ATS``, ``CNT_ATS_DISCARD``) and B and G are not
   changed.
3. Otherwise G = E and B = max(B, E - EF) + LR, which is the 802.1Qcr rule
   of bucket full time B + EF.

The frame's eligibility time is E rounded up to a whole tick. Every port
offers a frame for transmission only when the local tick has reached its
eligibility time, and frames without an ATS scheduler are eligible at once.
A write of the entry makes the bucket full. Software must keep L x R and
EF below 2\ :sup:`28` ticks and the maximum residence time below
2\ :sup:`28` ticks. For example, with R = 6,400 (100 Mb/s, 25 ticks per
byte), CBS 2,000, a full bucket and an idle group, three 1,000-byte frames
that all arrive at tick a are eligible at a, a and a + 25,000 ticks (80 µs),
and a maximum residence time below 25,000 ticks discards the third.

Frame replication and elimination
---------------------------------

Sequence generation, splitting and sequence recovery follow 802.1CB. The
R-TAG is six bytes: the EtherType in ``RTAG_ETHERTYPE`` (reset 0xF1C1), two
reserved bytes sent as zero and ignored on receive, and the 16-bit sequence
number, big endian. A frame carries an R-TAG when the type that follows its
VLAN tags (none, one or two) equals ``RTAG_ETHERTYPE``. Frames with an R-TAG
are store-and-forward, so a copy with a bad FCS never reaches recovery.

Generation. A frame of a handle whose generation entry is enabled, without an
R-TAG, not dropped and not known to be bad, takes the entry's next number.
Its copies leave with an R-TAG inserted right behind the VLAN tag as sent
(behind the source MAC on an untagged port), so a frame grows by six bytes.

Splitting. The static stream entry of a handle gives its port set, and a
frame goes to every port in it as described in Forwarding. Every copy of one
frame carries the same sequence number and the same R-TAG.

A frame that already carries an R-TAG never gets a second one and is never
renumbered, also when generation is enabled for its handle. Its copies keep
the received R-TAG in place behind the VLAN tags as sent, unless its
recovery instance strips it.

Recovery. Recovery instance h serves the frames of handle h (the table
``TBL_FRER_REC``). A frame enters recovery when it has a handle whose
instance is enabled and it has not been dropped by an earlier stage (VLAN,
filter, maximum SDU). Frames of one instance are decided one at a time in the
order in which they enter the ingress pipeline, also when they arrive back
to back from different ports. Recovery runs for both algorithms as follows,
where s is the frame's sequence number, r the instance's recovery sequence
number, L the history length (``FRER_HISTORY_LENGTH``) and d = s - r as a
signed 16-bit number (-32,768 to 32,767), so that the window works across the
wrap from 65,535 to 0.

1. A frame without an R-TAG counts ``CNT_FRER_TAGLESS``. It is passed when
   take no sequence is set, else discarded. It changes no state of the
   instance and counts nothing else.
2. A frame with an R-TAG whose instance has take any set, or whose instance
   has timed out (see Reset timeout), is passed and taken as new: r = s,
   the history holds only s (depth 1), take any is cleared. A timeout found
   here counts ``CNT_FRER_RESETS`` first.
3. Vector algorithm, otherwise:

   * d = 0, or -L < d < 0 with history bit -d set: discarded as a duplicate
     (``CNT_FRER_DISCARDED``).
   * -L < d < 0 with history bit -d clear: passed, the bit is set, and the
     frame is counted out of order (``CNT_FRER_OUT_OF_ORDER``).
   * 0 < d < L: passed. The history moves up by d positions and bit 0 is set
     for s, r = s. Each history position from L - d to L - 1 below the depth
     whose bit was clear leaves the window as a number never seen, and is
     counted lost (``CNT_FRER_LOST``, one event with the count). The depth
     becomes the smaller of depth + d and L.
   * d >= L or d <= -L: discarded as rogue (``CNT_FRER_ROGUE``).

4. Match algorithm, otherwise: d = 0 is discarded as a duplicate. Any other d
   is passed and r = s. A passed frame with d < 0 is counted out of order.
   Nothing is counted lost.

Every passed frame counts ``CNT_FRER_PASSED`` and restarts the timer of its
instance. Discarded and rogue frames do not restart it. A discarded frame is
dropped with reason ``DROP_FRER_DUP``. A passed frame leaves with its R-TAG,
or without it when strip is set. A passed frame without an R-TAG can still take a number
from generation. A passed frame that is dropped later, by admission, stays
counted as passed.

For example, with L = 4, r = 65,534, history bits 0 and 1 set (65,534 and
65,533 seen) and depth 3, the frames 0, 65,535, 0, 65,533, 3 and 65,000 give:
0 passed (d = 2, r = 0, one lost count for 65,532, depth 4), 65,535 passed
out of order, 0 discarded, 65,533 discarded, 3 passed (d = 3, nothing lost
because 65,533 to 65,535 were all seen) and 65,000 rogue (d = -539).

Reset timeout. An instance that has passed no frame for ``FRER_RESET_TIMEOUT``
timer units is reset: take any is set and ``CNT_FRER_RESETS`` counts one, so
the next frame with an R-TAG is taken as new. An instance with take any set
is never reset by the timeout, so a silent instance counts one reset and no
more until it passes a frame. Time is kept in timer units of
4,096 core cycles (bits 31:12 of the local tick), and the instance times out
when the unit of the present moment minus the unit of its last passed frame
(or of the last write of its entry) is at least the timeout. A frame checks
this itself when it is decided, so the outcome of a frame does not depend on
the scan. A frame that enters the pipeline less than timeout - 1 units after
the last passed frame of its instance never sees a reset, and one that
enters more than timeout + 1 units after it always does. An instance that sees no frame is found by
the timer scan, which visits instances 0 to 1,023 in turn with one management
beat each, requested ``FRER_SCAN_INTERVAL`` cycles after the previous one was
granted. The pipeline arbiter grants such a beat within 100 cycles with every
context loaded, so a scan round takes from 1,024 x ``FRER_SCAN_INTERVAL`` to
1,024 x (``FRER_SCAN_INTERVAL`` + 100) core cycles (210 µs to 537 µs at the
reset value), and the reset of a silent instance is counted at most one round
plus one unit after its timeout.

Latent error detection. Each enabled instance with latent error detection
keeps a latent difference: plus (``FRER_LATENT_PATHS`` - 1) for every passed
frame and minus 1 for every frame discarded as a duplicate. With every path
working, every number arrives ``FRER_LATENT_PATHS`` times and the difference
stays near 0. A silent path makes it grow by one for every passed frame. At
the start of each scan round the scan checks whether ``FRER_LATENT_TEST_PERIOD``
units have passed since the start of the last round that tested, and if so
that round tests every instance: a difference above
``FRER_LATENT_DIFFERENCE`` or below its negative is a latent error. It adds
one to the instance's latent error count and to ``FRER_LATENT_ERRORS``, puts
the instance into ``FRER_LATENT_HANDLE`` and sets ``FRER_IRQ_STATUS`` bit 0.
In the same way ``FRER_LATENT_RESET_PERIOD`` starts a round that clears the
difference of every such instance and counts its ``CNT_FRER_LATENT_RESET``.
Instances without latent error detection, and disabled ones, take no part
and count nothing. A round that both tests and
resets tests first. A test or a reset therefore reaches an instance between
one period and one period plus two rounds after the previous one.

Counting. ``CNT_STREAM_MATCH`` counts every frame identified as a stream,
including those dropped after identification (VLAN, filter, maximum SDU,
recovery, admission, and frames that end bad). The maximum SDU is compared
with the frame length without FCS as received, which includes its VLAN tags
and its R-TAG, and not with the length as sent.

Host stream
-----------

The host sends frames on ``s_axis``. The first beat of each frame is a host
header, followed by the frame bytes without FCS. ``tkeep`` is all ones except
on the last beat, where it is contiguous from lane 0. The bridge accepts at
most one beat every two core cycles.

.. list-table:: Host header (first beat on ``s_axis``)
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - direct port set
   * - 8
     - direct: 1 sends to the port set without lookup, 0 looks the frame up
       as if received on the host port
   * - 11:9
     - internal priority of a direct frame
   * - 12
     - request a transmit timestamp
   * - 31:16
     - timestamp tag, returned in the timestamp record
   * - 63:32, 15:13
     - reserved, zero

A host frame has at least one frame byte, and a header beat that carries
``tlast`` starts no frame and is not counted. A frame of fewer than 60 frame
bytes is dropped as a runt and one of more than 1,996 frame bytes as
oversize, counted in ``CNT_RX_RUNT`` and ``CNT_RX_OVERSIZE`` of index 8, for
direct and looked-up frames alike.

The bridge sends records on ``m_axis``. Records are never interleaved, and a
record waits while ``m_axis_tready`` is low.

.. list-table:: Frame record
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 3:0
     - record type, 1
   * - 0
     - 7:4
     - reason, 0 for a forwarded frame
   * - 0
     - 12:8
     - ingress context (port p express is 2p, preemptable 2p+1, host 16)
   * - 0
     - 13
     - stream handle valid
   * - 0
     - 25:16
     - stream handle
   * - 0
     - 42:32
     - frame length in bytes, without FCS
   * - 1
     - 63:0
     - receive timestamp, PHC nanoseconds
   * - 2 onward
     -
     - frame bytes, ``tlast`` and ``tkeep`` on the last beat

A copy to the host carries the frame as received. No R-TAG is inserted or
removed and no tag, PCP or DEI is changed, whatever the edits of the copies
to the ports.

.. list-table:: Transmit timestamp record
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - 3:0
     - record type, 2
   * - 0
     - 10:8
     - port
   * - 0
     - 31:16
     - timestamp tag from the host header
   * - 1
     - 63:0
     - transmit timestamp, PHC nanoseconds, with ``tlast``

A transmit timestamp waits in the two-step queue of its egress port, which
holds 4 records. A timestamp that finds that queue full is dropped and
counted in the port's ``TXTS_DROPS[p]`` (time registers), and the queues of
other ports go on accepting. Transmit timestamp records leave in the order
in which their frames ended on ``xgmii_txd``, across all ports. Two frames
that ended on different ports less than 50 ns apart may have their records
in either order, because the end of a frame reaches the queues through the
port's clock crossing and a merge of the eight ports.

The two kinds of record take turns. When a record ends, a waiting timestamp
record goes next unless the record that ended was one, so two frame records
never follow each other while a timestamp record waits. A frame record is
ready only once the first word of its frame has been read from the buffer,
and timestamp records may leave one after another while it is not.

The first beat of the next record is held on ``m_axis`` while
``m_axis_tready`` is low. A timestamp record leaves its queue only in the
cycle in which its first beat is taken, so a record whose first beat is
held still counts in ``TXTS_LEVEL[p]``. For example, with ``m_axis_tready``
low from reset, port 2 keeps four timestamps and drops its fifth, whether
the record that waits on ``m_axis`` is a frame record or one of its own.

Timestamps
----------

The receive timestamp of a frame is the PHC time at the rising edge of
``xgmii_rx_clk[p]`` at which the word holding its start character is
presented, plus 3.2 ns when the start character is in lane 4, plus the port's
receive latency register. The transmit timestamp is defined the same way at
``xgmii_tx_clk[p]``: the first rising edge at which the word holding the
start character is on ``xgmii_txd`` to be sampled, which is one cycle after
the edge that launched it, plus the lane offset and the transmit latency
register. The PHC time at an
instant between core clock edges is interpolated linearly. Timestamps are
within 3.2 ns of that ideal, through rate changes and phase steps.

A capture can be old when its timestamp is formed. For example, a
preemptable frame gets its receive timestamp only at its end, and hold and
express frames can keep it waiting between fragments for as long as they
last. The bound above holds for every capture that is at most 1,020 core
cycles old when its timestamp is formed, however many time commands (writes
of ``INC_NS``, ``STEP_HI`` or ``SET_NS_HI``) took effect in between, because
the PHC of every core cycle is kept that long and the capture is mapped from
that of its own cycle. An older capture is extrapolated back from the first
command that took effect after it, at the increment in force before that
command, or from the present PHC when none did, and the bound holds for it
while at most four commands took effect after it. After more than four, a
fallback extrapolates it from the fourth-last of them instead, again at the
increment in force before it. The quarter ticks of every capture are
interpolated with the increment in force when its timestamp is formed, so a
fallback value differs from that extrapolation by at most three quarters of
the difference between the two increments.
The capture is placed by the local tick, which wraps after 2^32
core cycles, so its timestamp must be formed less than 2^31 core cycles
(6.87 s) after its start character. A capture that the tick places after the
moment its timestamp is formed (an age of 2^31 to 2^32 cycles) or before the
last core reset is timestamped as if it had been made at that moment. Both
fallbacks are counted in ``RX_CLAMPED`` or ``TX_CLAMPED`` and set interrupt
cause bit 2.

A time command takes effect at a fixed distance from its AXI4-Lite write
response. Let cycle b be the first core cycle in which ``s_axil_bvalid`` is
high for a write of ``INC_NS``, ``STEP_HI`` or ``SET_NS_HI``, and ``PHC(n)``
the PHC (nanoseconds and fraction) in core cycle n.

.. list-table::
   :header-rows: 1

   * - write
     - PHC
   * - ``INC_NS``
     - ``PHC(b+8) = PHC(b+7)`` plus the new increment, and every later cycle
       adds the new increment
   * - ``STEP_HI``
     - ``PHC(b+8) = PHC(b+7)`` plus the increment plus the signed step
   * - ``SET_NS_HI``
     - ``PHC(b+8)`` is the set value, and the increment is added from
       cycle b+9
   * - ``SNAPSHOT``
     - the snapshot registers hold ``PHC(b-3)``

For example, a set to 1,000 ns answered in cycle b reads 1,000 ns at cycle
b+8 and 1,003.2 ns at cycle b+9 at the nominal increment. A timestamp whose
edge lies within two core cycles of the start of cycle b+8 after a step or a
set may be given in either time base, and the 3.2 ns bound applies to all
others.

AXI4-Lite
---------

The register port has a 20-bit byte address and 32-bit data. Addresses are
32-bit aligned. A write with partial strobes changes only the strobed bytes,
except where a register says that it refuses partial writes. The write address and write data channels are
independent. A write that is refused (read-only register, value out of range,
unmapped address, or a table command while busy) answers SLVERR and changes
nothing. A read of an unmapped address answers SLVERR with zero data.

Bits outside the fields of a register read as 0. A write that sets one is
refused, except in the global registers other than ``PORT_MAX_FRAME`` and in
``SGATE_CTRL``, ``SGATE_ADMIN_LENGTH``, ``SNAPSHOT`` and ``HIGH_WATER``,
which ignore such bits. W1C and write-only registers ignore them as well.
Range checks and this rule apply to the word merged from the strobed bytes
and the current value, and a command or write-one-to-clear bit acts only
when its byte is strobed. For example, ``CT_START_CELLS`` holding 3 still
holds 3 after a write of 0x00000002 with ``wstrb`` 0x2.

64-bit values are two registers, the low word at offset A and the high word
at A+4. A read of A returns the low half and captures the high half in the
same cycle. In the time window, a read of A+4 returns that capture when the
last low-word read of the window was of A, and the current high half
otherwise. The counter windows 0xC to 0xE share one captured word, and a read
of any counter's high word returns the high half captured by the last counter
low-word read. A 64-bit value is therefore read atomically by reading A and
then A+4, with no other low-word read of the same window in between. A counter
event or clear between the two reads does not change the captured half. For
example, reading ``CNT_RX_BYTES`` of port 2 at 0xC0208 and then 0xC020C gives
one 64-bit value even when the counter crosses 2\ :sup:`32` between the reads.

Register map
------------

Address bits 19:16 select a window.

.. list-table::
   :header-rows: 1

   * - base
     - window
   * - 0x00000
     - global registers, port configuration, table commands, interrupts
   * - 0x10000
     - MAC
   * - 0x20000
     - time
   * - 0x30000
     - parser and stream identification
   * - 0x40000
     - VLAN and MAC tables
   * - 0x50000
     - stream filters and meters
   * - 0x60000
     - FRER
   * - 0x70000
     - buffer
   * - 0x80000
     - queues and admission
   * - 0x90000
     - scheduler
   * - 0xA0000
     - egress edit
   * - 0xC0000
     - per-port counters, refused copies per class
   * - 0xD0000, 0xE0000
     - per-stream counters

The registers of each window follow. Offsets are relative to the window base.

Global registers
~~~~~~~~~~~~~~~~

.. include:: regs/bf_csr.rst

Counters
~~~~~~~~

.. include:: regs/counters.rst

MAC
~~~

.. include:: regs/bf_mac.rst

Time
~~~~

.. include:: regs/bf_time.rst

Parser and stream identification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. include:: regs/bf_parse.rst

VLAN and MAC tables
~~~~~~~~~~~~~~~~~~~

.. include:: regs/bf_fdb.rst

Stream filters
~~~~~~~~~~~~~~

.. include:: regs/bf_psfp.rst

FRER
~~~~

.. include:: regs/bf_frer.rst

Buffer
~~~~~~

.. include:: regs/bf_buf.rst

Queues and admission
~~~~~~~~~~~~~~~~~~~~

.. include:: regs/bf_qm.rst

Scheduler
~~~~~~~~~

.. include:: regs/bf_sched.rst

Egress edit
~~~~~~~~~~~

.. include:: regs/bf_edit.rst

Table access
------------

Tables are read and written through the table command registers of the global
window. Software writes an entry's data words into the shadow data registers,
then the command register with the table, the index, the operation and the go
bit. The command is busy until the table has been accessed, then done (or
error, for an index out of range or a table that does not exist). A read
leaves the entry in the shadow data registers. A command while busy is
refused with SLVERR. One command is in progress at a time.

A table command travels through the ingress pipeline as a management beat, in
order with the frames. A frame whose lookup entered the pipeline before the
command sees the old entry, a frame after it sees the new one. The entry
layouts and the hash functions that software needs to place entries are given
below.

.. include:: tables/bf_parse.rst

.. include:: tables/bf_fdb.rst

.. include:: tables/bf_psfp.rst

.. include:: tables/bf_sched.rst

.. include:: tables/bf_frer.rst

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - a table write and a frame lookup of the same entry
     - pipeline order, as in Table access
   * - a table write and a learn or aging update of the same MAC entry
     - pipeline order. The later one wins. A learn never replaces a static
       entry.
   * - two frames of one stream, back to back (meters, sequence generation,
       sequence recovery, learning)
     - each sees the other's update as if they were processed one at a time,
       in arrival order at the pipeline
   * - a frame and a timer scan beat, or a table write, of one recovery
       instance
     - pipeline order. A frame behind a scan beat that reset the instance is
       taken as new. A frame behind a write sees the written entry.
   * - two counter events of one counter in the same cycle
     - both are counted
   * - a counter read and an event of that counter in the same cycle
     - the order is free: the read returns the value before or after the
       event
   * - an AXI4-Lite write and read of the same register in the same cycle
     - the order is free
   * - frames of several contexts whose headers are complete in the same
       cycle
     - express contexts first, then round robin. The order between contexts
       is otherwise free, but frames of one context keep their order.
   * - gate list writes of two ports, interleaved word by word
     - each word 1 write stores its entry with the word 0 last written to its
       own port (Gate control lists)
   * - reads of the 64-bit scheduler registers of two ports, interleaved
     - each high word is the one kept by the last low word read of its own
       port (Scheduler)
   * - a write to the administrative gate list, or to any other
       administrative scheduler register of a port, while a configuration
       change of that port is pending
     - the write is refused with SLVERR
   * - a configuration change and a list change of one port at the same
       PHC time
     - the configuration change wins, and the gate states are those of
       entry 0 of the new list
   * - a phase step or a time set while a configuration change is pending
     - the change time is computed again in the new time base and the
       change error counter counts one (Scheduling rules)
   * - a change of ``preempt_active`` while frames of the port are in flight
     - the new state applies from the first selection after both transmit
       contexts of the port are idle
   * - an express frame, a respond or a verify, and the next fragment of a
       preemptable frame, all ready when an mPacket ends
     - respond, then verify, then express frames, then the fragment, as in
       Frame preemption
   * - a verify status change and a write of 1 to its bit of
       ``PREEMPT_EVENT`` in the same cycle
     - the bit stays set
   * - a table write to a stream gate's administrative list while a
       configuration change of that gate is pending
     - the command answers with error and the list is not changed
   * - a frame that sets a stream gate latch and a write that clears it in
       ``SGATE_STATUS``, in the same cycle
     - the clear wins. The frame is dropped and counted as a gate drop.
   * - a frame at a closed stream gate and a write that clears
       ``SGATE_DROPS`` in the same cycle
     - the clear wins, so that frame is not in the new count

Scheduling rules
----------------

Each of the eight ports selects its next frame among the heads of its eight
class queues. The host destination uses strict priority alone, without
gates, guard band, shapers or eligibility times. In the rules below ``t(n)``
is the PHC time (``phc_ns``) in core cycle ``n``, and a port's gate states
in cycle ``n`` are the states that selection uses in that cycle.

Selection
~~~~~~~~~

A copy joins its class queue when the header of its frame has passed the
ingress pipeline. A frame received on an express context of a port with
cut-through enabled and without an R-TAG passes it once its header has
arrived, while the rest is still being received. Its copies then wait as
heads until they may start, also those to ports without cut-through. Every
other frame passes it after its end, for example every frame of a port
without cut-through, a preemptable frame and a host frame. A copy of such a
frame is not a head while the frame arrives, so the credit of its class does
not rise for it before the frame has ended (Credit-based shaper). For
example, a 1,000-byte frame from a port without cut-through is on the receive
XGMII for 806 ns, and its copy for a shaped class that is idle with zero
credit is selected with zero credit, not with the credit of those 806 ns.

A class of port p is a candidate in cycle ``n`` when its queue has a head
and all of the following hold:

* the port is not stopped in cycle ``n`` (Transmit enable);
* its gate is open in cycle ``n``;
* the frame fits the guard band (below);
* for a shaped class, its credit is not negative and no charge of an
  earlier frame of unknown length is outstanding;
* the head's eligibility time ``elig`` has been reached: the local tick of
  cycle ``n`` minus ``elig``, taken as a signed 32-bit number, is not
  negative.

On a port whose preemption is active (verify succeeded, or verify disabled,
with ``preempt_enable`` set), the classes whose bit in the port's express
class set is clear are preemptable and the others express. Each context
takes the highest candidate among its own classes, and both contexts can
have a frame in flight. With preemption not active every class is express.
A change of the active state or of the express class set is taken over only
in a cycle in which both transmit contexts of the port are idle and neither
has selected in the two cycles before, so it never cuts or strands a frame
already dequeued. A context is idle when every frame it has selected has
ended on XGMII, a preemptable frame with its last fragment, or has been
discarded. From the cycle after a change that moves a class until its
takeover, the preemptable context selects nothing, and the express context
selects nothing once the preemptable context is idle, so the takeover comes
when the frames already selected have left. When the takeover moves a
class from one context to the other, neither context of the port selects in
the two cycles after the takeover cycle.

For example, when preemption becomes inactive while a class 0 frame is on
the wire as a preemptable frame, that frame and every class 0 frame selected
before it end first, and only then is class 0 selected on the express
context. A rest of a cut frame that waits for ``tx_enable`` keeps the
preemptable context busy, so it is sent before any later class 0 frame.

A context selects at most every other cycle, and after a selection on a
port neither context of that port selects in the next cycle. When both
contexts have a candidate in the same cycle, the express context goes
first.

Gate control lists
~~~~~~~~~~~~~~~~~~

Each port has an administrative and an operational gate control list of up
to ``GCL_ENTRIES`` entries. An entry holds the states of the eight class
gates (1 is open), an operation and a time interval. A list runs in cycles.
A cycle that starts at time ``S`` shows entry ``i`` from
``S + I(0) + ... + I(i-1)`` on, where ``I(k)`` is the interval of entry k.
An entry whose start is at or after the end of the cycle is not shown in
that cycle, and the last entry shown stays in effect until the cycle ends.
The next cycle starts at the end of the one before, normally ``S`` plus the
cycle time, with entry 0.

A gate change at time ``T`` is shown in the first cycle ``n`` with
``t(n) >= T``, and the states stay until the next change is shown. The same
holds across a configuration change and across rate trims (writes of the
PHC increment), because the scheduler compares its change times with the
look-ahead PHC that is accumulated with the same increment.

Until the first configuration change of a port every gate is open and the
port has no operational list.

Entry intervals must be at least 64 ns, and a cycle time at least 128 ns.
Shorter values are refused when written. Consecutive changes must also be
at least 64 ns apart where a cycle end cuts an entry short. A change that
follows the one before by less than that can be shown up to 64 ns late.

Configuration change
~~~~~~~~~~~~~~~~~~~~

Software writes the administrative list and the administrative base time,
cycle time, cycle time extension and list length, then arms the change.
Let ``A`` be the cycle in which the arm write is acknowledged and
``T0 = t(A) + 8,192 ns``. The change time ``C`` is the administrative base
time if that is at or after ``T0``. Otherwise it is the base time plus the
smallest whole number of administrative cycle times that brings it to
``T0`` or later. For example, with base time 1,000,000 ns, cycle time
250,000 ns and ``T0`` = 1,600,000 ns, ``C`` is 1,750,000 ns. The change
stays pending from the arm until ``C``. Pending state and ``C`` are
readable.

While the change is pending, the operational list keeps running. A cycle
end ``E`` of the operational list that comes before ``C`` starts a new
cycle as usual, unless ``E`` is at or after ``max(C - extension, T0)``,
where the extension is that of the operational (running) list, as in
802.1Qbv. Before the first change there is no running list and no
extension. In
that case the cycle is extended: the last entry shown stays in effect until
``C``. When ``C`` comes inside a cycle, that cycle is cut short at ``C``.
At ``C`` the administrative list becomes the operational list, its cycle
starts with entry 0, and the change is no longer pending. A change is
therefore hitless when the base time is a cycle end of the running list or
lies within the extension after one.

Phase steps and time sets
~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``s`` be the first cycle in which ``phc_ns`` shows the new time base
after a phase step or a time set, and ``T1 = t(s) + 8,192 ns``. Changes
with ``T <= t(s-1)`` are shown as before. From cycle ``s`` on the gate
states and ``hold`` of cycle ``s-1`` are kept until the restart time ``R``,
the first cycle start of the operational list at or after ``T1``
(its base time plus a whole number of cycle times, or the base time itself
if that is later). At ``R`` the list restarts with entry 0.

No window is repeated. After a backward step in mid-cycle the states at the
step stay until the end of the cycle in the new time base, so the windows
between the step and that end are skipped. For example, with a 1 ms cycle
whose express window is 0 to 100 µs, a step back from 600 µs to 300 µs
into the cycle keeps the states of 600 µs for 700 µs and then starts the
cycle, with its express window, at 1 ms. A forward step skips the windows
between the old and the new time in the same way.

When a change is pending at a step or set, its change time is computed
again as in Configuration change with ``t(A)`` replaced by ``t(s)``, the
configuration change error counter of the port counts one, and
``IRQ_STATUS`` bit 3 is set. The pending change then proceeds from the new
``C`` and the restart from ``R``, with the extension rule above.

Hold and release
~~~~~~~~~~~~~~~~

Each entry's operation is set gate states, set and hold MAC, or set and
release MAC. ``hold`` of the port's MAC rises at ``T - HOLD_ADVANCE`` for
a set and hold entry that starts at ``T``, and falls at
``T - RELEASE_ADVANCE`` for a set and release entry. Set gate states leaves
``hold`` alone. The advance is counted back from the entry start, but the
scheduler learns of an entry only once the change before it has been shown.
An advance larger than the previous entry's interval minus 64 ns therefore
takes effect up to 64 ns after the previous change. Entry 0 of a new list
at a configuration change, and entry 0 at the restart after a step, set
``hold`` at the change itself without advance. ``hold`` is low while no
operational list exists.

Guard band
~~~~~~~~~~

A frame may start only if it ends before its gate closes. For the class of
the frame, the horizon ``H`` in cycle ``n`` is found from the list changes
that have not yet been shown in cycle ``n``:

* If the next change closes the gate, ``H`` is its time. Otherwise ``H`` is
  the time of the change after it, whether or not that one closes the gate.
  A cycle end counts as a change to the gate states of entry 0 here, also
  one that is then extended. For example, a frame that would end after a
  cycle end that is extended to ``C`` waits while entry 0 closes its gate,
  even though the extended entry keeps the gate open until ``C``.
* While a configuration change is pending, ``H`` is at most ``C``. This
  holds from the second cycle after the arm. Until ``C`` is known (up to
  128 cycles after the arm or a step), ``H`` is zero. When the running
  cycle has been extended to ``C``, ``H`` is ``C``.
* Without an operational list there is no horizon.

The change after the next one is known in steady operation. It is not known
for up to 16 cycles after a configuration change, or after a step until
``R`` is known (at most 128 cycles). Then a class whose gate the next change
does not close does not start.

A frame may start in cycle ``n`` only if

``0.8 ns x (B + W) <= H - t(n)``

where ``W`` is the number of bytes that must fit and ``B`` the bytes still
ahead of it on the wire, both below. With ``S`` the length of the frame as
sent (after the tag edits and the padding to 60, without FCS) and ``M`` the
port's maximum frame length (with FCS):

.. list-table::
   :header-rows: 1

   * - frame
     - ``W`` in bytes
   * - any frame while the port has no preemptable class, length known
     - ``S + 12`` (preamble and SFD, frame, FCS)
   * - any frame while the port has no preemptable class, length unknown
     - ``M + 8``
   * - express while the port has a preemptable class, length known
     - ``S + 12 + P``
   * - express while the port has a preemptable class, length unknown
     - ``M + 8 + P``
   * - preemptable with preemption active, ``S >= 124 + 64 x addFragSize``
     - ``64 x (1 + addFragSize) + 12``, the first fragment with its mCRC and
       preamble (76 with ``addFragSize`` 0)
   * - preemptable with preemption active, ``S < 124 + 64 x addFragSize``
     - ``S + 12``, because the frame cannot be cut
   * - preemptable with preemption active, length unknown
     - ``64 x (1 + addFragSize) + 71``, room for the longest frame that
       cannot be cut (135 with ``addFragSize`` 0)

A port has a preemptable class while its preemption is active and a bit of
its express class set is clear, as taken over by selection (Selection).

The preemptable rows follow the cut rule of Frame preemption: the first
cut falls after ``64 x (1 + addFragSize)`` frame bytes and leaves at least
60. With ``addFragSize`` 0 a frame under 128 bytes with FCS (``S`` under
124) therefore goes whole and must fit whole, and a frame of 128 bytes or
more needs room for its first fragment of 68 bytes and the 8 bytes before
it.

``P = 147 + 64 x addFragSize`` is the longest preemptable mPacket that
cannot be cut, with its gap: preamble, ``123 + 64 x addFragSize`` frame
bytes, FCS or mCRC, and 12 bytes of gap (147 bytes or 117.6 ns with
``addFragSize`` 0). An express frame that reaches the MAC while a
preemptable mPacket is on the wire waits until that mPacket is cut or ends,
and ``P`` covers the longest such wait, whether or not ``hold`` is used.
For example, with ``addFragSize`` 0 an express frame of 200 bytes as sent
needs 0.8 x (200 + 12 + 147) = 287.2 ns before its horizon. A frame of the
preemptable classes that starts while preemption is not active is sent
whole, as an express frame, and its test has no ``P``.

``B`` counts the wire bytes of frames already selected on the port, in an
express part and a preemptable part. Each selection adds the frame's full
wire bytes ``S + 24`` (preamble, FCS and a 12-byte gap), or ``M + 20`` for
an unknown length, to the part of its context in the cycle after the
selection. A copy discarded at dequeue by a transmit reset adds nothing
(Clocks and resets). Every cycle takes 4 bytes off, from the express part
first and what is left of the 4 from the preemptable part, each down to
zero. Neither part loses anything in a cycle in which the port is stopped
(Transmit enable), because the frames selected before it wait at the MAC. The
bytes that the MAC still sends in the meantime therefore stay in ``B`` until
the port runs again, which only delays later frames. The
preemptable part loses nothing in a cycle in which ``hold`` is asserted or
was asserted in one of the 8 cycles before, because the rest of a frame cut
by hold waits in the MAC until hold has fallen and that change has reached
the MAC (25.6 ns at most). In a cycle in which ``hold`` rises while the
preemptable part is not zero, 24 bytes are added to it for the cut (mCRC,
gap and the preamble of the continuation). An express selection in a cycle
in which the express part is zero and the preemptable part is not adds the
same 24 bytes, because the express frame can cut the preemptable frame on
the wire. An express frame selected while the express part is not zero
follows another, and no preemptable bytes go in between. Both add to
the part of the next cycle, and a rise of ``hold`` and an express selection
in the same cycle add 24 bytes once. An express frame is tested with the
express part as ``B`` and a preemptable frame with the sum of both parts.
The test in cycle ``n`` uses ``B`` of cycle ``n-1``.

A copy that was selected with an unknown length is corrected once its
length is known, as its admission charge is. Its part then loses
``M - 4 - S`` bytes, the difference between the ``M + 20`` that it added
and its own ``S + 24``, with ``S`` from the frame's length at its end. The
part goes down to zero at most, and the sum loses what the part lost.
Nothing changes when ``S + 24`` is ``M + 20`` or more, and a copy discarded
at dequeue added nothing and is not corrected. The correction is made in a
cycle in which the port does not select, for the express context first
when both wait. It comes no earlier than the third cycle after the
selection and no later than 120 core cycles (384 ns) after the later of the
selection and the sampling of the frame's terminate character on the
receive XGMII. For example, with ``M`` = 1,522 a copy of 200 bytes as sent
that was selected before its frame ended adds 1,542 bytes and later loses
1,318 of them, so a stream of such copies counts its own 224 bytes each.

For example, with the next change closing class 5 at 10,000 ns, ``B`` = 0
and ``t(n)`` = 8,790 ns, an express frame of 1,500 bytes as sent needs
0.8 x 1,512 = 1,209.6 ns and may start, but not in any cycle with
``t(n)`` above 8,790.4 ns.

As an example with hold, take a list with a set and hold entry that opens
only express class 7 for 2,000 ns and a set and release entry that opens
classes 0 and 1 for 600 ns, with preemption active and no advances. A class 0 frame of
1,500 bytes as sent is selected when classes 0 and 1 open and has about
775 of its 1,524 wire bytes left in the preemptable part when hold rises
600 ns later. With the 24 bytes of the cut the part holds about 800 bytes
through the hold entry. When hold falls, a waiting class 1 frame of 1,000
bytes as sent needs about 0.8 x (800 + 76) = 701 ns, more than the 600 ns
before its gate closes, and does not start. On the wire the rest of the
class 0 frame goes first, so the class 1 frame would have begun after its
gate had closed. The rest does not fit into the next 600 ns either and is
cut by hold again, so the class 1 frame is selected only after the last
fragment of the class 0 frame has ended (below).

The preemptable part follows the wire as selection sees it, which runs
ahead of the MAC by the egress latency of the frame. When ``hold`` cuts a
frame, the rest that the MAC keeps can therefore be longer than the part
(by up to about 240 bytes), and it goes on the wire first when ``hold``
falls. To keep a frame selected after the release from going on the wire
behind a longer rest than its test counted, the preemptable context of a
port selects no frame while the MAC of the port holds the rest of a frame
that was cut while ``hold`` was asserted at the MAC (with the timing of
Frame preemption) or while its copy of ``tx_enable`` was low, or whose rest
waits while that copy is low, also when an express frame was waiting too. This lasts
from that cut until the last fragment of the frame has ended, also across
further cuts. The stop covers every core cycle that begins from 6.4 ns after the
terminate character of the cut is sampled on ``xgmii_txd``, and it ends in
a core cycle that begins between 3.2 ns before and 6.4 ns after the
terminate character of the last fragment is sampled. From the first cycle
that the stop does not cover, a preemptable head is a candidate by the
rules above, so a head that meets them is selected in that cycle when no
copy of its context is still being read and the port did not select in the
cycle before. Its test uses ``B`` of the cycle before. A frame cut only by
an express frame does not stop the preemptable context, and the express
context is never stopped.

Each port counts, per class, frames still being sent when their gate
closed (``SCHED_OVERRUN``). A frame selected in cycle ``n`` is being sent
in cycles ``n`` to ``n + ceil((B + W) / 4) - 1``, where ``B`` and ``W`` are
the values of its own guard band test, because its bytes are taken off at 4
bytes a cycle. Cycles in which the port is stopped are added to that span. The counter counts one when the close of the frame's gate is
shown in one of those cycles.

While the PHC increment stays at or below 3.2 ns, only a frame that met its
guard band test exactly (``0.8 ns x (B + W) = H - t(n)``) can be counted,
because ``t(n)`` is in whole nanoseconds. The bytes are taken off per core
cycle while the horizon is in PHC time, so a larger increment lets a frame
that passed its test with less than the rate difference to spare be
counted. For example, at 3.5 ns a frame with ``B + W`` = 1,512 bytes is
being sent for 378 cycles. Selected when its gate opens for 1,266 ns, it
sees the close about 362 cycles later and is counted. In a window of
1,420 ns (about 406 cycles) it is not.

Credit-based shaper
~~~~~~~~~~~~~~~~~~~

A class with a nonzero idle slope is shaped. Its credit is a signed 32-bit
count in units of 2^-16 bit, reset to zero. In each cycle, for a port's
shaped class:

.. list-table::
   :header-rows: 1

   * - condition, first that applies
     - credit in the next cycle
   * - the class is selected, length known
     - credit minus ``(S + 24) x 8 x 2^16``
   * - the gate is closed, or the port is stopped (Transmit enable)
     - unchanged
   * - the class has a head, a frame of the class is still being sent, or
       the credit is negative
     - credit plus ``32 x IDLE_SLOPE``, at most ``2^31 - 1``
   * - otherwise, when the credit is positive
     - zero

A frame counts as being sent from its selection until ``B`` (as in its
guard band test) plus its full wire bytes (``S + 24``, or ``M + 20`` for an
unknown length) have been taken off at 4 bytes a cycle, the first 4 in the
cycle of the selection, and nothing is taken off in a cycle in which the
port is stopped. So the credit keeps rising while the class's own
frame is on the wire, also when its queue has no head in the meantime, as
the send slope of 802.1Q does over the transmission. A stopped port keeps
every credit as it is, as a closed gate does. A port that software stops for
a long time would otherwise gather credit up to the saturation and then send
a burst of the shaped class.

``IDLE_SLOPE`` is in units of 2^-16 of the line rate, so 65,536 would be
the full 10 Gb/s and the line moves 32 bits a cycle. For example, an idle
slope of 3,277 (about 500 Mb/s) adds 104,864 units a cycle and refills
the 799,014,912 units that a 1,500-byte frame costs in 7,620 cycles
(24.4 µs).

The credit has no limits other than the saturation above, and it
reads back as ``SCHED_CREDIT``. A frame of unknown length is charged ``(S + 24) x 8 x 2^16`` in the cycle
after its last byte has been read from the buffer, with ``S`` from the
length read. Until then its class is not a candidate. A copy discarded by
the reader is not charged. A write that would take the sum of a port's idle
slopes above 49,152 (75 % of the line rate) is refused with SLVERR.

Cyclic queuing and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A port with CQF enabled has a pair of classes, ``a`` and ``b``, and
software writes a list that opens their gates in alternate cycles. A frame
whose class at that port (from the priority to class map) is ``a`` or ``b``
is put in the class whose gate was closed when the frame arrived: ``b`` if
gate ``a`` was open, else ``a``. The state of gate ``a`` at arrival is
found from the frame's receive tick (the local tick of its capture) and the
port's history of gate ``a``: the tick of the first cycle that showed its
current state. A frame whose receive tick is at or after that tick (signed
32-bit difference) arrived under the current state, and an older one under
the other state. The frame is steered by the history as it stands when the
frame passes the scheduler stage of the ingress pipeline.

This is right as long as gate ``a`` changes at most once between the
capture of a frame and its scheduler stage. That takes less than 2 µs for
frames of up to 2,000 bytes, so CQF cycles of 4 µs or more are safe. Ticks
are never stepped, so the steering holds across a PHC step: a frame
received before a step is judged by the states shown then.
