bf_psfp
=======

``bf_psfp`` is the stream policing stage of the ingress pipeline. It holds one
stream filter per stream handle, the 1,024 flow meters and the 32 stream
gates, and decides for every frame with a stream handle whether it passes,
with which internal priority and color, or why it is dropped. The checks and
their arithmetic are given in the Interface document, section Stream
policing.

Operation
---------

A beat enters in cycle 0 and leaves ``beat_out`` in cycle 7, every time, and
the stage never stalls. Two table RAMs are read and written in a fixed
pattern:

.. list-table::
   :header-rows: 1

   * - cycle
     - step
   * - 0
     - read the filter of the handle (or of the management index), read the
       views of all stream gates at the frame's capture tick
   * - 1
     - take what the capture tick saw at every stream gate, filter, gate and
       known-length SDU decision, read the meter named by the filter, start a
       stream gate list command
   * - 2
     - write the filter when it changed, take the meter entry and the
       elapsed ticks dt
   * - 3
     - refill multiplies CIR x dt and EIR x dt, each as two 18 x 14 products
   * - 4
     - add the partial products and limit them to the bucket sizes
   * - 5
     - bucket sums (stage X)
   * - 6
     - color and new buckets (stage Y)
   * - 7
     - beat out, meter write, counter events

The capture tick of a frame (``frame.cap.tick``) is its arrival tick. For a
port frame ``bf_parse`` has already added the receive capture delay (bf_parse
unit document, Stream identification), so the tick is that of the core cycle
of the start character. The stream gate views are read and the meter's t is
taken at that tick without a further correction.

A management beat of ``TBL_FILTER`` uses cycles 0 to 2 and one of
``TBL_METER`` uses cycles 1 to 7, so both are answered in cycle 7. A meter
write takes the local tick of cycle 1 as its last tick. Beats of
other tables pass untouched. An index beyond ``STREAMS`` answers with
``error``.

The frame fields that leave the stage are ``drop`` and ``dest`` (cleared
when dropped), ``prio`` (IPV or override), ``sdu_check`` and ``max_sdu`` for a
frame of unknown length, ``yellow`` for a frame that the meter passed
yellow, and ``ats_valid`` with ``ats`` when the filter names an ATS scheduler.
``yellow`` travels with the descriptor and the queue entry to the egress
edit, which sets DEI in a tagged copy.

Stream gates
------------

``bf_psfp_gates`` holds the 32 stream gates. An entry carries 37 state bits
(open, the IPV with its valid bit and the 32-bit octet budget) and its
interval, so the IPV and the budget swap with the lists like the gate state
does. The gates share one list engine, built from five modules:

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``bf_psfp_gate_state``
     - per gate: the entry shown, the prefetched next entry and its time,
       the pending change with its time, bound and entry 0, the cycle time
       and length taken and in force, and the compares against the
       look-ahead PHC
   * - ``bf_psfp_gate_parameters``
     - shared: the administrative base time, cycle time, extension and
       length of every gate, and the parameters taken at the arm, in RAMs
   * - ``bf_psfp_gate_planner``
     - shared: the next entry of one gate per cycle, in seven stages, with
       the plan RAM and the planner's copy of the lists
   * - ``bf_psfp_gate_sequencer``
     - shared: change times and restart times, one gate at a time, with a
       remainder unit for each kind of job
   * - ``bf_psfp_gate_remainder``
     - the next cycle start of a list at or after a time, two quotient bits
       per cycle

Beside the engine we keep the views of all gates by tick (Views by tick
below). In cycle 0 the entering beat's capture tick addresses the view RAM,
and in cycle 1 the filter's gate is selected from the views read and the
octets left are compared with L. The octets left are reloaded from the
shown states in the cycle after an entry starts, and a passing frame takes
L in the cycle of its check. The entry tick is needed beside the views
because a one-entry list, or a cycle shorter than entry 0, restarts its
entry without any change of state or index. A frame captured before the
entry tick is not charged.

Per-gate state
~~~~~~~~~~~~~~

