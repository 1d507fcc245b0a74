Queue manager (bf_qm)
=====================

``bf_qm`` holds a frame's copies in class queues until their egress readers
take them, decides which copies are admitted, and keeps the reference count
of every frame in the buffer. It has nine slices, one per destination (ports
0 to 7 and the host as destination 8). Each slice has eight class queues,
which are linked lists over its own pool of ``QUEUE_ENTRIES`` entries. The
queues hold entries (``entry_t``, or ``host_entry_t`` in the host slice),
never frame data, so a multicast frame costs one entry per destination and
its cells stay in the buffer once.

Enqueue
-------

A descriptor arrives on ``bf_desc_if`` at most every other cycle. We
register it, and in the next cycle (stage 1) every slice in ``dest`` looks
at the same descriptor and judges its own copy. The class of the copy in
slice p is ``desc.tclass[3p+2:3p]``, and the host slice uses ``desc.prio``.
The entry takes ``ct`` and ``untag`` from the slice's own bit of the
descriptor (``untag`` is 0 in the host slice), and every other field as it
is. In stage 2 each admitting slice takes an entry from its pool, writes it
to the class queue and charges its counters, and the reference count is set.
A descriptor in cycle t therefore shows up as the head of an empty queue in
cycle t+3, and all nine copies are queued in the same cycle.

Admission
---------

A copy is charged in cells. The charge is ``desc.cells`` when the length is
known (``len_valid``). Otherwise it is the ingress port's ``max_frame_len``
rounded up to 64-byte cells, because the maximum of the port a frame arrives
on bounds its length (host frames always carry their length). We keep
three kinds of counters: the use of each (destination, class) queue q, the
use of each destination P, and the use of all destinations together T. A
copy of charge n is admitted when the slice has a free entry and

* q + n is at most ``QM_CLASS_MIN``, or
* q + n is at most ``QM_CLASS_MAX``, P + n is at most ``QM_PORT_MAX`` and
  T + n is at most ``QM_SHARED_SIZE``.

All copies of one descriptor are judged against the counters from before
that descriptor, so a multicast frame can pass the shared limit by up to
eight charges. A refused copy is counted as ``CNT_DROP_ADMISSION`` with the
destination as index. We keep a pending count per destination and send one
destination's count every cycle in turn, so no drop is lost when several
slices refuse in the same cycle.

For example, with ``QM_CLASS_MIN`` = 4 and ``QM_CLASS_MAX`` = 12, a queue
holding 10 cells admits a 2-cell copy (12 is within the maximum, if the port
and the pool have room) and refuses a 3-cell copy, while an empty queue
admits a 4-cell copy on its minimum alone, even when the pool is full.

The reset values (minimum 32 cells per class) let a frame of any length up to
the largest ``max_frame_len`` through on an idle bridge, on the minimum alone.

Charges at end of frame
-----------------------

A copy of a frame that is still being written is charged the maximum frame.
Each slice keeps, per receive context, a record of the copy it holds of that
context's frame in progress: its head cell, class, charge and entry index.
When the writer's release arrives on ``bf_eof_if``, we delay it three cycles,
so that it always comes after stage 2 of its own descriptor. A slice that
still has a record for that context and head then lowers the charge to the
actual cell count, changes its counters by the difference one cycle later,
and clears the record. The difference is signed, so a frame that was written
longer than its charge raises the counters instead. When the copy is dequeued before its end of frame,
it gives back the full charge and clears the record, and the end of frame
finds nothing to trim.

The trimmed charge of a copy must be known when it is dequeued. A copy that
is a queue head has its charge in the head registers, which the trim
updates. A copy deeper in the queue gets its cell count written into a small
trim RAM at its entry index, which is read together with the entry when it
becomes the head.

Verification needs the exact timing of the counters, which is:

* A descriptor in cycle t is judged on the counters left by every earlier
  descriptor, every dequeue up to cycle t-1 and every end of frame on
  ``bf_eof_if`` up to cycle t-4.
* A copy dequeued in cycle x gives back its trimmed charge when its end of
  frame arrived in cycle x-3 or earlier, and its full charge otherwise.
* The usage counters hold a descriptor's charges from cycle t+3, a dequeue
  from cycle x+2 and a trim from cycle y+5, where y is the end-of-frame cycle.

Queues and dequeue
------------------

Each class keeps its first entry in registers (``head_valid[c]``,
``head[c]``) and the rest as a linked list in the slice's entry RAM and
next-pointer RAM. An entry for an empty class goes straight into the head
registers. Otherwise it is written to the entry RAM and linked behind the
tail.

