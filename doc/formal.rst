Formal proofs
=============

The first of the three invariants in the requirements, that every accepted
cell is freed exactly once, rests on two blocks: the reference-count pipeline
of ``bf_qm`` (``bf_qm_refcount``) decides when a frame is free, and the
allocator of ``bf_buf`` (``bf_buf_alloc``) takes the freed chain back and
hands its cells out again. We prove each block on its own with SymbiYosys, at
small sizes, inside a harness that plays its environment. The third
invariant, that no sequence number passes recovery twice within its history,
is proven on ``bf_frer`` in the same way (section Sequence recovery), and
that gate lists swap only at the change time on the gate list engine of
``bf_sched`` (section Gate list swap). The second invariant, that order is
kept per stream within a class, rests on the class queues of ``bf_qm``,
because every copy of a stream goes to the same class of a port and the
pipeline enqueues in arrival order (section Queue order).

Every harness lives in ``formal/`` as a top module ``bf_<block>_formal``
with immediate assertions, and ``formal/run.sh`` runs every task. ``make
formal`` calls it, and CI runs it. It fails unless every task ends in PASS,
every planted bug is caught and every unit test with the SVA checkers
passes. The runs go to ``build/formal/``, ``FORMAL_JOBS`` of them at a time
(4 unless set), the longest first, and the result lines come out in a fixed
order at the end.

How the harnesses work
----------------------

A harness drives the block's inputs from free variables and restricts them
with assumptions to what the real neighbours can do. Next to the block it
keeps a shadow of the state that the property talks about (a count per head,
an owner per cell), computed from the inputs it issued and never from the
block's own arithmetic. Some internal signals of the block are read by
hierarchical reference, to know when an update is written, or when a chain
is spliced and onto which list.

Three kinds of run are used:

* ``prove`` is k-induction (``smtbmc`` with bitwuzla, k = 2). It holds for
  every reachable state, so the result is unbounded. The harness then also
  asserts lemmas that tie the block's registers and RAMs to the shadow (for
  example, the count RAM word of a head, folded with every queued update of
  that head, equals its shadow count). Each lemma is checked like any other
  assertion, so a wrong lemma fails the run instead of weakening it.
* ``time`` is ``abc pdr``, also unbounded, for a property that counts
  cycles. Such counters are not inductive unless lemmas also bound the
  place of every head in the queues, which we have not written, so
  k-induction cannot take them.
* ``bmc`` checks every state up to the stated number of cycles after reset
  (``abc bmc3``).

``cover`` runs show that the hazards in question are reached at all, so that
no property passes only because its trigger never happens.

Reference-count pipeline
------------------------

The harness issues sets, writer releases and reader decrements as ``bf_qm``
and ``bf_buf`` do:

* A set names a head that is not live. Its value is the number of copies
  (up to 9) plus one when the writer still holds a reference.
* A writer release names a live head whose set carried a writer reference,
  once.
* A reader decrement names a live head (or one set in the same cycle) and
  takes one to all of its remaining copies. An offer is held until
  ``ref_ready`` takes it.
* Any of them may name the same head in the same cycle, and ``free_ready``
  is free.

Overflow of the update queue is excluded by assumption. The queue is sized
from the update rates in the ``bf_qm`` unit document (section Reference
counts), and the bound checker asserts it in simulation.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - free only at zero
     - A head offered on the free port is live, its shadow count is zero and
       no update of it is in flight.
   * - freed exactly once
     - A live head whose shadow count is zero and which has no update in
       flight is in the free queue exactly once. Any other head is not in
       it. A free clears the head, so a second free of it fails the first
       property.
   * - no update lost
     - When the pipeline writes the last update in flight for a head, the
       result equals the shadow count. This covers merging and forwarding,
       because a lost or doubled update changes the result.
   * - zero only at the last update
     - A count reaches zero only with the last update in flight of its head,
       and the free queue has room when the write stage pushes the head.
   * - freed in time
     - A head at zero reaches the free port within 4 x (queue depth + free
       queue depth + 2) cycles in which ``free_ready`` is high (40 here).

