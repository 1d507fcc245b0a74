Every counter is 64 bits wide and counts from 0 after reset. A per-port
counter (code below 32) is at ``0xC0000 + 0x100 * index + 8 * code``, where
the index is the port (0 to 7) or 8 for the host. A per-stream counter (code
32 to 47) is at ``0xD0000 + 0x80 * handle + 8 * (code - 32)``, for handles 0
to 1,023, so the per-stream counters take windows 0xD and 0xE as well. For
example, ``CNT_STREAM_SDU`` (36) of handle 5 is at 0xD0000 + 0x280 + 0x20 =
0xD02A0.

.. list-table::
   :header-rows: 1
   :widths: 12 20 8 12 48

   * - offset
     - name
     - access
     - reset
     - description
   * - A
     - counter, low word
     - RW
     - 0
     - Bits 31:0 of the counter. A read captures bits 63:32 for the next
       read of any high word. A write of any value clears the whole counter.
   * - A + 4
     - counter, high word
     - RW
     - 0
     - Returns the high word captured by the last low-word read, of
       whichever counter. A write of any value clears the whole counter at A.

A write clears a counter when at least one of its bytes is strobed, and a
write with no strobed byte changes nothing.

The refused-copy counters of the admission stage have their own block in
window 0xC. The counter of class k (0 to 7) at destination d (0 to 7 for the
ports, 8 for the host) is at ``0xC1000 + 0x40 * d + 8 * k``, and its event
code is 48 + k. For example, class 6 refused at port 3 is counted at
0xC1000 + 0xC0 + 0x30 = 0xC10F0. Addresses in window 0xC with an index above
8 below 0xC1000, from 0xC1240 on, or with bits 15:13 set are unmapped.

