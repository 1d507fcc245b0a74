Protocol models
===============

Two protocols were model-checked in Murphi before their RTL was written. The first is the
ownership of buffer cells, shared by ``bf_buf`` and ``bf_qm``. It covers allocation, the
writer's reference, cut-through reads against the progress record, the reference-count
pipeline, the splice and the free list. The second is the exchange of mPackets between two
802.3br merge sublayers in ``bf_mac``. Both models are in ``model/`` and are run by
``model/run.sh``, which ``make model`` calls. They need the apt package ``rumur``. The
script builds in ``build/model/``, runs every model and every planted bug, and fails when a
model reports an error, a planted bug goes uncaught, a run exceeds its time limit or a
result line is missing. It is not part of CI.

Cell ownership model
--------------------

``model/cell_ownership.m`` advances one core clock cycle per round of three rules. In the
first, each of the two egress readers takes one step, and in the second each of the two
receive contexts (writers) does. The third is the admission stage together with the clock
edge, where the allocator, the splice, the reference-count pipeline and the count queue update
their registers. Every unit may also stay idle in any cycle. This is a superset of the slot wheel, which lets a port write and read
only in its own slot, so every collision that the wheel allows is among the modelled ones.

The state holds the RAMs that the protocol shares (cell words with their next pointer, link,
frame status, reference count), the free-list registers, the splice queue, the count queue,
the three pipeline stages and the register of the last count write. A word that nobody may read
(the link of a free-list tail, the status of a freed frame, a count that was never set) is
undefined in the model, so any read of it stops the run with an error. This also keeps the
state count down.

Ghost variables record the owner of every cell: never used, free list, held by a writer as its
pre-allocated cell, or part of a frame (with the frame's head and the cell's index). A writer
stores the frame's head and the cell index in each cell word as payload, so a reader can check
what it reads.

The sizes are the smallest at which the requests collide.

================================  =====================================================
parameter                         value
================================  =====================================================
cells                             4
writers (receive contexts)        2
readers (egress ports)            2
cells per frame                   1 or 2
header records per writer         2 (1 in the three-frame run)
queue entries per egress port     2 (1 in the three-frame run)
count queue depth                 2
count pipeline stages             3 (read, modify, write)
splice queue depth                3
frames started                    2 (3 in the three-frame run)
transmit reset                    on (off in the three-frame run)
================================  =====================================================

Traffic is bounded by the number of frames started. Once the last frame has been started and
written, every unit acts whenever it can, and the frames must then be freed within 16 cycles.

The checks are the following.

* Ownership. Never-used cells are exactly those above the allocation counter. The free list,
  walked from its head through the link RAM, holds exactly the free cells and has no loop.
  Each held cell is the spare of exactly one writer. Each frame cell belongs to a live frame.
  The allocator never hands out a cell that is not free, and a splice never frees a frame
  twice, never frees one that a writer, reader, queue entry or pending count update still
  refers to, and walks exactly the cells of the frame from head to tail.
* Data. A reader reads only cells that were written, that belong to its frame and that carry
  its frame's payload.
* Order. A reader reads cell n of a frame as its n-th read.
* Reference count. Every update meets a live frame, the count never goes below zero or above
  the number of copies plus one, and no decrement uses a count that was never set.
* Deadlock and leaks. In every state where traffic has stopped and nothing is in flight, no
  cell belongs to a frame. After the last frame, the buffer drains within 16 cycles. We
  tried rumur's liveness property first, but on three frames its proof was still running after
  five minutes, so the bounded drain takes its place.

Merge sublayer model
--------------------

``model/merge_sublayer.m`` models one link at the level of mPackets: our transmitter, the link
in both directions and the partner's receiver. Steps interleave freely. The transmitter runs
the verify handshake (up to two verify mPackets) and sends express frames and preemptable
frames. A preemptable frame is one to three units long, where a unit stands for the minimum
fragment. When verification has succeeded, a frame is cut only at unit boundaries and only
while an express frame waits, so every fragment and the remainder are at least one unit long.
After a non-final fragment the transmitter sends at least one express frame before the
continuation. SMD-S carries the frame count (frame number modulo 4) and SMD-C the frame count
and the fragment count (modulo 4). Non-final fragments end with the mCRC and final ones with
the FCS. The receiver reassembles, answers a verify with a respond, and counts errors. As in
the Interface document, section Frame preemption, a frame that fails reassembly is discarded
and counted once, its later continuations (those with its frame count) are ignored up to the
next SMD-S, and any other continuation without an open frame is an SMD error.

