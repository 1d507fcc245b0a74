Synthesis and timing
====================

The full-size ``bf_bridge`` is synthesized for ASAP7 by the stock OpenROAD
flow and timed at the slow and fast corners. ``make synth`` does both and
prints the cell count per unit, the macros per kind, the worst setup and hold
slack of every clock at each corner, and the twenty worst paths. The flow
reads ``syn/config.mk`` and ``syn/constraints.sdc`` and writes to
``build/synth/``. It needs ``FLOW_HOME`` to point at the flow and is not part
of CI. ``make synth SYNTH_SIZE=small`` synthesizes the reduced build of
``make lint`` into ``build/synth-small/`` instead.

Flow
----

``syn/synth.sh`` runs the flow's own steps, but synthesizes the design in
partitions, one Yosys process each:

1. The flow's canonicalize step elaborates the whole design once, through
   the slang frontend with ``BF_RAM_MACROS`` defined, so that every RAM
   wrapper over 4,096 bits becomes an array of register file tiles (see RAMs
   below).
2. ``syn/split.tcl`` cuts the elaborated design into one design per
   partition. A partition is one unit instance, except that the cell RAM of
   ``bf_buf`` is a partition of its own. Slang names each elaborated module
   after its instance (``bf_buf$bf_bridge.u_buf``), and the split renames a
   partition's module to a plain name (``bf_buf``, ``bf_ram_1r1w_u_cells``)
   so that the flow's make variables never carry a dollar sign. Inside each
   design the other partitions are black boxes with their ports. The top
   glue of ``bf_bridge`` is the last design.
3. The flow's ``do-yosys`` step, that is the unchanged ``synth.tcl`` with
   ``SYNTH_ARGS = -noabc``, synthesizes each design in its own flow variant
   (``FLOW_VARIANT=part_<name>``, ``DESIGN_NAME=<name>``). ``SYNTH_JOBS``
   designs run at once (two by default), largest first, and on a shared
   machine a design only starts while ``SYNTH_MIN_FREE_GB`` (4) of memory are
   free. A design whose elaborated input and configuration are unchanged since
   its last synthesis is not synthesized again.
4. The netlists are concatenated into ``1_2_yosys.v`` of the base variant.
   Every module is defined exactly once, since a black box is not written.
5. OpenSTA reads that netlist with the slow (``WC``) and fast (``BC``)
   libraries, and ``syn/timing.tcl`` writes the slacks and paths.
6. ``syn/report.py`` prints them. It fails when a report is missing or
   incomplete, when a line cannot be parsed, when a clock has no timed path,
   or when any slack is negative.

The partitions depart from the stock flow, which synthesizes the whole
design in one process, because that process does not finish in reasonable
time on this design. One attempt spent about 45 minutes in the coarse steps,
then 30 minutes in ABC on ``bf_buf`` and more than 40 minutes on ``bf_edit``
before it was stopped, at a peak of 7.3 GB on two cores. Each unit was
already kept as a module of its own (``SYNTH_KEEP_MODULES``), so the
partitions give the same hierarchy, and they spread the work over processes
that run in parallel. The synthesis script and its options are the flow's.

Two settings of ``syn/config.mk`` differ from the flow's defaults. The flow
takes ABC's delay target from the first ``-period`` in the SDC, which is a
Tcl variable there, so ``ABC_CLOCK_PERIOD_IN_PS`` gives the core period
directly. ``SYNTH_MEMORY_MAX_BITS`` is 8,192, because the clock-crossing
FIFOs of the MACs are flop arrays of up to 64 x 111 bits.

Before placement the reset nets are single wires from the ports to every flop
of their domain. Their delay is meaningless until the placer buffers them, so
``syn/timing.tcl`` leaves out the paths that start at a reset port. Every
other path is timed, including those of the clock crossings.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - clock
     - port
     - period
   * - ``clk_core``
     - ``clk_core``
     - 3,200 ps
   * - ``xgmii_rx_clk_<p>``
     - ``xgmii_rx_clk[p]``
     - 6,400 ps
   * - ``xgmii_tx_clk_<p>``
     - ``xgmii_tx_clk[p]``
     - 6,400 ps

The seventeen clocks form seventeen asynchronous groups. The groups are
declared with ``-allow_paths``, so a path between two domains is still timed,
against the edges of the two clocks as if they were related. Every intended
crossing then gets an exception:

- the first stage of every ``bf_sync`` (which carries the Gray pointers of
  ``bf_cdc_fifo``, the Gray tick of ``bf_gray_sync``, the pulse toggles, the
  toggles of ``bf_sync_word`` and single configuration bits),
- the paths from the storage of each ``bf_cdc_fifo``, which is written on the
  write clock and read without a register on the read clock, and
- the paths from the holding register of each ``bf_sync_word``
  (``crossing_word``), which is loaded on the other clock once its request
  toggle has passed the synchronizer.

These paths get a maximum data-path delay of 3,200 ps, one core period, so
that the bits of a Gray pointer arrive within one period of the faster clock
of any pair and FIFO data settles before the pointer that covers it. Their
hold check is removed, because two unrelated clocks have no hold relation. A
crossing without an exception stays timed against the clock edges, which
catches one that was added without a synchronizer only when it misses that
relation. A structural clock-crossing check is not part of this flow.

Every input of a domain has a maximum delay of 1,000 ps (core) or 2,000 ps
(XGMII) and a minimum delay of 100 ps or 200 ps from its clock edge. Every
output has a maximum external delay of 1,000 ps or 2,000 ps and a minimum of
-100 ps or -200 ps, which asks for that much hold margin at the pin.

RAMs
----

