Formal proofs
=============

That every accepted cell is freed exactly once rests on two blocks. The
reference-count pipeline of ``bf_qm`` (``bf_qm_refcount``) decides when a
frame is free, and the allocator of ``bf_buf`` (``bf_buf_alloc``) takes the
chain back and hands its cells out again. We prove each with SymbiYosys at
small sizes, inside a harness that plays its environment. The same is done
for sequence recovery in ``bf_frer``, for the list swap of the gate list
engine, and for the class queues of ``bf_qm``, on which order per stream
rests, because every copy of a stream goes to one class of a port and the
pipeline enqueues in arrival order.

Each harness is a top module ``bf_<block>_formal`` in ``formal/`` with
immediate assertions. ``make formal`` runs ``formal/run.sh`` in CI and fails
unless every task passes, every planted bug is caught and every unit test
with the SVA checkers passes. Runs go to ``build/formal/``, ``FORMAL_JOBS`` at
a time (4 unless set).

How the harnesses work
----------------------

A harness drives the inputs from free variables, restricted by assumptions
to what the real neighbours can do. It keeps a shadow of the state the
property talks about (a count per head, an owner per cell), computed from the
inputs it issued and never from the block's arithmetic. A few internal
signals are read by hierarchical reference, for example to know when a chain
is spliced and onto which list. Three kinds of run are used:

* ``prove`` is k-induction (``smtbmc`` with bitwuzla, k from 2 to 8), an
  unbounded result. The harness adds lemmas that tie the block's registers
  and RAMs to the shadow (for example, the count word of a head, folded with
  its queued updates, equals its shadow count). A lemma is checked like any
  assertion, so a wrong one fails the run instead of weakening it.
* ``time`` is ``abc pdr``, also unbounded, for properties that count cycles,
  which k-induction cannot take without lemmas on the place of every head in
  the queues.
* ``bmc`` checks every state up to the stated depth after reset
  (``abc bmc3``).

``cover`` runs show that the hazards are reached at all.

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

Overflow of the update queue is excluded by assumption and asserted in
simulation.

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

The bound follows the three-stage count pipeline. With a full free queue,
each update ahead of the last one of a head can take four such cycles,
three in the pipeline and one to leave the free queue.

The main size has 4 heads (``CELLS`` = 4), an update queue of 4, a reader
accept level of 2 and a free queue of 4. The free queue must hold at least
three so that the pipeline can pop in consecutive cycles and both
forwarding paths are reached, and a power of two keeps its pointers inside
the array in every state that induction starts from. The ``time`` run uses
the smallest size at which updates still merge and wait: 2 heads, sets of
up to 2 copies, an update queue of 2, a reader accept level of 1 and a free
queue of 1, so the bound there is 20 cycles.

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
Only the first ``IN_PLAY_HELD`` held cells are used. The main size has
``CELLS`` = 38 and ``IN_PLAY_HELD`` = 4, so 8 cells are in play. The small
size has ``CELLS`` = 36 and ``IN_PLAY_HELD`` = 2, so 4 cells are in play and
the bounded run reaches the free lists sooner. Both use a splice queue of 2.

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

The harness drives ``bf_frer`` with two recovery instances as the pipeline
arbiter would: a beat at most every other cycle and none during the sweep,
each a frame with or without an R-TAG, a recovery entry write with free
contents, or a timer scan beat. The tick, the scan grant and every register
write are free, except that the history length is set before the first beat
and kept. Numbers, entries and the tick are free in the ``prove`` run. The
``bmc`` and ``cover`` runs take numbers from three bands of sixteen (0xFFF0
to 0x000F and 0x8000 to 0x800F) and the tick from its four lowest timer
units, which keeps the wrap, the window and rogue numbers within reach.

``bf_frer_rec_shadow`` keeps, per instance, the highest number passed since
it was last taken as new and a mask of the numbers passed below it, and
follows writes and scans with the reset rule of the Interface document.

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

The forwarding paths are inside the run, because two beats two or three
cycles apart on one instance read the RAM before the first is written. The
``prove`` run ties the newest entry of each instance (RAM word or write
stage) to the shadow with lemmas on enable, algorithm, take any, recovery
number, last pass time and every history bit the shadow has seen, plus two
on the state before the first beat and the sweep. With these, k-induction
closes at k = 4.

Gate list swap
--------------

The harness drives ``bf_gate_engine`` at 2 entries and 2 gates with a free
time base, so the look-ahead PHC, the PHC and ``step`` take any value in
every cycle. Arms and list writes are free within the register window's
rules (none while a change is pending, a cycle time of at least 128 ns, 1 to
2 entries of at least 64 ns). The harness keeps six cycles of history of the
look-ahead, change time, pending state, steps and swaps. A swap is a change
of the engine's bank bit.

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

