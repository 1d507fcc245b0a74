Time
====

``bf_time`` keeps the PTP hardware clock (PHC) of the bridge, the local tick,
the mapping of captured ticks to PHC time for receive and transmit
timestamps, the two-step timestamp queues and the PPS output. Everything runs
in the core clock domain. The MAC samples the Gray-coded tick in its own
XGMII domains, so the only crossing is that sampler.

.. list-table:: Ports of ``bf_time``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clk``, ``rst``
     - in
     - core clock and reset
   * - ``time_base``
     - ``bf_time_if.src``
     - PHC, look-ahead PHC, tick, Gray tick and ``step``
   * - ``tsmap``
     - ``bf_tsmap_if.server``
     - receive capture in, PHC time out ``TsMapLatency`` (4) cycles later,
       and the receive capture delay out
   * - ``txcap``
     - ``bf_txcap_if.dst``
     - transmit captures with port and tag, at most one per cycle
   * - ``txts``
     - ``bf_txts_if.src``
     - two-step records (port, tag, timestamp) to the host stream adapter
   * - ``regs``
     - ``bf_reg_if.dev``
     - register window 2 (base 0x20000)
   * - ``pps_out``
     - out
     - PPS output
   * - ``irq``
     - out
     - interrupt, level, from ``IRQ_STATUS`` and ``IRQ_MASK``

PHC
---

The PHC is a 64-bit nanosecond count with a 32-bit fraction. Every core cycle
it advances by the increment, which is 3 ns plus 0x33333333 x 2^-32 ns after
reset (3.2 ns within 5e-11 ns). Software trims the rate by writing
``INC_FRAC`` and then ``INC_NS``. The PHC reads 0 in the first cycle after
reset.

We never add 96 bits in one cycle. The accumulator is three 32-bit lanes
(fraction, low nanoseconds, high nanoseconds) and each lane registers its
carry out for the next lane, so lane 1 runs one cycle behind lane 0 and
lane 2 two cycles behind. Because each lane is an exact accumulator of its
own part, the aligned 96-bit value comes out of plain delay registers (two on
lane 0, one on lane 1) without a correcting adder. Increment changes, steps
and sets enter the lanes with the same skew. A step adds the signed delta
plus the increment in lanes 1 and 2. That sum is formed in two 32-bit halves
before the step reaches lane 1, so every lane add stays a 32-bit add with
one carry in.

The aligned value is the look-ahead time ``phc_ahead_ns``. The PHC
(``phc_ns``, ``phc_frac``) is the same value delayed by ``LookAhead`` = 4
cycles, so in every cycle ``phc_ahead_ns`` equals the ``phc_ns`` of four
cycles later, also across increment writes, steps and sets. A rate trim
therefore needs no special handling in the gate engines. They compare their
change times against ``phc_ahead_ns`` and see the new rate exactly when it
takes effect. Only a step or a set raises ``step``.

Commands
~~~~~~~~

A write of ``INC_NS``, ``STEP_HI`` or ``SET_NS_HI`` starts a command. The
command takes six cycles to pass the lane pipeline, and while it does, the
register window holds off the next access (``ack`` is delayed), so two
commands never overlap. The snapshot is taken in the register access cycle
itself.

.. list-table:: Timing of a command whose write is acknowledged in cycle a
   :header-rows: 1

   * - command
     - ``phc_ahead_ns``
     - ``phc_ns`` and ``phc_frac``
     - ``step``
   * - increment write
     - advances by the new increment from cycle a+5 to a+6 on
     - ``PHC(a+10) = PHC(a+9) + new increment``, and so on
     - not raised
   * - step by delta
     - first stepped value in cycle a+6
     - ``PHC(a+10) = PHC(a+9) + increment + delta``
     - high in cycle a+6 only
   * - set
     - the set value in cycle a+6
     - ``PHC(a+10)`` = set value
     - high in cycle a+6 only
   * - snapshot
     -
     - the snapshot holds ``PHC(a-1)``
     -

The register block raises ``s_axil_bvalid`` two cycles after the acknowledge,
so cycle a is b-2 in the Interface document's terms, and the PHC shows a
command from cycle b+8.

``step`` marks the cycle in which ``phc_ahead_ns`` first carries the new time
base. ``phc_ns`` follows four cycles later. A step is signed and wraps modulo
2^64, like the PHC itself.

