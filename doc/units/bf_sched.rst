Scheduler (bf_sched)
====================

``bf_sched`` has two parts. One is a stage of the ingress pipeline, which
gives each frame a traffic class per egress port and an eligibility time,
and steers CQF frames. The other is transmission selection, which decides
for each of the nine destinations which class is dequeued next and for
which egress context. Each port's selection works under its gate control
list, the length-aware guard band, the credit-based shaper and the ATS
eligibility times, and drives ``hold`` to the port's MAC. The rules seen at
the ports are in the Interface document (Scheduling rules). This document
describes how we build them.

Pipeline stage
--------------

A beat takes exactly 7 cycles from ``beat_in`` to ``beat_out``, and the stage
never stalls. In the first cycle we set, for every port p, the three bits
``frame.tclass[3p+2:3p]`` to the entry of port p's priority to class map
(``SCHED_CLASS_MAP``) selected by ``frame.prio``. The bits of a port that is
not in ``dest`` are set too, because nothing reads them. For example, with
port 3's map set to 0x00000000 every frame gets class 0 at port 3, whatever
its priority, while the other ports keep the identity map from reset.

CQF steering happens in the same first cycle. For a port with CQF enabled
whose mapped class is ``a`` or ``b`` of its pair, we compare the arrival
tick ``frame.cap.tick`` with the tick of the last change of gate ``a`` (a
signed 32-bit difference) and pick the current or the previous state of gate
``a``, then write ``b`` when that state was open and ``a`` otherwise. The
history of gate ``a`` is one register pair per port (state and tick),
updated from ``gate_states`` below.

The rest of the stage is the ATS eligibility computation of
``bf_sched_ats``, with the rules of the Interface document, section Stream
policing, where the arrival time a is ``frame.cap.tick`` with no fraction.
The arrival tick of a port frame already includes the receive capture delay,
which ``bf_parse`` adds (bf_parse unit document, Stream identification), so
it is the tick of the core cycle of the start character and this stage uses
it as it comes. A frame with ``ats_valid`` whose scheduler is valid gets the
eligibility time E rounded up to a whole tick in ``frame.elig``, or is
discarded (``DROP_ATS``, ``dest`` cleared, ``CNT_ATS_DISCARD`` at the stream
handle). Every other frame gets the local tick at which it entered the stage,
so it is eligible at once. A frame that an earlier stage dropped and every
management beat of another table pass through unchanged.

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 0
     - class map, read the ATS scheduler
   * - 1
     - take the entry and forward the configuration of the newest write to
       the same scheduler ahead, a + maximum residence time
   * - 2
     - L x R and CBS x R, each as two products with 12 bits of R
   * - 3
     - add the partial products to LR and EF
   * - 4
     - K = LR - EF
   * - 5
     - S = B + LR, a + K and G + K (stage P)
   * - 6
     - E = max(a, G, S), the discard test and B' = max(S, a + K, G + K)
       (stage Q)
   * - 7
     - beat out, scheduler write, counter event

Times are 32-bit ticks with an 8-bit fraction. We never add more than 32 bits
in one carry chain: the fraction is added first and its carry goes into the
32-bit add. B' = max(S, a + K, G + K) is the 802.1Qcr rule rewritten so
that stage Q only compares, because max(B, E - EF) + LR expands to it when
LR <= EF. Comparisons are modulo 2\ :sup:`32` ticks, which is exact because
every compared time is within 2\ :sup:`30` ticks of the current tick.

The scheduler RAM is read in cycle 0 and written in cycle 7, and B of one
frame is needed by the next frame of the same scheduler two cycles later.
Each write (a frame that was given an eligibility time, a table write, a
refresh) carries its new entry down a history of registers until the RAM
holds it, and a later operation takes the newest one of its scheduler, in
cycle 1 for the configuration and in stage P for B. The eight group
eligibility times are registers written at the end of stage Q and read in
stage P.

A table write sets B to the current tick minus 2\ :sup:`29`, which is a full
bucket for every frame that can still arrive. One scheduler is refreshed
every 256 ticks in a cycle without a beat: when its B is 2\ :sup:`29` ticks
or more behind the current tick, it is set to the current tick minus
2\ :sup:`29`, which changes no result. Group times that fall that far
behind are moved up the same way in every cycle. ``TBL_ATS`` beats read or
write a whole entry and set ``done``, or ``error`` for an index beyond
``STREAMS`` or during the initialization sweep, in which ``init_busy`` is
held while the table is cleared one entry per cycle.

``make unit-sched_ats`` checks the stage on its own against a model of the
802.1Qcr state machine as the Interface document gives it: the worked
example, random frames two cycles apart on ten schedulers in eight groups,
lengths known and unknown, frames longer than the burst, table reads, writes
and refused commands, and five long idle times across tick wraps, one with
a refresh timed to land just behind the first frame after it.

Gate list engine
----------------

