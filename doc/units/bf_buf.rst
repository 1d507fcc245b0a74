bf_buf
======

``bf_buf`` owns the shared cell buffer. Seventeen receive contexts gather
their words into 64-byte cells and write them on a fixed ten-slot wheel. An
allocator hands out cells and takes freed frames back, the buffer stage of the
ingress pipeline turns each frame beat into a descriptor for ``bf_qm``, and
seventeen egress readers read the cells of dequeued copies on the same wheel
and hand the words to ``bf_edit``. Frame status and the writers' frame
records are what tie the three sides together, so most of this page is about
who may look at a frame when.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``bf_buf``
     - top: wheel arbitration, cell RAM, two frame status RAMs, release delay
       line, SDU event and decrement arbiters
   * - ``bf_buf_wheel``
     - slot counter 0 to 9
   * - ``bf_buf_writer``
     - one receive context: pre-allocation, staging cells, frame records,
       progress
   * - ``bf_buf_alloc``
     - never-used counter, two free lists, link RAM, free front, splice queue,
       cell accounting
   * - ``bf_buf_stage``
     - buffer stage of the pipeline
   * - ``bf_buf_reader``
     - one egress context
   * - ``bf_buf_regs``
     - register window and drop counters
   * - ``bf_buf_pkg``
     - status word layout and small helpers

Slot wheel
----------

The wheel counts core cycles 0 to 9 from reset. Slot ``p`` (0 to 7) belongs to
port ``p``, slot 8 to the host and slot 9 is spare. In its slot a port writes
at most one cell, from its express context if that has a cell ready and
otherwise from its preemptable context, and reads at most one cell, again
express first. Nothing else touches the cell RAM, so each port has 16 Gb/s of
write and of read bandwidth whatever the other ports do. The cell RAM is
``CELLS`` words of 527 bits, the 512 data bits and the pointer to the next cell
of the frame.

The cell RAM has a read latency of four cycles (``CellReadLatency``). The
read and the write are issued in the slot. In the tiled array of synthesis
(``GROUP_ROWS`` 16, see the Synthesis and timing document, section RAMs) the
next cycle takes them to the registers of the 16 groups of 16 tile rows, the
third accesses the tiles and registers each group's 16-to-1 row mux, and the
fourth registers the 16-to-1 mux across the groups. The word is on the RAM
output in the fourth cycle after the slot, and the reader takes it from
there. Because the wheel is fixed, every reader gets its cell four cycles
after its slot, and no two reads compete for the pipeline. In the tiled
array the write passes the same registers as the read, so a read sees every
cell written in an earlier cycle, as in the behavioural model of simulation,
which has exactly the same latency.

Receive contexts
----------------

Cell assembly
~~~~~~~~~~~~~

Each context has three staging cells and up to two pre-allocated cells. Words
fill the newest staging cell from lane 0 up. A full cell is not ready to be
written until the first word of the next cell arrives, because only then do we
know that the frame goes on. At that word the context takes a pre-allocated
cell, stores its number as the next pointer of the full cell and starts the
new staging cell at that address. A cell that ends the frame is ready at once.
The oldest ready staging cell is written in the context's slot. Its link RAM
entry is written in the same cycle when it is not the head of its frame (the
link of cell n is written with cell n + 1), which keeps the link write port
free for splices in every other cycle.

At ``sop`` the first pre-allocated cell becomes the frame's head, and
``ctxhead`` shows it combinationally in the ``sop`` cycle
(``head[c]`` is always the first pre-allocated cell, ``head_valid[c]`` says
whether a frame starting now gets it). With no cell, or with no room in the
parser's record queue of the context, the frame is dropped whole and
``CNT_DROP_NO_CELL`` counts it for the port (8 for the host). A frame that
needs a cell later and finds none is truncated: the current cell becomes its
last, the status gets ``truncated`` and ``good`` low, and the rest of the frame
is discarded up to its ``eop``. The same happens past ``MaxFrameLenLimit``
bytes, which keeps every length within ``len_t``.