Reading ``PHC_NS_LO`` returns the low word of the access cycle and captures
the high word, which the next read of ``PHC_NS_HI`` returns. Reading the low
word first therefore gives one consistent 64-bit value.

Local tick
----------

``tick`` counts core cycles from 0 after reset and is never stepped or
trimmed. ``tick_gray`` is its Gray code, registered from the same next value,
so both change at the same edge. The MAC samples ``tick_gray`` with
``bf_gray_sync``.

Capture mapping
---------------

Every cycle we write the PHC of that cycle (64 nanosecond bits and the upper
16 bits of the fraction) into a history ring of 1,024 entries, at the address
given by the low ten bits of the tick. A capture up to 1,020 ticks old is
mapped by reading back the entry of its own tick, so a step or a rate change
after the capture does not change its timestamp. There are two identical
mapping pipelines, one for ``tsmap`` (receive) and one for ``txcap``
(transmit), each with its own ring, and each takes one request per cycle.

An older capture is extrapolated exactly. Between two commands the PHC
advances by the same increment every cycle, so the PHC of an old tick is the
PHC of a later tick of the same stretch less the ticks in between times that
increment. We keep the later ticks in a command log that both pipelines
share. At every landing (the first cycle in which ``phc_ns`` shows a command,
which ``bf_time_phc`` marks with ``landing``) the log records the tick before
the landing, its PHC with the full 32-bit fraction, and the increment that
led up to it. The log also keeps the same three values for the previous tick
of every cycle. An old capture is extrapolated from the oldest recorded
command that landed after it, or from the previous tick when none did.

For example, take the nominal increment, a capture at tick 10,000 and a step
that lands at tick 30,000, with the request at tick 50,000. The log holds
tick 29,999 with its PHC, so the capture maps to that PHC less 19,999 times
3.2 ns. Had no command landed since tick 10,000, it would map to the PHC of
tick 49,999 less 39,999 times 3.2 ns.

The capture ``cap`` is the tick that the MAC sampled, with a quarter-tick
fraction and a flag for a start in lane 4. The flag is not folded into the
tick: we look up the PHC of the edge's own tick and add one increment for a
lane-4 start afterwards, so a step right after the edge cannot move the
result into the new time base. The MAC's sampler is ``bf_gray_sync``, whose
output is three XGMII cycles old, and the MAC takes it one XGMII cycle after
the receive edge and one cycle before the transmit launch edge. The sampled
tick is therefore 4 core cycles older than the receive edge and 8 core cycles
older than the transmit edge (the launch edge plus one cycle), and the edge
lies anywhere in the following core cycle. We add the middle of that range
as the capture delay, 4.5 ticks (18 quarter ticks, ``RX_CAPTURE_DELAY``) for
receive and 8.5 ticks (34, ``TX_CAPTURE_DELAY``) for transmit. A change in
the MAC's capture path must change these reset values.

The receive delay also places the arrival tick of a port frame. We drive it
on ``tsmap.rx_delay``, and ``bf_parse`` adds it to the frame's capture before
the frame reaches policing (bf_parse unit document, Stream identification).
The arrival tick is therefore ``P_tick`` below, the tick of the core cycle in
which the receive edge lies.

For a request in cycle r, with t the tick of cycle r:

* the position is ``P = cap + delay`` in quarter ticks, with tick part
  ``P_tick`` and quarter part ``P_quarter``,
* the age is ``t - P_tick`` (modulo 2^32),
* ``PHC(P_tick)`` is the ring entry for an age of at most 1,020, and
  otherwise ``PHC(A) - (A - P_tick) x increment(A)``, where A is the tick
  before the oldest held landing after ``P_tick`` (or t - 1 when there is
  none) and ``increment(A)`` the increment that led up to A,
* the result is ``PHC(P_tick) + P_quarter x increment / 4 + latency[port]``,
  rounded to the nearest nanosecond (halves up), on ``rsp_ts`` in cycle r+4.

The increment in the interpolation is the one in use at mapping time, not at
the capture. A trim of 500 ppm changes the interpolation by less than 1 ps.