``bf_gate_engine`` runs one gate control list. The scheduler has one per
port (256 entries, 8 gates), and ``bf_psfp`` uses the same module for its
stream gates with its own entry count and state width. An engine holds both
lists of its port in one RAM of ``2 x ENTRIES`` words behind
``bf_ram_1r1w``, as two banks, and a bank bit says which one is
operational. A configuration change flips the bit, so no list is copied.

The engine is split into three modules around the RAM, which stays in
``bf_gate_engine`` with its read arbitration (planner first, then the
sequencer, then a host read).

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bf_gate_planner``
     - walks the operational list and pushes the next changes into the
       executor's queue
   * - ``bf_gate_executor``
     - the change queue, the time compares, the states, hold and
       operational parameters, the history and the horizon
   * - ``bf_gate_sequencer``
     - the administrative parameters taken at ``arm``, the change time, the
       restart time after a step and the extension bound

The engine never searches the list. The planner walks it one entry at a time
and keeps the next three list changes in a small queue, each with its time,
states, operation, entry number and whether it starts a cycle. An entry
time is the previous one plus the interval, and a cycle end is the previous
one plus the cycle time. Both are 64-bit adds that we split into two 32-bit
stages. The planner takes about 8 cycles per change, well inside the 64 ns
minimum interval.

The executor compares the time of the first change in the queue with the
look-ahead PHC (``phc_ahead_ns``, which equals ``phc_ns`` four cycles
later). The 64-bit compare takes two stages: the low-word relation and the
high-word equality and order in the first, their combination in the
second. A hit therefore shows up two cycles after the look-ahead reached the
change time, and the new states are registered twice more, so ``gates``
changes exactly in the first cycle whose ``phc_ns`` is at or after the
change time. Rate trims change both copies of the PHC alike and need no
care. A second comparator of the same form watches the change time of a
pending configuration change, and wins when both hit together. A third one
watches the hold time of the first change (its time minus the hold or
release advance).

Arming a change starts the sequencer, which computes the change time. The base
time in the past is brought forward with a sequential remainder: the
difference to ``T0`` is divided by the cycle time one bit per cycle with a
33-bit compare and subtract, 64 steps in all, and the change time is
``T0`` plus the cycle time less the remainder (or ``T0`` when the remainder
is zero). The sequencer then computes ``max(C - extension, T0)`` with the
running list's extension, the
earliest cycle end of the running list that is extended instead of
started, and reads entry 0 of the administrative bank. Everything takes
about 80 cycles, well inside the 8,192 ns margin in ``T0``. The margin is
that large so that frames selected before the arm end before ``C``.

A cycle end reached while a change is pending is tested against that bound
when its hit comes. When it is extended, the queue is flushed behind it and
the planner waits. The planner plans past a cycle end ahead of time, so
that the guard band always knows two changes, and the flush takes those
changes back.

The horizon must not use those changes either. The first two queued changes
therefore carry a flag for a time at or after the bound, compared in two
stages like the differences below and shifted with the queue. While a
change is pending and the next change is a cycle end with that flag, a gate
that entry 0 keeps open gets ``C`` as its horizon, and one that entry 0
closes gets the cycle end. For example, with a cycle end at 139,764 ns
extended to ``C`` = 143,192 ns and entry 0 open for 74 ns, a gate open in
the last entry and in entry 0 has its horizon at 143,192 ns, not at
139,838 ns.

A phase step or a set (``step``, in the cycle in which the look-ahead shows
the new time base) marks the compare stages that saw the new time, so no
hit from them is used. The engine flushes the queue, holds its states and
uses the same sequencer to find the restart time from the operational base
time and cycle time, then recomputes a pending change in the same way.

Besides the states, the engine keeps the previous states and the tick of
the cycle that first showed the current ones, for stream gates and for the
CQF history, and a horizon per gate for the guard band. The horizon is the
time from ``t(n+2)`` to the gate's horizon as defined in Scheduling rules,
saturated to 20 bits, and zero when the gate's horizon is not known. We
compute it from three 64-bit differences (to the first and second queued
change and to the change time), each over two stages, and shift the
differences along with the queue when a change is shown.

.. list-table:: Parameters of ``bf_gate_engine``
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``ENTRIES``
     - 256
     - entries per list, a power of two
   * - ``GATES``
     - 8
     - gate state bits of an entry
   * - ``IDLE_STATES``
     - all ones
     - states shown before the first configuration change