A cell written in the context's slot frees its staging cell in that same
cycle, and a ``sop`` or the next cell of the current frame may take it. The
writer learns its slot one cycle ahead from the wheel (``write_slot_next``)
and registers it. A preemptable context also needs to know whether the
express context of its port, which has the slot first, has a cell ready
(``slot_yield``). That input runs through ``head_valid``, ``no_cell``,
``cell_taken`` and ``cut_short`` (Paths through a receive context).

The writer registers ``rec_room``, so that no path runs from the parser's
queue to ``head_valid`` in one cycle. A frame gets its head when ``rec_room``
was high in the cycle before ``sop`` and no frame of the context started in
that cycle. This is safe because the parser's ``room`` already counts a record
still owed by the frame before and one for a frame starting now. One cycle
later the queue holds at most the first of these in addition, and only a frame
that started in between can owe a further record. For example, a one-word
frame at cycle 10 followed by a ``sop`` at cycle 11 would refuse the second
frame, even with room.

We do not handle that case, because no source sends it. Instead the checker
asserts that a ``sop`` never follows a ``sop`` of the same context in the next
cycle. The receive MAC and the merge sublayer write a context's FIFO at most
once per receive cycle, and they hold every full word back by one so that
the last can carry ``eop``. The first word of a frame is therefore written
at least two receive cycles after the last word of the frame before, with
the start word and the preamble in between. A Gray pointer value that lasts
12.8 ns is seen by the core, and ``bf_mac_rx_core`` reads in every cycle, so
the two words leave the FIFO at least three core cycles apart. The host
adapter takes at most one beat every two cycles, and the host header beat
lies between two frames, so its ``sop`` come at least four cycles apart. The
assertion runs in ``make unit-buf_path`` and in every top-level test.

Staging depth
~~~~~~~~~~~~~

At 10 Gb/s a word comes at most every second cycle and a port's two contexts
share its wire, so full cells come at most every 16 cycles per port, against
one write slot every 10 cycles. The tight case is a frame of 65 bytes without FCS:
its second cell holds one word and is ready two cycles after the first, and
the next frame may start about six cycles later. Three staging cells cover a
full cell waiting for its slot, a short last cell and the first cell of the
next frame. The ``buf_path`` test runs all eight ports and the host at line
rate with 65 to 69 byte frames.

Runts would break that bound if they kept their staging cells. A runt of 19
bytes with a gap of 5 bytes starts every nine cycles, and the host can send a
one-word frame every four cycles, both faster than the wheel writes one cell
per context. A bad frame that ended in its first cell is never read, because
its copies are discarded, so we do not write it at all. It gives its staging
cell back in the cycle of its ``eop``, and a bad one-word frame never takes
one. A frame truncated in its first cell does the same. Its record stays,
marked as having no cell, until its status is written, because the buffer
stage and the readers look frames up by head among the records.

A record without a cell retires without a write when it is the oldest or the
newest record of its context. As the oldest it retires in the slot of its
port unless the other context writes the last cell of a frame there, and the
cell writes of its context wait until it has gone, because a last cell
always retires the oldest record. As the newest it may retire while an older
frame still waits for its slot, except in the context's own slot while a last
cell is ready there. That keeps the choice of the retiring record on
registered state, so ``write_take`` and ``drop_take`` only qualify
``retire_valid``. A ``sop`` in the cycle of such a retirement takes the freed
record slot. Besides the own slot, a record without a cell retires in any
cycle in which no slot write retires a frame, through a round-robin pick
among the contexts that hold one, which is registered and held until taken.
It stays off the cell write port and the link RAM, and the status write port
is the only one it shares.

Take a 72-byte frame followed at the smallest gap by two runts of 4 frame
bytes each and a 64-byte frame, on one context. Both cells of the first
frame are ready at its ``eop``, and the second is written up to two
revolutions later. Each runt ends in its ``sop`` word, holds no staging cell and retires
as the newest record a few cycles later. The 64-byte frame then finds a
staging cell and a record free.

A start is still refused when runts on many contexts at once outrun the free
status write cycles, so that the three records of a context fill up with
records that wait to retire. Such a frame is counted in ``CNT_DROP_NO_CELL``
like any frame without a head cell. Staging room never refuses a start or
cuts a frame of legal input, which the checker asserts.