Every gate compares two times every cycle against the look-ahead PHC, the
time of its prefetched next entry and the change time of its pending
configuration change, with the split compare of the transmission gates:
high equality and low order in one cycle, the combination in the next. The
high order needs no compare of its own. Between steps the high word of the
PHC only counts up, so each of the two times has an ahead flag, set when
the time is written if its high word is ahead of the PHC (one compare
shared by all gates) and cleared when the high words are equal. A step drops
both times, and they are written again with new flags. The look-ahead leads
``phc_ns`` by four cycles, and the hit shows in the output register two
cycles after the compare, so a change lands in the first cycle at or after
its time without any shared logic in its path. A third compare, of the next
entry against the extension bound, decides whether a cycle start is shown
or waits for the change. The rules are those of the transmission gates:

* A change hit flips the bank of the gate (lists and parameters), takes the
  cycle time and length sampled at the arm, shows entry 0 of the new list
  (kept since the change time was found) and drops the prefetched entry.
* A next-entry hit shows the entry, unless it is a cycle start at or after
  the bound while a change is pending, in which case the entry is dropped
  and the last entry stays until the change.
* A step drops the prefetched entry and holds the state until the planner
  brings entry 0 at the restart time.

Each of these events asks the planner for the entry after the one shown.

Planner
~~~~~~~

The planner keeps one request bit per gate and issues the lowest gate that
has a request and no plan in flight, one per cycle. A gate has at most one
plan in flight, so the plan RAM needs no forwarding. The plan RAM holds, per
gate, the start of the entry after the one prefetched, its index, and the
end of the cycle it lies in. A plan runs through these stages:

.. list-table::
   :header-rows: 1

   * - stage
     - step
   * - 0
     - issue, read the plan RAM
   * - 1
     - gate parameters; for a change, the low halves of C + I(0) and
       C + cycle time
   * - 2
     - high halves
   * - 3
     - first compare of the following start against the cycle end
   * - 4
     - cycle start or entry, read the list
   * - 5
     - new cycle end, low half of the start of the entry after it
   * - 6
     - high half, the gate gets its next entry, the plan RAM is written

A restart after a step enters as a plan whose following start and cycle
end are both the restart time, so it comes out as entry 0 at that time. A
restart for a gate that has taken its change since the step is dropped. A
gate that is flushed while its plan is in flight (a change, a step or an
extended cycle) marks the plan stale, and a stale plan writes neither the
gate nor the plan RAM.

The refill bound follows from the stages. A change shows in cycle n, the
request is seen in n - 1, up to 38 other plans go first (31 gates, the
restart, and six cycles for a stale plan of the same gate), and the entry
reaches the gate after six stages, so it can show from cycle n + 48 on. An
entry of 160 ns spans at least 49 cycles. ``bf_psfp_gate_planner_chk``
asserts that every refill arrives within 48 cycles of the change before
it.

Sequencer
~~~~~~~~~

The sequencer has a request bit per gate for change jobs and one for
restart jobs, each served lowest gate first by its own remainder unit. Both
kinds read the parameter rows through one port, the change job first. A
change job reads the arm time, base time and cycle time of the armed list
when it starts, and the extension of the running list (zero before the
first change) while its remainder runs. A gate armed in the cycle before is
not picked, because its parameter row is written in that cycle. A change
job takes 47 cycles (48 when a host list read comes first): the remainder,
the bound max(C - extension, T0) and a read of entry 0 of the
administrative list. A restart job takes about 43 cycles with its parameter
read, which waits a cycle when a change job reads. So 32 jobs of either
kind end within 1,536 cycles, well before T0 or T1, and
``bf_psfp_gate_sequencer_chk`` asserts that every job ends before the time
it found. A step drops every job and asks again for every running gate
(restart) and every pending one (change, from the step time).

Parameters
~~~~~~~~~~

``bf_psfp_gate_parameters`` keeps the administrative base time, cycle
time, extension and length of all gates in one RAM row per gate. The host
writes a field with a read of the row in the cycle of the request and the
merged write in the next, and a host read takes the field from the row
read. Register requests of the window come at most every other cycle
(``bf_psfp`` acknowledges each in the next cycle), so the next request
always sees the write, and ``bf_psfp_gates_chk`` asserts that spacing. The RAM holds no reset value, so a bit per field and
gate marks the fields written since reset, and the others read as zero. Two
bits per gate tell whether the length and the cycle time are within their
limits, which the arm checks in the cycle of the request.

