Mutation testing
================

We check the unit tests by planting deliberate bugs in the RTL and seeing whether the tests
notice. Each bug (a mutant) is a change of one operator on one line. It is planted only in a
copy of the tree under ``build/mutants/<id>/tree``, never in ``rtl/``, and the copy runs the
one unit test that should catch it. The mutants live in one table, ``dv/mutants/mutants.tsv``:
the 30 of the first draw and the rows that later draws added. Every row gives the file and line, the line before and after the
change, whether the line is control or data logic, and the make target of the test.

A unit's rows join CI in the landing where that unit's test first passes. Mutants do not wait
for the top level.

Running
-------

``make mutants`` first runs the unit test of every row on the unmodified tree. A row whose
test fails there is reported as ``NOTRUN`` and is not counted, because a test that fails
anyway cannot catch anything. A test that hits the wall-clock limit there makes its rows
``ERROR``. With ``MUTANT_BASELINE`` set to the log folder of a ``make test`` run on the same
tree (``build/test-logs``), the unit results of that run are taken instead of running the
tests again, which is what CI does. The other rows run in parallel (``MUTANT_JOBS``, by default
the number of cores), each in its own copy, and every row prints one line.

============  ===============================================================================
verdict       meaning
============  ===============================================================================
KILLED        The test printed its ``FAIL`` line (its cycle watchdog included), or the
              simulation stopped with a Verilator ``%Error`` (an assertion, ``$fatal``, or
              a model that does not converge).
SURVIVED      The test printed ``PASS`` and exited cleanly.
NOBUILD       Verilator rejected the mutant, or the old text is no longer on its line and
              not found exactly once elsewhere in the file. This is not a kill.
ERROR         The run hit the wall-clock limit (``MUTANT_TIMEOUT``, 1,800 s), crashed, left
              no result line, or the row names a unit test that does not exist. This is not
              a kill.
NOTRUN        The unit test fails without the mutant (it is listed in
              ``dv/known_failures.txt``).
============  ===============================================================================

A tally follows. The target fails when a mutant survives without a waiver or a proof of
equivalence, when any row ends in ``ERROR``, or when more than two rows are waived.
``make mutants-record`` does the same run and writes each verdict into the status column.
A status that starts with ``waived`` or ``equivalent`` is kept while the row still survives.
Logs stay in ``build/mutants/<id>/`` (``make.log``, and ``build.log`` and ``run.log`` under
``tree/build/unit/<test>/``).

Survivors
---------

A survivor either gets a stronger check in its unit test or is shown to be equivalent to the
design. ``dv/mutants/equiv.sh <id>`` runs eqy on the copy left by the last run against the
same copy with the line put back, so later edits of ``rtl/`` do not get in the way. It works
on the module of the mutated file or on a module named after the id, with optional ``-G``
overrides to keep the FIFOs and RAMs small. Every partition is first tried by temporal
induction in Yosys (``sat``, depth 20) and then by SymbiYosys k-induction (``sby``, depth
20). Both are unbounded proofs when they succeed. ``EQUIVALENT`` is printed only when eqy
proves the whole design, and only then may the row's status be set to ``equivalent``,
together with the parameters of the proof. At most two rows may be waived instead, each with
its reason in the status column.

Drawing the lines
-----------------

``dv/mutants/draw.py`` drew the lines once, with seed 7::

    python3 dv/mutants/draw.py --seed 7

It reads the ``.sv`` files of the eleven units and of ``rtl/common``. A line is a candidate
when at least one operator below applies to it. Comments, declarations, port and parameter
lists, parameter overrides, loop headers, ``initial`` blocks, assertions and the insides of
preprocessor conditionals (``ifdef`` blocks) are skipped, as are generate conditions on
parameters alone. A declaration that runs over several lines is skipped as a whole.
Bound checkers in ``rtl/chk`` are not drawn from.

A line is control when it holds an ``if`` or ``case`` condition or a ``?:`` select, or when
it assigns a one-bit signal or a signal whose name marks it as a valid, ready, enable,
state, pointer, count or similar flag. Every other line is data. Each unit gets at least one
row and the rest of the 30 in proportion to its lines of code. Half of a unit's share is
control and half is data, and an odd row alternates between the two kinds from unit to unit,
so that 15 of each are drawn.