When the scheduler raises ``deq_valid`` for class c in cycle t, we pop the
head and present it with ``out_valid`` in cycle t+1, with
``out_preemptable`` echoed. In cycle t we also read the next entry of the
class from RAM, so ``head_valid[c]`` is low in cycle t+1 and high again in
cycle t+2. The exception is a class whose list was empty and which receives
a new entry in the cycle of the pop. That entry goes into the head registers
at once and is valid in cycle t+1, and it is a different entry. The
scheduler therefore never pops a stale head. The copy's charge is given
back, its record is cleared and its entry returns to the pool in cycle t+1.

The slice does not look at the frame's state. Discards of complete bad
frames and of copies for a port whose transmit side is in reset are made by
the egress reader in ``bf_buf``, which receives every popped entry.

Entry pool
----------

The pool hands out entries that were never used from a counter, and only
then entries from a list of released ones, kept in RAM. The next listed
entry is read ahead, so an allocation never waits. With this scheme nothing
has to be swept after reset, and ``init_busy`` is high only in the cycle
after reset.

Reference counts
----------------

The count RAM has one ``RefCountW``-bit word per cell and is indexed by the
frame's head cell. Three kinds of update arrive:

* the set in stage 2 of a descriptor, to the number of admitted copies plus
  ``writer_ref``,
* the writer's release (a decrement by one), taken from the delayed
  ``bf_eof_if``,
* decrements from the egress readers on ``bf_ref_if``.

Updates that name the same head in the same cycle are merged into one, with
the set applied first. The merged updates go into a queue of 16, which feeds
a three-stage read-modify-write pipeline at one update per cycle.

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - pop
     - p
     - takes the oldest queued update, reads its count from the RAM and
       compares its head with the updates in the modify and write stages
   * - modify
     - p+1
     - takes the count from the younger match, or from the RAM, applies the
       set or the decrement and decides whether the count is zero
   * - write
     - p+2
     - writes the result to the RAM and pushes the head into the free queue
       when the count is zero

A read in cycle p sees every write made up to cycle p-1, and the RAM returns
the old word when it is read in the cycle of a write to it. The two updates
popped in cycles p-2 and p-1 have therefore not reached the word that the
read returns. In cycle p+1 the one popped in p-1 is in the write stage, and
the one popped in p-2 is the last write, whose value we keep in a register.
The pop stage registers which of the two is the younger with the same head,
so the modify stage has only a 4-bit mux in front of its subtract, and
updates of one head in consecutive cycles never lose a decrement.

A count that reaches zero puts its head into an eight-entry free queue that
drives ``bf_free_if``. A set of zero (no admitted copy and no writer
reference) goes through the same pipeline, and its head is offered on
``bf_free_if`` four cycles after the set. The pipeline pops an update only
while the free queue has room for it and for the two ahead of it.

Sets and releases cannot be held back, so ``bf_ref_if.ready`` is high only
while fewer than 8 updates wait. The queue then holds at most 7 + 3 = 10
updates when the readers stop. We size the rest from the worst update rate:

* A frame gets a writer reference only if it has not ended when its record
  reaches the buffer stage, 29 cycles (93 ns, 116 bytes at 10 Gb/s) after
  its header pass, which is at least 14 bytes into the frame. Such a frame is
  at least 130 bytes long, so it takes at least 154 byte times (38 cycles)
  on the wire and each port sends at most one release every 38 cycles. Host
  frames are always complete.
* A 64-byte frame (14.88 Mframe/s per port) has ended before its descriptor
  is made, so it needs two updates: the set and one decrement per copy. Eight
  ports give 0.381 frames and 0.76 updates per core cycle. Frames long enough
  to carry a writer reference need three updates but come at most 0.208 per
  cycle (0.62 updates). With any mix of lengths and the host included, sets
  and releases stay below 0.47 per cycle and decrements below 0.43 per cycle
  (nine egress streams of minimum frames), so one update per cycle keeps up.
* In any window of n cycles up to 38, at most min(n, 8) releases and n/2
  rounded up sets arrive while n updates leave. The excess is largest at
  n = 8 with 8 + 4 - 8 = 4 updates.

