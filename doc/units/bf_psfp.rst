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
     - read the filter of the handle (or of the management index), compare
       the frame's capture tick with every change kept by every stream gate
   * - 1
     - pick what the capture tick saw at every stream gate, filter, gate and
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
does. The gates share one list engine, built from four modules:

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``bf_psfp_gate_state``
     - per gate: the entry shown, the prefetched next entry and its time,
       the pending change with its time, bound and entry 0, the taken and
       operational parameters, and the compares against the look-ahead PHC
   * - ``bf_psfp_gate_planner``
     - shared: the next entry of one gate per cycle, in seven stages, with
       the plan RAM and the planner's copy of the lists
   * - ``bf_psfp_gate_sequencer``
     - shared: change times and restart times, one gate at a time, with a
       remainder unit for each kind of job
   * - ``bf_psfp_gate_remainder``
     - the next cycle start of a list at or after a time, two quotient bits
       per cycle

Beside the engine we keep a change history. In cycle 0 the entering beat's
capture tick is compared with every change of every gate, and in cycle 1
each gate picks the change that the capture tick saw while the filter is
read, and the filter's gate is selected and the octets left are compared
with L. The octets left are reloaded from the shown states when the entry
tick moves, and a passing frame takes L in the cycle of its check. The
entry tick is needed beside the history because a one-entry list, or a
cycle shorter than entry 0, restarts its entry without any change of state
or index. A frame captured before the entry tick is not charged.

Per-gate state
~~~~~~~~~~~~~~

Every gate compares two times every cycle against the look-ahead PHC, the
time of its prefetched next entry and the change time of its pending
configuration change, with the split compare of the transmission gates:
high order, high equality and low order in one cycle, the combination in
the next. The look-ahead leads ``phc_ns`` by four cycles, and the hit
shows in the output register two cycles after the compare, so a change
lands in the first cycle at or after its time without any shared logic in
its path. A third compare, of the next entry against the extension bound,
decides whether a cycle start is shown or waits for the change. The rules
are those of the transmission gates:

* A change hit swaps the banks, takes the parameters sampled at the arm,
  shows entry 0 of the new list (kept since the change time was found) and
  drops the prefetched entry.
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
restart jobs, each served lowest gate first by its own remainder unit. An
arm stores the present PHC in a 32-entry RAM, and the job reads it when it
starts. A change job takes 47 cycles (48 when a host list read comes
first): the remainder, the bound max(C - extension, T0) with the extension
of the running list, and a read of entry 0 of the administrative list. A
restart job takes about 42 cycles. So 32 jobs of either kind end within
1,536 cycles, well before T0 or T1, and
``bf_psfp_gate_sequencer_chk`` asserts that every job ends before the time
it found. A step drops every job and asks again for every running gate
(restart) and every pending one (change, from the step time).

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
   * - arm times
     - 32 x 64
     - change jobs

Both list copies take every list write. The index is
32 g + 16 bank + e, and the administrative list of a gate is the bank that
is not in force.

Change history
~~~~~~~~~~~~~~

A gate's history holds its last 12 changes, newest first. A change record
has the view a frame gets (running, open, IPV valid and IPV, 6 bits), the
low 16 bits of the tick of the first cycle that showed it, and an old flag.
When the view the engine shows differs from the newest record, the records
shift by one and the new view goes in front with the present tick. The
octet budget is not part of the view, so an entry that differs from the one
before only in its budget is no change. Running is taken one cycle late
because the engine raises it one cycle before its states show the new list.
After reset every record holds the not-running view and is old, so until
the first configuration change every frame sees the admin state.

The lookup takes, for every gate, the newest record that is old or whose
tick is at or before the capture tick (the sign of the 16-bit difference).
When no record qualifies, or the frame's capture is 2\ :sup:`14` ticks or
more in the past, the oldest record is used.

