Protocol models
===============

Two protocols were model-checked in Murphi before their RTL was written: the ownership
of buffer cells shared by ``bf_buf`` and ``bf_qm`` (allocation, the writer's reference,
cut-through reads against progress, the reference-count pipeline, the splice and the free
list), and the exchange of mPackets between two 802.3br merge sublayers in ``bf_mac``.
``make model`` runs ``model/run.sh`` outside CI, which needs the apt package ``rumur``. It
fails when a model reports an error, a planted bug goes uncaught, a run passes its 300 s
limit or a result line is missing.

Cell ownership model
--------------------

``model/cell_ownership.m`` advances one core cycle per round of three rules: each egress
reader takes a step, each receive context (writer) takes a step, and then admission and the
clock edge update the allocator, splice, count pipeline and count queue. Any unit may stay
idle in any cycle, which is a superset of the slot wheel, so every collision the wheel allows
is modelled.

The state holds the shared RAMs (cell words with next pointer, link, frame status,
reference count), the free-list registers, the splice and count queues, the three pipeline
stages and the last count write. A word that nobody may read (the link of a free-list tail,
the status of a freed frame, a count never set) is undefined, so any read of it is an error,
and the state count stays down. Ghost variables record each cell's owner (never used, free
list, a writer's spare, or a frame with head and index), and every cell word carries its
frame's head and index as payload, so a reader can check what it reads. The sizes are the
smallest at which requests collide.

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

Once the last frame has been started and written, every unit acts whenever it can. The
checks are:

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
* Deadlock and leaks. When traffic has stopped and nothing is in flight, no cell belongs to
  a frame, and after the last frame the buffer drains within 16 cycles. This bounded drain
  replaces rumur's liveness property, which did not finish on three frames in five minutes.

Merge sublayer model
--------------------

``model/merge_sublayer.m`` models one link at the level of mPackets: our transmitter, the
link in both directions and the partner's receiver, with freely interleaved steps. The
transmitter runs the verify handshake (up to two verifies) and sends express and preemptable
frames. A preemptable frame is one to three units long, a unit standing for the minimum
fragment, and after verification it is cut only at unit boundaries while an express frame
waits, with at least one express frame before each continuation. SMD-S and SMD-C carry the
counts modulo 4, and non-final fragments end with the mCRC. The receiver reassembles, answers
verifies and counts errors. As the Interface document (Frame preemption) states, a frame that
fails reassembly is discarded and counted once, its later continuations are ignored up to the
next SMD-S, and any other continuation without an open frame is an SMD error.

The link may lose one mPacket or respond, and one link fault may empty the link, reset the
receiver's reassembly and restart verification. Five preemptable and two express frames
are sent, so the frame count wraps.

The checks are:

* Handshake. The transmitter fragments only after verification has succeeded, and the
  receiver never sees SMD-S or SMD-C before it has answered a verify since the last link
  fault. A respond in any state other than waiting for a respond is an error, as is a verify
  during reassembly.
* Data and order. Every delivered frame is complete, and express and preemptable frames are
  each delivered in order and at most once. Without a loss or fault, every frame is delivered,
  verification succeeds and no receive error is counted.
* Error counts. Each loss or link fault costs at most one assembly error, because the rest of
  a discarded frame is not counted again.
* Deadlock. Rumur's deadlock check is on, and the finished state loops on itself, so only
  a real hang is reported.

Decisions made for the models
-----------------------------

The models settle these open points, and the RTL must follow them or the models change
first.

1. A receive context holds the cell it is filling and one pre-allocated cell, and asks for a
   new one as soon as the held cell becomes the one being filled. An idle context's cell
   becomes the head of its next frame.
2. A cell is written once the frame continues past it or ends, so the writer knows the last
   cell. A context without a pre-allocated cell ends its frame at the current cell
   (truncated and bad if more bytes follow). A bad frame that ends in its first cell may
   instead end without any write. Its status still gives one cell, so the splice frees its
   head, and no reader can have started it, because progress never shows a written cell.
3. The header record enters the pipeline at the start of the frame and reaches admission in
   any later cycle. Store-and-forward is the case in which admission finds the frame ended.
4. An end in the same cycle as admission is taken first, so admission sets the count without
   the writer's reference and the context sends no release.
5. The count queue takes several updates a cycle into free entries, in the order admission,
   egress ports by port, receive contexts. Only same-cycle updates of one head merge. The
   pipeline takes one update every cycle, so a queue of two always has room for admission
   (asserted).
