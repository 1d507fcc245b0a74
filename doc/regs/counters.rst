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

Addresses with an index above 8 or bits 15:12 set in window 0xC are
unmapped. Every event is counted, also when two units report the same
counter in one cycle. Events reach the counter a few cycles after they are
reported. A read or a clear may come before or after events of the same
counter that are reported in the cycles around it, so such an event is
counted exactly once, either in the value read or cleared or after it.

The counters are kept in banks, one per port index and one per per-stream
code. A bank counts one event per core cycle. A read or a clear takes a cycle
in which no event waits for the bank, or, after waiting 16 cycles, the next
cycle. Each counting unit holds up to eight events that wait for their banks.
No event is lost as long as the events sent to each bank leave it a free
cycle in every 16, or the host does not access that bank, and no bank gets
more than one event per cycle on average. Loss begins above that rate: when
units send more than one event per cycle to one bank, or one unit sends one
event in every cycle to a bank that the host reads, the waiting events of a
unit grow by one for each cycle of excess, and the first event is lost once
eight have piled up (``make unit-csr_counters``). A lost event sets
``IRQ_STATUS`` bit 8. The traffic of this specification stays below that
rate on average. Each per-stream bank counts one code, which every unit
reports at most once per frame, so it gets at most one event per pipeline
beat (one in two cycles). A per-port bank gets below 0.9 events per cycle at
line rate on every port. Short bursts above one per cycle, such as the MAC
sending the counts of one port in consecutive cycles while other units count
for the same port, wait in the units' queues.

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
       truncated for want of a buffer cell (Forwarding)
   * - 7
     - ``CNT_TX_FRAMES``
     - frames whose terminate character reached XGMII, stomped ones included
       (for the host, frame records sent)
   * - 8
     - ``CNT_TX_BYTES``
     - bytes of those frames, with FCS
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
       and were not dropped before it. Every bad store-and-forward frame
       counts here as well as in codes 2 to 6.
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

A bad received frame counts once in codes 2 to 6, under the first of
truncated, XGMII error, oversize, runt and FCS error that applies. Codes 0
and 1 count what arrived on the wire, so a frame received good counts there
also when it is dropped or truncated for want of a buffer cell. Such a
truncated frame counts in ``CNT_RX_TRUNCATED`` as well, and one that turns
out bad on the wire after it was truncated counts only under its own error
above. The merge sublayer codes are in Frame preemption.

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