.. list-table:: Ports of ``bf_gate_engine``
   :header-rows: 1

   * - port
     - direction
     - meaning
   * - ``clk``, ``rst``
     - in
     - core clock and reset
   * - ``phc_ns``, ``phc_ahead_ns``, ``step``, ``tick``
     - in
     - time base, as in ``bf_time_if``
   * - ``admin_base``, ``admin_cycle``, ``admin_extension``,
       ``admin_length``
     - in
     - administrative parameters, sampled at ``arm``
   * - ``hold_advance``, ``release_advance``
     - in
     - 16-bit advances in ns, used when a change is planned
   * - ``arm``
     - in
     - one-cycle pulse that arms a change. The caller arms only while
       ``pending`` is low and the parameters are valid.
   * - ``list_write``, ``list_write_index``, ``list_write_states``,
       ``list_write_operation``, ``list_write_interval``
     - in
     - writes one entry of the administrative bank. The caller writes only
       while ``pending`` is low.
   * - ``list_read``, ``list_read_oper``, ``list_read_index``
     - in
     - read request of one entry of either list, held until done
   * - ``list_read_done``, ``list_read_states``, ``list_read_operation``,
       ``list_read_interval``
     - out
     - read result, one cycle. The planner has priority on the RAM read
       port, so a read waits a few cycles at most.
   * - ``pending``, ``time_valid``, ``running``, ``step_hold``
     - out
     - status bits of ``SCHED_GCL_CONTROL``
   * - ``change_time``, ``oper_base``, ``oper_cycle``, ``oper_extension``,
       ``oper_length``
     - out
     - change time and operational parameters
   * - ``change_error``
     - out
     - one-cycle pulse when a step or set meets a pending change
   * - ``entry_index``
     - out
     - entry of the last change shown, registered with ``gates`` and
       ``hold`` so that ``SCHED_GATE_STATUS`` shows all three of one cycle
   * - ``gates``, ``hold``
     - out
     - states and hold in the cycle of ``phc_ns``
   * - ``prev_gates``, ``change_tick``
     - out
     - states before the last change of ``gates`` and the tick of the first
       cycle that showed the current ones
   * - ``entry_tick``
     - out
     - tick of the first cycle that showed the current entry, which also
       moves when a cycle restarts the same entry with the same states
   * - ``horizon``
     - out
     - per gate, 20 bits, as above

Probes
------

Two signals of ``bf_sched`` are kept under fixed names for testbench
monitors. In every core cycle, ``gate_states[p]`` (8 bits, port p) holds the
gate states that selection of port p uses in that cycle, and ``hold[p]``
the value driven to the MAC. Both are registered, so a monitor that samples
them at a rising edge of ``clk_core`` together with ``time_base.phc_ns``
sees the states that belong to that PHC time. In the bridge the full names
are ``u_sched.gate_states`` and ``u_sched.hold``, and the PHC of the same
cycle is ``time_base.phc_ns``. Bit k of ``gate_states[p]`` is the gate of
class k. Where a frame starts on XGMII after its selection depends on the
egress reader, the edit and the MAC, and is not a scheduler figure. The
guard band and the overrun counters are defined at selection.

Selection
---------

Each destination has an express context and a preemptable context, which
match bit 0 and bit 1 of ``reader_idle``. A class belongs to the preemptable
context when the port's preemption is active and its bit in
``express_class`` is clear. The selector keeps its own copy of
``preempt_active`` and ``express_class`` and takes over new values only when
both readers are idle, both bits of ``tx_idle`` in ``bf_pstate_if`` are set
and neither context requested in the two cycles before. The MAC clears a bit
of ``tx_idle`` while the edit, the transmit FIFO, the wire or a cut rest
still holds a frame of that context, so a class never changes context while
an earlier frame of it can still be cut for it or overtaken by it. A change
that moves a class sets ``waiting`` in the cycle after it is seen. While it
is set the preemptable context makes no request, and ``express_stopped``
stops the express context from the cycle after the preemptable reader and
``tx_idle[1]`` show idle, so steady traffic cannot put the takeover off for
longer than the frames already handed on take to leave. Both are registers,
so ``tx_idle`` adds no path from a unit input to the request. When a
takeover moves a class to the other context, neither context requests in the
next two cycles, because the guard band bytes and the fit test of those
cycles were formed with the old contexts. The host destination uses only its
express context.

In every cycle each context looks at the classes it owns that have a head
(``head_valid``) and may start, and picks the highest one. A context may
request only when its reader is idle and it did not request in the previous
cycle, because the reader's idle bit falls two cycles after a request. When
both contexts may request, the express context goes first. After any
request the port makes none in the next cycle, because the guard band test
of that cycle was made before the request was counted. The request
(``deq_valid``, ``deq_class``, ``deq_preemptable``) is combinational from
registered inputs, so ``bf_qm`` pops in the same cycle.

The may-start mask of ``bf_sched_port`` has one bit per class. A bit is
set when the guard band test passed, the shaper allows the class, the
head's eligibility time has been reached and the head has had its length
copy for the two cycles before. The selector ANDs the mask with
``head_valid``, the gate states, its own length copy bit of this cycle and
``held_rest`` before the pick. A new head therefore waits three cycles
after its length copy is taken, because the guard band bytes are formed
from it in two register stages. After a pop, the next head of the same class therefore waits at
least three cycles, even when its reader is idle again sooner, and a lower
class may go first in that time.