The bound follows the pipeline. With a full free queue each update ahead of
the last one of a head can take four such cycles, three in the pipeline and
one to leave the free queue, where the earlier two-stage pipeline took two.

The main size has 4 heads (``CELLS`` = 4), an update queue of 4, a reader
accept level of 2 and a free queue of 4. The free queue must hold at least
three so that the pipeline can pop in consecutive cycles and both forwarding
paths are reached, and a power of two keeps its pointers inside the array in
every state that induction starts from. The ``time`` run uses the smallest size at which updates still
merge and wait: 2 heads, sets of up to 2 copies, an update queue of 2, a
reader accept level of 1 and a free queue of 1, so the bound there is 20
cycles.

Allocator
---------

The harness stands in for the receive contexts, the frame status RAM and
``bf_qm``:

* Requests and urgency are free on all 17 contexts. A granted cell is held
  by the environment.
* The environment builds one frame at a time from held cells, one to three
  cells long, writing each link through the chain port, and then closes it
  with a status word whose length fits its cell count.
* Any closed frame may be offered for a free, once, and the offer is held
  until taken.
* The status RAM answers a read two cycles after ``status_grant``, through
  its read register and its output register. In a cycle without the grant
  the other reader of the port leaves unrelated data in the read register.

The contexts hold cells 0 to 33 from reset, and fresh cells start at 34.
Only the first few held cells are used (``IN_PLAY_HELD``), the rest stay with
their contexts. The main size has ``CELLS`` = 38 and ``IN_PLAY_HELD`` = 4,
which puts 8 cells in play (4 held, 4 fresh). The small size has ``CELLS`` =
36 and ``IN_PLAY_HELD`` = 2, so 4 cells are in play and the free lists are
reached a few cycles earlier, which lets the bounded run go deeper. Both use
a splice queue of 2.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - no double grant
     - A granted cell is in play and free (never used, or spliced and not
       granted since).
   * - free count exact
     - Unused cells plus both list counts equal the number of free cells in
       the shadow.
   * - cells in use exact
     - ``cells_in_use`` equals the cells in frames that are open, closed, or
       freed with their status not yet read.
   * - whole frame back
     - The status read and the splice each handle a freed frame exactly
       once, and the splice carries its tail and cell count.
   * - spliced in time
     - A freed frame is spliced within splice queue depth + 5 cycles that
       have the status read granted and no chain write (7 here).
   * - no stall
     - A request that waits two cycles while a free cell exists is granted
       in the second.

The case of the protocol model (Protocol models document, section Protocol
flaw found), a splice in the cycle in which the last cell of a list is
popped, is reached in the cover run, also with the other list empty. The
two-list allocator sends that splice to the list that is not popped.

Sequence recovery
-----------------

The harness drives ``bf_frer`` with two recovery instances (``STREAMS`` =
2) and plays the pipeline arbiter: a beat at most every other cycle, none
during the initialization sweep, each one a frame (with or without an
R-TAG), a table write of a recovery entry with free contents, or a timer
scan beat with free test and reset bits. The local tick, the grant of the
scan request and every register write are free, except that the history
length is set before the first beat and then kept. Sequence numbers, entry
contents and the tick are free in the ``prove`` run. The ``bmc`` and
``cover`` runs take sequence numbers, in frames and in written entries, from
three bands of sixteen (0xFFF0 to 0x000F around the wrap and 0x8000 to
0x800F) and the tick from its four lowest timer units, which keeps the wrap,
the whole window and rogue numbers in play at a depth the solver can reach.