One cycle after the arm, the administrative row and the PHC of the arm are
written to the parameter row (2 g + bank) of the list that is not in force,
and the state module takes the cycle time and length. When the change comes
into force the gate flips its bank bit, which selects its list in the list
RAMs as well, so nothing is copied at a change, also when all 32 gates
change in one cycle. The parameter rows have two copies, one for the
sequencer (arm time, base time, cycle time, extension) and one for host
register reads (base time, cycle time). The operational values read as zero
until the first change of the gate. The planner reads the cycle time and
length in force from registers of the state module, because it takes one
gate in every cycle.

RAMs
~~~~

.. list-table::
   :header-rows: 1

   * - RAM
     - depth x width
     - read by
   * - lists, planner copy
     - 1,024 x 69
     - planner stage 4
   * - lists, second copy
     - 1,024 x 69
     - host list reads, then change jobs
   * - plan
     - 32 x 133
     - planner stage 0
   * - views by tick
     - 1,024 x 192
     - every beat in cycle 0
   * - administrative parameters
     - 32 x 133
     - host register requests and arms
   * - parameter rows, sequencer copy
     - 64 x 192
     - change and restart jobs
   * - parameter rows, host copy
     - 64 x 96
     - host register reads

Both list copies take every list write. The index is
32 g + 16 bank + e, and the administrative list of a gate is the bank that
is not in force.

A list write goes to both copies in cycle 1. A list read is answered from
the second copy one or two cycles later, because only a change job of the
sequencer can be ahead of it, and the answer waits for cycle 7. Only one
read can be outstanding, which ``bf_csr`` guarantees by sending one table
command at a time. A read still waiting in cycle 6 would be answered with
error.

Views by tick
~~~~~~~~~~~~~

A gate's view is what a frame sees of it: running, open, IPV valid and IPV
(6 bits, with the IPV cleared when it is not valid). In every cycle the
views of all 32 gates are written to the view RAM at the low 10 bits of the
present tick, and an entering beat reads the row of its capture tick in
cycle 0. Running is taken one cycle late, because the engine raises it one
cycle before its states show the new list. A row keeps the views of its
tick until the tick 1,024 later overwrites it, so a frame captured 1 to
1,023 ticks back reads exactly the views of its capture tick, however many
changes came since. The write pipeline of the RAM wrapper answers reads of
the two newest rows. A capture in the present cycle, which only a unit
testbench can make, takes the views being written. After reset a count of
the rows written keeps frames from reading rows older than the reset.

A capture farther back is judged by the last change of its gate. For every
gate we keep the low 16 bits of the tick of its last change (the first
cycle whose view differs from the cycle before), an old flag and the view
before that change. In cycle 0 each gate compares the capture tick with its
last change. A capture at or after it, or an old change, gives the present
view, and otherwise the frame gets the view before the change. An age sweep
visits one gate per cycle and sets the old flag once the change is
2\ :sup:`14` ticks old, so a change that is not old is less than
2\ :sup:`14` + 32 ticks old and the 16-bit difference to a capture less
than 2\ :sup:`14` ticks back has the right sign. A capture more than
2\ :sup:`14` ticks back gets the view before the change unless the change
is old. After reset every gate holds an old change with the not-running
view on both sides, so until its first configuration change every frame
sees the admin state.

The window is 1,024 ticks (3.28 µs), because a frame of up to 2,000 bytes
reaches the stage well within it. A 1,518-byte frame alone takes 1.22 µs on
the wire from its start character. ``bf_psfp_gates_chk`` keeps its own
record of the views of every tick and of the last change of each gate, and
asserts for every checked frame captured less than 2\ :sup:`14` ticks back
that the views taken agree with it. The views replace a history of the last
12 changes of each gate, which needed 8,832 flops and 384 16-bit
subtractions in cycle 0 and was exact only up to 11 changes between capture
and check. ``make unit-psfp_gate`` sends 1,518-byte frames to a gate with
five 200 ns entries at every capture phase of its 1,000 ns cycle, and checks
each against its model of the gate at the capture tick after waits of 25,
402, 431, 460, 618 and 800 ticks, the last with 12 or more changes between
capture and check. After a wait of 1,500 ticks it checks each frame against
the view before the last change. It also checks frames captured within the
window and beyond it more than 70,000 ticks after the last change of a
gate, past the wrap of the 16-bit ticks.

Area of the stream gates
~~~~~~~~~~~~~~~~~~~~~~~~

