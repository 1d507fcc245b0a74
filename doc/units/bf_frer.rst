bf_frer
=======

``bf_frer`` is the FRER stage of the ingress pipeline. It holds one sequence
generation entry and one sequence recovery instance per stream handle. For
every frame with a handle it runs recovery (vector or match) on the sequence
number that ``bf_parse`` decoded from the R-TAG, decides pass or discard, and
then gives tagless frames of a generating handle their next number. It also
issues the timer scan beats that serve the reset timeout and the latent
error test. The rules that a frame sees are in the section Frame replication
and elimination of the Interface document.

Pipeline
--------

A beat enters in cycle 0 and leaves ``beat_out`` in cycle 4, every time.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - work
   * - 0
     - Both RAMs (generation 1,024 x 17, recovery 1,024 x 112) are read at
       the frame's handle or the management index.
   * - 1
     - The newest entries are chosen (see Forwarding). We compute
       d = s - r and r - s, the window flags against the history length,
       the timeout test (present unit minus last pass time against
       ``FRER_RESET_TIMEOUT``) and, for scan beats, the latent difference
       against ``FRER_LATENT_DIFFERENCE``.
   * - 2
     - Decision: pass or discard, the new history (shift by d or set bit
       -d), the mask of numbers that leave the window unseen, the latent
       difference, the generation number. The beat gets ``drop``,
       ``rtag_op`` and ``seq``, and the two counter events of the beat are
       registered.
   * - 3
     - Both RAMs are written. The first counter event goes out, and the lost
       mask is counted.
   * - 4
     - ``beat_out``. The second counter event goes out.

A beat never needs more than two counter events (for example a reset found
by the frame, then passed, or passed, then lost), and beats are at least two
cycles apart, so one ``cnt`` port carries every event without a queue.

Forwarding
----------

The read in cycle 0 can miss the writes of the two beats before. A beat two
cycles behind reads the RAM while the earlier beat is still in its decision
cycle, and a beat three cycles behind reads it in the same cycle as the write,
which returns the old word. Cycle 1 therefore takes the entry from the write
stage when its address matches, else from the hold stage (the write of the
cycle before), else from the RAM. The same holds for the generation entry.
With this, two copies of one sequence number two cycles apart are decided as
if one after the other: the second one sees the first one's history bit and
is discarded.

We keep the decision in cycle 2, not in cycle 1, because the shift of a
32-bit history by a 5-bit distance after a 16-bit subtract and a window
compare does not fit one 3.2 ns cycle with the forwarding multiplexer in
front of it. The lost count is a population count of up to 31 bits and is
only needed for the counter, so it is made in cycle 3, after the state is
final.

Timer scan
----------

The scan issues ``TBL_FRER_TIMER`` beats (``MGMT_SCAN``) on ``mgmt_req`` for
instances 0 to ``STREAMS`` - 1 in turn. After a grant it waits
``FRER_SCAN_INTERVAL`` cycles before it requests the next one. Data bit 0 of
a beat asks for the latent error test and bit 1 for the latent error reset.
Both are decided when the beat for instance 0 is formed and then kept for the
whole round. Two counters of timer units (bits 31:12 of the local tick)
measure the test and reset periods from the start of the last round that
tested or reset.

In the pipeline a scan beat of an enabled instance that has timed out sets
take any and counts ``CNT_FRER_RESETS``. An instance that is already taking
any is not reset again, so a silent instance counts one reset. The test adds
a latent error when the difference lies outside the allowed band, and the
reset clears the difference and counts ``CNT_FRER_LATENT_RESET``. The beat is
marked ``done`` and is dropped by ``bf_csr``, which waits only for its own
commands.

The last pass time is 20 bits of timer units and wraps after 13.7 s. The
timeout register is at most 2^19 - 1 units, and the scan visits every
instance at least once per round, so an instance that is not taking any
never shows an elapsed time past the wrap.

Latent errors
-------------

A latent error raises ``FRER_IRQ_STATUS`` bit 0, which with its mask drives
``irq`` (bit 2 of ``IRQ_STATUS``), counts ``FRER_LATENT_ERRORS`` and stores
the instance in ``FRER_LATENT_HANDLE``. The per-instance count is in the
recovery entry, because the per-stream counter block has no code to spare.

Management
----------

Beats of ``TBL_FRER_GEN`` and ``TBL_FRER_REC`` read or write one entry and
set ``done``, or ``error`` for an index beyond ``STREAMS`` or during the
initialization sweep. A write of a recovery entry loads the present timer
unit as its last pass time. Beats of other tables pass untouched.

Initialization
--------------

After reset the stage clears one entry of both tables per cycle and holds
``init_busy`` until all ``STREAMS`` entries are done. During the sweep no
frame is numbered or recovered, table beats get ``error`` and the scan is
idle.

Verification
------------

``make unit-frer_seqgen`` checks generation against a model of the
generation table. ``make unit-frer_recovery`` drives frames, table beats and
scan beats into the stage at full size and checks every beat, every counter
event and the interrupt against a model of both algorithms written from the
Interface document. It covers the wrap amid duplicates, copies of one number
two and three cycles apart, a reset timeout between two copies, vector and
match on the same traffic, rogue numbers, a latent error from a silent path,
tagless frames, and long random runs with two to four paths that reorder and
duplicate.

``bf_frer_rec_chk`` (bound in every simulation) keeps its own record of the
numbers each instance has passed since it was last taken as new and asserts
that no number passes twice within the history, and that a frame is taken as
new only after a write with take any, a scan that found a timeout or a
timeout of its own. ``make formal`` proves the same property with
SymbiYosys, as described in the Formal proofs document.
