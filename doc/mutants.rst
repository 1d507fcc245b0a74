Mutation testing
================

We check the unit tests by planting bugs in the RTL and seeing whether the
tests notice. These mutants are deliberate test bugs, each a change of one
operator on one line. A mutant is planted only in a copy of the tree under
``build/mutants/<id>/tree``, never in ``rtl/``, and the copy runs the one unit
test that should catch it. The rows live in ``dv/mutants/mutants.tsv`` with
the file and line, the text before and after, control or data, the make
target of the test and the status. A unit's rows join CI in the landing where
its test first passes, without waiting for the top level.

Running
-------

``make mutants`` first runs the unit test of every row on the unmodified
tree. With ``MUTANT_BASELINE`` set to the log folder of a ``make test`` run on
the same tree (``build/test-logs``), as in CI, those results are taken from
the logs instead. The rows then run in parallel (``MUTANT_JOBS``, by default
the number of cores), each in its own copy against one shared Verilator
library in ``build/vlib/``, and each prints one line.

============  ===============================================================
verdict       meaning
============  ===============================================================
KILLED        The test printed ``FAIL`` (its cycle watchdog included), or the
              simulation stopped with a Verilator ``%Error`` (an assertion,
              ``$fatal``, or a model that does not converge).
SURVIVED      The test printed ``PASS`` and exited cleanly.
NOBUILD       Verilator rejected the mutant, or the old text is neither on its
              line nor exactly once elsewhere in the file. Not a kill.
ERROR         The run hit ``MUTANT_TIMEOUT`` (1,800 s), crashed, left no
              result line, or names a test that does not exist. Not a kill.
NOTRUN        The unit test fails without the mutant, so the row is not
              counted.
============  ===============================================================

The target fails when a mutant survives without a waiver or a proof of
equivalence, when any row ends in ``ERROR``, or when more than two rows are
waived. ``make mutants-record`` also writes each verdict into the status
column, and a status starting with ``waived`` or ``equivalent`` is kept while
the row still survives. Logs stay in ``build/mutants/<id>/``.

A survivor gets a stronger check in its test or is shown equivalent.
``dv/mutants/equiv.sh <id>`` runs eqy on the copy of the last run against the
same copy with the line put back, on the module of the mutated file, with
optional ``-G`` overrides to keep FIFOs and RAMs small. Every partition is
tried by temporal induction in Yosys (``sat``, depth 20) and then by
SymbiYosys k-induction (depth 20). Only when eqy proves the whole design does
it print ``EQUIVALENT``, and only then may the status say ``equivalent``, with
the parameters of the proof.

Drawing the lines
-----------------

``dv/mutants/draw.py --seed 7`` drew the first 30 rows from the ``.sv`` files
of the eleven units and ``rtl/common``, never from ``rtl/chk``. Comments,
declarations, port and parameter lists, loop headers, ``initial`` blocks,
assertions, ``ifdef`` blocks and generate conditions on parameters alone are
skipped. A line is control when it holds an ``if`` or ``case`` condition or a
``?:`` select, or assigns a one-bit signal or a valid, ready, enable, state,
pointer or count. Every other line is data. Each unit gets at least one row
and the rest in proportion to its lines, half control and half data, an odd
row alternating between the kinds, so 15 of each were drawn.

For each unit and kind the candidates go through ``shuf -n <count>`` with the
seed repeated as its random source, so the draw can be repeated. A drawn
line's operator is taken from those that apply, at the line number modulo
their count, and acts on the first place it fits. A change that would assign
a register its own value is not used.

============  ===============================================================
operator      change
============  ===============================================================
eq_ne         ``==`` and ``!=`` swapped
lt_le         ``<`` and ``<=``, or ``>`` and ``>=``, swapped (``<=`` only inside
              parentheses)
and_or        ``&&`` and ``||`` swapped
plus_minus    binary ``+`` and ``-`` swapped (not inside a width cast)
bit_and_or    binary ``&`` and ``|`` swapped, ``^`` made ``&``
const_flip    ``1'b0`` and ``1'b1`` swapped
drop_not      a ``~`` or ``!`` removed
if_invert     the whole condition of an ``if`` inverted
bit_index     a constant index ``[k]`` made ``[k-1]``, or ``[0]`` made ``[1]``
============  ===============================================================

The table was committed before any run. A row leaves it only when it does not
build or its line is gone, and a later draw (``--add``) only appends rows.
With ``--files`` a later draw takes only the named files, grouped by the unit
test each maps to (``FILE_TEST`` in the script), one control and one data row
per test, where a data line exists. These draws, all with seed 7, added:

* m31 to m42 for ``bf_sched_port``, ``bf_sched_ats``, ``bf_psfp_meter``,
  ``bf_psfp_gates``, ``bf_frer*`` and ``bf_ram_tile*``,
* m43 and m44 for ``bf_gate_*`` once the gate list engine was split,
* m45 to m50 for ``bf_gate_executor``, ``bf_time_txts`` and ``bf_sync_word``,
* m53 to m58 for the shared stream gate engine (``bf_psfp_gate_*``, mapped to
  ``unit-psfp_gate``), three of each kind with ``--per-kind 3``.

Rows m51 and m52 were drawn for the realigner ``bf_edit_align`` and committed
before their run. The other files changed most recently (the rest of
``bf_edit``, the ``bf_buf`` reader and RAM tiles, ``bf_psfp_gates`` and the
hold path) have no rows yet, because their draw was left to the next
``--add``.

Results
-------

The table holds 57 rows: 56 killed, one equivalent (m03) and none waived,
in the full run of ``make mutants`` inside the ``.ci/run`` of commit
``1fb8003``. Row m34 left the table when the shared stream gate engine
replaced the line it was planted on. Row m10 follows its line into
``bf_parse_sid_ways``, where the split of the stream identification lookup
moved it, with the same fault.

===  ======  =======  ==========  ==================  ==========  ===========================
id   unit    kind     operator    test                result      caught by
===  ======  =======  ==========  ==================  ==========  ===========================
m01  mac     control  if_invert   unit-mac_host       killed      FAIL line
m02  mac     control  and_or      unit-mac_host       killed      FAIL line
m03  mac     control  bit_index   unit-mac_rx         equivalent  eqy proof
m04  mac     data     const_flip  unit-mac_rx         killed      FAIL line
m05  mac     data     const_flip  unit-mac_tx         killed      cycle watchdog
m06  edit    control  drop_not    unit-edit           killed      FAIL line
m07  edit    control  drop_not    unit-edit           killed      FAIL line
m08  time    control  if_invert   unit-time_phc       killed      FAIL line
m09  time    data     bit_index   unit-time_phc       killed      FAIL line
m10  parse   control  eq_ne       unit-parse_sid      killed      FAIL line
m11  parse   data     bit_index   unit-parse_extract  killed      FAIL line
m12  parse   data     bit_and_or  unit-parse_sid      killed      FAIL line
m13  fdb     control  and_or      unit-fdb_learn      killed      FAIL line
m14  fdb     control  if_invert   unit-fdb_learn      killed      FAIL line
m15  fdb     data     bit_index   unit-fdb_learn      killed      FAIL line
m16  psfp    data     const_flip  unit-psfp_sdu       killed      FAIL line
m17  frer    data     plus_minus  unit-frer_recovery  killed      FAIL line
m18  sched   data     drop_not    unit-sched_select   killed      FAIL line
m19  buf     control  const_flip  unit-buf_path       killed      ``a_read_written``
m20  buf     control  drop_not    unit-buf_path       killed      ``a_read_written``
m21  buf     data     and_or      unit-buf_path       killed      ``a_read_written``
m22  buf     data     const_flip  unit-buf_path       killed      FAIL line
m23  qm      control  plus_minus  unit-qm_refcount    killed      ``a_count_not_negative``
m24  qm      control  const_flip  unit-qm_queues      killed      FAIL line
m25  qm      data     plus_minus  unit-qm_queues      killed      FAIL line
m26  csr     control  lt_le       unit-csr_axil       killed      FAIL line
m27  csr     data     bit_index   unit-csr_axil       killed      FAIL line
m28  csr     data     drop_not    unit-csr_axil       killed      FAIL line
m29  common  control  and_or      unit-cdc_fifo       killed      FAIL line
m30  common  data     bit_index   unit-crc            killed      FAIL line
m31  frer    control  bit_index   unit-frer_recovery  killed      FAIL line
m32  frer    data     bit_index   unit-frer_recovery  killed      FAIL line
m33  psfp    control  bit_index   unit-psfp_gate      killed      FAIL line
m35  psfp    control  and_or      unit-psfp_meter     killed      FAIL line
m36  psfp    data     plus_minus  unit-psfp_meter     killed      FAIL line
m37  common  control  eq_ne       unit-ram_tiles      killed      FAIL line
m38  common  data     const_flip  unit-ram_tiles      killed      FAIL line
m39  sched   control  const_flip  unit-sched_ats      killed      FAIL line
m40  sched   data     bit_index   unit-sched_ats      killed      FAIL line
m41  sched   control  if_invert   unit-sched_port     killed      FAIL line
m42  sched   data     plus_minus  unit-sched_port     killed      FAIL line
m43  sched   control  const_flip  unit-sched_gate     killed      FAIL line
m44  sched   data     plus_minus  unit-sched_gate     killed      FAIL line
m45  common  control  const_flip  unit-mac_rx         killed      ``a_load_follows_send``
m46  common  data     const_flip  unit-mac_rx         killed      FAIL line
m47  sched   control  if_invert   unit-sched_gate     killed      FAIL line
m48  sched   data     bit_index   unit-sched_gate     killed      FAIL line
m49  time    control  const_flip  unit-time_map       killed      ``a_level_matches_order``
m50  time    control  if_invert   unit-time_map       killed      ``a_level_matches_order``
m51  edit    control  const_flip  unit-edit           killed      not recorded
m52  edit    data     plus_minus  unit-edit           killed      not recorded
m53  psfp    control  const_flip  unit-psfp_gate      killed      FAIL line
m54  psfp    control  plus_minus  unit-psfp_gate      killed      FAIL line
m55  psfp    control  if_invert   unit-psfp_gate      killed      FAIL line
m56  psfp    data     const_flip  unit-psfp_gate      killed      FAIL line
m57  psfp    data     eq_ne       unit-psfp_gate      killed      FAIL line
m58  psfp    data     drop_not    unit-psfp_gate      killed      FAIL line
===  ======  =======  ==========  ==================  ==========  ===========================