Every term of the mask is a register, so the mask is a few gates deep and
the selection starts early in its cycle. The terms that arrive from other
modules in the same cycle (gate states, ``held_rest`` and the length copy
bit) are applied in ``bf_sched_select`` and not in ``bf_sched_port``, so
``bf_sched_port`` has no path from an input to an output and can be laid
out alone. The gate states come straight from the engine's output
register, so a gate edge reaches the selection in the cycle in which the
engine shows it. The shaper term uses a registered copy of whether the
class is shaped, so a write of an idle slope to or from zero reaches the
mask one cycle after the credit. The eligibility compare is made one
cycle ahead, on a registered copy of the tick, because the tick arrives late
from the time unit. The tick counts every core cycle, so the copy in cycle t
is the tick of cycle t+1 less 2, and a head is eligible in cycle t+1 when
the copy plus 2 less ``elig`` is not negative as a signed 32-bit value. We
register that result. The head seen in cycle t is the one judged in cycle
t+1, because a new head waits the three cycles above.

.. list-table:: Selection path of one port
   :header-rows: 1

   * - cycle
     - work
   * - t-2
     - the tick is registered
   * - t-1
     - eligibility for cycle t, the fit test, the length copy stages, the
       credit and the charge pending bits are registered
   * - t
     - the selector ANDs the mask with the heads, the gate states, the
       length copy bits and ``held_rest``, each context picks its highest
       class, and the port makes its request
   * - t, in parallel
     - the next backlog is formed for every class as if it were selected,
       and for no request
   * - end of t
     - the request picks one of those backlog values, and the counters of
       the selected class are loaded

Guard band
~~~~~~~~~~

For each class head the selector keeps the sent length ``S`` and from it
the bytes ``W`` of the guard band test for the head's context, and the full
wire bytes. ``S`` comes from the head's length and its edit fields as
``bf_edit`` applies them: minus 4 when a received tag is removed, plus 4
when one is added, plus 6 for an R-TAG insert, minus 6 for a strip with
``l2_len`` of at least 20, and at least 60. An express head on a port that
has a preemptable class gets ``147 + 64 x addFragSize`` more bytes, so that
a preemptable mPacket on the wire that cannot be cut does not push it past
its close. We add the constant to the 12 or 8 of the row before the head's
length comes in, so this costs no extra adder in the path. The test
``B + W <= X + floor(X / 4)``, with ``X`` the engine's horizon in ns, is
the rule ``0.8 ns x (B + W) <= H - t(n)`` in whole bytes. We register it
one cycle before it is used.

The backlog ``B`` is kept in three counters per port: the express part, the
preemptable part and their sum. A request adds its wire bytes to its own
part and to the sum in the next cycle. The express part drops by up to 4
bytes a cycle and the preemptable part by what is left of the 4, but not
while ``hold`` is high or was high in the 8 cycles before, which a shift
register of ``hold`` tells. A rising ``hold``, or an express request while
the express part is zero, adds 24 bytes to a preemptable part that is not
zero, once if both come in one cycle, because either can cut the
preemptable frame on the wire. An express request behind another adds
nothing, because the preemptable part does not move between the two, and
this also keeps the part from growing without bound under express
traffic. The sum is updated with the same terms rather than
added up from the two parts, so the preemptable test sees no extra adder.
The adds do not wait for the request. For every class we form the next
value of its own part and of the sum as if it were selected, with the cut
that its context would cause, and the request then only picks one of them.
A class is in the preemptable context exactly when it is one of
``preemptable_classes``, so its part is known before the pick.
The preemptable part stops during hold because a frame cut by hold keeps
its remainder in the MAC. If the count ran on, a preemptable frame selected
after the release would pass its test although it goes on the wire only
behind that remainder.

A request in a cycle in which the port's ``tx_active`` (``bf_pstate_if``)
is low counts as no request for the backlog: it adds neither its wire
bytes nor a cut. The reader of its context takes the copy a cycle later
and discards it, because its frame never reaches the wire. ``bf_buf``
registers ``tx_active`` for its readers, so the reader judges the copy by
the same cycle's value as the scheduler, and a copy is either counted and
sent or discarded and not counted, also at the edges of a reset. Copies
selected before the reset keep their bytes in the backlog, which drains at
4 a cycle. Without this rule, a port without a gate list discarded a copy
every few cycles while in reset, each adding up to 1,542 bytes, and the
16-bit counters wrapped within about 200 cycles. The counters also
saturate at 65,535 rather than wrap, because a wrapped backlog would let a
frame pass its test. For a horizon of more than 52 µs a saturated backlog
is smaller than ``B`` of the rules, and a frame can pass a test that the
rules fail.