``bf_frer_rec_shadow`` follows the decisions in the decide cycle. For each
instance it keeps the highest number passed since the instance was last
taken as new and a mask of the numbers passed below it, and it follows
writes and scans with the reset rule of the Interface document, using its
own record of the last pass time.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - no second pass
     - A frame that is passed and not taken as new has a number that has not
       been passed within the history length below the highest number passed
       (within 1 for the match algorithm) since the instance was last taken
       as new.
   * - new only after a reset
     - A frame is taken as new only when the last write of its instance set
       take any, or the instance has timed out by the shadow's record, or a
       scan found it timed out.

The forwarding paths are inside the run: two beats two or three cycles
apart on one instance read the RAM before the first one is written.

The ``prove`` run adds lemmas that tie the newest entry of each instance
(the RAM word, or the write stage when it is about to replace it) to the
shadow: enable and algorithm always, take any while enabled, and, while the
instance is not taking any, its recovery number, its last pass time and every
history bit below the history length that the shadow has seen. Two more
lemmas say that nothing is enabled before the first beat and that the sweep
has cleared the entries below its address. With these, k-induction closes at
k = 4, which covers the two stages between the RAM read and the decision.

Gate list swap
--------------

The harness drives ``bf_gate_engine`` at 2 entries and 2 gates with a free
time base: the look-ahead PHC, the PHC and ``step`` take any value in every
cycle, so rate trims, steps and sets of any size are included. Arms and
list writes are free within what the register window allows (no arm or
administrative write while a change is pending, a cycle time of at least
128 ns, a list length of 1 to 2, intervals of at least 64 ns). The harness
keeps the last six cycles of the look-ahead, the change time, the pending
state with a known change time, steps and swaps. A swap is a change of the
engine's bank bit, which is what makes the administrative list operational.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - swap not early
     - A swap made at the end of cycle k follows a compare in cycle k-2 in
       which the change was pending with a known change time and the
       look-ahead was at or past it, and the change time has not moved
       since.
   * - swap not late
     - When a pending change has a known change time and the look-ahead is
       at or past it in cycle k-2, the swap is made by the end of cycle k,
       unless a step or set came within the six cycles before.

The look-ahead is four cycles ahead of ``phc_ns``, so together the two
properties put the swap at the first cycle whose PHC is at or after the
change time. The ``prove`` run needs four lemmas: the change time is only
written while it is marked not valid, a restart is started from idle, and a
compare, a hit or a change time computation belongs to a pending change.

Queue order
-----------

The harness drives one ``bf_qm_slice`` with 4 queue entries and a payload of
3 bits. One class is watched, chosen freely at reset and then kept, and one
other class shares the RAM ports and the entry pool with it. Descriptors come
at most every other cycle, as from the pipeline, with free class (of the two),
charge, thresholds and shared room, so admission refuses some of them. The
scheduler pops any class that shows a head, in any cycle. Every copy admitted
to the watched class carries the count of copies admitted to it before, as
its payload.

.. list-table::
   :header-rows: 1

   * - property
     - statement
   * - in order, each once
     - The n-th copy popped from the watched class is the n-th admitted to it,
       both at the head when it is popped and at ``out_payload`` a cycle later.
   * - none held back
     - The class shows a head two cycles after its last admission or pop
       whenever it holds a copy, and it never holds more than the pool.

A lost, doubled or reordered copy changes the payload sequence, so the first
property catches all three. The run is bounded at 16 cycles (``bmc``), which
reaches a fifth copy through an entry that was released and taken again, a
list of three behind the head, and a pop in the cycle in which the list is
appended. The ``cover`` run shows those cases. An unbounded run with ``abc
pdr``, on the harness before complete frames were assumed, was stopped by its
25-minute limit without a result, so the property is only shown to the depth
above. Copies of incomplete frames and their trims are left out,
because they change charges only.

Results
-------

