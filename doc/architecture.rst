Architecture
============

Bielefeld-TSN is an eight-port 10 Gb/s TSN bridge with a 2 MiB shared cell
buffer. Frames enter through eight XGMII MACs and the host stream port, pass
one shared ingress pipeline that identifies, looks up, polices and replicates
them, and are queued by reference in per-port class queues. A scheduler per
port picks frames under gates, shapers and preemption, and the egress path
reads their cells, edits the headers and hands the words to the MAC.

The shared widths, field layouts and codes are in the package ``bf_pkg``.
Widths are fixed at full size and depths are parameters of ``bf_bridge``, so
a reduced build keeps every field and leaves the upper index bits at zero.
Every unit boundary is a SystemVerilog interface with modports, listed below.
What is seen at the ports and the registers is in the Interface document.

Clocks and resets
-----------------

The core runs at 312.5 MHz on ``clk_core``. Each port has a receive and a
transmit clock of 156.25 MHz. The seventeen clocks are asynchronous to each
other. Every reset is active high and synchronous to its own clock. Only
``bf_cdc_fifo``, ``bf_sync``, ``bf_sync_pulse`` and ``bf_gray_sync`` cross
domains, and all of them live in ``bf_mac`` except the Gray tick sampler,
which ``bf_mac`` also instantiates. What a reset of one domain alone does is
given in the Interface document, section Resets.

Units and their boundaries
--------------------------

.. list-table::
   :header-rows: 1

   * - unit
     - role
     - interfaces (modport)
   * - ``bf_mac``
     - XGMII receive and transmit, FCS, merge sublayer, clock-crossing FIFOs,
       host stream adapter
     - ``bf_rx_if.mac`` x17, ``bf_tx_if.mac`` x17, ``bf_txcap_if.src``,
       ``bf_txts_if.dst``, ``bf_time_if.dst``, ``bf_pstate_if.src``
   * - ``bf_time``
     - PHC, local tick, capture mapping, two-step queues, PPS
     - ``bf_time_if.src``, ``bf_tsmap_if.server``, ``bf_txcap_if.dst``,
       ``bf_txts_if.src``
   * - ``bf_parse``
     - header extraction per receive context, pipeline arbiter, stream
       identification
     - ``bf_rx_if.sink`` x17, ``bf_ctxhead_if.dst``, ``bf_mgmt_if.dst`` x3,
       ``bf_tsmap_if.client``, ``bf_beat_if.src``
   * - ``bf_fdb``
     - VLAN table, MAC table, learning, aging, static stream entries,
       multicast sets
     - ``bf_beat_if.dst``, ``bf_beat_if.src``, ``bf_mgmt_if.src``,
       ``bf_eof_if.dst``
   * - ``bf_psfp``
     - stream filters, stream gates, meters, maximum SDU
     - ``bf_beat_if.dst``, ``bf_beat_if.src``, ``bf_event_if.dst``
   * - ``bf_frer``
     - R-TAG decode, sequence generation and recovery, timers
     - ``bf_beat_if.dst``, ``bf_beat_if.src``, ``bf_mgmt_if.src``
   * - ``bf_sched``
     - ATS stage in the pipeline, per-port selection, gates, shapers, hold
     - ``bf_beat_if.dst``, ``bf_beat_if.src``, ``bf_egress_if.sched`` x9,
       ``bf_eof_if.dst``
   * - ``bf_buf``
     - slot wheel, cell RAM, allocator, cell assembly, frame status,
       progress, buffer stage of the pipeline, egress readers
     - ``bf_rx_if.sink`` x17, ``bf_ctxhead_if.src``, ``bf_beat_if.dst``,
       ``bf_desc_if.src``, ``bf_beat_if.src`` (completions),
       ``bf_eof_if.src``, ``bf_ref_if.src``, ``bf_free_if.dst``,
       ``bf_egress_if.reader`` x9, ``bf_eg_if.src`` x17, ``bf_event_if.src``
   * - ``bf_qm``
     - admission, class queues, fan-out, reference counts
     - ``bf_desc_if.dst``, ``bf_eof_if.dst``, ``bf_ref_if.dst``,
       ``bf_free_if.src``, ``bf_egress_if.qm`` x9
   * - ``bf_edit``
     - VLAN and R-TAG insert and strip, PCP remap, stomp flag
     - ``bf_eg_if.dst`` x17, ``bf_tx_if.src`` x17
   * - ``bf_csr``
     - AXI4-Lite, registers, table commands, counters, interrupts
     - ``bf_reg_if.host`` x10, ``bf_mgmt_if.src``, ``bf_beat_if.dst``,
       ``bf_cnt_if.dst`` x9, ``bf_cfg_if.src``

Every unit except ``bf_csr`` also has ``bf_reg_if.dev`` (its register window),
``bf_cfg_if.dst`` and, where it counts events, ``bf_cnt_if.src``. Units with
tables have an ``init_busy`` output that stays high until their
initialization sweep ends.