The look-ahead is four cycles ahead of ``phc_ns``, so the two properties
put the swap at the first cycle whose PHC is at or after the change time.
The ``prove`` run needs four lemmas: the change time is written only while
marked not valid, a restart starts from idle, and compares, hits and change
time computations belong to a pending change.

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
appended, and the ``cover`` run shows those cases. An unbounded ``abc pdr``
run, on the harness before complete frames were assumed, reached no result
within its 25-minute limit. Copies of incomplete frames and their trims are
left out, because they change charges only.

Results
-------

The latest ``make formal`` ran with ``FORMAL_JOBS=2``, as in CI, on a shared
eight-thread machine (load average about 12). It passed in 8 minutes 37
seconds: every task, all eleven planted bugs and all five SVA runs. A second
run on the final tree passed in 7 minutes 17 seconds. Times vary by a factor
of two or more with the load.

Those runs predate the three-stage count pipeline. After it, the four
``bf_qm_refcount`` tasks, their three planted bugs and the SVA runs of
``qm_refcount`` and ``qm_queues`` were run by themselves at a load average
of 12 to 19 and passed (``prove`` 33 s, ``time`` 258 s, ``bmc`` 48 s,
``cover`` 2 s with all seven cover statements reached). The whole ``make
formal`` runs again in CI.

.. list-table::
   :header-rows: 1

   * - block
     - task
     - engine
     - depth
     - time
   * - ``bf_buf_alloc``
     - prove
     - smtbmc bitwuzla
     - unbounded
     - 251 s
   * - ``bf_buf_alloc``
     - bmc, small, cover
     - abc bmc3, smtbmc yices
     - 10, 12, 30 cycles
     - 10 s, 10 s, 29 s
   * - ``bf_frer``
     - prove, bmc, cover
     - smtbmc bitwuzla, abc bmc3, smtbmc yices
     - unbounded, 15, 16 cycles
     - 10 s, 103 s, 3 s
   * - ``bf_qm_refcount``
     - prove, time, bmc, cover
     - smtbmc bitwuzla, abc pdr, abc bmc3, smtbmc yices
     - unbounded, unbounded, 10, 24 cycles
     - 18 s, 117 s, 37 s, 2 s
   * - ``bf_gate_engine``
     - prove, bmc, cover
     - smtbmc bitwuzla, abc bmc3, smtbmc yices
     - unbounded, 40, 96 cycles
     - 3 s, 20 s, 15 s
   * - ``bf_qm_order``
     - bmc, cover
     - abc bmc3, smtbmc yices
     - 16, 24 cycles
     - 58 s, 20 s

Every cover run reached all of its statements. Every property of the first
two blocks is in the ``prove`` runs except the two timing properties.

Planted bugs
------------

These are deliberate test bugs, each applied by ``formal/run.sh`` to a copy
of the RTL in ``build/formal/``, never to ``rtl/``. Each must make its run
fail.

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

The same properties are concurrent assertions in the bound checkers of
``rtl/chk/formal_sva.f`` (``bf_qm_refcount_formal_sva``,
``bf_buf_alloc_formal_sva``, ``bf_gate_engine_formal_sva`` and
``bf_qm_order_formal_sva``). Their shadow is built from what the block sees
at its ports, and like the other shadow checkers they are active only up to
4,096 cells. ``formal/run.sh`` builds the unit tests ``qm_refcount``,
``qm_queues``, ``buf_path`` and ``sched_gate`` with them and requires each to
pass. The list swap and order checkers are also bound in every top-level
build, on all eight engines and all nine slices.

The recovery properties run in every simulation of ``bf_frer`` through
``bf_frer_rec_chk`` (``rtl/chk/frer_chk.f``), which holds the same
``bf_frer_rec_shadow``. ``formal/run.sh`` also runs ``frer_recovery`` as an
SVA test, which stops on ``a_new_only_after_reset`` when write-stage
forwarding is taken out.

Limits
------

* Spliced in time is checked only in the bounded runs. A frame is taken
  for a free five cycles after reset at the earliest and the bound is 6
  cycles, so the 10-cycle run cannot exceed it and the 12-cycle run only with
  the earliest free. The property is therefore not shown formally, only by
  its SVA form in simulation.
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
* The harnesses allow resets during traffic, but the proofs show only that
  the block restarts clean, not what a reset does to frames in flight.