Frame records and progress
~~~~~~~~~~~~~~~~~~~~~~~~~~

A context keeps a record for each frame from ``sop`` until its last cell is
written, or until it retires without a write (Staging depth): head, length so
far, result, whether it has a staged cell, whether the writer owes a release,
and the maximum SDU it was given. Because cells of an ended frame can still
sit in staging while the next frame starts, a context can have up to three
records. They are visible to the buffer stage and to every reader. A record
without a cell may leave before an older one, so the retiring record is the
one named by ``retire_slot`` and need not be the oldest. The stage compares
``retire_slot``, and the readers search the records by head.

The progress of the frame whose cells are being written, once its first cell
is written, is shown as ``progress_head`` and ``progress_cells`` (cells
written so far). Writing the last cell retires the record and clears the
progress. In that same clock edge the frame status is written to both status
RAMs at the head's address, and ``done_head``, ``done_len`` and ``done_good``
take the frame's result. They keep it until the context retires its next
record, which can be a record without a cell a cycle later. A reader that
misses the head in ``done_*`` then reads the status RAM, which already holds
it. At most one record retires per cycle: the context that writes a last
cell in the write slot, or else one record without a cell. The status write
takes its head and status by an AND-OR of the contexts, without a priority
select.

A frame is therefore in one of three states for anyone outside the writer:

.. list-table::
   :header-rows: 1

   * - state
     - seen as
   * - not yet started in the RAM
     - head found among the records, not the progress head
   * - being written
     - head found among the records and equal to the progress head, with
       ``progress_cells`` cells readable
   * - ended
     - head not among the records; result in ``done_*`` while it shows that
       head, otherwise in frame status

The records are searched before the ``done_*`` copy. This matters when a
context gets back the head cell of one of its own older frames. The old
frame's result may still be in ``done_*``, but the new frame is in the
records.

Allocator
---------

After reset every context holds the two cells ``2c`` and ``2c + 1``, so a frame
can start in the first cycle after reset, and the never-used counter starts at
34. Cells come from the counter until it reaches ``CELLS``, so the buffer needs
no initialization sweep and ``init_busy`` is tied low. After that they come
from two free lists threaded through the link RAM (``CELLS`` x 15). Popping a
list reads the link of its head, and the read data becomes the new head one
cycle later, so one list can pop every second cycle. The allocator alternates
between the lists and reaches one cell per cycle. A list of one cell pops
without a read.

Requests come from contexts holding fewer than two cells. Contexts holding
none go first, and each group is served round robin. At most one cell is
granted per cycle.

Frees and splices
~~~~~~~~~~~~~~~~~

A free on ``free_in`` is held until the status RAM copy shared with the buffer
stage has a free read cycle (the stage has priority and uses at most every
second cycle). That copy has an output register, so the status arrives two
cycles after the read. It gives the tail and the length, and so the cell
count. The frame then waits in the splice queue (eight entries) until the link
write port is idle, and is spliced onto the end of the list that is not popped
in that cycle, or the shorter one. The splice writes the old tail's link to the
frame's head. A splice onto an empty list only sets head and tail.

Frees enter through a skid buffer (``bf_skid``), so ``free_in.ready`` is a
register and the stage's status read, which holds the free front, does not
reach ``bf_qm`` in the same cycle. The skid buffer passes a free on at once
while the free front takes it, and costs no cycle then.

The queue cannot overflow. The free front takes a free only while the queue
has an entry for the held free and for every status read in flight (up to
two), so a status result always finds room (asserted as ``a_splice_room``). The queue drains
one splice per idle link write cycle. Only a non-head cell write uses that
port, and the spare slot never writes, so at least one splice leaves per
revolution, plus one for every head cell written in it. Every frame writes one
head cell and is freed once, so in the long run there are more idle cycles
than splices. A burst of frees from the nine readers and from frames dropped
in the pipeline is held back in ``bf_qm`` by ``free_in.ready`` for at most a
few revolutions.

Cell accounting
~~~~~~~~~~~~~~~