A copy of unknown length adds ``M + 20`` bytes. Left alone, a run of short
cut-through frames raised the backlog by about 1,450 bytes per frame and
held scheduled frames out of their windows, so each such copy is trimmed
once its length is known. The egress reader learns the length of every
copy, from the writer's release when the frame ends after the take or from
the status read when it has already ended, and reports it once on
``length_found`` and ``found_length`` of ``bf_egress_if``. This covers
copies whose release went past while they were still deep in the queue,
which the head length copy (Head lengths) cannot see. Per context the port
keeps one open copy, armed by a counted request without length and closed
by ``length_found`` or ``copy_end``. The excess ``M - 4 - S`` is registered
and waits in ``trim_valid`` for a cycle without a request, so the subtract
never shares a cycle with the adds of a request and stays out of the
request path. The part is lowered to zero at most. The sum is lowered to
the larger of itself less the excess and the other part, which is the same
as lowering it by what the part lost and needs no second subtract in
series. At most one request comes in two cycles, so a trim waits one cycle,
or three when both contexts have one.

The latest trim follows from the reader. A frame that has already ended is
found by a status read, which waits for the round robin of 17 readers (up
to 16 cycles) and takes 2 more, so with the take, the pulse and the wait
for a free cycle the trim lands within about 25 cycles of the request. A
frame that ends later is found from its release in the cycle after it. The
Interface document allows 120 cycles after the later of the request and
the receive terminate character, which leaves room for the receive MAC,
its FIFO and the wheel slot of the last cell. That margin is argued, not
measured.

For a preemptable head, ``W`` follows the port's ``addFragSize`` from the
port configuration. A head of at least ``124 + 64 x addFragSize`` bytes
gets ``76 + 64 x addFragSize``, a shorter one ``S + 12``, and an unknown
length ``135 + 64 x addFragSize``. The three values are an add of the
shifted ``addFragSize`` to a constant, so the compare that picks the row is
the only new logic in the path to ``W``.

Each class also has a byte counter loaded with ``B + W`` when it is
selected and dropped by 4 each cycle. A falling gate while it is not zero
counts the class's overrun counter.

Credit-based shaper
~~~~~~~~~~~~~~~~~~~

A shaped class keeps a signed 32-bit credit in units of 2^-16 bit. The
idle slope is added after a shift by 5, and a frame's charge is its wire
bytes shifted by 19, so no multiplier is needed. A byte counter per class,
loaded like the overrun counter but with the full wire bytes, tells the
shaper that a frame of the class is still being sent. A frame of unknown length
sets a charge pending bit of its class, which blocks the class until the
reader's ``copy_end`` of that context brings the length. The sum of the
idle slopes of each port is kept in a register and checked on each write.


Hold
~~~~

``hold[p]`` is the engine's ``hold`` output. The ``SCHED_HOLD_ADVANCE`` and
``SCHED_RELEASE_ADVANCE`` registers go to the engine, which applies them
when it plans a change.

The backlog follows the wire as selection sees it, and the MAC runs behind
that by the egress latency, so the rest of a frame that hold cut can be up
to about 240 bytes longer than the preemptable part. The MAC therefore
reports ``held_rest`` in ``bf_pstate_if`` from a cut made under hold until
the frame's last fragment has ended, and while it is set no preemptable
class of the port may start. A frame selected after the release then goes
on the wire only behind what its test counted. The express context is not
affected.

Transmit enable
~~~~~~~~~~~~~~~

``bf_sched_port`` keeps a ``running`` flag per port, which follows the
port's ``tx_enable`` in ``bf_cfg_if``. It falls in the cycle after the
enable falls and rises 65 cycles after the enable rises, counted by a 7-bit
counter that restarts at every fall. The flag is also cleared by the core
reset, so the port starts stopped and runs from its 65th cycle out of
reset. While the flag is low, ``may_start`` is low for every class, the
backlog parts and the per-class overrun and sending counters take nothing
off, and every shaped credit keeps its value as under a closed gate.

The delay on the rise is there because the MAC acts on its own copy of the
enable, which reaches ``xgmii_tx_clk`` up to 16 transmit cycles (about 102
ns, 32 core cycles) after the write, or 24 cycles after a core reset. A
frame selected while the MAC still stops would otherwise be counted as if
it went on the wire at once, while in fact it waits behind the frames
already at the MAC. With the delay, the MAC always runs before the
scheduler does, and the frozen backlog can only be too large. On the fall
the scheduler stops at once while the MAC may start frames for another 16
transmit cycles, and these were counted when they were selected.

In the Interface timing a write placed in cycle ``w`` shows in ``bf_cfg_if``
from cycle ``w - 1``, because ``bf_csr`` changes the register one cycle
before ``bvalid`` rises. The port therefore stops in cycle ``w`` and runs
again in ``w + 64``.

Head lengths
------------

The scheduler keeps its own copy of each class head's length. The copy is
taken when a head appears and is dropped when the class is popped. A head
whose length was unknown at enqueue gets it from the writer's release on
``bf_eof_if`` when the head cell matches. An entry that was still deeper in
the queue when its release went past keeps an unknown length, is selected
as the port's maximum frame and is trimmed after its reader has read the
frame's status (Guard band).

Registers and state
-------------------