Every event is counted, also when two units report the same counter in one
cycle. No event is lost at any traffic that the ports and the host can
offer, and a lost event (``IRQ_STATUS`` bit 8) is a design fault. An event
is in the value of every read of its counter whose address is accepted 512
core cycles or more after the unit decided it (for the MAC codes, after the
frame's last word crossed into the core clock domain). A read or a clear may
come before or after events of the same counter that are reported in the
cycles around it, so such an event is counted exactly once, either in the
value read or cleared or after it. A counter read or clear is answered
within 80 core cycles of its address.

The per-port codes are listed below. The index of a receive code and of a
drop decided at ingress is the ingress port (8 for host frames), and the
index of a transmit code and of a drop of one copy is the egress port (8 for
copies to the host).

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - code
     - name
     - counts
   * - 0
     - ``CNT_RX_FRAMES``
     - good frames received, also those dropped later
   * - 1
     - ``CNT_RX_BYTES``
     - bytes of those frames, with FCS (host frames have none)
   * - 2
     - ``CNT_RX_FCS_ERROR``
     - frames received with a wrong FCS
   * - 3
     - ``CNT_RX_XGMII_ERROR``
     - frames with an error character, or a preamble or SFD error
   * - 4
     - ``CNT_RX_OVERSIZE``
     - frames longer than the port's maximum frame length
   * - 5
     - ``CNT_RX_RUNT``
     - frames shorter than 64 bytes
   * - 6
     - ``CNT_RX_TRUNCATED``
     - frames cut short by a receive reset, and frames received good but
       truncated for want of a buffer cell (Forwarding) or, in a flood of
       runts on several ports or the host at once, for want of room in
       their receive context
   * - 7
     - ``CNT_TX_FRAMES``
     - frames whose terminate character reached XGMII, stomped ones included
       (for the host, frame records whose last beat was taken, but no
       timestamp records)
   * - 8
     - ``CNT_TX_BYTES``
     - bytes of those frames, with FCS (frame records have none)
   * - 9
     - ``CNT_TX_UNDERRUN``
     - cut-through copies ended by an underrun, not in ``CNT_TX_FRAMES``
   * - 10
     - ``CNT_TX_STOMPED``
     - frames sent with a stomped FCS
   * - 11
     - ``CNT_DROP_VLAN``
     - frames dropped by the ingress VLAN check
   * - 12
     - ``CNT_DROP_NO_DEST``
     - frames with an empty destination set
   * - 13
     - ``CNT_DROP_ADMISSION``
     - copies refused by admission (Forwarding)
   * - 14
     - ``CNT_DROP_TX_RESET``
     - copies discarded by a transmit reset of the port (Clocks and resets)
   * - 15
     - ``CNT_DROP_BAD_FRAME``
     - frames that had ended bad when their lookup reached the buffer stage
       and were not dropped before it. A bad store-and-forward frame counts
       here as well as in codes 2 to 6, unless it was dropped before (codes
       11, 12, 17 and 18) or never reaches the lookup. A frame with a
       preamble or SFD error and a frame with no frame byte never reach it.
   * - 16
     - ``CNT_LEARN_DROP``
     - learn requests dropped (VLAN and MAC tables)
   * - 17
     - ``CNT_DROP_INIT``
     - frames dropped during the initialization sweep
   * - 18
     - ``CNT_DROP_NO_CELL``
     - frames dropped whole because no buffer cell was free at their start,
       or because the record queue of their receive context was full (a
       flood of runts)
   * - 22
     - ``CNT_HOST_DROP``
     - reserved, reads 0
   * - 26
     - ``CNT_EDIT_TAG_INSERT``
     - frames that arrived untagged and left with a VLAN tag inserted
   * - 27
     - ``CNT_EDIT_TAG_STRIP``
     - frames that arrived tagged and left untagged
   * - 28
     - ``CNT_EDIT_RTAG_INSERT``
     - frames that left with an R-TAG inserted
   * - 29
     - ``CNT_EDIT_RTAG_STRIP``
     - frames whose R-TAG was removed
   * - 30
     - ``CNT_EDIT_TAG_REWRITE``
     - frames that arrived tagged and left tagged, with PCP and VID written
       into the received tag
   * - 48 + k
     - ``CNT_DROP_CLASS0`` to ``CNT_DROP_CLASS7``
     - copies of class k refused by admission, in the block at 0xC1000

A bad received frame counts once in codes 2 to 6, under the first of
truncated, XGMII error, oversize, runt and FCS error that applies. Codes 0
and 1 count what arrived on the wire, so a frame received good counts there
also when it is dropped or truncated for want of a buffer cell. Such a
truncated frame counts in ``CNT_RX_TRUNCATED`` as well, and one that turns
out bad on the wire after it was truncated counts only under its own error
above. The merge sublayer codes are in Frame preemption.

Codes 26 to 30 are counted by the egress edit once per frame,
when the frame's first word enters its egress context, with the egress port
as index. They follow from the frame's metadata alone, also for a frame too
short to reach the edit. Copies to the host count nothing. For
example, a frame that arrived untagged and leaves port 5 tagged
with an R-TAG inserted counts once in ``CNT_EDIT_TAG_INSERT`` and once in
``CNT_EDIT_RTAG_INSERT`` of index 5.

Codes 48 to 55 split ``CNT_DROP_ADMISSION`` by the class of the copy at its
destination, so the eight class counters of a destination sum to its
``CNT_DROP_ADMISSION`` at every read that follows the last refusal by 512
cycles. A copy refused because its slice has no free queue entry counts
there as well.

The per-stream codes are listed below. Recovery counts per recovery
instance, which is the handle.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - code
     - name
     - counts
   * - 32
     - ``CNT_STREAM_MATCH``
     - frames identified as the stream, also those dropped later
   * - 33
     - ``CNT_STREAM_PASS``
     - frames that passed stream policing
   * - 34
     - ``CNT_STREAM_GATE``
     - frames dropped by the stream gate
   * - 35
     - ``CNT_STREAM_METER``
     - frames dropped by the meter (red, or yellow with drop on yellow)
   * - 36
     - ``CNT_STREAM_SDU``
     - frames dropped for the maximum SDU
   * - 37
     - ``CNT_STREAM_FILTER``
     - frames dropped by a blocked filter
   * - 38
     - ``CNT_FRER_PASSED``
     - frames with an R-TAG passed by recovery
   * - 39
     - ``CNT_FRER_DISCARDED``
     - frames discarded by recovery as duplicates
   * - 40
     - ``CNT_FRER_OUT_OF_ORDER``
     - passed frames older than the recovery sequence number
   * - 41
     - ``CNT_FRER_ROGUE``
     - frames discarded by the vector algorithm outside the window
   * - 42
     - ``CNT_FRER_LOST``
     - numbers that left the vector window without being seen
   * - 43
     - ``CNT_FRER_RESETS``
     - reset timeouts of the recovery instance
   * - 44
     - ``CNT_ATS_DISCARD``
     - frames discarded by the ATS scheduler
   * - 45
     - ``CNT_STREAM_YELLOW``
     - frames that passed the meter yellow
   * - 46
     - ``CNT_FRER_TAGLESS``
     - frames without an R-TAG that reached an enabled recovery instance
   * - 47
     - ``CNT_FRER_LATENT_RESET``
     - latent error resets of the recovery instance

The rules of codes 33 to 37, 44 and 45 are in the section Stream policing,
and those of the recovery counters in the section Frame replication and
elimination.