``CELLS_IN_USE`` rises by one for every cell a context takes into a frame (at
``sop`` and at each new cell) and falls by the cell count when a free's status
arrives. Pre-allocated cells count as free. The high-water mark compares the
registered count and follows it one cycle later, because the sum of the
seventeen takes and the compare do not fit in one cycle.

Buffer stage
------------

The stage takes a beat every other cycle at most, and a frame beat leaves as a
descriptor exactly three cycles later. Management beats take the same three
cycles to ``mgmt_done`` and never produce a descriptor. The status RAM copy of
the stage registers its output, so the status of an ended frame is in a flop
when the rules are applied to it in cycle 2.

.. list-table::
   :header-rows: 1

   * - cycle
     - frame beat
   * - 0
     - Look up the head in the records of ``beat.frame.ctx``. A hit means the
       frame has not ended: the record is claimed (the writer now owes a
       release, and takes ``max_sdu``, ``sdu_check`` and the stream handle).
       A miss reads frame status. A hit on the record that retires in this
       same cycle counts as ended, and its status comes from the writer,
       because the RAM is written at this edge.
   * - 1
     - The status read is in flight. The writer's status of a frame that
       ended in cycle 0 waits in a register beside it.
   * - 2
     - For an ended frame: a bad frame gets ``DROP_BAD_FRAME`` and is counted
       (``CNT_DROP_BAD_FRAME`` for its ingress port), and a good frame longer
       than ``max_sdu`` with ``sdu_check`` gets ``DROP_SDU`` and raises
       ``sdu_viol`` with its handle. Frames already dropped upstream keep
       their reason. Then the descriptor is built. Ended frames get
       ``writer_ref`` 0 and length and cells from status. Open frames get
       ``writer_ref`` 1 and the beat's length, if it has one. ``dest`` is
       cleared for any drop. ``ct[p]`` is set for an open cut-through
       candidate going to port ``p`` when that port has ``ct_enable``.

The read latency does not open a window in which the stage sees stale
status, because the decision whether a frame has ended is still made in
cycle 0 and only the data arrives later. Take a frame whose last cell is
written in cycle w, so its status is written into both RAM copies at the end
of w:

.. list-table::
   :header-rows: 1

   * - beat's cycle 0
     - lookup
     - status used in cycle 2
   * - w - 1
     - record hit, the frame is open and claimed
     - none, the descriptor carries ``writer_ref`` 1 and the writer sends
       the release
   * - w
     - hit on the retiring record, the frame counts as ended
     - the writer's status, from the bypass register
   * - w + 1
     - miss, the RAM is read in w + 1
     - the RAM word, written at the end of w and read after it

No write to the same address can fall between the read and the use. A head
is written again only after the frame has been freed and its cell allocated
to a new frame, and a frame that is looked up or whose free is being read
still holds its cells. The allocator's reads are the same case: the frame is
freed, so its status no longer changes. No bypass is needed beyond the one
for cycle 0.

An open frame's maximum SDU is enforced by its writer from the next cycle on.
If the recorded length passes ``max_sdu``, the frame is ended there as bad
(``oversize`` in status), the rest of its words are discarded, and
``sdu_viol`` is raised once. A claim that lands after the last word but before
the last cell is written is judged the same way on the final length. The
check is not armed for frames dropped upstream, because nothing of theirs
will ever be sent. They are still claimed and freed by their release.

Writer release
--------------

When a record whose frame was claimed retires, its release (context, head,
result, length and cell count) enters a four-cycle delay line and leaves on
``eof``. The delay puts every release at least one cycle after the descriptor
that set ``writer_ref``, because the claim is at least in the retire cycle and
the descriptor leaves three cycles after the claim. Retirements come from cell
writes, which happen at most once per cycle, so releases need no queue and
stay in order per context.

Egress readers
--------------

Destination ``d`` hands a copy to reader ``2d`` (express) or ``2d + 1``
(``out_preemptable``), and the host destination to reader 16. The scheduler
sees ``deq_valid`` in cycle t, ``bf_qm`` shows ``out_valid`` in t + 1, the
reader takes the entry in that cycle, and its ``reader_idle`` bit is low from
t + 2. It stays low until the copy's last word is taken by ``bf_edit`` (or the
copy is discarded) and its decrement has been accepted into the ``ref_out``
register. The host destination's second lane always shows busy.