The registers are listed in the Interface document. ``bf_sched_regs``
decodes each request, answers it and holds the two SR class measurement
intervals. The registers of port p are in its own bank
``bf_sched_regs_port`` (instance ``g_port[p].u_port``): the class map, the
administrative list parameters, the advances, the CQF pair, the idle slopes
and their sum, the change error and overrun counters, the staged list word
and the captured high word. ``bf_sched_pkg`` has the per-port records that
the banks exchange with the engines and the port logic. Gate list accesses
go to the engine of the port, and reads of a list wait for the RAM's read
port. The ATS scheduler table is cleared after a core reset, and
``init_busy`` is held while it is. A change error of any port sets
``IRQ_STATUS`` bit 3 through ``irq``.

A request is decoded into registers (port, register, block and list
matches, write enable, data and strobes) in the cycle after ``req`` rises,
and it is checked and carried out in the cycle after that, so ``ack``
comes two cycles after ``req`` (later for list reads). Without that stage
the path from ``regs.addr`` through the port's configuration, the merged
data and the idle slope sum to ``port_cfg`` was 33 levels deep and failed
at the slow corner.

In the access cycle only the addressed bank sees ``access``. Every bank
reads its own registers and status for the decoded offset, merges the write
data and checks the write, and the addressed bank writes its state at the
end of that cycle. ``bf_sched_regs`` picks the current value, the merged
word and the check result of the addressed bank for ``rdata``, ``err`` and
the list write. The bank's outputs are therefore combinational from the
decode registers, and a layout that cuts between the two modules must
split the cycle at that boundary.

Word 0 of a gate list entry is staged in a 10-bit register per port, and
a word 1 write takes the staged word of its own port. Two drivers that
program different ports therefore never mix their entries. Before, a single
staging register served every port, so interleaved writes stored one port's
gate states in the other port's entry. The high word kept by a 64-bit read
is per port for the same reason. The arm pulse and a list write leave with ``ack``, so
the cycle in which the arm is acknowledged stays the one that fixes
``T0``.

Checkers
--------

The bound checker of each selector (``sched_chk.f``) asserts that a request
names a class with a head that may start, that the reader of the context is
idle, that a context never requests in two cycles in a row, that a class is
requested on its own context, that no higher class of that context was
waiting, that no class is requested behind a closed gate or before its
length copy, that no preemptable request is made while ``held_rest`` is
set, that the host never uses the preemptable context, that the class split
changes only after a cycle with both readers and both ``tx_idle`` bits idle,
and that no request breaks ``waiting`` or ``express_stopped``.

The checker of each gate list engine asserts that no arm comes while a
change is pending, that a read answer follows a request, and that the gate
states change only two cycles after a shown list change or a configuration
change. The checker of its executor asserts that the change queue has no
holes, is never pushed when full and holds its changes in time order. The
checker of each port's selection terms asserts that a shaped class is not
selected while the charge of its last frame is outstanding, that the
backlog sum equals its express and preemptable parts, and that no overrun
is counted unless the PHC advanced by more than 3.2 ns in some cycle after
the class was last selected or that selection met its guard band test
exactly.

The checker of each register bank asserts that the idle slope sum equals
the sum of the port's idle slopes and never exceeds the limit. The checker
of ``bf_sched_regs`` asserts that no access comes while a list read waits,
which the banks rely on when they capture a high word, and that at most one
bank is accessed and at most one list read is open at a time.

A second checker of each port (``bf_sched_trim_chk``) asserts that a
length trim never shares a cycle with a request, that no trim waits more
than three cycles, and that the length of a context's copy never comes
while the trim of the copy before it still waits. It covers a trim that
lowers the part to zero.

The overrun rule is the promise of the Interface document (Scheduling
rules, Guard band). The bytes of a frame are taken off at 4 a cycle while
its horizon is in PHC time, so its test holds as long as the PHC moves by
no more than 3.2 ns a cycle. The one exception is a frame that met the test
exactly (``4 x (B + W) = 5 x X``), because ``t(n)`` is ``phc_ns`` in whole
nanoseconds and the real PHC can be up to 1 ns further. When ``B + W`` is
one more than a multiple of 4 and the PHC fraction at the selection is
above 0.8 ns, its close can be shown in the cycle that takes off its last
byte. The checker forms the exact-fit flag from the same operands as the
registered fit test and keeps it per class from the selection.

The bind takes ``phc_ns``, ``phc_frac`` and ``step`` from the time base of
the enclosing ``bf_sched``, and the checker takes the increment in use as
the PHC's advance from one cycle to the next. The cycle in which a step or
set reaches ``phc_ns``, four cycles after ``step``, is not counted as an
advance. Because 3.2 ns is not a whole number of 2^-32 ns, the largest
advance that still counts as slow is the nominal increment (3 ns and
0x33333333 x 2^-32 ns). For example, with the PHC at 3.5 ns a cycle every
class may count, and after a write back to 3.2 ns a class may count only
until its next selection.