Notes on single rows
--------------------

Five rows survived their first run, and each test got a check that now kills
them.

* m20 (``bf_buf_writer``) keeps the writer from discarding the rest of a
  frame it refused at sop. Only a one-word frame (a runt of at most 8 bytes)
  shows it, whose mutant then ignores the next sop on that context. The row
  was first waived, because ``a_staging_at_sop`` took every refusal for a
  fault. The assertion now allows for ``record_room``, and ``buf_path`` ends
  with a 6-byte frame refused for want of a record, counted once in
  ``CNT_DROP_NO_CELL``, followed by a 200-byte frame that must be written
  whole.
* m22 (``bf_buf_writer``) freezes the cell count of a frame in progress, so
  cut-through readers stall until the frame is complete. ``buf_path`` now
  requires a cut-through copy of a frame of 512 bytes or more to have sent
  three cells before the frame's last word was received.
* m43 (``bf_gate_planner``) applies the hold or release advance to entry 0
  at the restart after a step, where the Interface document (Hold and
  release) sets ``hold`` at the restart itself. ``sched_gate`` now ends its
  hold advance case with a 20,000 ns step while ``hold`` is low and expects
  it to stay low until the restart.
* m44 (``bf_gate_sequencer``) subtracts the carry of the low word when
  8,192 ns is added to ``t(A)`` or ``t(s)``. ``sched_gate`` now lands a step
  5,000 ns before a wrap of the low 32 bits, where the mutant restarts the
  list 2\ :sup:`32` ns early.
* m45 (``bf_sync_word``) resets the destination's answer toggle to 1. The
  destination then loads once without a send, which never changes the value,
  so ``mac_rx`` passed. ``bf_sync_word_send_chk`` now asserts that a load
  follows a send.

m03 (``bf_mac_port``) connects the receive FIFO's ``wr_level`` to an element
of ``rx_wr_level`` that nothing reads. eqy proved it equivalent on
``bf_mac_port`` with ``-G TX_FIFO_DEPTH_LOG2=2 -G RX_FIFO_DEPTH_LOG2=2``.

Rows m07, m08, m29 and m37 were anchored again on the same fault after their
lines moved, and the moved rows were killed again. Four rows lost their
lines for good (m07 in the new ``bf_edit`` datapath, m04 drawn from a
version of ``bf_mac_rx`` that was never committed, m17's tie-off when
sequence recovery was built, m38's read-pending flag), and m20's line came
to stand twice in ``bf_buf_writer``. Each was planted again in the same
file: m04 on the receive word of a pending write, m07 on the outgoing tag
decision of the edit context, m17 on the sequence distance of recovery,
m20 on its own line by number, and m38 on the read bypass of the RAM tiles.

Rows m19 and m21 were anchored again on the same fault when the receive
context gave the record that a start fills and the record that retires their
own indices (``record_push`` and ``retire_index``), so that a runt's record
can leave as the newest. m20 and m22 kept their text at new line numbers. All
four were killed again by ``unit-buf_path``, m19 to m21 by ``a_read_written``
and m22 by its FAIL line.