For each unit and kind the candidate list goes through ``shuf -n <count>`` with a random
source made of the seed repeated, so the draw can be repeated exactly. The operator of a
drawn line is taken from the list of those that apply to it, at the position given by the
line number modulo the length of that list, and acts on the first place in the line where
it fits. A change that would leave a register assigned its own value is not used.

============  ===============================================================================
operator      change
============  ===============================================================================
eq_ne         ``==`` and ``!=`` swapped
lt_le         ``<`` and ``<=``, or ``>`` and ``>=``, swapped (a ``<=`` only inside
              parentheses, so an assignment is never changed)
and_or        ``&&`` and ``||`` swapped
plus_minus    binary ``+`` and ``-`` swapped (not inside a width cast)
bit_and_or    binary ``&`` and ``|`` swapped, ``^`` made ``&``
const_flip    ``1'b0`` and ``1'b1`` swapped
drop_not      a ``~`` or ``!`` removed
if_invert     the whole condition of an ``if`` inverted
bit_index     a constant index ``[k]`` made ``[k-1]``, or ``[0]`` made ``[1]``
============  ===============================================================================

The table is committed before any run. A row leaves it only when it does not build or its
line is gone, and a later draw (``--add``) only appends rows, skipping lines already in the
table.

A later draw can be limited to new files with ``--files``. The lines are then grouped by the
unit test that the file maps to (``FILE_TEST`` in the script), not by unit, and each test gets
one control and one data row. Rows m31 to m42 were added this way, again with seed 7, for the
files that arrived after the first draw::

    python3 dv/mutants/draw.py --add --files bf_sched_port.sv bf_sched_ats.sv \
        bf_psfp_meter.sv bf_psfp_gates.sv 'bf_frer*.sv' 'bf_ram_tile*.sv'

No operator fits a data line of ``bf_ram_tiles`` or ``bf_ram_tile``, so both rows of
``ram_tiles`` are control. The gate list engine (test ``sched_gate``) was left out of this
draw because its single file was to be split into several, which would have taken every
drawn line away. Once the split into ``bf_gate_engine``, ``bf_gate_planner``,
``bf_gate_executor`` and ``bf_gate_sequencer`` had landed, ``FILE_TEST`` was widened to
``bf_gate_*.sv`` and rows m43 and m44 were drawn the same way, with seed 7::

    python3 dv/mutants/draw.py --add --files 'bf_gate_*.sv'

Three files had arrived since that draw and were not being changed: the word synchronizer
``bf_sync_word`` (whose only test is ``mac_rx``, through the port configuration it carries),
the two-step timestamp queues ``bf_time_txts`` (test ``time_map``) and the gate executor
``bf_gate_executor`` (test ``sched_gate``). ``FILE_TEST`` was widened for the first two, and
rows m45 to m50 were drawn the same way, with seed 7::

    python3 dv/mutants/draw.py --add --files bf_gate_executor.sv bf_time_txts.sv \
        bf_sync_word.sv

No operator fits a data line of ``bf_time_txts``, so both of its rows are control. Files
that were being rewritten at the time (in ``rtl/edit``, ``rtl/buf``, ``rtl/psfp``,
``rtl/mac`` and parts of ``rtl/sched``) were left for a draw after they land.

Every copy builds its unit test against the one Verilator run-time library that ``make``
builds in ``build/vlib/`` (``MUTANT_VLIB_DIR``), so a row no longer compiles the library.

Results
-------

The first table below is from ``make mutants-record`` on the first 30 rows. Every unit test
named in them passed on the unmodified tree, so all of them ran. After the first run ``buf_path`` got a stronger check
(see m22), and m20 and m22 were run again with ``bash dv/mutants/run.sh m20 m22``. The
equivalence of m03 was proved with ``dv/mutants/equiv.sh``. A last run of all rows
(``bash dv/mutants/run.sh``) gave the verdicts below and passed, except that the rows of m07
and m20 are from the later runs described after the table.