.. list-table:: Mapping pipeline
   :header-rows: 1

   * - cycle
     - work
   * - r
     - position, age and the span from the position to each log slot and to
       t - 1 (one split 32-bit add each, after a carry-save stage for the
       slots), ring address, port latency
   * - r+1
     - upper half of each span, ring read, anchor choice, six 16 x 16
       partial products of span and increment, latency plus interpolation
       plus 0.5 ns (one 32-bit add)
   * - r+2
     - anchor plus adjustment less the product in carry-save form, then
       three 32-bit lanes apart
   * - r+3
     - carries into the upper two lanes, result registered
   * - r+4
     - ``rsp_valid`` and ``rsp_ts``

A slot lies after the capture when the sign bit of its span is clear. That
holds because both the age of the capture and the age of the slot stay below
2^31, so their difference never wraps. The partial products are negated as
the complement of their two carry-save halves plus two, and the anchor enters
the last compression, because the ring entry arrives late in cycle r+2. For a
capture read from the ring the span is zero, so the same datapath adds
nothing.

The request comes from another unit and arrives half a cycle late by the unit
budget, so cycle r has only about 1.5 ns for the age and the spans. Each of
these differences is therefore added in two 16-bit halves. The upper half is
formed twice, for a carry of 0 and of 1 out of the lower half, and that carry
picks one (a carry-select add). The carry chain is then half a word long, and
the result is the same 32-bit difference. The age is completed in cycle r,
because the ring address depends on it. The spans are registered as their
lower half, its carry and both upper halves, and the carry picks the upper
half in cycle r+1, ahead of the anchor choice.

Error budget. The sampled tick places the edge within one core cycle, and
taking the middle leaves at most half a cycle (1.6 ns at nominal rate). The
rounding adds at most 0.5 ns and the stored fraction of a ring entry
2^-16 ns, so a timestamp is within half an increment plus 0.5 ns of the
ideal (2.1 ns at the nominal rate). An extrapolated PHC is exact to the full
fraction. The unit interpolates the lane offset in quarter increments, where
the Interface counts 0.8 ns a quarter, which adds the difference between one
increment and 3.2 ns for a lane-4 start. The 3.2 ns target therefore holds
for increments up to 20 % above nominal, far beyond any rate trim.

``make unit-time_map`` measured a worst error of 2.095 ns over about 62,000
captures at rates within 500 ppm of nominal, with trims, steps and sets
between capture and mapping, and 2.100 ns overall, which includes captures at
an increment of 3.9 ns. Its 527 extrapolated captures away from a step, all
at about 3.9 ns, came within 3.038 ns of the ideal, close to the target
because that increment is 22 % above nominal, and every capture of long age
was within 0.500 ns of the exact value before rounding.

Command log
~~~~~~~~~~~

The log is ``bf_time_log``, five slots that shift down by one at every
landing, oldest first. Slots 1 to 4 hold the last four commands. Slot 0
keeps the entry that fell out, so that the pipelines can tell when a capture
needed it. Landings are at least six cycles apart, because the register
window holds off the next command while one passes the lane pipeline. A slot
expires when its tick is 2^31 - 1 ticks old, before the modulo span could
read it as new again.

The spans of a request are formed in cycle r from the slots of cycle r, and
the anchor is read from the slots in cycle r+1. A landing in cycle r shifts
the slots in between, so the anchor is taken one slot lower in that case.
Slot 0 is what makes this safe: the oldest slot of cycle r is still there in
cycle r+1.

.. list-table:: Worst receive capture age on regular paths
   :header-rows: 1

   * - part
     - ticks
   * - start character to end of a 2,000-byte frame (2,008 bytes at 0.8 ns)
     - 502
   * - MAC realignment, FCS delay and FIFO crossing
     - 12
   * - receive FIFO backlog, 64 words of 6.4 ns
     - 128
   * - arbiter wait, one beat of every other context at two cycles a beat
     - 36
   * - stream identification stage to the request
     - 5
   * - total
     - 683

Regular paths therefore stay in the ring. The transmit path is shorter,
since a capture is reported when its frame ends (at most 502 ticks plus the
crossing and eight cycles of the capture merge). A preemptable frame on a
port with receive preemption can be held between fragments by express frames
and hold for as long as the link partner keeps it there, so its capture can
be of any age and goes through the log.

Fallback
~~~~~~~~

A capture is mapped by a fallback, counted in ``RX_CLAMPED`` or
``TX_CLAMPED`` and flagged as interrupt cause bit 2 in three cases:

