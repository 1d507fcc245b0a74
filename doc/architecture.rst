Architecture
============

Frames enter Bielefeld-TSN through eight XGMII MACs and the host stream
port, pass one shared ingress pipeline that identifies, looks up, polices and
replicates them, and are queued by reference in per-port class queues of a
2 MiB cell buffer. A scheduler per port picks frames under gates, shapers and
preemption, and the egress path reads their cells, edits the headers and
hands the words to the MAC.

Shared widths, fields and codes are in the package ``bf_pkg``. Widths are
fixed at full size and depths are parameters of ``bf_bridge``, so a reduced
build keeps every field with the upper index bits at zero. Every unit
boundary is an interface with modports. The ports and registers are in the
Interface document.

Clocks and resets
-----------------

The core runs at 312.5 MHz on ``clk_core``, and each port has receive and
transmit clocks of 156.25 MHz. The seventeen clocks are asynchronous, and
every reset is active high and synchronous to its own clock. Only
``bf_cdc_fifo``, ``bf_sync``, ``bf_sync_pulse`` and ``bf_gray_sync`` cross
domains, all inside ``bf_mac``. The Interface document (Resets) says what a
reset of one domain alone does.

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
     - stream filters, stream gates with one shared list engine, meters,
       maximum SDU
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

Port ``p`` has an express receive context ``2p`` and a preemptable one
``2p+1``, and the host is context 16. Without preemption a port uses its
express context only. Egress contexts are numbered the same way, with 16 the
host-bound stream. A destination set has nine bits, the host as bit 8.

Receive stream
--------------

``bf_rx_if`` carries one context's frames in the core domain. A word with
``valid`` high is shown for one cycle and must be taken, because ``bf_parse``
and ``bf_buf`` keep up with any context at line rate. The ``sop`` word also
carries ``cap`` (the receive capture) and, on the host context, ``host``. The
``eop`` word has ``nbytes`` (1 to 8, from lane 0) and ``status``, and every
other word has eight bytes. The FCS is removed in the MAC. Every started
frame ends with an ``eop``, with ``truncated`` set when a reset, a FIFO
overflow or a disabled port cut it. No ``sop`` comes while ``active`` is low
(context logic or FIFO in reset).

Head cells
----------

Each receive context in ``bf_buf`` holds one pre-allocated cell, which
becomes the frame's head at ``sop`` and is shown on ``bf_ctxhead_if`` in the
same cycle. Without a cell, or with the context's record queue in
``bf_parse`` full, ``head_valid`` is low, the frame is dropped and counted
(``CNT_DROP_NO_CELL``) and no record is sent. Every frame with a head cell
gets exactly one record and one beat, also a bad one, so that the buffer
stage can free it.

Header records
--------------

A context sends its header record at the header-complete point when the
frame is a cut-through candidate, and at its end otherwise. A candidate has
``ct_enable`` on its port, arrives on a port's express context, carries no
R-TAG and has not ended by the header-complete point, which is the end of the
last header stream identification needs (the L4 ports for IP frames, else
the EtherType after the tags). A record sent at end of frame has ``at_eof``,
``len_valid`` and ``good``. Records of one context keep arrival order.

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

The total is 32 cycles from grant to enqueue. With a beat at most every
other cycle, each stage gets two reads and two writes of each table RAM per
beat. Stages that read state and write it later (meters, recovery, sequence
generation, ATS, learning) forward their results to a following beat of the
same key, so back-to-back beats behave as if processed one at a time.

A beat (``beat_t``) is a frame beat or a management beat (``mgmt_valid``). A
stage that drops a frame sets ``drop`` to its reason and clears ``dest``, and
the frame still travels to the buffer stage, which frees it. A management
beat carries a table command (``mgmt_t``), which the stage owning
``table_id`` performs, setting ``done`` or, for an index out of range,
``error``. The buffer stage hands every management beat back to ``bf_csr``,
which reports one with neither flag as an error.

Buffer stage and descriptor
---------------------------

The buffer stage decides in one cycle, atomically with the writer, whether
the frame has ended (tail and status published).