===  ======  =======  ==========  ==================  ==========  =================================
id   unit    kind     operator    test                result      caught by
===  ======  =======  ==========  ==================  ==========  =================================
m01  mac     control  if_invert   unit-mac_host       killed      FAIL line
m02  mac     control  and_or      unit-mac_host       killed      FAIL line
m03  mac     control  bit_index   unit-mac_rx         equivalent  eqy proof
m04  mac     data     const_flip  unit-mac_rx         line gone   not run
m05  mac     data     const_flip  unit-mac_tx         killed      cycle watchdog
m06  edit    control  drop_not    unit-edit           killed      FAIL line
m07  edit    data     plus_minus  unit-edit           killed      FAIL line
m08  time    control  if_invert   unit-time_phc       killed      FAIL line
m09  time    data     bit_index   unit-time_phc       killed      FAIL line
m10  parse   control  eq_ne       unit-parse_sid      killed      FAIL line
m11  parse   data     bit_index   unit-parse_extract  killed      FAIL line
m12  parse   data     bit_and_or  unit-parse_sid      killed      FAIL line
m13  fdb     control  and_or      unit-fdb_learn      killed      FAIL line
m14  fdb     control  if_invert   unit-fdb_learn      killed      FAIL line
m15  fdb     data     bit_index   unit-fdb_learn      killed      FAIL line
m16  psfp    data     const_flip  unit-psfp_sdu       killed      FAIL line
m17  frer    control  const_flip  unit-frer_seqgen    line gone   not run
m18  sched   data     drop_not    unit-sched_select   killed      FAIL line
m19  buf     control  const_flip  unit-buf_path       killed      assertion a_read_written
m20  buf     control  drop_not    unit-buf_path       killed      assertion a_read_written
m21  buf     data     and_or      unit-buf_path       killed      FAIL line
m22  buf     data     const_flip  unit-buf_path       killed      FAIL line (new cut-through check)
m23  qm      control  plus_minus  unit-qm_refcount    killed      assertion a_count_not_negative
m24  qm      control  const_flip  unit-qm_queues      killed      FAIL line
m25  qm      data     plus_minus  unit-qm_queues      killed      FAIL line
m26  csr     control  lt_le       unit-csr_axil       killed      FAIL line
m27  csr     data     bit_index   unit-csr_axil       killed      FAIL line
m28  csr     data     drop_not    unit-csr_axil       killed      FAIL line
m29  common  control  and_or      unit-cdc_fifo       killed      FAIL line
m30  common  data     bit_index   unit-crc            killed      FAIL line
===  ======  =======  ==========  ==================  ==========  =================================

In that run (``make mutants``) 27 rows ran: 25 were killed, one is equivalent and one is
waived. Rows m04, m07 and m17 had lost their lines. Of the first 30 rows only m07 and m20 have
been run since, m07 after it was anchored again and m20 after its case was added (below).

The rows of the second draw and m07 were run once with
``bash dv/mutants/run.sh --record m07 m31 ... m42``, with ``MUTANT_JOBS=3`` and
``MUTANT_TIMEOUT=3600``, the longer limit because the machine was loaded by other builds.
Eleven rows were killed. m41 and m42 were not run then, because ``unit-sched_port`` failed
on the unmodified design. Once it passed again they were run with
``bash dv/mutants/run.sh m41 m42`` and both were killed.

===  ======  =======  ==========  ==================  ==========  =================================
id   unit    kind     operator    test                result      caught by
===  ======  =======  ==========  ==================  ==========  =================================
m31  frer    control  bit_index   unit-frer_recovery  killed      FAIL line
m32  frer    data     bit_index   unit-frer_recovery  killed      FAIL line
m33  psfp    control  bit_index   unit-psfp_gate      killed      FAIL line
m34  psfp    data     const_flip  unit-psfp_gate      killed      FAIL line
m35  psfp    control  and_or      unit-psfp_meter     killed      FAIL line
m36  psfp    data     plus_minus  unit-psfp_meter     killed      FAIL line
m37  common  control  eq_ne       unit-ram_tiles      killed      FAIL line
m38  common  control  if_invert   unit-ram_tiles      line gone   not run
m39  sched   control  const_flip  unit-sched_ats      killed      FAIL line
m40  sched   data     bit_index   unit-sched_ats      killed      FAIL line
m41  sched   control  if_invert   unit-sched_port     killed      FAIL line
m42  sched   data     plus_minus  unit-sched_port     killed      FAIL line
===  ======  =======  ==========  ==================  ==========  =================================