The list swap property of the proof runs as ``bf_gate_engine_formal_sva``
(Formal proofs document).

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - make target
     - what is checked
   * - ``sched_gate``
     - ``make unit-sched_gate``
     - ``bf_gate_engine`` at 16 entries against a timeline model of the
       testbench, written from Scheduling rules with plain division. About
       593,000 cycles with 56 configuration changes of every kind (base time
       in the past, in the future, on a cycle end, within the extension, and
       2^40 ns back with a power-of-two cycle time), 27 phase steps forward
       and back (12 while a change is pending, each counted as a change
       error), 20 restarts, extended and cut cycles, and rate trims of up to
       5 %. In every cycle the gate states, the history, the entry start
       tick and the change time are compared exactly, and the horizon is checked to be no later than
       the model's and, away from arms, steps and changes, equal to it.
       A directed list keeps gate 3 open in its last entry and in entry 0
       (74 ns) across a cycle end that is extended by 1,000 ns, as at port 7
       of ``top-sched_uc3_gates``, and the run fails if no horizon of an
       open gate before an extended end was compared. The model takes ``C``
       as the change after such an end. The design gave entry 1 of the
       cycle that never starts before the fix and failed there.
       ``hold`` is compared in every cycle without advance, and on a
       directed list with a 300 ns hold and a 500 ns release advance, also
       across a step, after which entry 0 must raise it at the restart
       without the advance. A last step lands 5,000 ns before the low word
       of the PHC wraps, so that ``T1`` carries into the high word. Both
       lists are read back, and a core reset in mid-cycle returns to the
       idle states. The run fails if a step while pending, a restart, an
       extension or a cut cycle never happened.
   * - ``sched_port``
     - ``make unit-sched_port``
     - ``bf_sched`` with 16-entry lists, against a model of Scheduling
       rules, for 180,000 cycles of random traffic on port 0: frames of
       known and unknown length with random tag edits, eligibility times in
       the past and the future, two shaped classes, a reader model with
       ``copy_end`` and discarded copies, two changes of the preemption
       state, ``addFragSize`` 1, 3 and 2 while preemption is active, and a
       random ``held_rest`` from the MAC. The run counts 73 cuts by express
       requests and 4,749 cycles in which a preemptable head waited for a
       held rest, and fails below 20 and 100. Port 0 runs a two-entry list
       (all open, then a set that closes
       classes 4, 6 and 7, opens class 5 and is random below class 4, with
       one of them open) and port 1 an alternating CQF list. The second
       entry leaves room for the preemptable context and for frames of
       unknown length in the shaped classes, which an open express class
       would crowd out. Every cycle checks the gate states of
       both ports, the selection (class and context) and the credits. In the
       24 cycles around the configuration change, and in the two cycles
       after a change of the preemption state, a selection is only checked
       to follow the rules, because the horizon is not yet known there.
       Random beats check the CQF steering against the model's history of
       gate 2. The registers are checked for reset values, refusals (idle
       slopes above 75 %, short cycles and intervals, arm and writes while
       pending, writes to the operational list), read back and the 64-bit
       capture, the overrun counters for zero, and a step while a change is
       pending for the interrupt and the error counter. A directed hold case
       follows the example of the Interface document (Guard band): a
       1,500-byte class 0 frame is cut by a 2,000 ns hold entry, and a
       1,000-byte class 1 frame waiting at the release must not start in the
       600 ns window that follows but in the next one, and not before
       ``held_rest``, which the testbench keeps up 200 ns into that window,
       has fallen. ``hold`` is compared with the model in every cycle.
       The reader model reports ``length_found`` for each copy of unknown
       length at a random point of its read, with its end in one case of
       ten, and the model trims the copy's part in the next cycle without
       a request. The run fails below 50 trims. A last case, after a core
       reset that clears the length copies the earlier cases left behind,
       keeps class 2 fed with 64 to 200-byte copies of unknown length and
       readers that take as long as the wire, and a 1,500-byte class 6
       frame must be selected in its 1,600 ns window. With the trim turned
       off the random phase failed at cycle 2,273. With the trim turned off
       in both the design and the model, the directed case failed because
       the class 6 frame was never selected in its window. In the transmit reset case below, ``tx_active`` falls in
       the cycle after a selection, and that copy must be in the model's
       ``B``.
       A transmit reset case keeps ``tx_active`` low from 100 ns before a
       cycle of a list with a 4,000 ns window to 2,200 ns into it, while
       class 0 frames of 1,500 bytes wait. Every selection is checked
       against the model, in which the discarded copies add nothing to
       ``B``, and the run fails below 30 discards or when no frame is
       selected in the 100 ns after the reset.
       A saturation case feeds class 2 with 1,500-byte copies that their
       readers discard as bad within a few cycles, until the backlog, which
       the model holds at 65,535 and compares with the design in every cycle,
       has taken three adds at that limit. A 1,500-byte class 6 frame then
       queued in a 30,000 ns window, which a wrapped backlog would let start
       at once, must wait for the backlog to drain and start as its next
       window opens.
   * - ``sched_tx_enable``
     - ``make unit-sched_tx_enable``
     - ``bf_sched`` with a shaped class 2 (idle slope 3,277) and an unshaped
       class 1 of 200-byte frames on port 0, with the rules of Transmit
       enable as the expected values. The first selection must come in the
       65th cycle out of reset. Two stops, of 700 cycles and of one cycle,
       are made while class 2 has negative credit and the backlog is not
       empty. No selection may come from ``w`` to ``w + 63``, one must come
       in ``w + 64``, the backlog, the class 2 credit and the overrun and
       sending counters of class 1 must stay exactly as they were in ``w``
       through ``w + 64``, and in the next cycle the
       backlog must take 4 bytes off and add ``S + 24`` of the frame selected
       and the credit rise by 32 times the idle slope. A write of 1 while
       the port runs must not stop it.
   * - ``sched_gcl_staging``
     - ``make unit-sched_gcl_staging``
     - Gate list entries of all eight ports written word by word with the
       ports taking turns at random, 16 entries per port in six rounds, with
       extra word 0 writes in between, and every entry read back against a
       model of one staged word 0 per port. A directed case first writes
       entries of ports 2 and 5 interleaved as two drivers would. The test
       fails if fewer than 100 word 1 writes follow a word 0 of another port.
       At the end ports 2 and 5 are armed with base times whose high words
       differ, and their change times are read low, low, high, high.
   * - ``sched_select``
     - ``make unit-sched_select``
     - 40,000 cycles of random heads, reader idle bits, express class sets and
       preemption states at all nine destinations, against a model of strict
       priority, the express and preemptable split, the reader-idle rule and
       the two cycles without a request after a takeover that moves a class.
       Each port context keeps a count of frames handed on that drain at
       random times, which drives ``tx_idle``, and the model takes a change
       over only with both contexts idle and stops requests while it waits.
       The run fails if fewer than 20 express requests are made while a
       change waits, or if a change waits more than 2,000 cycles.
       Every class is picked on each context it can use. The same run sends
       random frame and management beats through the pipeline stage and
       checks the 7-cycle latency, the class map, the eligibility time and
       that dropped frames and management beats pass unchanged. The class
       map registers are checked for their reset value, read back and
       refused writes. Halfway through, a core reset in mid-traffic is
       followed by a map read in the first cycle after it, and the model
       lets no port select in its first 64 cycles out of the reset.