The ASAP7 platform has no two-port SRAM. Its fakeram macros are one-port
without a write mask, and its register file macros (128 x 64, 64 x 64 and
32 x 46) have one read and one write port with a bit mask. Every simple
dual-port RAM of the design therefore stays a simple dual-port RAM and is
built by ``bf_ram_tiles`` from register file tiles:

- Words of 32 bits or less are packed several to a tile line (a power of two,
  so that the word index is a slice of the address) and written through the
  bit mask. The 32,768 x 4 reference counts fit in 16 tiles this way instead
  of 256.
- Wider words span several tiles side by side.
- Deep arrays stack rows of tiles. The row and word of a read are registered
  with the read, and a mux behind the tile outputs selects the word.

The tile kind follows from the number of lines: 128 x 64 from 128 lines up,
64 x 64 from 33 lines and 32 x 46 below that. ``bf_ram_1r1w`` and
``bf_ram_1p`` choose the tiled array only when ``BF_RAM_MACROS`` is defined
and the array holds more than 4,096 bits. Everywhere else, and in every
simulation of the design, they are the behavioural models. Smaller arrays
synthesize to flops.

Both wrappers have a ``READ_LATENCY`` parameter (1 or 2 for ``bf_ram_1p``,
1 to 4 for ``bf_ram_1r1w``). Each cycle past the first is a register behind
the read, in the behavioural model as in the tiled array, so that a caller
sees the same timing in simulation and synthesis. The read word holds between
reads in both, so these registers load every cycle and need no read flag and
no reset.

``bf_ram_1r1w`` also takes ``GROUP_ROWS``, which decides only where the tiled
array puts those registers. The tile rows form groups of ``GROUP_ROWS``, and
each group has its own select of its rows and its own mux of them:

- At ``READ_LATENCY`` 2 the first mux level is registered in each group, and
  the mux across the groups is left to the next cycle.
- At 3, each group also gets its own register of the write enable, write
  address, write data, read enable and read address. The write and the read
  pass the same register, so their order is that of the behavioural model.
- At 4, the mux across the groups is registered as well.

The ports see the same latency either way, so the behavioural model ignores
the parameter. Only the cell RAM uses it, with 16 rows a group at latency 4.

The register file simulation models are in ``dv/models``. A read of the line
being written returns the old line there, as the wrappers promise, and the
read data holds while the read enable is low. The platform's libraries do
not state the macros' behaviour in either case, so a port to real macros
must check it against the macro's datasheet.

The cell RAM
~~~~~~~~~~~~

The 32,768 x 527 cell RAM is the largest array by far. As tiles it is 256
rows of nine 128 x 64 tiles, 2,304 macros, and its read mux selects one of
256 rows for each of 527 bits, about 134,000 two-input mux equivalents. With
``GROUP_ROWS`` = 16 and ``READ_LATENCY`` 4 the 16 groups each register their
inputs (about 550 bits), their first mux level (576 bits) is registered, and
so is the 527-bit output. A write data bit then drives 16 group registers,
and each of those drives 16 tiles. The mux and the fan-out are an artifact of
the platform. A production port of the design would map the cell RAM, and the
other large tables, to the foundry's two-port SRAM macros, where the row
select and the sense amplifiers are inside the macro.

Timing risks
------------

No slack figure exists yet, so these paths are known only from reading the
RTL. The cell RAM and the frame status RAMs of ``bf_buf`` have been
restructured for the core clock:

- The cell RAM registers its inputs in each of its 16 groups of 16 tile
  rows, so the read address chosen by the wheel and the write data cross the
  array in a cycle of their own. Macro access plus a 16-to-1 mux of 576 bits
  end in the group registers, and the 16-to-1 mux across the groups ends in
  the output register. The readers load from that register.
- Both frame status copies have an output register, so the maximum SDU
  compare, the drop decision, the cell count of a free and the readers'
  length and result registers start at a flop.

These paths remain to be checked once a timing report exists:

- The buffer stage lookup (context mux of the frame records, three head
  compares and the claim into the writer) and the readers' 17-way progress
  mux.

Results
-------

No full-size run of ``make synth`` has finished yet, so there is no slack
figure. The first partitioned run shared an overloaded machine (load 25 to
38 on eight cores, memory pressure above 90 %), where every process got about
a quarter of a core. It ran for 75 minutes and was then cut off with seven
of thirteen designs still in ABC and two not started. The designs that
finished gave these counts. A second run on the merged design, on a quieter
machine with tests running beside it, gave the same counts for the cell RAM
(10 minutes) and ``bf_buf`` (18 minutes), finished ``bf_edit``, and was
stopped with ``bf_mac``, ``bf_sched`` and ``bf_qm`` in ABC and six designs
and the top not started.

.. list-table::
   :header-rows: 1

   * - design
     - standard cells
     - macros
     - wall time (CPU time)
   * - cell RAM (``u_buf.u_cells``)
     - 263,749
     - 2,304 ``fakeregfile_128x64``
     - 48 min (9 min)
   * - ``bf_buf`` without the cell RAM
     - 342,292
     - 320 ``fakeregfile_128x64``
     - about 80 min
   * - ``bf_fdb``
     - 36,978
     - 100 ``fakeregfile_128x64``
     - 6 min (1.5 min)
   * - ``bf_frer``
     - 11,764
     - 20 ``fakeregfile_128x64``
     - 1.5 min (0.4 min)
   * - ``bf_edit`` with the prefix-count chunk stage
     - 193,826
     - none
     - 23 min (17 min), second run

The cell RAM's read mux and write fan-out alone are a quarter of a million
cells, 2,304 macros and ABC's longest job, which is the mux cost stated
above. The elaboration counts 4,220 ``fakeregfile_128x64`` tiles in all.