* An ended frame's descriptor gets length and cell count with ``writer_ref``
  0. A bad frame gets ``DROP_BAD_FRAME``, and one longer than ``max_sdu``
  (with ``sdu_check``) gets ``DROP_SDU`` and raises the SDU event, so that
  ``bf_psfp`` counts it and blocks the filter where configured. Both leave
  with an empty set.
* An open frame gets ``writer_ref`` 1, and the writer sends its release on
  ``bf_eof_if`` after publishing tail and status. The writer then enforces
  ``max_sdu`` itself, ending a longer frame as bad, which stomps its started
  copies and discards the rest.

``bf_qm`` admits a copy per destination one cycle later and sets the
reference count to the admitted copies plus ``writer_ref``, freeing the frame
at once when that is zero. The release therefore always follows the set. A
copy is cut-through (``ct``) when the frame is a candidate that has not ended
and the egress port has ``ct_enable``.

End of frame
------------

``bf_eof_if`` broadcasts the writer's release (context, head, result,
length, cell count) of frames with ``writer_ref`` set. ``bf_qm`` trims the
copies' charges to the actual cell count and decrements the count,
``bf_sched`` updates a queue head's length, and ``bf_fdb`` releases or drops
the waiting learn request. A frame that ended between its record and the
buffer stage gets no release, so the stage sends an end notice with the same
fields to ``bf_fdb`` alone on a second ``bf_eof_if``.

Reference counts and free
-------------------------

``bf_qm`` owns the count RAM and one read-modify-write pipeline for every
update: the set, the writer's release, and the decrements from ``bf_buf`` on
``bf_ref_if`` (last cell read or copy discarded). It merges same-cycle
updates of one head and forwards writes in flight. At zero it sends the head
on ``bf_free_if``, and ``bf_buf`` reads the tail from frame status and splices
the chain onto a free list.

Egress
------

``bf_egress_if`` joins a destination's queue slice, scheduler and readers.
``bf_qm`` shows each class head, and the scheduler requests a dequeue for the
express or preemptable context only while its reader is idle. The popped entry
is shown with ``out_valid`` for one cycle. A cut-through copy starts when
enough cells cover the slot jitter, any other copy when its frame is
complete. A complete bad frame's unstarted copy, and a copy dequeued while
the port's transmit domain is in reset, are discarded (and the latter
counted). A copy of unknown length reports ``copy_len`` at its end so that
the shaper can charge it. ``bf_eg_if`` carries the words to ``bf_edit`` with
``eg_meta_t`` at ``sop`` and the stomp flag at ``eop``, and ``bf_edit`` writes
``bf_tx_if`` of the same context.

Time
----

``bf_time_if`` carries the PHC (64-bit nanoseconds and a 32-bit fraction),
its look-ahead copy, the local tick (one per core cycle, never stepped) with
its Gray code, and a ``step`` pulse after a phase step or set. The MAC samples
``tick_gray`` at each start character and adds the lane offset, giving
``cap_t`` in quarter ticks of 0.8 ns. ``bf_tsmap_if`` maps a capture to PHC
time ``TsMapLatency`` cycles later for ``rx_ts``. It also carries the receive
capture delay to stream identification, which adds it to the capture of each
port frame, so that the frame carries its arrival tick from there on.

Registers and counters
----------------------

Address bits 19:16 select a window, and ``bf_csr`` forwards windows 1 to 10
on ``bf_reg_if`` in ``reg_window_e`` order. It holds ``req`` with address,
data and strobes until ``ack``, which a unit asserts for one cycle, at least a
cycle after ``req`` rises and only while it is high, with ``rdata`` and
``err``. A window silent for 64 cycles loses ``req`` and the access answers
SLVERR, and a unit never answers a fallen ``req``. ``err`` on a write means
it was refused and changed nothing. Units send counter events on
``bf_cnt_if`` (a ``cnt_e`` code, an index and an amount, at most one per
cycle), and ``bf_csr`` keeps the 64-bit counters.