Contexts
--------

A receive context is one stream of frames into the core. Port ``p`` has an
express context ``2p`` and a preemptable context ``2p+1``, and the host is
context 16. With preemption disabled every frame of a port uses its express
context. Egress contexts are numbered the same way, and egress context 16 is
the host-bound stream. The destination set of a frame has nine bits, ports 0
to 7 and the host as bit 8.

Receive stream
--------------

``bf_rx_if`` carries one context's frames in the core domain after the
clock-crossing FIFO. A word is presented for one cycle when ``valid`` is high
and must be taken, because the consumers (``bf_parse`` and ``bf_buf``) keep up
with any context at its line rate. ``sop`` marks the first word, which also
carries ``cap`` (the receive capture) and, on the host context, ``host``.
``eop`` marks the last word, ``nbytes`` gives its valid bytes (1 to 8, from
lane 0 up) and ``status`` gives the frame's result. Every other word has eight
bytes. The FCS is checked and removed in the MAC, so the stream ends with the
last payload byte. The MAC ends every started frame with an ``eop``, with
``truncated`` set when the frame was cut by a reset, a FIFO overflow or a
disabled port. ``active`` is low while the context's logic or FIFO is in
reset, and no ``sop`` comes while it is low.

Head cells
----------

Each receive context in ``bf_buf`` holds one pre-allocated cell. At the
``sop`` of a frame that cell becomes the frame's head, and
``bf_ctxhead_if`` shows it in that same cycle (``head[c]``,
``head_valid[c]``). When no cell could be allocated, or the context's record
queue in ``bf_parse`` is full, ``head_valid`` is low, the frame is dropped
whole and counted (``CNT_DROP_NO_CELL``), and
``bf_parse`` sends no record for it. Every frame that got a head cell gets
exactly one record and one beat, also a frame that ends bad, so that the
buffer stage can free it.

Header records
--------------

The header extractor of a context sends its record to the arbiter at the
header-complete point when the frame is a cut-through candidate, and at the
end of the frame otherwise. A frame is a cut-through candidate when its
ingress port has ``ct_enable`` set, it arrives on an express context of a
port (not the host), it carries no R-TAG, and it has not ended by the
header-complete point. The header-complete point is the end of the last
header that stream identification needs (the L4 ports for IP frames, the
EtherType after the tags otherwise). ``at_eof`` and ``len_valid`` are set
when the record is sent at end of frame, and then ``good`` holds the frame's
result. Records of one context enter the pipeline in arrival order.

Ingress pipeline
----------------

The pipeline accepts one beat every two core cycles and never stalls a beat
inside it. Each stage has a fixed latency, so a beat takes the same number of
cycles from the arbiter to the descriptor every time. The stages and their
latencies are:

.. list-table::
   :header-rows: 1

   * - stage
     - unit
     - latency (core cycles)
   * - arbiter, capture mapping, stream identification
     - ``bf_parse``
     - 8
   * - VLAN and MAC lookup, static entries, multicast sets
     - ``bf_fdb``
     - 6
   * - filter, gate, meter, maximum SDU
     - ``bf_psfp``
     - 4
   * - recovery and sequence generation
     - ``bf_frer``
     - 4
   * - ATS eligibility and traffic class map
     - ``bf_sched``
     - 4
   * - end-of-frame decision, late SDU check, cut-through eligibility
     - ``bf_buf``
     - 3
   * - admission and enqueue
     - ``bf_qm``
     - 3

The total is 32 cycles from the arbiter grant to the enqueue. Because beats
come at most every other cycle, every stage can do two reads and two writes
of each of its table RAMs per beat. A stage that reads state and writes it
later (meters, recovery, sequence generation, ATS, learning) forwards its own
results to a following beat of the same key, so back-to-back beats of one key
see each other's updates exactly as if they were processed one at a time.

A beat (``beat_t``) is either a frame beat or a management beat
(``mgmt_valid``). A frame beat carries the ``frame_t`` fields, which stages
fill in as it passes. A stage that drops a frame sets ``drop`` to its reason
and clears ``dest``. Later stages leave a dropped frame alone, but it still
travels to the buffer stage, which frees it. A management beat carries a
table command (``mgmt_t``). The stage that owns ``table_id`` performs it in
its slot, writes read data into ``data`` and sets ``done`` (or ``error`` for
an index out of range). The buffer stage hands every management beat to
``bf_csr`` on its completion port. A management beat of a table that no stage
owns comes back with neither ``done`` nor ``error`` set, and ``bf_csr``
reports it as an error.

Buffer stage and descriptor
---------------------------

The buffer stage decides, in one cycle and atomically with the writer, whether
the frame has ended (the writer has published its tail and status).