The lookup is split over two cycles, because the 384 subtractions, the
choice of the newest qualifying record and the gate select do not fit one
core cycle behind the capture tick at the unit's input. In cycle 0 we only
compute one bit per record (old, or at or before the capture) and register
it with the oldest record's view and the sign of the capture tick minus the
entry tick. The history can take in a change at the same edge. The
registered bits are then shifted the same way as the records, and the bit
of the new record in front is the sign of the capture tick minus the
present tick, so each bit still belongs to its record in cycle 1. The
oldest record registered in cycle 0 stands in when no bit is set, also when
the shift has just dropped it. For a capture tick before the present one,
which every frame in the pipeline has, the result is the same as a lookup of
the whole history in cycle 0, and ``bf_psfp_gates_chk`` asserts that for
every checked frame by doing that lookup itself. A capture in the present
cycle (which only a unit testbench can make) also sees a change recorded at
that edge. In cycle 1 each gate picks the newest record with
its bit set, which takes only flops as inputs and runs beside the filter
read, so the gate select behind the filter's gate number is no longer than
before. An age sweep visits one gate
per cycle and sets the old flag of every record that is 2\ :sup:`14` ticks
or older. A record that is not old is therefore less than
2\ :sup:`14` + 32 ticks old, and a frame that is looked up is less than
2\ :sup:`14` ticks old, so the two are less than 2\ :sup:`15` ticks apart
and the 16-bit difference has the right sign. An old record lies before
every frame that is looked up. The flag also means that a gate that has not
changed for longer than the tick wraps keeps its present state. With the
one-change history it had before, a gate unchanged for 2\ :sup:`31` ticks
(6.9 s) would have judged frames by the state before its last change.

Twelve records are enough for 200 ns entries. A change is shown at most 3.2
ns after its time, so changes of 200 ns entries are at least 196.8 ns apart,
and a frame checked within 2.0 µs of its capture has at most 11 changes
after its capture, which leaves the record at or before the capture in the
history. A 1,518-byte frame alone takes 1.22 µs on the wire from its start
character. The history adds 32 x 12 x 23 = 8,832 flops, 384 16-bit
subtractions in the cycle-0 compare and 12 in the age sweep. The split
lookup registers 737 bits between its two cycles, against the 192 bits of
gate results that the lookup in one cycle registered. ``make
unit-psfp_gate`` sends 1,518-byte frames to a gate with five 200 ns entries,
at every capture phase of its 1,000 ns cycle and with waits of 25, 402, 431,
460 and 618 ticks before the check, and checks each against its model of the
gate at the capture tick. Waits of 800 and 1,500 ticks pass 12 or more
changes, and there the model takes the oldest of the 12 changes kept at the
lookup. It also checks frames more than 70,000 ticks after the last change
of a gate, past the wrap of the 16-bit ticks.

A list write goes to both copies in cycle 1. A list read is answered from
the second copy one or two cycles later, because only a change job of the
sequencer can be ahead of it, and the answer waits for cycle 7. Only one
read can be outstanding, which ``bf_csr`` guarantees by sending one table
command at a time. A read still waiting in cycle 6 would be answered with
error.

Area of the stream gates
~~~~~~~~~~~~~~~~~~~~~~~~

We estimate ``bf_psfp`` at full size with a generic Yosys run
(``yosys -s syn/psfp_stat.ys`` from the repository root), which reads the
unit with slang, builds the RAMs over 4,096 bits from register file tiles
and leaves the tiles as black boxes, flattens and counts generic cells. The
same script ran on the design with one ``bf_gate_engine`` per gate (with
``-f rtl/sched/sched.f`` added to its file list) and on the shared engine:

.. list-table::
   :header-rows: 1

   * - design
     - generic cells
     - of which flip-flops
     - ``fakeregfile_128x64``
     - ``fakeregfile_32x46``
   * - one engine per gate
     - 591,707
     - 154,767
     - 32
     - 0
   * - shared engine
     - 242,376
     - 53,636
     - 64
     - 3

In the design with one engine per gate, the 32 ``fakeregfile_128x64`` tiles
are the filter and meter RAMs.

Runs of the same kind on the three engine modules alone (32 gates of 16
entries) give their share:

.. list-table::
   :header-rows: 1

   * - module
     - generic cells
     - of which flip-flops
   * - ``bf_psfp_gate_state``
     - 56,414
     - 22,178
   * - ``bf_psfp_gate_sequencer``
     - 26,868
     - 3,305
   * - ``bf_psfp_gate_planner``
     - 14,930
     - 1,809

The shared engine is therefore about 98,000 cells, and the rest of
``bf_psfp`` (the change history with its 384 subtractions, the gate check,
the registers of the 32 gates, the filters and the meters) about 144,000.
The unit misses its target of 150,000 cells. To reach it, the change
history would give way to a snapshot of the 32 gate views per receive
context at the frame's start, and the parameters that only the sequencer
reads (the ones taken at the arm and the operational extension) would move
into a RAM. Neither is done.

The full-size ``make synth`` of the design with one engine per gate gave
``bf_psfp`` 1,349,319 standard cells, of which the 32 engines with their
executors took 1,190,240. The flow keeps the hierarchy, so unused engine
outputs such as the guard band horizon were kept there, while the generic
run above removes them. ``make synth`` has not been run on the shared
engine.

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