* newer than the request (age of 2^31 or more) or from before the core
  reset (a position ahead of the tick while the tick is below 2^31):
  ``P_tick`` is replaced by t,
* more than four commands landed after the capture: the capture is
  extrapolated from the oldest command still held, at the increment that led
  up to it.

The quarter part and the latency are applied as usual. An age of 2^31 to
2^32 ticks looks like a capture newer than the request, and a larger one
wraps and is mapped as a younger capture, which is why the Interface
requires a timestamp to be formed within 2^31 ticks (6.87 s).

Two-step queues
---------------

Each port has its own two-step queue of 4 records, so a port that sends
many event frames cannot take the room that another port's next Sync needs.
A transmit result goes into the queue of its port. ``txcap`` has no ready,
so a result that finds its port's queue full is dropped, counted in that
port's ``TXTS_DROPS[p]`` and flagged as interrupt cause bit 0. The queues of
the other ports are not affected.

Records leave on ``txts`` under ``valid`` and ``ready`` in the order of their
captures across all ports. We keep that order in a queue of 32 port numbers,
written with each record that is accepted, and read the head port's queue
whenever the output register can take the next record. ``TXTS_LEVEL[p]`` shows the records
waiting for port p. Results come at most one per frame end, so a queue fills
only when the host stream stops taking records for a while or the host asks
for more than four timestamps on one port before reading them.

Each port queue is a ``bf_fifo`` of 4 entries holding the tag and the
timestamp. The port number is stored once, in the order queue. Two register
stages sit between the order queue and ``txts``: the head port number is
registered first, and the record is then read from that port's queue into
the output register. The wide record mux therefore starts at a flop, and a
record is offered on ``txts`` three cycles after its result when the queues
are empty. With ``ready`` held high one record leaves per cycle.

A record counts in the level of its port until the host stream takes it,
including while it waits in the output register. A result is judged against
the level at the start of its cycle, so a record taken in the same cycle
makes no room for it. For example, with port 3 holding 4 records and the
host stream taking one of them in the cycle in which a new port 3 result
arrives, the new result is dropped.

PPS
---

``pps_out`` rises in the first cycle in which ``phc_ns`` is at or past the
target, stays high until ``phc_ns`` reaches the target plus ``PPS_WIDTH``,
and the target advances by ``PPS_PERIOD`` at each rising edge. The compare
works on ``phc_ahead_ns`` in two stages (the two 32-bit halves, then the
combination), and the decided level is delayed by the rest of the
look-ahead, so the output has no delay relative to ``phc_ns``: the edge is in
the same cycle as the PHC crossing. The next end and the next target are
added in two 32-bit halves ahead of use.

After each edge the level holds for at least four cycles while the new
compare operand settles, so pulses and gaps shorter than four core cycles
are stretched to four. A step or a set ends a pulse in progress in the
first cycle in which ``phc_ns`` shows the new time, and the compare resumes
four cycles later against the unchanged target. After a forward step past
several periods the output gives one short pulse per missed period until the
target is ahead of the PHC again, so software should rewrite the target
after a large step.

.. list-table:: PPS register writes acknowledged in cycle a
   :header-rows: 1

   * - write
     - effect
   * - ``PPS_CONTROL`` enable from 0 to 1, or ``PPS_TARGET_HI``
     - ``pps_out`` low from cycle a+2, compared against the target from
       cycle a+6
   * - ``PPS_CONTROL`` enable to 0
     - ``pps_out`` low from cycle a+2
   * - ``PPS_WIDTH``, ``PPS_PERIOD``
     - used from the next rising edge of ``pps_out`` that comes at least
       four cycles after the write

A rising edge sets interrupt cause bit 1.

Hazards
-------

* Lane offset across a step. A lane-4 capture adds its 3.2 ns (one
  increment) after the lookup, so a step or a set in the cycle after the
  edge leaves the timestamp in the old time base, as section Timestamps of
  the Interface document requires. Test ``time_lane_step`` checks it.
* A capture delay write takes up to two cycles to reach the age check.
* The ring is not reset. Entries are used only for ticks written since reset,
  so its random initial contents are never read.

Timing
------

The unit was timed alone on the full-size netlist of ``make synth
SYNTH_UNIT=bf_time``, with the repair and timing steps that ``make synth``
runs on every unit (Synthesis and timing, section Flow, step 6). Its inputs
arrive at half a period and have a minimum delay of 0 ps.