* If it has ended, the descriptor gets the length and cell count, and
  ``writer_ref`` is 0. A bad frame gets ``drop = DROP_BAD_FRAME`` and an empty
  destination set. An ended frame longer than ``max_sdu`` (when
  ``sdu_check`` is set) gets ``drop = DROP_SDU`` and an empty set, and the
  stage raises the SDU event for the stream, so that ``bf_psfp`` counts it
  and blocks the filter where configured.
* If it has not ended, ``writer_ref`` is 1, and the writer sends its release
  on ``bf_eof_if`` after it publishes the tail and status. From then on the
  writer enforces ``max_sdu`` itself: a frame that grows past it is ended as
  bad, its started copies are stomped and its other copies are discarded.

The descriptor goes to ``bf_qm`` one cycle later. ``bf_qm`` admits a copy per
destination in the set and sets the frame's reference count to the number of
admitted copies plus ``writer_ref``. When that sum is zero the frame is freed
at once. The writer's release therefore always arrives after the set, and a
frame that ended before its descriptor needs only two count updates (the set
and one decrement per copy). A copy is cut-through (``ct`` bit) when the frame
is a cut-through candidate, has not ended, and the egress port has
``ct_enable`` set.

End of frame
------------

``bf_eof_if`` carries the writer's release (context, head, result, length and
cell count) for frames whose descriptor had ``writer_ref`` set. It is a
broadcast. ``bf_qm`` trims the charges of the copies it holds of that frame
to the actual cell count and decrements the reference count by one.
``bf_sched`` updates the length of a queue head with that head cell, and
``bf_fdb`` releases or drops the learn request waiting for that frame.

A frame whose record came before its end but which had ended by the time
its beat reached the buffer stage gets no release. For it the buffer stage
sends an end notice (the same fields) on a second ``bf_eof_if`` to
``bf_fdb``, so that the learn request of every good frame is released.
``bf_qm`` does not see notices.

Reference counts and free
-------------------------

``bf_qm`` owns the reference count RAM and one read-modify-write pipeline
that takes every count update: the set at enqueue, the writer's release, and
the decrements from ``bf_buf`` on ``bf_ref_if`` (a copy's last cell read, or a
copy discarded at dequeue). It merges updates of one head that arrive in the
same cycle and forwards its writes in flight to a following update of the same
head. When a count reaches zero, ``bf_qm`` sends the head on ``bf_free_if``.
``bf_buf`` reads the tail from frame status and splices the chain onto the
free list.

Egress
------

``bf_egress_if`` connects one destination's queue slice, its scheduler and
its egress readers. ``bf_qm`` shows the head entry of each class. The
scheduler requests a dequeue of one class for the express or the preemptable
context, only when that context's reader is idle. ``bf_qm`` pops the entry and
presents it with ``out_valid`` for one cycle, and the reader takes it. The
reader starts a cut-through copy when enough cells are written to cover the
slot jitter, and any other copy when its frame is complete. A complete bad
frame's copy that has not started is discarded (a decrement, no bytes). A
copy dequeued while the port's transmit domain is in reset is discarded and
counted. When a copy of unknown length ends, the reader reports its length
(``copy_end``, ``copy_len``) so that the shaper can charge it.

``bf_eg_if`` carries the words of a copy from the reader to ``bf_edit``, with
the edit instructions (``eg_meta_t``) at ``sop`` and the stomp flag at
``eop``. ``bf_edit`` writes ``bf_tx_if`` of the same context, which the MAC
drains into its transmit FIFO.

Time
----

``bf_time`` drives ``bf_time_if``: the PHC as 64-bit nanoseconds and a 32-bit
fraction, a look-ahead copy of the PHC, the free-running local tick (one count
per core cycle, never stepped) and its Gray code, and a ``step`` pulse after a
phase step or a set. The MAC samples ``tick_gray`` at each start character and
adds the lane offset, which gives ``cap_t`` in quarter ticks of 0.8 ns. The
arbiter sends each record's capture to ``bf_tsmap_if``, which returns the PHC
time ``TsMapLatency`` cycles later for the ``rx_ts`` field.

Registers and counters
----------------------

``bf_csr`` decodes the AXI4-Lite address. Bits 19:16 select a window, and it
forwards windows 1 to 10 on ``bf_reg_if`` to the units in ``reg_window_e``
order. ``bf_csr`` raises ``req`` with the address, data and strobes and holds
them until ``ack``. A unit asserts ``ack`` for exactly one cycle, at least one
cycle after ``req`` rises and only while ``req`` is high, with ``rdata`` and
``err``, and ``bf_csr`` drops ``req`` in the next cycle. A window that does
not answer within 64 cycles gets ``req`` dropped and the access answers
SLVERR. A unit never answers a request whose ``req`` has fallen. ``err`` on a write means the write was refused and
changed nothing. Units send counter events on ``bf_cnt_if`` with a ``cnt_e``
code, an index and an amount, at most one per cycle each, and ``bf_csr``
keeps the 64-bit counters.