Start rule
~~~~~~~~~~

A copy taken while its port's ``tx_active`` is low is discarded at once and
counted (``CNT_DROP_TX_RESET``). The MAC counts the copies that a transmit
reset discards after they have left the reader. Otherwise the reader follows the frame
through the three states above in every cycle. A cut-through copy
(``entry.ct``) may start in the cycle in which progress shows
``CT_START_CELLS`` cells written (one after reset, so the copy starts as soon
as cell 0 is in the RAM). Any other copy starts when the frame has ended
good. The first cell read may go in that same cycle if it is the port's
slot. A copy whose frame has ended
bad before it started is discarded without a word. A frame that has ended is
known from ``done_*`` or, when the context has moved on, from the second
status RAM copy, which the seventeen readers share round robin. That copy
has an output register, so its word arrives two cycles after the grant, and
the copy may start and read cell 0 in that arrival cycle. Waiting one more
cycle for the reader's own result register would make a reader miss its
next slot between two copies of 69-byte frames at line rate.

Reading
~~~~~~~

A started reader asks for its port's read slot when its one-cell buffer holds
at most three words (one less than the read latency), its carry queue is
empty, no read is under way and the next cell is readable:
``n < progress_cells`` while the frame is open, ``n`` below the frame's cell
count once it has ended. The first read uses the head, later reads use the
next pointer of the cell before. The cell arrives four cycles after the slot
and fills the buffer (eight words, or as many as the last cell holds). Words
of the cell before that have not left by then, because ``bf_edit`` held
``ready`` low, move to a carry queue of three words and leave first. Only a
cell that is not the last of its frame is followed by a read, so the waiting
words are always the top words of a full buffer, and the queue copies words
5 to 7 and starts at the first that still waits. When
neither the buffer nor the queue holds a word, the arriving cell's first word
is sent in its arrival cycle, straight from the RAM output register, and the
buffer takes the rest. Words leave on ``eg`` one per cycle under ``ready``,
``eg_meta_t`` comes from the entry, ``host_rec`` from ``out_host`` with the
frame's length, and ``eop`` carries ``stomp`` when the frame ended bad.

At one cell per revolution a reader moves 16 Gb/s, so a cut-through copy to
an idle port catches up with the writer and then follows it one cell at a
time. Asking with three words left is what keeps that rate. Take a read in
slot s with ``ready`` high throughout. The cell's first word leaves in s + 4
and the last in s + 11. At the port's next slot, s + 10, two words are still
in the buffer, so the reader asks again. Waiting for an empty buffer would
miss that slot and halve the rate to 8 Gb/s.

The two readers of a port work independently, so a copy on the express
context can start while a copy on the preemptable context is in the middle of
its frame. They share the port's read slot, and the express reader gets it
whenever it asks. Its first cell is therefore read in the first slot of the
port after it may start, and the preemptable reader reads in the slots that
the express reader leaves. The express reader asks only while its own
transmit FIFO is below the MAC's read-ahead limit, which bounds how long the
preemptable reader goes without a slot (see the ``bf_mac`` document, Merge
sublayer).

Reading the last cell, or discarding the copy, makes the reader owe one
decrement for the head. The seventeen readers share ``ref_out`` round robin
through a one-entry register that holds still while ``bf_qm`` is not ready.
A copy of unknown length (``entry.len_valid`` low) pulses ``copy_end`` with
``copy_len`` when its last word leaves, or with 0 when it is discarded.
``copy_unknown_len`` is high while such a copy is in the reader.

Timing summary
--------------

.. list-table::
   :header-rows: 1

   * - event
     - cycle
   * - ``ctxhead`` for a frame starting in cycle s
     - s (combinational)
   * - cell 0 ready for writing
     - at the first word of cell 1, or at ``eop``
   * - cell written in slot w
     - progress and records change at the end of w and are seen from w + 1
   * - last cell written in w
     - status RAMs and ``done_*`` written at the end of w, release on ``eof``
       in w + 4 when owed
   * - beat in cycle b
     - descriptor (or ``mgmt_done``), ``sdu_viol`` of an ended frame and the
       end notice valid in b + 3
   * - cut-through copy, cell n shown written in cycle r
     - read in the port's first slot from r on, first word four cycles after
       the slot when the reader holds no other word
   * - status read by a reader granted in g
     - data used in g + 2
   * - frame status read by the stage or a free in g
     - data used in g + 2