``make psfp-stat`` estimates ``bf_psfp`` at full size with a generic Yosys
run, which reads the unit with slang, builds the RAMs over 4,096 bits from
register file tiles and leaves the tiles as black boxes. It counts generic
cells once flattened (``syn/psfp_stat.ys``) and once per module
(``syn/psfp_stat_units.ys``). Synthesis and timing, section Estimate of the
stream gates, lists the results of the designs so far. The flattened run
also served for the design with one ``bf_gate_engine`` per gate (with
``-f rtl/sched/sched.f`` added to its file list).

The shared engine first kept a history of 12 changes per gate and every
parameter of every gate in registers, and came to 242,376 generic cells.
The per-module run shows where they were: 117,141 in ``bf_psfp_gates``
itself, most of it the history with its 384 subtractions in cycle 0 and the
read multiplexers of the 32 gates' registers, 56,480 in
``bf_psfp_gate_state`` and 24,293 in the sequencer with its arm time RAM,
most of that the multiplexers of the taken and operational parameters of
32 gates. The views by tick and the parameter RAMs remove all three. What
remains per gate is what the compares and an exact change need: the time
and states of the next entry, the change time, bound and entry 0 of a
pending change, the cycle time and length taken and in force (read by the
planner one gate per cycle), the entry shown, and the three compares, which
are now the largest part of ``bf_psfp_gate_state``. The two compares against
the PHC take their high order from a flag (Per-gate state), and the entry
shown is taken straight from the next entry or entry 0 of the change one
cycle after the event, without a copy of the states in between.

The largest part left outside the compares is the planner's selection of
the change time, entry 0's interval and the cycle time and length of one
gate out of 32 in stage 1 (about 130 bits). A change record in a RAM,
written by the sequencer at the end of a change job with C + I(0) and
C + cycle time already summed, and the cycle time and length carried in
the plan RAM would remove those multiplexers and the per-gate registers of
cycle time and length. That is not done.

The full-size ``make synth`` of the design with one engine per gate gave
``bf_psfp`` 1,349,319 standard cells, of which the 32 engines with their
executors took 1,190,240. The flow keeps the hierarchy and maps without
ABC, so its count runs well above the generic estimate. The shared engine
with views by tick, measured the same way with
``make synth SYNTH_UNIT=bf_psfp``, comes to 166,572 standard cells, of
which 140,215 are in ``bf_psfp_gates``, so ``bf_psfp`` misses its target of
150,000 standard cells by 16,572 (Synthesis and timing, section Estimate of
the stream gates).

Meter arithmetic
----------------

Token amounts are held in units of 2\ :sup:`-14` bytes. The buckets are 29
bits wide because the burst sizes are 15 bits, so every sum below fits a
32-bit adder. The refill amounts are limited before the bucket stage:
CIR x dt to C + E and EIR x dt to E. This changes no result, because a refill
that large fills both buckets anyway, and it keeps the sums within 32 bits.

The loop from one frame's bucket result to the next frame of the same meter
is two cycles (X and Y), which is the beat spacing. Stage X forms every sum
that the decision can need: Tc + a, Tc + a - C, Tc + a - L, Te + b,
Te + b + (Tc + a - C), and those two excess sums minus L and minus E. Stage Y
only looks at signs and selects, so for example the new committed bucket is
C - L, Tc + a - L, C or Tc + a.

Forwarding
----------

The meter RAM is written in cycle 7 and read in cycle 1, so an operation
reads the RAM before the six operations ahead of it have written it. Every
operation that writes a meter (a frame that reaches it, a table write, a
refresh) carries its new entry down a history of registers until the RAM
holds it. In cycle 2 an operation takes the configuration and last tick of
the newest operation ahead of it on the same meter, and in stage X it takes
that operation's buckets, which are two or more cycles old by then. Frames
of one meter two cycles apart therefore see each other's results exactly as
if they had been metered one at a time.

The filter RAM works the same way with its own forwarding from cycles 2 and 3,
as before: an oversize frame that blocks its filter is followed by a late
event or a frame of the same handle that already sees it blocked.

Refresh
-------

The last tick is 32 bits wide and wraps every 13.7 s. To keep dt
unambiguous, we refresh one meter every 256 ticks in a cycle in which no beat
reads the meter RAM. A refresh whose meter has been idle for 2\ :sup:`29`
ticks or more sets its last tick to the current tick minus 2\ :sup:`29`,
which changes no later result because dt is limited to 2\ :sup:`28`. It
writes nothing when an operation of the same meter is ahead of it in the
pipeline. Every meter is visited within 2\ :sup:`18` ticks at full size.