The latest ``make formal`` ran with ``FORMAL_JOBS=2``, as in CI, on an
eight-thread machine shared with other builds and simulations (load average
about 12). It passed in 8 minutes 37 seconds of wall time: every task, all
eleven planted bugs and all five SVA runs, including ``buf_path``,
``frer_recovery`` and ``sched_gate``, which an earlier run had left
unfinished. A second run on the final tree, at a load average of about 9,
passed in 7 minutes 17 seconds.

.. list-table:: Task times of the run with ``FORMAL_JOBS=2``
   :header-rows: 1

   * - block
     - task
     - depth
     - result
     - time
   * - ``bf_buf_alloc``
     - prove
     - unbounded
     - PASS
     - 251 s
   * - ``bf_buf_alloc``
     - bmc, small, cover
     - 10, 12, 30 cycles
     - PASS
     - 10 s, 10 s, 29 s
   * - ``bf_frer``
     - prove, bmc, cover
     - unbounded, 15, 16 cycles
     - PASS
     - 10 s, 103 s, 3 s
   * - ``bf_qm_refcount``
     - prove, time, bmc, cover
     - unbounded, unbounded, 10, 24 cycles
     - PASS
     - 18 s, 117 s, 37 s, 2 s
   * - ``bf_gate_engine``
     - prove, bmc, cover
     - unbounded, 40, 96 cycles
     - PASS
     - 3 s, 20 s, 15 s
   * - ``bf_qm_order``
     - bmc, cover
     - 16, 24 cycles
     - PASS
     - 58 s, 20 s

After the count pipeline went to three stages, the four ``bf_qm_refcount``
tasks and its three planted bugs were run by themselves, with the ``sby``
commands of ``formal/run.sh``, two at a time on a machine at a load average
of 12 to 19. All four tasks passed: ``prove`` in 33 s, ``time`` in 258 s,
``bmc`` in 48 s and ``cover`` in 2 s with all seven cover statements
reached, both forwarding paths among them. All three planted bugs were
caught, and the SVA runs of ``qm_refcount`` and ``qm_queues`` passed. The
other blocks were not run again, because the change does not touch them.

The earlier runs below were made one task at a time.

The last run of the whole ``make formal`` was on the merged design, on an eight-thread
machine that was also running several top-level builds and a synthesis run (load average 20
to 45, at times with almost no free memory). Every task passed, all nine planted bugs were
caught, and the SVA runs of ``qm_refcount`` and ``qm_queues`` passed. The run was stopped
while the SVA runs of ``buf_path``, ``frer_recovery`` and ``sched_gate`` were still
building, so it did not complete. The slow tasks were slowed by the load, not by the
design, so the times below say little about the proofs themselves.

.. list-table:: Task times of the run on the merged design
   :header-rows: 1

   * - block
     - task
     - result
     - time
   * - ``bf_qm_refcount``
     - prove
     - PASS
     - 67 s
   * - ``bf_qm_refcount``
     - time
     - PASS
     - 1,658 s
   * - ``bf_qm_refcount``
     - cover
     - PASS
     - 8 s
   * - ``bf_qm_refcount``
     - bmc
     - PASS
     - 1,016 s
   * - ``bf_buf_alloc``
     - prove
     - PASS
     - 2,995 s
   * - ``bf_buf_alloc``
     - bmc
     - PASS
     - 73 s
   * - ``bf_buf_alloc``
     - small
     - PASS
     - 39 s
   * - ``bf_buf_alloc``
     - cover
     - PASS
     - 26 s
   * - ``bf_frer``
     - prove
     - PASS
     - 8 s
   * - ``bf_frer``
     - bmc
     - PASS
     - 97 s
   * - ``bf_frer``
     - cover
     - PASS
     - 3 s
   * - ``bf_gate_engine``
     - prove
     - PASS
     - 3 s
   * - ``bf_gate_engine``
     - bmc
     - PASS
     - 13 s
   * - ``bf_gate_engine``
     - cover
     - PASS
     - 14 s