Paths through a receive context
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every other output of ``bf_buf_writer`` comes from its flops alone, among
them ``retire_head``, ``retire_status``, ``retire_slot``, ``retire_owed``,
``drop_ready``, ``write_ready`` and ``done_*``. These are the paths from an
input to an output:

.. list-table::
   :header-rows: 1

   * - inputs
     - outputs
     - note
   * - ``rx_valid``, ``rx_sop``
     - ``no_cell``, ``cell_taken``, ``cut_short``
     - the word of this cycle
   * - ``rx_nbytes``
     - ``cell_taken``
     - through the length check
   * - ``rx_eop``, ``rx_status``
     - ``cut_short``
     - a cut frame that ends good
   * - ``write_take``, ``drop_take``
     - ``retire_valid``
     - qualify only, the retiring record is chosen from flops
   * - ``slot_yield``
     - ``head_valid``, ``no_cell``, ``cell_taken``, ``cut_short``
     - tied low on express contexts and the host. On a preemptable context
       it is ``write_ready`` of the express context, a few gates behind its
       flops

Resets
------

A core reset clears all control state: records, staging and pre-allocation
counts, the wheel, the free lists and counter, the splice queue, the readers,
the delay line and the drop counters. RAM contents are not reset and need no
sweep, because the never-used counter restarts and a list only holds cells
that were spliced onto it after reset. ``init_busy`` is always 0. The
receive streams carry no ``sop`` while the core is in reset. The ``rx``
``active`` flag is not used, because the MAC ends every started frame with an
``eop``.

Checkers
--------

The assertions are bound from ``rtl/chk/bf_buf_binds.sv``.

.. list-table::
   :header-rows: 1

   * - checker
     - properties
   * - ``bf_buf_cells_chk``
     - One allocation per cycle. No cell allocated twice without a free
       between. No write of an unallocated cell. No read of a cell that was
       not written. A frame retired without a write holds its head cell
       alone. Every free names the head of a retired frame. A splice frees
       exactly the frame's cells. The shadow of every cell is built only for
       ``CELLS`` up to 4,096.
   * - ``bf_buf_alloc_chk``
     - Grants go to requesters, one at a time. The splice queue never
       overflows. List counts stay within the cells handed out. No read and
       write of one link in a cycle. A list is not popped twice in a row.
   * - ``bf_buf_writer_chk``
     - No ``sop`` inside a frame, and none in the cycle after a ``sop``. A
       start with record room in the parser is refused only without a
       pre-allocated cell, or while the three records are full and one of
       them has no cell. No frame is cut for lack of staging room. A cell is
       written exactly when the context counted on its slot. Only a record
       without a cell retires without a write, and it shares a cycle with a
       write of its context only as the newest record and never with a last
       cell. No SDU event lost. Claims hit a live record and never the one
       retiring. Cells are written only when ready.
   * - ``bf_buf_reader_chk``
     - Copies only go to idle readers. Exactly one decrement per copy, before
       the reader goes idle. Words hold still under backpressure. No read
       before the start rule is met. A cut-through copy of an open frame
       starts only at ``CT_START_CELLS`` written cells. A cell never arrives
       with more words waiting than the carry queue holds, and the waiting
       words are the top words of the buffer.
   * - ``bf_buf_stage_chk``
     - Fixed latency of three cycles. Dropped frames have no destinations.
       Cut-through bits only on open frames and within ``dest``.

Verification
------------

``make unit-buf_path`` runs ``bf_buf`` with 256 cells against a testbench
model of the pipeline (one beat every other cycle, 29 cycles to the stage) and
of ``bf_qm`` (reference counts from the descriptors, dequeue under the timing
contract, frees when its own count reaches zero). Frame bytes, lengths,
results and SDU outcomes come from the testbench's own frames. The test ends
with ``PASS buf_path`` and covers:

.. list-table::
   :header-rows: 1

   * - phase
     - what is checked
   * - directed cases
     - A cut-through frame with no admitted copy is freed by its release. A
       copy taken while port 2's transmit side is down is discarded and counted
       while its frame is still being written. Maximum SDU on an ended frame
       (``DROP_SDU`` and one event) and on an open one (cut, stomped or
       discarded, one event). Twelve times, a copy dequeued on port 2's
       express context while a 1,500-byte copy is mid-read on its preemptable
       context sends its first word within 16 cycles of its dequeue (13
       measured) while the other copy goes on. With the slot priority
       reversed on a copy of the RTL, this check failed at 22 to 30 cycles,
       in a run made while the cell read still took one cycle.
   * - random traffic
     - Ports 0 to 2 and the host at line rate, 60 to 1,514 bytes, FCS errors,
       upstream drops, multicast, ``CT_START_CELLS`` at 3. Every copy byte
       for byte, stomp exactly for bad frames, cut-through copies that start
       before the frame ends. The run must contain stage lookups in the
       cycle in which their frame ends, status reads in the cycle after the
       status write of the same head.
   * - carried words
     - Ports 0 and 1 send ten frames of 600 to 1,514 bytes each. Every
       reader holds ``ready`` low for 12 cycles when the sixth word of the
       second cell in every four of its copy is next, and again at the last
       word of the fourth, so the next cell arrives while three words or one
       wait. Some arrival must carry three words at once, and every copy is
       checked byte for byte.
   * - exhaustion
     - Egress held while long frames arrive. Frames are dropped for no cell and
       truncated, and the high-water mark shows a full buffer.
   * - core reset
     - Reset in mid-traffic, a frame and a register read in the first cycle
       after it.
   * - all ports
     - Eight ports and the host at line rate with 65 to 69 byte frames.
   * - runt flood
     - Sixty runts of 19 bytes every nine cycles on the express contexts of
       ports 0 and 1, sixty host frames of 1 to 7 bytes every four cycles,
       and 200-byte frames on the preemptable context of port 1 meanwhile.
       Each run ends with a good 60-byte frame right behind its last runt.
       Every frame must get its head cell, all 180 runts must retire without
       a write, and the counters must match the model.
   * - runt staging
     - On the express and the preemptable context of port 0 and on the host,
       each alone, frames are timed as on XGMII at the smallest gap (five
       bytes from the terminate, starts on lane 0 or 4). First 40 groups of
       a frame of 68 to 116 bytes, two runts of 1 to 8 bytes and a 60-byte
       frame, with 200 to 400 idle cycles between groups, then 1,200 frames
       that mix runts of 1 to 59 bytes with good frames of 60 to 91 bytes
       (lengths without FCS). No frame is refused, every runt retires
       without a write and is dropped as bad, every good frame is forwarded
       whole, and ``CNT_DROP_NO_CELL`` does not move.
   * - refused runt
     - ``rec_room`` of the host context is held low for a one-word frame of
       6 bytes. The frame gets no head cell and is counted in
       ``CNT_DROP_NO_CELL`` of the host, and a 200-byte frame sent next on
       the same context gets its descriptor.
   * - end
     - Every frame got one descriptor, every open frame one release, every
       head was freed once, ``FREE_CELLS`` is ``CELLS``, the drop counters
       match the model, and writes to read-only or unmapped offsets answer
       ``err``.

A cut may only happen while the testbench's own count of cells held by frames
(an upper bound) is near ``CELLS``. Anywhere else a truncated frame fails the
test.

State in flops and cell count
-----------------------------

We listed the state that ``bf_buf`` keeps in flops, outside its four RAMs, to
find arrays that should move into ``bf_ram_1r1w``. The bit counts come from
the RTL. They agreed with the flops Yosys infers per module before each
receive context gained the staged flag of its three records and its
registered write slot, four bits that the two receive context rows below
include and that have not been compared with Yosys.