Counters
--------

The stage has two counter sources. ``cnt`` carries the outcome of each frame
(``CNT_STREAM_PASS``, ``_FILTER``, ``_GATE``, ``_SDU``, ``_METER``) and late
SDU events, and ``cnt_color`` carries ``CNT_STREAM_YELLOW``. Late SDU events
take cycles without a beat and travel the same eight cycles, so every event
lands in its own cycle.

Registers
---------

The window holds ``PSFP_STATUS`` and the registers of the 32 stream gates
(Interface document, Register map, section Stream filters). A register
access to offsets from 0x1000 up goes to ``bf_psfp_gates`` and is answered
in the cycle after the request like ``PSFP_STATUS``. The entry layouts of
the filter, meter and stream gate tables are in the Interface document,
section Table access.

Every bit of ``SGATE_STATUS`` is of one cycle. The engine raises running and
clears pending one cycle before it shows the states of a change, so the
register reads the registered copy of running that the views use, and
keeps pending set until the cycle that shows the new states.

Initialization
--------------

After reset the stage clears one filter and one meter per cycle and holds
``init_busy`` until all ``STREAMS`` entries are done. During the sweep every
filter counts as invalid, frames pass unchanged, table commands get
``error`` and late events are counted without blocking anything. A cleared
meter has zero rates and bursts, so software must write a meter before a
filter enables it.

Verification
------------

.. list-table::
   :header-rows: 1

   * - test
     - make target
     - what is checked
   * - ``psfp_sdu``
     - ``make unit-psfp_sdu``
     - filters, known and late SDU checks, table reads and writes, forwarding
       of filter writes, against the testbench's own filter model
   * - ``psfp_gate``
     - ``make unit-psfp_gate``
     - nine gates against a model of the stream gate rules on a PHC of 3.2
       ns per cycle: admin state before the first change, open and closed
       entries, IPV, octet budgets with and without their latch, the budget
       of a one-entry list restarting in every cycle, closed due
       to invalid receive, clearing the latches and the interrupt, frames
       captured before one or two changes and checked after them, 200 ns
       entries at every capture phase with waits up to 1,500 ticks, a change
       older than the 16-bit tick wrap, refused list writes and
       configuration changes, list reads of both lists, per-gate drop counts
       and their clear. Random frames are kept 40 ns clear of every change.
       Then, after a reset, all 32 gates with 160 ns entries changing in the
       same cycles, the change time read back within 1,536 cycles of its
       arm, a change of every running list (cut inside a cycle at
       half the gates, an extended cycle at the other half), a forward step
       with changes pending at a quarter of the gates, landing before the
       restart at some and after it at others, and a backward step, with
       every gate's state compared against the model in every cycle.
   * - ``psfp_gates_all``
     - ``make unit-psfp_gates_all``
     - ``bf_psfp_gates`` alone at full size against the stream gate list
       model: all 32 gates on entries of the shortest interval, changing in
       the same core cycles, with frames at every capture phase, a list
       change with cycle time extension and one that cuts a cycle short,
       changes of gates armed a few cycles apart or while another gate is
       planned, a backward and a forward phase step, refused entries and
       changes, list reads of both lists and every gate register.
   * - ``psfp_meter``
     - ``make unit-psfp_meter``
     - meters against an independent model of the Interface rules: bucket
       limits and coupling, color-aware yellow input, drop on yellow, mark
       all frames red and its clear, unknown length charged the maximum SDU,
       frames of one meter two cycles apart, refresh across a tick wrap,
       table reads and writes, every counter event
   * - ``psfp_reset_outputs``
     - ``make unit-psfp_reset_outputs``
     - ``bf_psfp_gate_state``, ``bf_psfp_gate_sequencer``,
       ``bf_psfp_gate_planner``, ``bf_psfp_gates`` (2 gates of 16 entries)
       and ``bf_psfp_meter`` (64 meters), the sizes of the layout blocks,
       each in eight copies from their own random initial state. As in the
       gate-level reset check, every input other than the clock and the
       reset stays 0 and the reset is released after 16 cycles. For the
       next 256 cycles every output must agree between the copies, because
       an output that differs depends on state that reset leaves alone.
       Note that with ``sweep`` at 0 the meter RAM is never cleared, so the
       first refresh (about 262 cycles after reset) shows a random word on
       ``result_data``, after the window.