After the frame status read of the allocator gained an output register, the
four ``bf_buf_alloc`` tasks were run again by themselves with ``sby``, on the
same kind of loaded machine. All passed: ``prove`` in 1,290 s, ``bmc`` in
39 s, ``small`` in 30 s and ``cover`` in 77 s with all six cover statements
reached. The two planted bugs of the allocator were caught in their
``small`` runs, and the SVA run of ``buf_path`` passed. The rest of
``make formal`` was not run again.

The results and times below are from an earlier run of ``make formal`` (the whole
script took 14 minutes) on an eight-thread machine that was running
other builds at the same time. Under that load the times vary by a factor
of two or more from run to run. The ``bf_frer`` rows are from a later run of
its own tasks, planted bugs and SVA test, on the same loaded machine.

.. list-table::
   :header-rows: 1

   * - block
     - task
     - size
     - engine
     - depth
     - result
     - time
   * - ``bf_qm_refcount``
     - prove
     - main
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 17 s
   * - ``bf_qm_refcount``
     - time (freed in time)
     - smallest
     - abc pdr
     - unbounded
     - PASS
     - 116 s
   * - ``bf_qm_refcount``
     - bmc (all properties)
     - main
     - abc bmc3
     - 10 cycles
     - PASS
     - 36 s
   * - ``bf_qm_refcount``
     - cover
     - main
     - smtbmc yices
     - 24 cycles
     - all 6 reached
     - 1 s
   * - ``bf_buf_alloc``
     - prove
     - main (8 cells)
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 352 s
   * - ``bf_buf_alloc``
     - bmc (all properties)
     - main (8 cells)
     - abc bmc3
     - 10 cycles
     - PASS
     - 29 s
   * - ``bf_buf_alloc``
     - small (all properties)
     - small (4 cells)
     - abc bmc3
     - 12 cycles
     - PASS
     - 16 s
   * - ``bf_buf_alloc``
     - cover
     - main (8 cells)
     - smtbmc yices
     - 30 cycles
     - all 6 reached
     - 19 s
   * - ``bf_frer``
     - prove (both properties and lemmas)
     - 2 instances
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 15 s
   * - ``bf_frer``
     - bmc (both properties)
     - 2 instances
     - abc bmc3
     - 15 cycles
     - PASS
     - 204 s
   * - ``bf_frer``
     - cover
     - 2 instances
     - smtbmc yices
     - 16 cycles
     - all 4 reached
     - 3 s
   * - ``bf_gate_engine``
     - prove
     - 2 entries, 2 gates
     - smtbmc bitwuzla
     - unbounded
     - PASS
     - 8 s
   * - ``bf_gate_engine``
     - bmc
     - 2 entries, 2 gates
     - abc bmc3
     - 40 cycles
     - PASS
     - 44 s
   * - ``bf_gate_engine``
     - cover (a first list, a change from a running list)
     - 2 entries, 2 gates
     - smtbmc yices
     - 96 cycles
     - both reached, at 20 and 38 cycles
     - 217 s

The ``bf_gate_engine`` rows come from runs of those three tasks alone
(``sby`` with the task name), not from the ``make formal`` run above, on
the same machine while a top-level build was running. Its planted bugs and
the ``sched_gate`` SVA run were run from a copy of ``formal/run.sh`` cut
down to the ``bf_gate_engine`` lines. They passed again in the run of the
whole ``make formal`` on the merged design.

Every property of the first two blocks above is in the ``prove`` runs except the
two timing properties. Freed in time is proven unbounded only at the
smallest size. Spliced in time is checked only in the bounded runs.

Planted bugs
------------

These are deliberate test bugs, each applied by ``formal/run.sh`` to a copy
of the RTL in ``build/formal/``. Each must end its run in FAIL, so that we
know the properties can fail.