.. list-table::
   :header-rows: 1

   * - state
     - bits each
     - instances
     - bits
   * - staging cells of a receive context, data
     - 1,536
     - 17
     - 26,112
   * - staging cells of a receive context, control
     - 114
     - 17
     - 1,938
   * - frame records of a receive context (three of 55 bits)
     - 165
     - 17
     - 2,805
   * - pre-allocated cells, progress, ``done_*``, pointers, write slot of a
       receive context
     - 129
     - 17
     - 2,193
   * - cell buffer of a reader
     - 512
     - 17
     - 8,704
   * - carry queue of a reader (one word before, three now)
     - 64, now 192
     - 17
     - 1,088, now 3,264
   * - entry, host entry, frame result and read state of a reader
     - 407, now 411
     - 17
     - 6,919, now 6,987
   * - buffer stage pipeline
     - 2,980
     - 1
     - 2,980

No single array in flops holds more than 4,096 bits. The largest is the
staging data of one context, 1,536 bits, and the largest group of arrays is
the staging of all 17 contexts. That group cannot share one
``bf_ram_1r1w``, because every context may add a word in the same cycle
while the RAM takes one write, and the seventeen cell buffers are read by
seventeen readers at once in the same way. So nothing was moved. The frame
status copies were already RAMs. The only larger arrays in flops are the
pipeline registers of the tiled cell RAM (the group registers), which are
not storage.

The cell count is a generic Yosys synthesis of ``bf_buf`` at full size with
``BF_RAM_MACROS`` defined, the register file tiles as black boxes and the
cell RAM left out (``yosys -s syn/buf_stat.ys`` from the repository root),
and the same of the cell RAM alone (``syn/buf_cells_stat.ys``). Cells are
Yosys's generic gates and flops, without the tiles and the scope markers.
These are not the ASAP7 figures of ``make synth``.

.. list-table::
   :header-rows: 1

   * - design
     - before (read latency 2)
     - now (read latency 4)
   * - ``bf_buf`` without the cell RAM, cells
     - 211,894
     - 208,810
   * - of them flops
     - 51,575
     - 53,831
   * - cell RAM, cells
     - 214,795
     - 225,638
   * - of them flops
     - 8,444
     - 17,852

Outside the cell RAM the count fell by 3,084 cells while the flops rose by
2,256, mostly for the larger carry queues. We have not traced which change
saved the logic. A first version that loaded each carry entry from any
buffer word counted 245,076 cells, which is why the queue now copies the top
three words (see Reading). The cell RAM gained 9,408 flops, the 16 group copies of its inputs and the
output register. We gave the group registers their own load enables,
because Yosys merged identical copies into one register, which would have
brought back the fan-out to all 2,304 tiles. The run took about 4 minutes and
under 1.2 GB for each design.

Open points
-----------

* The egress rate with minimum-size frames is not measured. After each copy a
  reader goes idle, and the next copy's first cell waits up to a revolution
  for its slot, so back-to-back 64-byte frames may leave gaps on the wire.
* Staging is 17 x 3 cells of flops (26,112 data bits), see State in flops
  above.
* A late SDU event waits in a one-entry register per context. The checker
  asserts that a second one never arrives before the first has left.
* The cell ownership model lets a context hold one pre-allocated cell. The
  RTL holds up to two, so that a context always has a head ready after a
  two-cell frame. Its other decisions hold in the RTL, among them that a frame
  ending in the cycle of its stage lookup counts as ended and sends no
  release.
* With ``CT_START_CELLS`` at 1 a cut-through copy can run dry. Cell n + 1 of
  the ingress frame is in the RAM at most about 40 cycles after its first byte
  arrived (two cycles for the next word, up to ten for the write slot, up to
  ten for the read slot and four for the read), while the egress has sent the
  64 bytes of cell n in 16. Three cells cover that worst case at the cost of
  about 100 ns of latency. The start value that meets both the underrun-free
  and the 400 ns requirement has not been measured.
* Nothing here has been timed yet. The cell RAM, its distribution to the
  tiles and both status reads are pipelined for the core clock. The paths
  expected to be longest now are listed in the Synthesis and timing
  document, section Timing risks. The buffer stage lookup and the readers'
  17-way progress mux are not pipelined.