6. The count RAM returns the old word on a read and write of one address. Stage 1 reads,
   stage 2 adds, and stage 3 writes. Stage 2 takes the count from stage 3 when the heads
   match, else from the register of the last cycle's write, and only then from the RAM data,
   because the read misses the writes of the two updates ahead of it. The RTL makes the head
   compare one stage earlier against the same registers, which picks the same source.
7. A count reaching zero sends the head to the splice queue in the write stage, which never overflows at
   depth 3 (asserted).
8. The allocator grants one request per cycle. A pop reads the head's link and uses it as the
   head in the next cycle. The link RAM also returns the old word on a read and write of one
   address.
9. A reader uses the context's progress record while it shows the reader's head and not yet
   done, and frame status otherwise. It reads cell n only after progress showed n + 1 cells
   in an earlier cycle.
10. A transmit reset aborts a started copy, which releases it, and discards every queued copy
    at dequeue, also of a frame still being written.
11. A context has one release register and starts no frame while its release waits.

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
* In the three-frame run, transmit reset, queues deeper than one entry, and any frame of
  receive context 1 other than the first (context 0 writes the rest), so a recycled cell
  meets a frame of the other context in flight only through that first frame. Without
  the limit on context 1 the run (15.5 million states) passed its 300 s limit twice under
  load, and a splice queue of two instead still left over 13 million states.
* In the merge sublayer model, byte-level timing, the express wait bound, hold and release,
  ``addFragSize``, more than one loss, and verify in the other direction. A verify timer
  expires only when no verify or respond is in flight, because the verify time is far longer
  than a round trip. A preemptable frame sent before verification goes whole with SMD-E, and
  preemption status is sampled at the start of each preemptable frame. These two points are
  our reading of the merge sublayer and were not checked against the standard's text.

Results
-------

The last ``make model`` ran with the end without a write (decision 2) and
rumur v2025.02.02 on a shared eight-thread machine (load average about 20).
No model reported an error, and every planted bug was caught. The
three-frame run leaves that end out, because with it the run had explored
19 million states after 210 s and was stopped short of its result. The
two-frame run covers it.

=====================  ===========  ============  ========
run                    states       rules fired   time
=====================  ===========  ============  ========
cell_ownership         5,232,363    7,722,046     54 s
cell_three_frames      13,222,379   20,806,576    164 s
merge_sublayer         224,188      659,577       1 s
=====================  ===========  ============  ========

The planted bugs below are deliberate test bugs, each applied by
``model/run.sh`` to a copy of a model in ``build/model/``. The cell bugs run
at the small size (two frames, queues of one, no transmit reset) on one
thread, so the trace is a shortest one.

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
no_writer_reference           count set to the copies alone although the        reference count below zero (6 cycles)
                              frame has not ended
drop_keeps_cell               a frame ended without a write gives no cell in    free list holds exactly the free cells
                              its status, so its head is never freed            (4 cycles)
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

The model now takes the smallest fix: a splice that meets the pop of the last free cell
starts a new list from the freed chain and writes no link, and ``splice_on_popped_tail``
keeps the literal rule as a planted bug. The RTL uses two free lists instead, with each
splice going onto the list not popped in that cycle, which was not modelled. The rules on
the reference count held as written. Without the forwarding the plan requires, the model
finds two lost updates (cases 2 and 3 below).

Cases for the RTL tests
-----------------------

Each counterexample becomes a directed test, with any numbering of the same pattern.

1. Splice meets the pop of the last free cell. Exhaust the never-used cells, free frames
   until the free list holds one cell, and let a context take it in the cycle a splice is
   due. The popped cell must be handed out once, and the free count must end at the buffer
   size.
2. Count set followed at once by the writer's release. A minimum frame with no admitted copy
   reaches admission one cycle before its end. It must be freed once, and no update may read
   an unwritten count.
3. Two updates of one head in consecutive cycles. A frame admitted to one port while being
   written ends bad, so the writer's release and the port's discard at dequeue follow each
   other. The count must reach zero and the frame be freed.
4. No copy while the frame is still written. A cut-through candidate whose copies are all
   refused or discarded by a transmit reset must be freed only after its context has published
   tail and status, and the splice must walk exactly its cells.
5. Cut-through read at the edge of progress. A two-cell copy starting after the first cell,
   with the reader able to reach cell 1 in the cycle it is written, must read cell 1 only once
   progress shows it, with every byte matching.
6. Fragment count. A preemptable frame cut into three fragments by two express frames must
   carry fragment counts 0 and 1 and reassemble without an error count.
7. No fragment before verification. With the partner slow to respond, no SMD-S or SMD-C may
   leave before the respond, and preemptable frames go whole until then.
8. Lost verify. With the first verify after a link fault dropped, the verify timer must send
   another, and verification must succeed.