.. list-table::
   :header-rows: 1

   * - planted bug
     - change
     - caught by
   * - ``no_count_forwarding``
     - the modify stage never takes the count from the write stage
     - ``bf_qm_refcount`` bmc
   * - ``no_written_count_forwarding``
     - the modify stage never takes the count from the last write
     - ``bf_qm_refcount`` bmc
   * - ``reader_merged_twice``
     - a reader update merged into the release is also queued on its own
     - ``bf_qm_refcount`` bmc
   * - ``splice_on_popped_list``
     - the splice goes to the list that is popped in the same cycle
     - ``bf_buf_alloc`` small
   * - ``no_pop_wait``
     - a list may be popped again before its new head is read
     - ``bf_buf_alloc`` small
   * - ``no_write_forwarding``
     - a beat two cycles behind does not take the entry from the write stage
     - ``bf_frer`` bmc
   * - ``late_copy_unchecked``
     - a late number is passed without looking at its history bit
     - ``bf_frer`` bmc
   * - ``swap_on_low_word``
     - the change time compare looks at the low word only
     - ``bf_gate_engine`` bmc
   * - ``swap_before_time_known``
     - the change time is compared before it is computed
     - ``bf_gate_engine`` bmc
   * - ``swap_late_at_hold``
     - the change compare is dropped in a cycle with a hold hit
     - ``bf_gate_engine`` bmc
   * - ``no_link_forwarding``
     - a fetched head ignores the link written in the cycle before
     - ``bf_qm_order`` bmc
   * - ``bypass_past_list``
     - a copy goes straight to the head register although older copies wait
       in the list
     - ``bf_qm_order`` bmc

SVA in simulation
-----------------

The same properties are written as concurrent assertions in bound checkers,
``bf_qm_refcount_formal_sva``, ``bf_buf_alloc_formal_sva``,
``bf_gate_engine_formal_sva`` and ``bf_qm_order_formal_sva`` (listed in
``rtl/chk/formal_sva.f``). The order checker keeps the payloads of every
class of every slice in queue order and compares each popped copy with the
oldest. There the shadow is built from what the block
sees at its ports, since no harness issues the traffic. Like the other
shadow checkers they are active only up to 4,096 cells. ``formal/run.sh``
builds the unit tests ``qm_refcount``, ``qm_queues``, ``buf_path`` and
``sched_gate`` with them bound in and requires each test to pass without an
assertion error. The list swap checker and the order checker are also
bound in every top-level build, on all eight engines and all nine slices.

The recovery properties run in every simulation of ``bf_frer``: the bound
checker ``bf_frer_rec_chk`` (in ``rtl/chk/frer_chk.f``) holds the same
shadow, ``bf_frer_rec_shadow``, and states both properties as concurrent
assertions. ``formal/run.sh`` also runs ``frer_recovery`` as an SVA test.
With write-stage forwarding taken out, that test stops on
``a_new_only_after_reset`` at the first copy two cycles behind its twin.

Limits
------

* Spliced in time is checked only in the bounded runs. A frame is taken
  for a free five cycles after reset at the earliest, and the bound is 6
  cycles, so the 10-cycle run cannot exceed it at all and the 12-cycle run
  only with the earliest free. The property is therefore not shown, and it
  is checked in simulation by the SVA form.
* Freed in time is proven unbounded only at the smallest size. At the main
  size its bound of 40 cycles is out of reach of the 10-cycle run.
* The proofs restrict the neighbours: one open frame at a time, frames of
  up to three cells, one cell taken per cycle, reader decrements of any
  size but never a reader set, and no update queue overflow.
* The recovery proof has two instances, and the history length does not
  change after the first beat. The bounded recovery run stops at 15 cycles
  (reset, sweep and about five beats), because each further cycle takes
  about four times as long, and it limits numbers to three bands.
* The queue order proof is bounded at 16 cycles, with two classes in play
  and complete frames only.
* Resets during traffic are allowed by the harnesses, but the proofs do not
  show what a reset does to frames in flight, only that the block restarts
  clean.