The gate list engine rows were committed and then run with
``bash dv/mutants/run.sh --record m43 m44`` (``MUTANT_BUILD=build/mutants``,
``MUTANT_JOBS=3``). Both survived that first run. ``sched_gate`` got two directed cases
(see m43 and m44 below), and the same command then killed both.

===  ======  =======  ==========  ==================  ==========  =================================
id   unit    kind     operator    test                result      caught by
===  ======  =======  ==========  ==================  ==========  =================================
m43  sched   control  const_flip  unit-sched_gate     killed      FAIL line (new step case)
m44  sched   data     plus_minus  unit-sched_gate     killed      FAIL line (new wrap case)
===  ======  =======  ==========  ==================  ==========  =================================

With these two rows the table holds 44: 40 killed, one equivalent (m03), three with their
line gone (m04, m17, m38) and none waived.

Rows m45 to m50 were committed and then run with
``bash dv/mutants/run.sh m45 ... m50`` (``MUTANT_JOBS=2``, the unit results taken from a
``make test-unit COVERAGE=1`` run on the same tree). Five were killed and m45 survived. After
the assertion described under m45 was added, ``bash dv/mutants/run.sh --record m45 ... m50``
killed all six.

===  ======  =======  ==========  ==================  ==========  =================================
id   unit    kind     operator    test                result      caught by
===  ======  =======  ==========  ==================  ==========  =================================
m45  common  control  const_flip  unit-mac_rx         killed      assertion a_load_follows_send
m46  common  data     const_flip  unit-mac_rx         killed      FAIL line
m47  sched   control  if_invert   unit-sched_gate     killed      FAIL line
m48  sched   data     bit_index   unit-sched_gate     killed      FAIL line
m49  time    control  const_flip  unit-time_map       killed      assertion a_level_matches_order
m50  time    control  if_invert   unit-time_map       killed      assertion a_level_matches_order
===  ======  =======  ==========  ==================  ==========  =================================

The table now holds 50 rows. A run of all of them with ``make mutants`` (``MUTANT_JOBS=2``,
the unit results taken from the same ``make test-unit COVERAGE=1`` run) then passed in 16
minutes 51 seconds on the shared eight-thread machine: 46 killed, one equivalent (m03), three
with their line gone (m04, m17, m38) and none waived.

The rows that were waived or not killed by their test are explained here.

m45 (``bf_sync_word``) resets the destination's answer toggle to 1 instead of 0 in a reset
of both sides. After such a reset the destination then sees a request that was never sent,
loads the holding register (which the source has just reset, so the value does not change)
and answers, and the first real write waits for that extra round trip. The configuration the
MAC uses is never wrong, so ``mac_rx`` passed. The new bound checker
``bf_sync_word_send_chk`` asserts that the destination loads only after a send since the last
reset of both sides. The unmodified ``mac_rx``, ``mac_preempt`` and ``mac_tx_core_reset``
pass with it, and against the mutant it fires at the first load after the reset.

m43 (``bf_gate_planner``) lets the restart after a phase step apply the hold or release
advance to entry 0, where the Interface document (Hold and release) sets ``hold`` at the
restart itself. ``sched_gate`` had run steps only with both advances at zero, so the
mutant passed. The hold advance case now ends with a step of 20,000 ns taken while
``hold`` is low. The test expects ``hold`` to stay low until the restart, where entry 0
(set and hold) raises it, and then to follow the advances again. Against the mutant,
``hold`` rises 300 ns before the restart and the test fails with ``hold across a step``.

m44 (``bf_gate_sequencer``) subtracts the carry of the low word instead of adding it when the
8,192 ns margin is added to ``t(A)`` or ``t(s)``. The carry is set only when the low 32 bits
of that time are within 8,192 ns of wrapping, which no earlier case of ``sched_gate`` hit.
A last step now lands 5,000 ns before such a wrap. The mutant then finds the restart time
2^32 ns too early, restarts the list at once, and the test fails with ``gate states``.