The link may lose one mPacket or respond, and one link fault may occur, which empties the link,
resets the receiver's reassembly and restarts verification. Five preemptable and two express
frames are sent, so the frame count wraps.

The checks are the following.

* Handshake. The transmitter fragments only after verification has succeeded, and the
  receiver never sees SMD-S or SMD-C before it has answered a verify since the last link
  fault. A respond in any state other than waiting for a respond is an error, as is a verify
  during reassembly.
* Data and order. Every delivered frame is complete, and express and preemptable frames are
  each delivered in order and at most once. Without a loss or fault, every frame is delivered,
  verification succeeds and no receive error is counted.
* Error counts. Each loss or link fault costs at most one assembly error, because the rest of
  a discarded frame is not counted again.
* Deadlock. Rumur's deadlock check is on. The finished state loops on itself, so only a real
  hang is reported.

Decisions made for the models
-----------------------------

The plan left the following points open. The models take them as stated here, and the RTL
must do the same or the models must be changed first.

1. A receive context holds the cell it is assembling and one pre-allocated cell. An idle
   context holds one cell, which becomes the head of its next frame. The context asks for a
   new pre-allocated cell as soon as the one it holds becomes the cell being filled.
2. A cell is written once the frame continues past it or ends, so the writer knows whether
   it is the last cell. A context without a pre-allocated cell cannot go past the current
   cell, so its frame ends there (truncated and bad if more bytes follow).
3. The header record enters the pipeline at the start of the frame and reaches admission in
   any later cycle. A store-and-forward record is the case in which admission finds the frame
   ended.
4. When the context ends its frame in the same cycle as admission decides on it, the end is
   taken first. Admission sees the frame ended and sets the count without the writer's
   reference, and the context sends no release.
5. The count queue accepts several updates in a cycle, into its free entries, in the order:
   admission, egress ports in port order, receive contexts. Only updates of one head that
   arrive in the same cycle merge. Because the pipeline takes one update every cycle and never
   stalls, a queue of two always has an entry free for admission, so admission never waits.
   The model asserts this.
6. The count RAM returns the old word when it is read and written at one address in one cycle.
   Stage 1 reads, stage 2 adds the update, and stage 3 writes. Stage 2 takes the count from
   stage 3 when the heads match, else from the register of the last cycle's write, and only
   then from the RAM data. These are the two forwarding paths that a three-stage pipeline
   needs, because the read misses the writes of the two updates ahead of it. The RTL makes the
   head compare one stage earlier against the same registers, which chooses the same source.
7. A count that reaches zero sends the head to the splice queue in the write stage. The splice queue never
   overflows at depth 3 in the model (asserted).
8. The allocator grants one request per cycle. A pop from the free list reads the link of the
   head, and in the next cycle the read data is used as the head. The link RAM also returns
   the old word on a read and write at one address in one cycle.
9. An egress reader uses the context's progress record while it shows the reader's head and
   not yet done, and frame status otherwise. It reads cell n only once progress showed n + 1
   cells written in an earlier cycle.
10. A transmit reset is modelled as an abort of a started copy, which releases it, and as a
    discard at dequeue of any queued copy, also of a frame still being written.
11. A context has one release register and starts no new frame while its release waits for
    the count queue.

What the models leave out
-------------------------

* The end-of-frame trim of per-slice charges. It is accounting only and owns no cell.
* Admission thresholds, queue entry pools and the cut-through eligibility rules. Admission
  takes any subset of ports whose queue has room, and a copy may start as soon as one cell is
  written.
* The slot wheel and express-first priority on the write and read slots (the model allows
  more timings than the wheel).
* A candidate with no admitted copy that stops allocating. In the model its writer goes on,
  which allows more behaviour.
* Frames longer than two cells, more than two contexts or ports, the host context, and
  classes (one queue per port).
* The read latency of frame status in the splice. Status is written long before the count
  can reach zero, so the latency cannot change the outcome.