So the queue never holds more than 10 + 4 = 14 of its 16 updates, as long as
``bf_buf`` takes frees. A free queue that stays full stops the pipeline, and
then the queue overflows. The checker flags that case.

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - depth x width
     - count
   * - reference count
     - ``CELLS`` x 4
     - 1
   * - queue entries (count, context, charge and entry)
     - ``QUEUE_ENTRIES`` x 139 (host slice 218)
     - 9
   * - next pointers
     - ``QUEUE_ENTRIES`` x 12
     - 9
   * - released entries
     - ``QUEUE_ENTRIES`` x 12
     - 9
   * - trimmed charges
     - ``QUEUE_ENTRIES`` x 6
     - 9

Every RAM is a ``bf_ram_1r1w``. Only the count RAM is read and written in the
same cycle for one head, and the forwarding above covers it. An entry is
written at least one cycle before it can be fetched, and a link written in
the cycle of the fetch that needs it is taken from the write instead of the
RAM. A trim written in the cycle of a fetch of the same entry is forwarded in
the same way.

Drop counters
-------------

A refused copy counts twice, in ``CNT_DROP_ADMISSION`` of its destination
and in ``CNT_DROP_CLASS0 + c`` for its class c there. We keep one register
per destination for the total and one per destination and class, 81 in all,
each adding the refusals of its cycle (at most one, because a slice judges
one copy per descriptor). A slot counter runs over the 81 registers, one per
cycle, destination fastest, and sends a non-zero register as one event with
its value as the amount, and that register restarts from the refusal of the
same cycle. Slot s is destination s mod 9 and, for s / 9 = 0, the total,
otherwise class s / 9 - 1. A register is therefore sent at most every 81
cycles and never holds more than 41 (descriptors are two cycles apart), so
eight bits are enough for the class registers. Consecutive events go to nine
different destinations.

Hazards
-------

.. list-table::
   :header-rows: 1

   * - case
     - handling
   * - pop of class c and a new entry for c in the same cycle, list empty
     - the new entry goes into the head registers, the popped one leaves
   * - pop with one entry in the list and a new entry in the same cycle
     - the fetch reads the old next pointer, and the link being written is
       forwarded to the list head in the next cycle
   * - end of frame and dequeue of the same copy in the same cycle
     - the trim is applied first and the copy gives back the trimmed charge
   * - end of frame one cycle after the dequeue of the copy
     - the copy has already given back its full charge, so the trim is skipped
   * - end of frame while the copy is being fetched into the head registers
     - the trim of this cycle or of the previous cycle overrides the trim RAM
   * - two updates of one head in the same cycle
     - merged into one queue entry
   * - updates of one head popped one or two cycles apart
     - the later one takes the earlier one's result from the write stage or
       the last write, the younger first, not from RAM

Checkers
--------

The bound checkers in ``rtl/chk`` (``qm_chk.f``) assert:

* no pop of a class without a head, ``out_valid`` exactly one cycle after
  each pop, and a popped entry never shown as the head again,
* entry conservation per slice: entries in use equal those in the head
  registers, the lists, the fetches in flight and the output register, and
  the pool's used, never-used, listed and read-ahead entries add up to
  ``QUEUE_ENTRIES``,
* an allocation only with an entry at hand and at most one frame in progress
  per context and slice,
* the count update queue never overflows and is never popped empty,
* a count never goes below zero, a head is freed only at zero, and the free
  queue has room for every free,
* ``bf_ref_if`` and ``bf_free_if`` hold an offer until it is taken, and
  descriptors never come in consecutive cycles.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - make target
     - what is checked
   * - ``qm_refcount``
     - ``make unit-qm_refcount``
     - the count pipeline alone with 64 heads and 20,000 frames: random sets
       and decrements, same-cycle and back-to-back updates of one head and
       held reader updates, against a count per head. Every head is freed
       exactly once, only at zero and within 200 cycles. A core reset in
       mid-traffic is followed by a set in the first cycle after it.
   * - ``qm_queues``
     - ``make unit-qm_queues``
     - ``bf_qm`` with 16 entries per slice and 128 cells: 6,000 random
       descriptors to random destination sets with small thresholds, ends of
       frame with trims, random pops in any order the heads allow, reader
       decrements and a slow free side. The model checks every head and
       popped entry, the order per class, every admission decision, every
       usage counter in every cycle, the drop counts per destination and per
       destination and class (the last run refused copies in 58 of the 72
       pairs), the reference counts
       and every free, and that all use registers read zero at the end.
       Halfway through, a core reset in mid-traffic is followed by a
       descriptor and a register read in the first cycle after it.

Not built yet
-------------

* The admission rule counts a multicast frame once per copy, including in
  the shared pool. A pool charge per frame is not built.
* No counter reports the high-water mark of the update queue.