m03 (``bf_mac_port``) connects the ``wr_level`` output of the receive FIFO to the second
element of ``rx_wr_level`` instead of the first. Nothing in the port reads
``rx_wr_level``, so the change cannot be seen at any output. eqy proved the mutant
equivalent to the design on ``bf_mac_port`` with both FIFOs reduced to four entries
(``-G TX_FIFO_DEPTH_LOG2=2 -G RX_FIFO_DEPTH_LOG2=2``). Every partition was proved.

m04 (``bf_mac_rx``) was drawn from line 257 of a version of the file that was never
committed, since the MAC was being changed at the time. No committed version has its old
text ``event_only: 1'b0,`` on that line, and the file now holds it six times. Nothing shows
which of the six was drawn, so the row stays line gone. Under the table rules such a row
leaves the table.

m07 (``bf_edit_ctx``) was killed in the first run. The chunk stage has since been rebuilt,
and its running chunk length replaced by a count of the kept bytes ahead of each byte. The
row was anchored again on the same fault in the new code, the kept-byte count decremented
instead of incremented (line 203), and ``bash dv/mutants/run.sh --record m07 m29`` killed it
with a FAIL line of ``unit-edit``.

m29 (``bf_sync_pulse``) turns the change detect into an OR with the settle condition. The
settle count of the destination now runs to eight cycles, so the line changed, and the row
was anchored on the same expression at line 73. The same run killed it with a FAIL line of
``unit-cdc_fifo``.

m37 (``bf_ram_tiles``) inverts the word select of packed narrow words. When the read mux
got its registered row groups, the select became a signal that is either the held word index
or its registered copy, so the row was anchored again on the same compare at line 174.
``bash dv/mutants/run.sh --record m37`` killed it with a FAIL line of ``unit-ram_tiles``.

m08 (``bf_time_regs``) inverts the reset of the held high words. The per-port two-step
registers moved its line from 287 to 292 without changing it, and the file holds the same
text six times, so the row was anchored at the new line. ``bash dv/mutants/run.sh m08``
killed it again with a FAIL line of ``unit-time_phc``.

m38 (``bf_ram_tiles``) inverted the read-pending test of the registered read. The output
register now loads in every cycle and the flag is gone, so the row is line gone.

m17 (``bf_frer``) tied the counter output high while nothing was counted. It was killed in
the first run, but the tie-off went when sequence recovery was built, since ``cnt`` is now a
register loaded from the event registers. The fault no longer exists anywhere in the file,
so the row stays line gone and leaves the table under the same rule. ``bf_frer`` now has
rows m31 and m32 from the second draw.

m20 (``bf_buf_writer``) keeps the writer from discarding the rest of a frame it refused at
sop. For a frame of two or more words this makes no difference, because the writer also
ignores words outside a frame. The difference shows only for a one-word frame (a runt of at
most 8 bytes after the FCS is removed, which the MAC does deliver). The mutant then ignores
the sop of the next frame on that context. The row was first waived, because the only
refusal ``buf_path`` can force is a missing parser record, and the bound checker's
``a_staging_at_sop`` took every such refusal for a fault. The assertion now takes
``record_room`` into account, and ``buf_path`` ends with a case for this row. It holds
``rec_room`` of the host context low for a one-word frame of 6 bytes, then sends a frame of
200 bytes on the same context. The testbench expects the runt to be refused and counted once
in ``CNT_DROP_NO_CELL`` of the host, and the second frame to be written and described. The
unmodified design passes. Against the mutant, the scoreboard reports the second frame cut to
65 bytes, and the simulation is then stopped by ``a_read_written`` of the cell checker. The
row was run again with ``bash dv/mutants/run.sh m20`` and was killed.

m22 (``bf_buf_writer``) freezes the count of cells written so far by a frame in progress.
Cut-through readers then stop after the first cell and resume only when the frame is
complete. The data stay correct, so ``buf_path`` first passed. The test now also requires at
least one cut-through copy of a frame of 512 bytes or more to have sent three cells
(192 bytes) before the last word of that frame was received. The unmodified design passes
this check and the mutant fails it.