* Core and receive resets, and the FCS stomp.
* In the three-frame run, transmit reset, queues deeper than one entry, and every
  interleaving in which receive context 1 writes a frame other than the first. Context 1 may
  start only the first frame (alone or in the same cycle as context 0), and context 0 writes
  the rest, so a recycled cell still meets a frame of the other context in flight only
  through that first frame. These were left out to keep the run well under five minutes on a
  loaded machine. A first attempt with five cells, three frames, deeper queues and transmit
  reset had not finished after five minutes, and the run without the limit on context 1
  (15.5 million states) ran past its 300 s limit twice under load. Limiting the splice queue
  to two entries instead still left over 13 million states.
* In the merge sublayer model, byte-level timing, the express wait bound, hold and release,
  the additional fragment size setting, more than one loss, and verify in the other direction.
  A verify timer is taken to expire only when no verify or respond is in flight, because the
  verify time is far longer than a round trip. A preemptable frame sent before verification
  succeeds goes whole with SMD-E, and preemption status is sampled at the start of each
  preemptable frame. These two points follow our reading of the merge sublayer and were not
  checked against the text of the standard for this model.

Results
-------

The runs below were measured by ``model/run.sh`` with rumur v2025.02.02 on an eight-thread
machine that was also running other builds (load average about 15). On that machine the
whole script took 4 minutes 27 seconds, most of it in the three-frame run.

=====================  ===========  ============  ========
run                    states       rules fired   time
=====================  ===========  ============  ========
cell_ownership         1,915,820    2,976,627     17 s
cell_three_frames      15,507,163   26,420,989    157 s
merge_sublayer         224,188      659,577       1 s
=====================  ===========  ============  ========

After the three-frame run was limited to one frame on the second context, ``make model``
was run once more, on the same machine at a load average of about 14, and passed in 2 minutes
49 seconds. cell_ownership and merge_sublayer gave the state counts above, cell_three_frames
explored 5,913,668 states and fired 9,695,134 rules in 58 s, and every planted bug was caught.

The merge_sublayer row is from a later run of ``make model``, after the rule
that a discarded frame counts once was added, in which the other two runs gave
the same state counts. No error was found in any of the three.

``make model`` was run twice more on the merged design, on the same kind of machine with a
load average of about 20 to 30. Both runs gave the state counts above for cell_ownership and
merge_sublayer and caught every planted bug, but cell_three_frames reached no result within
its 300 s limit, so both runs failed. Its 157 s above were measured at a lower load.

The count pipeline then went from two stages to three (rule 6), and ``make model`` was run
on that model on the same kind of machine at a load average of about 19. No error was found.
Every planted bug stopped its run, but no_writer_reference now stops on another assertion
(see the table below), which its pattern in ``model/run.sh`` did not name, so that run
reported it as not caught. The pattern now names both messages, and a second run of
``make model`` passed with the same state counts, cell_three_frames in 172 s, and every
planted bug caught.

=====================  ===========  ============  ========
run                    states       rules fired   time
=====================  ===========  ============  ========
cell_ownership         3,859,699    5,736,154     48 s
cell_three_frames      13,222,379   20,806,576    223 s
merge_sublayer         224,188      659,577       1 s
=====================  ===========  ============  ========

The three-frame run now comes within 77 s of its 300 s limit, so under a heavier load it can
fail on time.

The planted bugs below are deliberate test bugs,
each applied by ``model/run.sh`` to a copy of a model in ``build/model/``. Each must be caught,
so that we know the checks can fail. The cell bugs run in the small size (two frames, queues
of one, no transmit reset) on one thread, so the trace is a shortest one.

============================  ================================================  ==========================================
planted bug                   change                                            caught by
============================  ================================================  ==========================================
splice_on_popped_tail         splice links to the old tail even when it is      free list holds exactly the free cells
                              popped in the same cycle                          (6 cycles)
no_count_forwarding           stage 2 never takes the last write                count update uses a count that was never
                                                                                set (7 cycles), or a leak when traffic has
                                                                                stopped
no_write_stage_forwarding     stage 2 never takes the count from stage 3        count update uses a count that was never
                                                                                set (6 cycles)
no_writer_reference           count set to the copies alone although the        reference count below zero (6 cycles).
                              frame has not ended                               With the two-stage pipeline the splice
                                                                                came first and the message was frame
                                                                                freed while still referenced