.. list-table:: Timing of ``bf_time`` alone
   :header-rows: 1

   * - check
     - worst slack
     - worst path
   * - setup, slow corner
     - 185.0 ps
     - ``tsmap`` or ``txcap`` request through the age into the ring
       address of the first mapping stage, 31 levels (the spans follow at
       206.4 ps)
   * - setup, fast corner
     - 891.7 ps
     -
   * - hold, slow corner
     - -34.1 ps (23 endpoints)
     - flops that load a unit input with no logic between
   * - hold, fast corner
     - -26.2 ps (283 endpoints)
     - the same kind of path

The later stages of the mapping and the rest of the unit have at least
565.9 ps of setup slack. In the whole design both inputs are driven from
registers of other units (the capture merge of ``bf_mac`` and the first
stage of stream identification in ``bf_parse``), whose clock-to-output delay
covers the hold time, and anything left is for the hold repair of the layout
flow.

Each capture map has 18,578 cells, 1,558 flops and 16 register file tiles,
and the rest of the unit 33,384 cells and 6,538 flops. These figures come
from the same run. The full ``make synth`` and ``make pnr`` have not been run
on this version.

Verification
------------

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``time_phc``
     - PHC, fraction and tick of every cycle against a 96-bit cycle model
       through increment writes, signed steps, sets at lane carries and 400
       random commands. Look-ahead equal to the PHC four cycles later in
       every cycle, ``step`` exactly on steps and sets, PHC read (also with
       the low word carrying between the two reads) and snapshot, refused
       writes (also to ``TXTS_LEVEL[p]`` and ``TXTS_DROPS[p]``) and refused
       reads of unmapped offsets. A core reset with a step in the pipeline,
       and register accesses in the first cycle after a reset.
   * - ``time_map``
     - about 32,000 receive and 34,000 transmit captures (both lanes and
       every quarter) against the PHC model and a model of the MAC's
       samplers, within 3.2 ns, across trims, steps and sets. A sweep across
       a carry of the low nanosecond word. About 970 receive and transmit
       captures of 1,018 to about 234,000 ticks of age at an increment of
       about 3.9 ns, with zero to six trims, steps and sets between capture
       and request and some requested in the cycle of a landing, against the reference time model of the testbench
       (``bf_ref_time_pkg``): every result is the PHC of the capture's tick
       plus interpolation and latency to within rounding, or the fallback
       extrapolation when more than four commands passed, and the results
       away from a step are within 3.2 ns of the ideal. Captures newer than
       the request with their fallback, and both clamp counts.
       The two-step queues against a model of four records per port and one
       capture order, whose drop decisions are read back as
       ``TXTS_LEVEL[p]`` and ``TXTS_DROPS[p]`` of every port: random ready,
       port 2 overflowing while port 5 still accepts, every port full
       (32 records) and drained in capture order, and two busy ports against
       a ready of 40 %, where results meet a full queue in the cycle of a
       take. Interrupt cause bit 0 and its clear.
   * - ``time_pps``
     - ``pps_out`` in every cycle against a model of the rules above, through
       trims, steps (forward, backward during a pulse, past three periods),
       a set, target rewrites and disable. Target readback and interrupt.
   * - ``time_lane_step``
     - lane-4 captures whose lane offset spans a step, against section
       Timestamps.

``time_map`` leaves out captures with a step between the edge and the tick
of their quarter-tick position, and ``time_lane_step`` covers the lane-4
case of it. The bound checkers assert the look-ahead, the
advance by the increment between commands, the single-cycle ``step``, the
tick and its Gray code, the fixed mapping latency, the minimum PPS level and
the register handshake. For the command log they assert that the PHC
advances evenly between landings (so a landing marker in the wrong cycle
shows), that landings are never in adjacent cycles, that the previous PHC is
kept and that slots expire oldest first. For the two-step queues they assert that no result
is pushed into a full queue and every result is either queued or dropped as
full, that the order queue never refuses, that the head port's queue holds
a record, that each queue level equals the entries of its port in the order
stages, that the levels add up to the records accepted and not taken, and
that records leave in capture order and stay stable while not taken.

Not built yet
-------------

* A second time domain and one-step timestamping are later work.