Limits of the tests:

* ``sched_gate`` does not cover a hold advance at a cycle end that is then
  extended.
* ``sched_port`` does not pin the first-fragment size of the guard band,
  because the horizon is rarely within those few bytes of a waiting frame.
  With the earlier rows, a planted change of the 72-byte first fragment to
  64 bytes, or of the split to 125 bytes, was not caught.
* No unit test makes an overrun counter count. The unit tests read the
  counters as zero, and only ``make top-sched_overrun_trim``, with the PHC
  at 3.5 ns a cycle, counts one.
* No test steps the PHC while CQF frames are in flight.
* The hold case of ``sched_port`` is one directed list. It does not vary the
  point of the cut, the advances or ``addFragSize``, and no unit test
  measures how late an express frame starts behind a preemptable mPacket.
  ``sched_port`` checks the express guard band bytes against the rule, and
  the wait that the rule covers is argued from the cut rule of the MAC, not
  measured.
* Copies of a frame that has ended bad are discarded at dequeue by the
  reader but count in the backlog, because the scheduler does not know the
  outcome when it selects them. A long run of such copies of long frames,
  for example cut-through frames that queued behind a closed gate and then
  ended bad, can add about 1,500 bytes every few cycles. Only the
  saturation case of ``sched_port`` makes this happen.
* The checker covers backlog saturation but does not assert against it,
  because a run of copies discarded as bad (above) can reach it.
* Near the limit two sums still wrap, which no test reaches. The span of a
  frame selected within about 1,550 bytes of 65,535 (its backlog plus its
  guard band or wire bytes, for the overrun counter and the shaper) is
  formed in 16 bits and comes out short. When both parts together pass
  65,535, the sum saturates while the parts do not, and the checker's sum
  assertion fires. ``sched_port`` saturates the express part alone.
* ``held_rest`` is driven by the testbench in ``sched_port``. The MAC side
  is checked in ``make unit-mac_hold``, and the two together only in the
  top-level tests.

Not built yet
-------------

* The scheduler sends no counter events except ``CNT_ATS_DISCARD``. Its
  other counters live in its own window.
* The request of ``bf_sched`` is still combinational from three unit
  inputs: ``head_valid`` (a register in ``bf_qm``), ``reader_idle`` (a
  register in ``bf_buf``) and ``held_rest`` (a synchronizer register in
  ``bf_mac``). The whole path from those registers through the selection
  into ``bf_qm`` is short, but timing unit by unit (Synthesis and timing,
  section Flow) gives a path from a unit input to a unit output no budget,
  so these paths fail there. Taking them out needs a registered copy of
  each input, which costs a cycle of reader turnaround and of
  ``held_rest``, or the next idle state from the reader. The layout block
  ``bf_sched_port`` has no such path.