read_ahead_of_progress        reader may read one cell beyond progress          reader reads a cell that was not written
                                                                                (6 cycles)
frag_count_stuck              fragment count not incremented                    receive error on a clean link (16 steps)
fragment_before_verify        fragments without verification                    fragments only while preemption is
                                                                                verified (2 steps)
no_verify_timer               verify timer removed                              deadlock (16 steps)
============================  ================================================  ==========================================

Protocol flaw found
-------------------

The rule that the splice writes the link of the old free-list tail is wrong when the free list
holds one cell and the allocator pops that cell in the same cycle. The model with the rule
taken literally fails in the sixth cycle:

1. Cycles 1 to 3. The contexts get cells 0 and 1 from the counter and start a frame each,
   and context 0 also gets cell 2.
2. Cycle 4. Context 1 ends its one-cell frame (head 1), and admission finds no copy and
   frees it. Context 0 gets cell 3, the last never-used cell, and writes cell 0 of a two-cell
   frame.
3. Cycle 5. Context 0 ends its frame (cells 0 and 2), and admission frees it too. The
   splice of frame 1 finds the free list empty and makes cell 1 its head and tail.
4. Cycle 6. The allocator pops cell 1, the last free cell, for context 1. In the same cycle the
   splice of frame 0 writes link[1] = 0 and moves the tail to cell 2. The head stays at cell 1,
   which context 1 now holds, so the next pop would hand out cell 1 a second time and cells 0
   and 2 are lost behind it.

The smallest fix is a single rule: a splice that meets the pop of the last free cell in the
same cycle starts a new list (head and tail from the freed chain) and writes no link. The model
now contains it, and ``splice_on_popped_tail`` keeps the literal rule as a planted bug. Two
free lists, with each splice going onto the list that is not popped in that cycle, avoid the
case as well, but that design was not modelled.

The rules on the reference count held as written. Without the forwarding that the plan
requires, the model finds two lost updates, shown in cases 2 and 3 below.

Cases for the RTL tests
-----------------------

Each counterexample above becomes a directed test. Cells and contexts are numbered as in the
traces, but any numbering with the same pattern serves.

Case 1, splice meets the pop of the last free cell. Stimulus: exhaust the never-used cells,
then free frames so that the free list holds exactly one cell, and in the same cycle let a
receive context take that cell while a splice of another frame is due. Expected: the free list
afterwards consists of exactly the spliced chain, the popped cell is handed out once, and the
free count at the end of the test equals the buffer size.

Case 2, count set followed at once by the writer's release. Stimulus: a minimum frame whose
header reaches admission before its end, with no admitted copy, so that the count is set to 1,
and whose end comes one cycle later, so that the release enters the count queue right behind
the set. Expected: the frame is freed exactly once, and no count update reads a count that was
not yet written.

Case 3, two updates of one head in consecutive cycles. Stimulus: a frame admitted to one port
while it is being written (count 2), whose end (bad) arrives so that the writer's release and
the port's discard at dequeue enter the count queue in consecutive cycles. Expected: the count
reaches zero and the frame is freed. This is the lost decrement of the design review, with a
release and a discard instead of two last-cell decrements.

Case 4, no copy while the frame is still being written. Stimulus: a cut-through candidate
whose copies are all refused at admission (or discarded by a transmit reset) while its context
still writes cells. Expected: the frame is freed only after the context has published tail
and status, and the splice walks exactly its cells.

Case 5, cut-through read at the edge of progress. Stimulus: a two-cell cut-through frame
whose copy starts as soon as the first cell is written, with the egress slot placed so that
the reader could reach cell 1 in the cycle it is written. Expected: the reader reads cell 1
only after progress shows it written, and every byte matches the input.

Case 6, fragment count. Stimulus: with preemption verified, a preemptable frame cut into three
fragments by two express frames. Expected: the continuation fragments carry fragment counts 0
and 1, and the partner reassembles the frame without an error count.

Case 7, no fragment before verification. Stimulus: preemptable and express traffic from reset
with verification enabled and the partner slow to respond. Expected: no SMD-S or SMD-C leaves
the port before the respond has arrived. Preemptable frames go whole until then.

Case 8, lost verify. Stimulus: drop the first verify mPacket on the link after a link fault.
Expected: the verify timer sends another verify, verification succeeds, and traffic continues.
