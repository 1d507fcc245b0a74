Synthesis and timing
====================

The full-size ``bf_bridge`` is synthesized for ASAP7 by the stock OpenROAD
flow and timed at the slow and fast corners. ``make synth`` does both and
prints the cell count per unit, the macros per kind, the worst setup and hold
slack of every clock at each corner, and the twenty worst paths. The flow
reads ``syn/config.mk`` and ``syn/constraints.sdc`` and writes to
``build/synth/``. It needs ``FLOW_HOME`` to point at the flow and is not part
of CI. ``make synth SYNTH_SIZE=small`` synthesizes the reduced build of
``make lint`` into ``build/synth-small/`` instead, and ``SYNTH_STOP=netlist``
ends either run once the netlist is written, without timing or a result.

Flow
----

``syn/synth.sh`` runs the flow's own steps, but synthesizes the design in
partitions, one Yosys process each:

1. The flow's canonicalize step elaborates the whole design once, through
   the slang frontend with ``BF_RAM_MACROS`` defined, so that every RAM
   wrapper over 4,096 bits becomes an array of register file tiles (see RAMs
   below).
2. ``syn/split.py`` merges the copies of each module and cuts the design into
   partitions. Slang elaborates every instance into a module of its own,
   named after the instance (``bf_edit_ctx$bf_bridge.u_edit.g_ctx[3].u_ctx``),
   so the 16 egress contexts of ``bf_edit`` would otherwise be synthesized 16
   times. Working from the leaves up, modules whose bodies are equal apart
   from their name and Yosys' internal net numbers are merged into one, which
   gets a plain name (``bf_edit_ctx_1``). Copies that differ in a parameter
   stay apart and are numbered.
3. A partition is the top, every unit, every merged module of a repeated
   source module with at least 5,000 lines of elaborated RTLIL (port slices,
   egress contexts, queue slices, gate engines, buffer writers and readers,
   header extractors and the larger RAM arrays), and a single module of at
   least 80,000 lines (the cell RAM array and the stream gates of
   ``bf_psfp``). Modules of fewer than 100 lines, such as the RAM wrappers
   around a tile array, are never partitions. Each partition becomes a design
   of its own, with the partitions below it as black boxes with their ports.
4. The flow's ``do-yosys`` step, that is the unchanged ``synth.tcl`` with
   ``SYNTH_ARGS = -noabc``, synthesizes each partition once, in its own flow
   variant (``FLOW_VARIANT=part_<name>``, ``DESIGN_NAME=<name>``), flattening
   everything inside it. ``SYNTH_JOBS`` partitions run at once (two by
   default), largest first, and a partition only starts while
   ``SYNTH_MIN_FREE_GB`` (4) of memory are free. A partition whose design and
   configuration are unchanged since its last synthesis is not synthesized
   again.
5. The netlists are concatenated into ``1_2_yosys.v`` of the base variant.
   Every partition module is defined exactly once, since a black box is not
   written, and the netlist keeps the hierarchy of the partitions.
6. Every unit is taken on its own with its child partitions. OpenROAD
   builds its buffer trees and inserts its hold buffers at both corners
   (``syn/repair.tcl``, see Electrical repair below), and OpenSTA times the
   repaired netlist at the slow (``WC``) and the fast (``BC``) corner in
   separate runs. ``syn/timing.tcl`` writes the
   slacks, the total negative slack of each clock and the worst paths of
   each run. Units go largest first, ``SYNTH_TIMING_JOBS`` (2) at once, and
   each holds 1 GB plus 6 KB per cell of ``SYNTH_TIMING_GB`` (12) until it
   is done, so the largest unit runs beside small ones only. A unit whose
   netlist, top-level pins, scripts, SDC and libraries are those of its
   last complete run in the folder keeps that run's reports.
7. ``syn/whole.sh`` puts the top partition and the repaired netlist of
   every unit into one netlist and times it whole with the SDC of the top,
   one OpenSTA run per corner, so that a path from one unit to another is
   timed as it is. Each run may hold ``SYNTH_WHOLE_GB`` of memory (by
   default what is free when it starts), and a run that does not fit fails
   with its peak memory. It can also be run alone on a synthesis folder
   whose units are timed (``SYNTH_DIR=<folder> bash syn/whole.sh``).
8. ``syn/report.py`` prints them with the cells of each partition, of each
   unit (its partitions multiplied by their instance counts), the macros by
   kind, the tree and hold buffers inserted per unit, and the worst hold
   slack at the register file inputs and at the outputs. It fails when a
   report or a section is missing or incomplete, when a line cannot be
   parsed, when the instance counts of the stitched netlist differ from
   those of the split, when a unit has no repair report or no timing report
   at either corner, when the repair left a slew, capacitance, fanout or
   hold violation or the hold repair stopped on an error, when a clock has
   no timed path, or when any slack is negative. The worst setup and hold
   slack and the total negative slack of every clock of the whole netlist at
   both corners follow, with the peak memory of each run. A whole run that
   failed or is missing fails the report. The wall time and peak memory of
   every repair and timing run of a unit are in ``steps.log``.

``SYNTH_UNIT=<module>`` (for example ``make synth SYNTH_UNIT=bf_psfp``)
synthesizes the partitions of that unit alone after the same elaboration and
split, prints its cells, macros by kind and flops as step 8 counts a unit,
and ends without stitch, repair or timing.

The partitions depart from the stock flow, which synthesizes the whole
design in one process. That process was stopped after about two hours, and
partitions by unit alone still flattened every copy and stalled in ABC for
over an hour. With the copies merged, every unique module is synthesized
once. Logic is not optimized across a partition boundary, so a constant on a
partition's input port is not propagated into it. The synthesis script and
its options are the flow's.

Two settings of ``syn/config.mk`` differ from the flow's defaults. The flow
takes ABC's delay target from the first ``-period`` in the SDC, which is a
Tcl variable there, so ``ABC_CLOCK_PERIOD_IN_PS`` gives the core period
directly. ``SYNTH_MEMORY_MAX_BITS`` is 9,216, because the clock-crossing
FIFOs of the MACs (up to 64 x 111 bits) and the group registers of the cell
RAM read (16 x 576 bits) are flop arrays.

The repair of the whole netlist would need about 24 GB at the 6 KB per cell
that OpenROAD took on ``bf_buf`` and ``bf_qm``, more than the shared
machine can spare. Every unit is therefore linked, repaired and timed alone
with its child partitions, which is also the quick check of a unit. The
timing of the whole repaired netlist should take about 12 GB per corner, at
the 3 KB per cell that OpenSTA took on ``bf_csr`` alone. In the unit runs
the SDC sees the unit's ports: ``clk`` is ``clk_core``, the XGMII ports of ``bf_mac`` keep their top-level clocks and delays, and
every other input and output gets a maximum delay of half a core period
(1,600 ps) and a minimum of 0. A path from one unit to another passes when
each half fits its budget, which is sufficient but not necessary, so a unit
port can show a failure that the whole netlist would not have. A
combinational path from a unit input to a unit output always fails this way.
The top level itself holds a tie cell and two OR4 gates, which gather the
units' ``init_busy`` flags, and these are timed only in the whole netlist.

Electrical repair
~~~~~~~~~~~~~~~~~

Yosys builds no buffer trees, so every net of the synthesized netlist is
driven by a single gate, whatever its load. A write mask of the status RAM
tiles in ``bf_buf`` drove 8,195 pins this way, and its slew and delay fell
far outside the library tables, with a slack of -3,219,920 ps. Before timing
we therefore run ``repair_design -pre_placement`` of OpenROAD on every unit
at the slow and the fast corner, with the platform's don't-use cells. It
builds buffer trees for slew, capacitance and fanout, as the flow does after
global placement, but it sizes no gate for setup, so every path keeps the
logic depth that synthesis gave it. Nothing is placed
yet, so the nets have no wire load and the trees are sized for pin loads.
The slacks are those of a netlist with ideal wires, and wire delay after
placement comes on top. The resizer leaves the net of a port alone, and
an input of ``bf_psfp`` (``beat_in.beat``, bits 384 to 390) reaches the read
address of dozens of register file tiles, which left it at nearly three
times the slew limit. An input that is still over a slew, capacitance or
fanout limit after the first pass therefore gets a buffer of its own
(``input<n>``), and a second pass builds the tree behind it. The other
inputs keep their plain nets, so a path from a unit input carries no extra
buffer.

The same step then repairs hold with ``repair_timing -hold``, with the slow
and the fast library loaded as the two corners, the hold uncertainty of the
SDC and the same don't-use cells. Without it the whole netlist failed hold
wherever a flop drives a top-level output straight: at ``xgmii_txd`` and
``xgmii_txc`` against their -200 ps minimum output delay, and at the core
outputs against -100 ps, because with ideal clocks only the flop's own
clock-to-output delay counts. The repair only inserts buffers (named
``hold<n>``), never one that would make a setup slack negative, so it sizes
no gate and hides no logic depth. The resizer's limit on inserted buffers
is raised from 20 % to 60 % of a unit's instances, as in layout. The logic
levels of a path in the report leave out the buffers of both repairs.

Hold is repaired against the constraints of the unit run, so a unit input
(minimum delay 0) gets buffers in front of every flop or register file pin
that it would reach too early. Inside the bridge such an input is driven by
a flop of another unit, so these buffers are more than the whole netlist
needs. A unit port that is wired straight to a top-level pin takes that
pin's delays instead, as a layout block port does: ``syn/synth.sh`` finds
these ports with ``syn/pnr/top_pins.py`` in the elaborated design and hands
them to the SDC, leaving out the XGMII ports of ``bf_mac``, which the SDC
already constrains on their own clocks. The unit timing of step 6 uses the
same delays. ``make pnr`` synthesizes its blocks from the RTL again, so no
buffer of this step reaches a layout, and the layout flow repairs hold
after CTS with the real clock tree.

Every flop has a synchronous reset, so a reset reaches the flops through
their data pins like any other signal, and the netlist holds no flop with an
asynchronous reset and no clock gate. In a unit timed alone,
``syn/timing.tcl`` leaves out the paths that start at a reset port (``rst``,
``rst_core``, ``xgmii_rx_rst`` and ``xgmii_tx_rst``), because a reset net
spans the whole unit and reaches it from a pin across the die, which the unit
alone does not show. Every other path is timed, including those of the clock
crossings. The whole netlist (step 7, ``WHOLE`` set) and every layout block
time the reset ports as well, with the delays of Constraints. Step 7 has run
on the full netlist before and after the hold repair (see Results).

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
of any pair and FIFO data settles before the pointer that covers it. The
hold check is removed on every path between two different clocks, because
unrelated clocks have no hold relation, and is kept on every path within one
clock. A crossing without an exception keeps its setup check against the
clock edges, which catches one that was added without a synchronizer only
when it misses that relation. A structural clock-crossing check is not part
of this flow.

Yosys maps both stages of a ``bf_sync`` (``stage[0]`` and ``stage[1]``) to
one register named ``stage[0]`` of twice the width, so the name pattern of
the first stage also selects the second. The path between the two stages
then has the 3,200 ps limit for setup, which is tighter than the XGMII
period, and keeps its hold check, since the hold exceptions go by clock pair
and not by cell.

The top-level ports have these external delays from their clock edge. A
negative minimum output delay asks for that much hold margin at the pin.

.. list-table:: Top-level port delays
   :header-rows: 1

   * - ports
     - maximum
     - minimum
   * - core inputs, ``rst_core`` included
     - 1,000 ps
     - 100 ps
   * - core outputs (``s_axis_tready``, ``m_axis_*``, ``s_axil_*``, ``irq``,
       ``pps_out``)
     - 1,000 ps
     - -100 ps
   * - XGMII inputs (``xgmii_rxd``, ``xgmii_rxc``, ``xgmii_rx_rst``,
       ``xgmii_tx_rst``)
     - 2,000 ps
     - 200 ps
   * - XGMII outputs (``xgmii_txd``, ``xgmii_txc``)
     - 2,000 ps
     - -200 ps

Every flop takes its synchronous reset from the top-level reset pin of its
domain, with no register in between, and a ready or active flag that must be
low in the first cycle of a reset is combinational from it. The reset
therefore has a budget of 400 ps from the pin to the reset port of a unit or
layout block, on top of the pin's maximum delay, so that a block sees
``rst`` at 1,400 ps (core) or 2,400 ps (XGMII) and its own reset tree and
reset logic get the rest of the period. The minimum stays that of the pin.
The 400 ps stand for the tree across the die, which no layout of the whole
bridge has built yet.

The margins are the same for the whole design and for every block:

.. list-table:: Margins
   :header-rows: 1

   * - constraint
     - value
     - why
   * - setup uncertainty
     - 50 ps, 51 ps on an XGMII clock
     - 30 ps of clock jitter and 20 ps of skew between units, whose tree is
       not in any block layout. An XGMII clock may run 100 ppm fast, which
       takes 0.64 ps off its period, rounded up to 1 ps.
   * - hold uncertainty
     - 20 ps
     - the skew alone, because launch and capture share one edge
   * - driver of every data input
     - ``BUFx2_ASAP7_75t_R`` with a 20 ps transition at its input
     - the platform's smallest buffer that the flow may use, standing for
       the gate of the other unit or of the chip around the bridge
   * - transition at a clock input
     - 20 ps
     - a buffered clock net
   * - load of every output
     - 4 fF
     - a gate input and about 20 um of wire at the platform's 0.17 fF/um

Within a block the clock tree is propagated after CTS, so the skew inside
the block is counted both there and in the uncertainty.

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
- At 3, each group also gets its own register of the read enable and read
  address.
- At 4, the mux across the groups is registered as well.

The ports see the same latency either way, so the behavioural model ignores
the parameter. Only the cell RAM uses it, with 16 rows a group at latency 4.

Every tiled array, grouped or not, sends its write through two stages of
registers before the tiles, one copy per write group of rows and then one
copy per tile row (data per write group), and a read that would miss a write
still in those stages takes the word from a bypass copy. The Shared
primitives document, section RAM wrappers, gives the stages and the read
rule, which is that of the behavioural model.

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
read inputs, their first mux level (576 bits) is registered, and so is the
527-bit output. The write passes 16 group registers and 256 row registers of
its enable and line. A write data bit drives the bypass copy, which drives 16
group registers, and each of those drives 16 tiles. The mux and the fan-out
are an artifact of
the platform. A production port of the design would map the cell RAM, and the
other large tables, to the foundry's two-port SRAM macros, where the row
select and the sense amplifiers are inside the macro.

Timing risks
------------

The RAMs of ``bf_buf`` were the risks known from the RTL, and they are
restructured for the core clock. The cell RAM is grouped as above. Both frame
status copies have an output register, so the maximum SDU compare, the drop
decision, the cell count of a free and the readers' length and result
registers start at a flop. The row and word muxes of every tiled array are
AND-OR trees of one-hot terms, because as if-chains they were synthesized as
priority chains as deep as the array. Two more suspect paths pass at the
slow corner in the results below: the buffer stage lookup (325 ps of slack at
25 levels) and the readers' 17-way progress mux.

Results
-------

Present design
~~~~~~~~~~~~~~

A full ``make synth`` of commit ``7e5f24f``, before the hold repair, took
51 minutes on the eight-core machine and failed in the whole-netlist timing
alone, with 19 problems. Every ``xgmii_tx_clk_<p>`` missed hold by 124.4 ps
at the slow corner and 173.1 ps at the fast one, and ``clk_core`` by 73.1 ps
at the fast corner. With ideal clocks a flop that drives ``xgmii_txc`` or
``pps_out`` straight has only its clock-to-output delay (about 45 ps at the
fast corner) against the 220 ps or 120 ps that the minimum output delay and
the hold uncertainty ask for.

The run below is ``make synth SYNTH_TIMING_GB=8`` of commit ``a974a18``,
with the hold repair, the split of the first-stage adds of ``bf_time_map``
and the splits of ``bf_sched_regs``, ``bf_csr_counters`` and
``bf_parse_sid_lookup``, on the shared machine beside layout and CI runs.
Its 92 partitions took 50 minutes, two at a time, and the repair and timing
of the units two at a time followed. Instances are those of the unit before
repair, and times and peaks those of the repair.

.. list-table:: Units of ``make synth``, slack of ``clk_core`` in ps
   :header-rows: 1

   * - unit
     - instances
     - tree buffers
     - hold buffers
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - repair time
     - repair peak
   * - ``bf_buf``
     - 612,133
     - 179,708
     - 11,004
     - -154.3
     - 19.9
     - 735.5
     - 0.0
     - 81.5 min
     - 4.4 GB
   * - ``bf_mac``
     - 589,357
     - 52,608
     - 10,895
     - 438.2
     - 20.3
     - 497.1
     - 0.1
     - 19.6 min
     - 3.4 GB
   * - ``bf_csr``
     - 496,774
     - 62,935
     - 2,193
     - 150.6
     - 20.1
     - 886.9
     - 0.5
     - 25.5 min
     - 2.8 GB
   * - ``bf_sched``
     - 407,584
     - 60,759
     - 4,789
     - -419.0
     - 11.1
     - -228.5
     - 0.0
     - 24.3 min
     - 2.4 GB
   * - ``bf_parse``
     - 407,505
     - 55,010
     - 4,644
     - 215.5
     - 23.0
     - 917.5
     - 0.1
     - 20.6 min
     - 2.5 GB
   * - ``bf_psfp``
     - 168,389
     - 28,539
     - 3,613
     - 223.3
     - 18.3
     - 918.4
     - 0.1
     - 6.0 min
     - 1.2 GB
   * - ``bf_qm``
     - 341,145
     - 122,187
     - 5,669
     - 403.3
     - 21.1
     - 1,001.8
     - 0.2
     - 35.1 min
     - 2.5 GB
   * - ``bf_edit``
     - 102,398
     - 14,509
     - 3,263
     - 758.1
     - 20.0
     - 1,175.0
     - 0.1
     - 4.0 min
     - 0.9 GB
   * - ``bf_time``
     - 70,572
     - 8,673
     - 203
     - 187.2
     - 21.7
     - 892.8
     - 0.4
     - 1.0 min
     - 0.6 GB
   * - ``bf_fdb``
     - 53,892
     - 10,424
     - 3,013
     - 501.3
     - 22.4
     - 1,040.2
     - 0.1
     - 1.3 min
     - 0.6 GB
   * - ``bf_frer``
     - 13,510
     - 1,979
     - 2,749
     - 636.8
     - 22.5
     - 1,112.4
     - 0.2
     - 0.3 min
     - 0.4 GB

The repair left no slew, capacitance, fanout or hold violation in any unit.
The XGMII clocks of ``bf_mac`` pass at both corners, the transmit outputs
with 53.8 ps of hold slack at the slow corner and 9.9 ps at the fast one.
Two units fail setup at the slow corner:

- ``bf_buf``, -154.3 ps over 11 endpoints: ``rx[9].nbytes`` (a unit input)
  to ``u_alloc.cells_in_use``, 31 levels, the cell count update that was
  -169.5 ps in the earlier design.
- ``bf_sched``, -419.0 ps over 45 endpoints (-228.5 ps at the fast corner):
  ``egress[p].head_valid`` to ``egress[p].deq_class``, ``deq_valid`` and
  ``deq_preemptable``, 8 levels from a unit input to a unit output, which the
  unit budgets of Flow leave no time. The whole netlist times it from its
  real start.

Step 7 timed the whole repaired netlist in one OpenSTA run per corner. At
the fast corner it passes every clock: ``clk_core`` with 821.2 ps of setup
and 0.1 ps of hold slack, the receive clocks with 986.4 and 16.7 ps and the
transmit clocks with 1,019.7 and 9.9 ps, the reset ports timed from their
pins. So the failure of ``bf_sched`` in its unit run at the fast corner,
from a unit input to a unit output, is not a failing path of the bridge
there. That run took
8.8 minutes and 13.6 GB. The crossing exceptions matched 2,584 synchronizer
flops, 62,624 FIFO storage flops and 296 held-word flops.

At the slow corner the run of ``make synth`` stopped at its memory limit of
12 GB, the memory free when it started beside layout runs, and the same
OpenSTA command was then run alone on the same netlist (8.7 minutes,
14.2 GB). The unit failures of ``bf_sched`` and ``bf_buf`` are not failing
paths of the bridge. The one miss is -1.9 ps over two endpoints, from the
``rst_core`` pin (1,000 ps of input delay) through 33 levels into the
counter totals of ``u_mac.u_cnt``. Hold passes at every clock with 53.8 ps,
and setup of the receive and transmit clocks with 813.1 and 884.2 ps.

The figures below are from ``make synth`` on an earlier design (before the shared stream gate engine and the path fixes named in the known issues),
with ``SYNTH_JOBS=3`` on a shared eight-core machine (load average 14 to 22). The 73
partitions took 56 minutes, ``bf_sched`` alone 37 minutes (most of it in
ABC) and the cell RAM array 16 minutes, and no partition needed more than
1.4 GB. That run timed the netlist without the repair step. Steps 5 and 6 of
``syn/synth.sh`` as described above were then run on the same netlist, and
every slack below is from them. They took 33 minutes with
``SYNTH_TIMING_GB=11``, the repair of ``bf_psfp`` alone 10 minutes, and the
``bf_mac`` timing was repeated once the report took paths without a capture
clock.

.. list-table:: Cells, macros and repair buffers per unit, with every copy of its partitions counted, and worst core slack in ps
   :header-rows: 1

   * - unit
     - standard cells
     - ``fakeregfile_128x64``
     - buffers
     - WC setup
     - BC hold
   * - ``bf_psfp``
     - 1,349,319
     - 32
     - 178,453
     - 438.7
     - -21.2
   * - ``bf_buf``
     - 650,865
     - 2,624
     - 190,051
     - -1,008.6
     - -7.9
   * - ``bf_mac``
     - 565,723
     - 0
     - 54,475
     - -92.9
     - 3.8
   * - ``bf_parse``
     - 397,613
     - 256
     - 54,917
     - -1,796.7
     - -3.6
   * - ``bf_sched``
     - 341,568
     - 48
     - 46,755
     - -1,180.7
     - -7.9
   * - ``bf_qm``
     - 280,764
     - 1,092
     - 78,825
     - 448.5
     - -7.9
   * - ``bf_csr``
     - 174,557
     - 128
     - 24,709
     - 972.7
     - 5.3
   * - ``bf_edit``
     - 86,317
     - 0
     - 12,346
     - -345.2
     - 5.3
   * - ``bf_fdb``
     - 50,490
     - 100
     - 11,349
     - 419.4
     - -33.4
   * - ``bf_time``
     - 36,753
     - 32
     - 5,004
     - 591.5
     - -7.9
   * - ``bf_frer``
     - 11,643
     - 20
     - 1,874
     - 699.9
     - -16.4
   * - total
     - 3,945,615
     - 4,332
     - 658,758
     -
     -

The top level adds three cells. The other two macro kinds are not used. The
repair left no slew, capacitance or fanout violation in any unit.

.. list-table:: Worst slack, total negative slack and failing endpoints, in ps
   :header-rows: 1

   * - clock
     - corner
     - setup WNS
     - setup TNS (endpoints)
     - hold WNS
     - hold TNS (endpoints)
   * - ``clk_core``
     - WC
     - -1,796.7
     - -2,731,964.6 (7,406)
     - -17.4
     - -75,198.3 (4,325)
   * - ``clk_core``
     - BC
     - -557.5
     - -25,537.5 (85)
     - -33.4
     - -39,005.7 (5,111)
   * - each ``xgmii_rx_clk_<p>``
     - WC
     - 1,558.4
     - 0
     - 73.8
     - 0
   * - each ``xgmii_rx_clk_<p>``
     - BC
     - 1,581.3
     - 0
     - 36.7
     - 0
   * - each ``xgmii_tx_clk_<p>``
     - WC
     - 1,064.5
     - 0
     - -112.2
     - -8,080.6 (72)
   * - each ``xgmii_tx_clk_<p>``
     - BC
     - 1,581.3
     - 0
     - -156.8
     - -11,289.4 (72)

The eight ports give the same figures. With the buffer trees in place no RAM
write control fails any more, and ``bf_qm``, ``bf_fdb`` and ``bf_frer`` pass.
The setup failures at the slow corner are of two kinds:

.. list-table::
   :header-rows: 1

   * - unit
     - slack
     - path
   * - ``bf_parse``
     - -1,796.7
     - ``u_sid.s1_hdr`` to ``u_sid.s2_hash_ip``, the IP key hash, 79 levels
   * - ``bf_sched``
     - -1,180.7
     - ``time_base.tick`` (unit input) through ``u_port`` (``may_start``) and
       ``u_select`` to ``egress[0].deq_class``, 30 levels, and up to 50
       levels into ``backlog_*``, ``sending`` and ``remaining`` of ``u_port``
   * - ``bf_buf``
     - -1,008.6
     - ``beat_in.beat`` to ``free_in.ready``, combinational from a unit input
       to a unit output, 22 levels
   * - ``bf_edit``
     - -345.2
     - ``tx[0].ready`` to ``eg[0].ready``, unit input to unit output
   * - ``bf_parse``
     - -345.1
     - ``cfg.global_cfg`` to ``mgmt_host.ready``, ``mgmt_frer.ready`` and
       ``mgmt_fdb.ready``, unit input to unit output
   * - ``bf_buf``
     - -169.5
     - ``rx[7].nbytes`` (unit input) to ``u_alloc.cells_high_water``, 32
       levels
   * - ``bf_mac``
     - -92.9
     - ``m_axis_tready`` to ``tx[16].ready`` and ``txts.ready``, unit input to
       unit output through the host adapters, kept because a timestamp record
       must leave its queue in the cycle its first beat is taken
   * - ``bf_buf``
     - -89.9
     - ``ctxhead.rec_room`` to ``ctxhead.head_valid``, unit input to unit
       output

The IP key hash and the scheduler selection are too deep for one cycle. The
paths from a unit input to a unit output fail by construction of the unit
budgets (see Flow), and they need a register on one side or a budget agreed
between the two units. The hold failures are the XGMII transmit outputs,
which leave a flop straight to the port against the -200 ps minimum output
delay, and unit inputs, whose 0 ps minimum delay at a unit port is
pessimistic, into RAM pins and flops. Wire delay after placement comes on
top of every setup figure.

The twenty worst paths of every run, one per pair of start and end bus, are
in the output of ``make synth``. The crossing exceptions of the SDC matched
2,568 flops of synchronizer stages (both stages, see Constraints), 62,624
FIFO storage flops and 288 held-word flops, all in ``bf_mac``.

The timing of the whole netlist (step 7 of Flow) is newer than these
results. Its runs on the full netlist are described under Present design
above.

Estimate of the stream gates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table above predates the shared stream gate engine. The present
``bf_psfp`` was measured on its own with the partitions of ``make synth``
(below), and it is also estimated with a generic Yosys run at full size,
``make psfp-stat`` (slang front end, register file tiles as black boxes,
``synth -flatten`` in ``syn/psfp_stat.ys``, then the same without
flattening in ``syn/psfp_stat_units.ys`` for the share of each module). Its
generic cells are not ASAP7 cells and run lower than the flow's count, which
keeps the hierarchy and maps without ABC.

.. list-table::
   :header-rows: 1

   * - design
     - generic cells
     - flip-flops
     - register file tiles
     - peak memory
     - run time
   * - one gate list engine per stream gate
     - 591,707
     - 154,767
     - 32
     - 2.2 GB
     - 31 min
   * - shared stream gate engine, history of 12 changes per gate
     - 242,376
     - 53,636
     - 67
     - 0.95 GB
     - 20 min
   * - shared engine, views by tick and parameter RAMs
     - 141,626
     - 34,046
     - 99
     - 0.6 GB
     - 5.5 min (both runs)
   * - the same, with ahead flags for the high order of the PHC compares
     - 132,751
     - 32,894
     - 99
     - 0.58 GB
     - 6.0 min (both runs)

The first two rows were measured with ``syn/psfp_stat.ys`` alone, before
``make psfp-stat`` existed, and on a less loaded machine than the last two
(load average about 20 on eight cores). The tiles of the last two rows are
88 of 128 x 64, 5 of 64 x 64 and 6 of 32 x 46. Per module, without
flattening, the design with the history and the present one split as
follows (the earlier one measured with the same script before the
change):

.. list-table::
   :header-rows: 1

   * - module, with its RAM wrappers and tiles (one cell each)
     - history of 12 changes
     - views by tick, ahead flags
   * - ``bf_psfp_gates`` itself (views or history, gate check, registers)
     - 117,141
     - 31,678
   * - view RAM and list copy (tile wrappers and tiles)
     - 1,631
     - 5,738
   * - ``bf_psfp_gate_state``
     - 56,480
     - 43,793
   * - ``bf_psfp_gate_sequencer`` with its remainder units and arm time RAM
     - 28,491
     - 6,254
   * - ``bf_psfp_gate_planner`` with its RAMs
     - 15,000
     - 14,968
   * - ``bf_psfp_gate_parameters`` with its RAMs
     - none
     - 4,230
   * - ``bf_psfp_meter`` with its RAM
     - 16,128
     - 16,121
   * - rest of ``bf_psfp`` (filters, pipeline, queue)
     - 9,432
     - 9,413
   * - total
     - 244,303
     - 132,195

Two runs of the same design can differ by a few cells (the meter above),
because ABC does not always map alike. The bf_psfp unit document, section
Area of the stream gates, explains the split.

The target of 150,000 applies to the standard cells of ``make synth``.
``make synth SYNTH_UNIT=bf_psfp SYNTH_JOBS=2 SYNTH_CORES=2`` ran the same
elaboration, split and flow synthesis on the present design (the last row
of the first table), with every copy of a partition counted as
``syn/report.py`` counts a unit. The split gives ``bf_psfp`` two
partitions, the unit itself and ``bf_psfp_gates``, each with one instance:

.. list-table:: ``bf_psfp`` in ``make synth``
   :header-rows: 1

   * - design
     - standard cells
     - flops
     - ``fakeregfile_128x64``
     - ``fakeregfile_64x64``
     - ``fakeregfile_32x46``
   * - one gate list engine per stream gate (Results above)
     - 1,349,319
     - not counted
     - 32
     - 0
     - 0
   * - shared engine, views by tick and parameter RAMs, ahead flags
     - 166,572
     - 32,944
     - 88
     - 5
     - 6
   * - of these, ``bf_psfp_gates``
     - 140,215
     - 23,876
     - 56
     - 5
     - 6
   * - of these, the rest of ``bf_psfp`` (filters, meter, pipeline, queue)
     - 26,357
     - 9,068
     - 32
     - 0
     - 0

Every flop is a ``DFFHQx4``, and the area with the tiles is 50,527 um2.
The shared engine takes ``bf_psfp`` down by a factor of eight, but at
166,572 standard cells it is 16,572 above the target of 150,000, so the
target is not met. The flow counts 25 % more cells than the generic
estimate of 132,751, with 50 more flops and the same 99 tiles. The run took
10 minutes on the shared machine (load average about 14 on eight cores):
2.4 minutes for the elaboration of the whole bridge, 0.3 minutes for the
split and 7.3 minutes for the two partitions side by side, of which
``bf_psfp_gates`` took 7.2 minutes, most of it in ABC. The largest process
was the elaboration at 1.2 GB, and the run as a whole, sampled every five
seconds, never held more than 1.2 GB.

Gate-level
----------

``make gl`` simulates the routed netlist of each layout block
(``6_final.v`` of ``make pnr`` in ``build/pnr/<block>``). ``GL_BLOCKS``
picks blocks, all of ``syn/pnr/blocks.txt`` by default. Each block gets two
runs:

1. A reset check from X in Icarus Verilog 13. ``dv/gl/reset_bench.py``
   writes a testbench from the netlist's port list. The netlist is compiled
   with the ASAP7 RVT cell models and ``empty.v`` of the platform, the
   register file wrappers of ``dv/models`` and a line store from ``dv/gl``
   that starts unknown. Every flop and macro line starts unknown, every
   input other than a clock or a reset is held at 0, and each reset is
   released 0.4 ns after the 16th rising edge of its clock. From then on
   every output of the block must be known at every falling edge of its
   clock for 256 cycles, except a data output of ``dv/gl/data_outputs.txt``
   while its valid output there is known and 0. The staging words and frame
   records of ``bf_buf_writer`` are such data, and they are not reset
   because every use of them waits for its valid. So are the learn request
   beat ``req_mgmt`` of ``bf_fdb_learn`` and the timer scan beat
   ``mgmt_req.mgmt`` of ``bf_frer``, which are taken only with their valid
   (Learning in the ``bf_fdb`` unit document, Timer scan in the ``bf_frer``
   one). Interface ports of a netlist are listed under their flattened names
   without the backslash. Cells have zero delay, because Icarus ignores
   their specify blocks, which is why outputs are sampled at the falling
   edge. A macro write with an unknown enable or address makes every line it
   could reach unknown.
2. The unit tests of ``dv/gl/units.txt`` on the same netlist. Icarus cannot
   build our unit testbenches (it has no interface ports, no unpacked
   structures and no ``inside``), so these run in Verilator, from random
   initial state as ``make test`` runs them, with the vectors of the test's
   own generator where it has one. ``dv/gl/netlist_wrapper.py`` writes a
   module with the name and ports of the RTL module that runs the netlist in
   its place, and the module's own source is left out of the build. The
   bound checkers stay in and watch the RTL around the netlist, but a bind
   into the module itself would look at RTL signals that the netlist no
   longer has. ``dv/gl/bind_filter.py`` therefore copies every source file
   with binds into the build folder without those into the module. A checker
   bound to an enclosing module can also reach into the module's instance by
   a hierarchical name (``bf_parse_sid_chk`` does, into
   ``bf_parse_sid_lookup``). Verilator then cannot find the name, and the
   build is repeated once without the binds of the checkers whose files hold
   the missing names. The result line names the checkers so left out. Each
   input of an interface member reaches the netlist through a vector of the
   netlist's width, streamed from the member, because an unpacked array
   member (``port_cfg`` of ``bf_cfg_if``) cannot be connected to a vector
   directly. An instance whose parameters differ from those the block was
   cut with keeps the RTL. The host context of ``bf_edit``, for example,
   passes words through and is not ``bf_edit_ctx`` with ``PASS_THROUGH`` 0.
   A unit test passes on the netlist when it prints its own ``PASS`` line,
   exits with 0 and ran at least one netlist instance. The flip-flops of the
   netlist come from ``dv/gl/asap7_seq_models.sv`` in this build, and the
   rest of the cells from the platform's models. Verilator turns the
   library's sequential tables into blocking assignments, and where it
   places them in the same scheduling region as RTL flops of the same clock,
   those flops can sample a cell's output after the edge has already changed
   it. The unit test then depends on Verilator's evaluation order rather
   than on the netlist. Our models update with a nonblocking assignment, as
   RTL does. A netlist with another sequential cell (latch, clock gate, scan
   or asynchronous flop) fails this run until that cell has a model.

The target fails when ``FLOW_HOME``, a cell model, ``iverilog``, ``vvp``,
``verilator`` or a listed block's routed netlist is missing, when a netlist
is older than the newest RTL source, and when either run of a block fails.
Icarus runs within the free memory (``GL_MEMORY_GB``).

.. list-table:: Unit tests on the routed netlists
   :header-rows: 1

   * - block
     - unit test
     - netlist instances in the test
   * - ``bf_edit_ctx``
     - ``edit``
     - the 16 port contexts (the host context keeps the RTL)
   * - ``bf_sched_port``
     - ``sched_select``
     - the eight ports
   * - ``bf_frer``
     - ``frer_seqgen``, and ``frer_recovery`` built with 64 streams
     - the unit
   * - ``bf_time_phc``, ``bf_time_pps``, ``bf_time_map``, ``bf_time_txts``,
       ``bf_time_regs``
     - ``time_phc``, ``time_pps``, ``time_map``, ``time_map``, ``time_phc``
     - the part inside ``bf_time`` (both capture maps for ``bf_time_map``)
   * - ``bf_mac_rx_fifo``, ``bf_mac_rx_core``
     - ``mac_rx``
     - both receive FIFOs and both receive cores of the port
   * - ``bf_mac_tx_core``, ``bf_mac_tx_fifo``
     - ``mac_tx``
     - the express transmit core (the preemptable one has no look-ahead and
       keeps the RTL) and both transmit FIFOs
   * - ``bf_mac_merge_tx``
     - ``mac_preempt``
     - the look-ahead of the port
   * - ``bf_mac_tx``
     - ``mac_tx``
     - the transmit MAC of the port
   * - ``bf_mac_rx``
     - ``mac_rx``
     - the receive MAC of the port
   * - ``bf_mac_merge_rx``
     - ``mac_preempt``
     - the receive merge sublayer of the port
   * - ``bf_mac_core_tx``, ``bf_mac_core_rx``
     - ``mac_tx``, ``mac_rx``
     - the transmit and the receive core side of the port
   * - ``bf_buf_writer``
     - ``buf_path``
     - the writer of context 0
   * - ``bf_parse_sid_lookup``, ``bf_parse_sid_key``, ``bf_parse_arb``
     - ``parse_sid``
     - the part inside ``bf_parse``
   * - ``bf_parse_extract``
     - ``parse_extract``
     - the extractor of context 0 (the host context keeps the RTL)
   * - ``bf_gate_engine``
     - ``sched_port``, ``sched_gcl_staging``
     - the eight transmission gate engines
   * - ``bf_psfp_meter``
     - ``psfp_meter``
     - the meter bank
   * - ``bf_psfp_gates``, ``bf_psfp_gate_sequencer``, ``bf_psfp_gate_planner``
     - ``psfp_reset_outputs``
     - the eight copies of the block, and for the sequencer and the planner
       also the eight inside the copies of ``bf_psfp_gates``
   * - ``bf_csr_global``, ``bf_csr_cnt_lane``
     - ``csr_axil``, ``csr_counters``
     - the global registers, and the nine counter lanes of 32 words
   * - ``bf_edit_regs``, ``bf_fdb_regs``
     - ``edit``, ``fdb_learn``
     - the register block of the unit

``psfp_reset_outputs`` holds every input other than the reset at 0 and
compares eight copies that start from their own random state, so on the
stream gate blocks it repeats the reset check in two-valued simulation and
does not exercise their function. The stream gates have no other unit test
at the two gates of the reduced build.

The other blocks have no unit test that can run on their netlist, so only
the reset check runs on them:

.. list-table:: Blocks with the reset check only
   :header-rows: 1

   * - block
     - why no unit test runs
   * - ``bf_fdb_lookup``, ``bf_fdb_learn``
     - ``fdb_learn`` and ``fdb_age_interval`` build 16 MAC buckets (and
       ``bf_fdb_lookup`` with 4,096 VLANs and 1,024 streams), the blocks
       have 64 buckets, 64 VLANs and 64 streams
   * - ``bf_sched_ats``
     - ``sched_ats`` builds 32 schedulers, the other scheduler tests 1,024,
       the block has 64
   * - ``bf_qm_regs``, ``bf_qm_slice``, ``bf_qm_refcount``
     - ``qm_queues`` builds 16 queue entries and 128 cells and
       ``qm_refcount`` 64 cells, the blocks have 256 entries and 1,024 cells
   * - ``bf_buf_alloc``
     - ``buf_path`` builds 256 cells, the block has 1,024
   * - ``bf_buf_stage``, ``bf_buf_reader``
     - ``buf_path`` reads signals inside both modules that the netlist does
       not have
   * - ``bf_psfp_gate_state``
     - ``psfp_reset_outputs`` reads a signal inside the module, and the
       other stream policing tests build 32 gates

The ``sched_port`` test is not run on ``bf_sched_port`` either, because it
compares the credit registers inside the block with its model, and the
netlist has no such signal. The sizes of these tests are fixed inside their testbenches, so Verilator
cannot build them at the block's parameters from the command line.
``frer_recovery`` takes its stream count as a parameter and is built with
64 streams in this way.

Each row was run with ``make gl GL_BLOCKS=<block>`` while the block's
netlist was newer than every RTL source, and the commit is that of its
layout. The reset check runs in Icarus with the platform's cell models in
every row. The unit tests ran either with the flip-flop models of
``dv/gl`` or, in the rows from before those models, with the library's
tables, where a pass or a failure can come from Verilator's evaluation order
alone.

.. list-table:: ``make gl GL_BLOCKS=<block>`` on the routed netlists
   :header-rows: 1

   * - block
     - commit
     - reset from X
     - unit test on the netlist
     - flip-flops in Verilator
   * - ``bf_mac_tx``
     - ``9136562``
     - PASS
     - ``mac_tx`` PASS
     - models
   * - ``bf_mac_tx_core``
     - ``9136562``
     - PASS
     - ``mac_tx`` PASS, the express context's core
     - models
   * - ``bf_mac_merge_tx``
     - ``50efb5d``
     - PASS
     - ``mac_preempt`` PASS
     - models
   * - ``bf_mac_merge_rx``
     - ``50efb5d``
     - PASS
     - ``mac_preempt`` PASS (FAIL with the library tables, every preemptable frame of the reassembly part lost)
     - models
   * - ``bf_edit_ctx``
     - ``50efb5d``
     - PASS
     - ``edit`` PASS, 16 netlist instances
     - models
   * - ``bf_psfp_gate_state``
     - ``1e315cc``
     - PASS
     - none listed
     - -
   * - ``bf_mac_rx``
     - ``dbaf5f7``
     - PASS
     - ``mac_rx`` PASS
     - library tables
   * - ``bf_time_pps``
     - ``341e9cf``
     - PASS
     - ``time_pps`` PASS
     - library tables
   * - ``bf_csr_global``
     - ``bf43eb5``
     - PASS
     - none listed
     - -
   * - ``bf_fdb_regs``
     - earlier constraints
     - PASS
     - none listed
     - -
   * - ``bf_edit_regs``
     - earlier constraints
     - PASS
     - none listed
     - -
   * - ``bf_buf_alloc``
     - earlier RTL and constraints
     - FAIL, ``status_raddr`` unknown
     - none listed
     - -

An earlier layout of ``bf_psfp_gate_state`` failed its reset check,
because ``change_interval`` was loaded only with a change and had no reset.
``make unit-psfp_reset_outputs`` now checks the outputs of every stream
policing block for unreset state, and the outputs it found are reset. The later
``bf_buf_alloc`` RTL resets the held head behind ``status_raddr``. Blocks
without a routed netlist of their present RTL make ``make gl`` over all of
``blocks.txt`` fail.

No layout of the present RTL has reached a routed netlist yet. The rows
above come from earlier layouts and an earlier form of ``dv/gl/run.sh``, and
the blocks of the first table without a row here have not run their unit
tests on a routed netlist. The unit tests of ``bf_parse_sid_lookup``
(``parse_sid``) and ``bf_psfp_gates`` (``psfp_reset_outputs``) and the reset
checks of those two blocks, ``bf_fdb_lookup``, ``bf_fdb_learn``,
``bf_sched_ats`` and ``bf_frer`` were run on the synthesized netlists of the
present layouts (``1_2_yosys.v``) and passed there. The reset checks of
``bf_fdb_learn`` and ``bf_frer`` found ``req_mgmt`` and ``mgmt_req.mgmt``
partly unknown while their valid was 0, which is why both are listed in
``dv/gl/data_outputs.txt``. Once ``bf_frer`` starts its timer scan (about
200 ns after reset) every beat it offers is known. On the synthesized
``bf_frer`` netlist ``frer_seqgen`` passed, and ``frer_recovery`` built with
64 streams failed with ``corner cases not reached`` (9 lost sequence numbers
against the 10 it needs). The RTL fails the same way with the same counts
when built with 64 streams, so that row cannot pass until the test reaches
its corner cases at the reduced size. A synthesized netlist has the logic of
the routed one without its buffers and resizing, so these runs do not stand
for ``make gl``.

The whole bridge
~~~~~~~~~~~~~~~~

``make gl-bridge`` runs ``tb_gl`` on the whole netlist of ``make synth
SYNTH_SIZE=small`` instead. It checks that the bridge leaves reset known and
quiet, then sends eight frames of 64 to 1,518 bytes into port 0 after the
host has set up VLAN 1 through the table access registers, and expects each
on ports 1 to 7, in order and byte for byte. This run does not fit on the
shared machine. Icarus took 10.5 KB per instance to compile the reduced
``bf_fdb`` netlist (569 MB for 54,374 instances), so the reduced netlist of
about 2.7 million cells needs about 28 GB. One attempt on the earlier
reduced netlist of 4,739,542 cells stopped on an allocation failure after 30
seconds within 6 GB. Neither the reset check nor the main-path test has run
on the whole netlist.

Layout
------

``make pnr`` takes the reduced build of ``make lint`` through the whole
stock OpenROAD flow, block by block, and checks each routed block. The
reduced bridge is still far past the 40,000 cells that one layout run can
take here (4,739,542 cells in ``make synth SYNTH_SIZE=small``), because the
MAC port slices and the stream gates do not shrink with the table sizes. We
therefore lay out one unit where it fits, and for a unit built of repeated
slices one slice, each block under 40,000 cells. The blocks are listed in
``syn/pnr/blocks.txt``, ``PNR_BLOCKS`` picks some of them, and every block
gets its own flow folder ``build/pnr/<block>``. Like ``make synth`` it needs
``FLOW_HOME`` and is not part of CI.

The reduced build has 1,024 cells, 64 queue entries per slice, 64 streams,
MAC buckets, VLANs and stream identification ways, 16 gate list entries and
two stream gates (``SMALL_G`` in the Makefile). The queue entries were 256
until the queue slices were laid out. At 256 a slice keeps its next links,
free list and trim counts in 5,632 flops below the 4,096 bits from which an
array becomes register file tiles, and the host slice came to 59,528 cells
after synthesis. At 64 entries the same lists are 1,152 flops.

Flow
~~~~

``syn/pnr/run.sh`` runs these steps:

1. The flow's canonicalize step elaborates the whole reduced bridge once,
   into ``build/pnr/elab``, so that every block keeps exactly the parameters
   it gets inside the bridge. ``syn/pnr/top_pins.py`` then finds the ports of
   each block that are wired straight to a top-level port in that design, and
   ``make pnr`` stops when they differ from the last column of ``blocks.txt``
   (see below).
2. For each block, Yosys cuts the block's instance and everything below it
   out of that design and renames it to the block name (``cut.ys`` in the
   block folder). A row that names child instances in its fifth column
   gets them removed: they become black boxes, the rest is flattened, and
   ``expose -evert`` turns their connections into block ports, which
   ``syn/pnr/cut.py`` then trims to the bits with a path in the block and
   names plainly (Blocks below). The flow's synthesis runs next, and a block
   past 40,000 cells fails there. The cut is written after the flow's clock period file, so
   the flow takes it as up to date. If the flow ever elaborates the block
   from the sources again, with the block's default parameters, the block
   fails.
3. The flow runs from synthesis to ``finish`` with ``syn/pnr/config.mk``,
   which includes ``syn/config.mk``, and with ``syn/constraints.sdc``.
4. ``syn/pnr/signoff.tcl`` loads the final database with the parasitics
   extracted by OpenRCX and writes ``signoff.rpt``: the standard cells and
   macros (fill and tap cells left out), their area, the utilization of the
   core, the signal nets with two or more pins and no wire, and the worst
   slack and failing endpoints of every clock for setup and hold at both
   corners, and once more the worst hold slack at the inputs of the
   register file macros. The three worst paths of each corner and check go
   beside it.
5. ``syn/pnr/report.py`` prints one line per block. It fails when a report,
   a figure or a clock is missing, when a line cannot be parsed, and when a
   block has more than 40,000 cells, a violation in the router's last DRC
   report (``5_route_drc.rpt``), an unrouted net, or a negative slack or a
   failing endpoint at either corner. The DRC report must also agree with
   the violation count that the router gives for its last iteration in
   ``5_2_route.log``.

Blocks run ``PNR_JOBS`` at once (three by default) with ``PNR_CORES``
threads each (two), in the order of the table, which lists the largest
first. A block starts only while ``PNR_BLOCK_GB`` of memory (6) are free and
the running blocks with it, at ``PNR_BLOCK_GB`` each, stay within ``PNR_GB``
(80 % of the memory).
The steps of the flow are only redone when their inputs are newer. After a
change of ``syn/pnr/config.mk`` the block folder has to be removed.

Detailed routing needs the most memory by far. The router cuts the die into
routing windows of 7 x 7 global routing cells and works on a quarter of them
at a time, one batch, each window with its own track graph. Its memory
therefore follows the die area more than the cell count, and a lower
utilization costs memory. With two threads, ``bf_mac_tx_fifo`` (16,052 cells
on a die of 91 x 91 um) peaked at 6.4 GB, and ``bf_psfp_gates`` (127 x
127 um) held 9.4 GB when the machine ran out of memory in its first
iteration.

.. list-table:: Settings of ``syn/pnr/config.mk`` beside those of ``syn/config.mk``
   :header-rows: 1

   * - setting
     - value
     - why
   * - ``SYNTH_HIERARCHICAL``
     - 0
     - a block is small enough to flatten
   * - ``PLACE_DENSITY``
     - 0.55
     - with the 40 % core utilization of ``syn/config.mk``, room for the
       hold buffers
   * - ``CORE_UTILIZATION``, ``PLACE_DENSITY`` of ``bf_mac_tx_fifo`` and
       ``bf_fdb_learn``
     - 30 %, 0.45
     - both blocks are mostly flop arrays with wide read muxes. At 40 % and
       0.55, ``bf_mac_tx_fifo`` still had 325 router violations after 58
       minutes of detailed routing. At 30 % and 0.45 it routed clean in 39
       minutes (3,165 violations after the first iteration, none after the
       sixth)
   * - ``CORE_MARGIN``
     - 2 um
     - space between the core and the pins
   * - ``PLACE_PINS_ARGS``
     - pins one track apart
     - the 2,862 port bits of ``bf_buf_reader`` do not fit on the die edge
       two tracks apart
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps, 40 ps for ``bf_mac_tx``
     - covers the step from estimated to extracted parasitics. With 10 ps,
       four bits of ``txd`` missed the PCS hold at the fast corner by 4.6 ps
       after routing
   * - ``SETUP_SLACK_MARGIN``
     - 0 ps, 50 ps for ``bf_mac_tx_fifo``
     - hold repair may only add delay where this much setup slack is left.
       With 0 ps it put four buffers on the ``wr_rst`` net of the FIFO
       before the branch to ``wr_level`` and ``wr_ready``, which kept 1.6 ps
       of setup slack after global routing and missed by 19.5 ps with the
       extracted parasitics. With 50 ps the FIFO kept 44.6 ps after global
       routing. It has not been routed with this setting yet
   * - ``TNS_END_PERCENT``
     - 100
     - setup repair works on every failing endpoint
   * - resizer buffer limit (``PNR_MAX_BUFFER_PERCENT``)
     - 60 % of the instances, 100 % for ``bf_mac_tx_core``
     - see the port timing below. The transmit word of ``bf_mac_tx_core``
       passes from input to output, and hold repair buffers every bit of it

``CORNERS`` is ``WC BC`` as for ``make synth``, so placement, CTS, timing
repair and the final report see the slow and the fast corner. The register
file macros come in through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` with
a halo of 2 um. Their input hold times (50 ps in the platform's libraries)
are checked like any other hold check. The platform has one library per
macro, which both corners use.

At a block the SDC takes its branch for a unit timed alone: ``clk`` is
``clk_core`` at 3,200 ps, and every other port that is not a top-level pin
(below) has a maximum delay of half a core period (1,600 ps) and a minimum
delay of 0. These delays are counted
from the ideal clock edge, while after CTS the block's flops see the whole
clock tree (66 to 77 ps at the fast corner and 132 to 151 ps at the slow one
in a first run of ``bf_edit_ctx``). Timed that way, every input path has to
make up the tree's insertion delay for hold, and the first runs did that
with hold buffers. ``bf_frer`` stopped at the resizer's buffer limit after
11,220 buffers on 1,209 endpoints, with 92 ps still missing.

Inside the bridge, though, a unit port is driven or sampled by a flop of
another unit on the same balanced tree. ``syn/pnr/repair.tcl`` therefore
runs before every timing repair of CTS and global routing (through the
flow's ``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks) and gives every
port delay of the SDC a reference pin (``-reference_pin``): the clock pin of
the block's earliest flop for the inputs and of its latest flop for the
outputs. The delay values stay those of the SDC. The later stages inherit
the reference pins through the SDC the flow writes after each stage, and
the final timing of ``signoff.tcl`` uses them too. This is the worst case
for hold, and it leaves port setup optimistic by at most the block's clock skew
(19 ps at the slow corner in that run of ``bf_edit_ctx``). It rests on a balanced tree
at the top, which no layout of the whole bridge has shown. The same script
raises the resizer's buffer limit from 20 % to 60 % of the instances,
because hold repair still buffers many input bits of a small block.

Some block ports are top-level ports of the bridge, wired through the
hierarchy without a gate: the reset of every block, ``txd`` and ``txc`` of
``bf_mac_tx``, ``rxd`` and ``rxc`` of ``bf_mac_rx``, ``pps_out`` of
``bf_time_pps`` and ``irq`` of ``bf_csr_global``. Every other block port,
``bf_mac_merge_tx`` included, faces another unit, and the AXI ports of the
bridge belong to no block. ``syn/pnr/top_pins.py`` reads the elaborated
reduced bridge and follows each bit of a block port up through the plain
connections of every level to the top. A port counts when all its bits reach
the same top-level port, and the clock ports are left out. ``blocks.txt``
lists the result for every block as ``port:pin``, ``run.sh`` hands it to the
flow as ``PNR_TOP_PINS``, and the SDC gives each such port the delays of its
pin (Constraints) instead of half a period and 0. A reset port takes the
pin's maximum plus the 400 ps reset budget, so ``rst`` of a core block is at
1,400 ps and that of an XGMII block at 2,400 ps, and the pin's minimum.

These ports also keep the ideal clock edge in ``repair.tcl`` instead of a
reference pin, because their delays are counted from the clock at the
top-level pin. Their paths then see the block's own clock tree, which is
what the 200 ps of hold at ``xgmii_txd`` needs. The tree at the top, from
the clock pin to the block, is not in the layout. It would add hold margin
at the outputs and take some from the inputs, whose minimum delays of 100 ps
and 200 ps are far above a flop's hold time. The wire from the block to the
pin is not budgeted either.

Any other combinational path from a unit input to a unit output has no time
left once both halves of the period are spent, so it always fails setup. Such
a path is listed as a failure of its block and is fixed in the RTL, with a
register on one side, unless the path runs from a flop of one unit to a flop
of another in the bridge. Then the port gets a budget of its own, derived
from the driver or the load it has there, and the block on the other side of
the port gets the rest of the period, so that each layout checks its own
part of the path. The budgets are listed in ``syn/constraints.sdc``
(``port_budgets``), and only the maximum delay changes:

.. list-table:: Port budgets other than half a period
   :header-rows: 1

   * - block
     - port
     - maximum delay
     - why
   * - ``bf_buf_alloc``
     - ``request``, ``urgent`` (inputs)
     - 400 ps
     - each bit is one gate behind the pre-allocation count flops of a
       ``bf_buf_writer`` (``pre_count != 2`` and ``pre_count == 0``), and
       400 ps covers the flop, the gate and the wire to the allocator. The
       round-robin arbiters take about 525 ps from a request to its grant at
       the slow corner.
   * - ``bf_buf_writer``
     - ``alloc_request``, ``alloc_urgent`` (outputs)
     - 2,800 ps
     - the other side of the budget above
   * - ``bf_buf_alloc``
     - ``status_grant`` (input)
     - 2,200 ps
     - the inverted ``status_re`` of ``bf_buf_stage``, which looks up the
       beat's head among the open frames of its context behind the stage's
       own input (1,600 ps), with 600 ps for that lookup
   * - ``bf_buf_stage``
     - ``status_re`` (output)
     - 1,000 ps
     - the other side of the budget above
   * - ``bf_buf_alloc``
     - ``free_ready`` (output)
     - 300 ps
     - its load is the ``bf_skid`` in front of the free input at the top of
       ``bf_buf``, whose two flops are one or two gates behind ``out_ready``
   * - ``bf_mac_tx_fifo``, ``bf_mac_core_tx``
     - ``rd_data`` (outputs)
     - 2,400 ps
     - the word is read from storage flops of the core clock, so the path to
       the flop that takes it in the transmit domain has the crossing limit
       of 3,200 ps in all (Constraints), whichever period either clock has.
       The FIFO gets 800 ps of it for the read mux of 32 words
   * - ``bf_mac_tx``, ``bf_mac_merge_tx``
     - ``fifo_data`` (inputs)
     - 4,000 ps
     - the other side of the budget above: 2,400 ps of the XGMII period for
       the transmit MAC and the look-ahead
   * - ``bf_mac_tx_fifo``, ``bf_mac_core_tx``
     - ``rd_valid``, ``rd_active``, ``rd_level`` (outputs)
     - 3,600 ps
     - each is combinational from ``rd_rst`` (2,400 ps) through
       ``rd_active``, and 400 ps cover those gates
   * - ``bf_mac_merge_tx``, ``bf_mac_tx``
     - ``fifo_valid``, ``fifo_active``, ``fifo_level``, ``pre_active``
       (inputs)
     - 2,900 ps
     - the other side of the budget above, with 100 ps for the gate of
       ``pre_active`` in ``bf_mac_port`` and the wire
   * - ``bf_mac_merge_tx``
     - ``ends_written`` (input)
     - 400 ps
     - the register of ``bf_gray_sync`` and its wire
   * - ``bf_mac_merge_tx``
     - ``cut_ok``, ``ahead_full``, ``in_hand`` (outputs)
     - 3,000 ps
     - ``in_hand`` adds ``fifo_level`` to the look-ahead count and compares
       the sum, about 300 ps behind ``fifo_level``
   * - ``bf_mac_tx``
     - ``pre_cut_ok``, ``pre_ahead_full``, ``pre_in_hand`` (inputs)
     - 3,400 ps
     - the other side of the budget above
   * - ``bf_mac_tx``
     - ``core_open``, ``send_verify``, ``send_respond`` (inputs)
     - 400 ps
     - a ``bf_sync`` register, a register and the state compare of
       ``bf_mac_verify``
   * - ``bf_mac_tx``
     - ``pre_ready``, ``fifo_ready`` (outputs)
     - 1,700 ps
     - both follow from ``fifo_data`` (4,000 ps) through the cut and start
       decisions, about 450 ps before placement
   * - ``bf_mac_merge_tx``
     - ``out_ready`` (input)
     - 4,700 ps
     - the other side of the budget above
   * - ``bf_mac_merge_tx``
     - ``fifo_ready`` (output)
     - 1,400 ps
     - two gates behind ``out_ready``
   * - ``bf_mac_tx_fifo``, ``bf_mac_core_tx``
     - ``rd_ready`` (input)
     - 5,000 ps
     - the later of the two budgets above, 1,700 ps and 1,400 ps, leaving
       the FIFO 1,400 ps for its read pointer
   * - ``bf_mac_tx``
     - ``event_valid``, ``event_data`` (outputs)
     - 1,000 ps
     - the write side of the result FIFO in ``bf_mac_port``, which is in no
       block. Both follow from ``fifo_data``, about 750 ps before placement
   * - ``bf_mac_tx_fifo``
     - ``wr_ready``, ``wr_active``, ``wr_level`` (outputs)
     - 1,650 ps
     - each is combinational from ``wr_rst`` (1,400 ps) through
       ``wr_active``, with 150 ps for those gates
   * - ``bf_mac_tx_core``
     - ``fifo_ready``, ``fifo_active``, ``fifo_level`` (inputs)
     - 1,550 ps
     - the other side of the budget above
   * - ``bf_mac_tx_core``, ``bf_mac_core_tx``
     - ``ready``, ``wr_ready`` (outputs)
     - 1,300 ps
     - ``ready`` falls in the first cycle of a reset and follows the room
       left in the FIFO, about 200 ps behind ``fifo_level`` before placement
   * - ``bf_edit_ctx``
     - ``out_ready`` (input)
     - 1,900 ps
     - the other side of the budget above, with 50 ps for the wiring in
       ``bf_mac``. ``in_ready`` comes from the skid buffer's register, so
       ``out_ready`` ends at flops of the context
   * - ``bf_mac_tx_core``
     - ``fifo_valid``, ``fifo_data`` (outputs)
     - 1,000 ps
     - the FIFO's write enables and storage
   * - ``bf_mac_tx_fifo``
     - ``wr_valid``, ``wr_data`` (inputs)
     - 2,200 ps
     - the other side of the budget above
   * - ``bf_mac_rx_fifo``, ``bf_mac_core_rx``
     - ``wr_active`` (output)
     - 3,600 ps
     - combinational from ``wr_rst`` (2,400 ps), as on the transmit side
   * - ``bf_mac_rx``
     - ``fifo_active`` (input)
     - 2,800 ps
     - the other side of the budget above
   * - ``bf_mac_rx``
     - ``fifo_valid``, ``fifo_data`` (outputs)
     - 2,800 ps
     - both depend on ``fifo_active``, about 480 ps behind it before
       placement
   * - ``bf_mac_rx_fifo``, ``bf_mac_core_rx``
     - ``wr_valid``, ``wr_data`` (inputs)
     - 3,600 ps
     - the other side of the budget above, which leaves the FIFO about
       2,750 ps for its write
   * - ``bf_mac_rx``
     - ``enable``, ``tick``, ``max_frame_len`` (inputs)
     - 400 ps
     - registers of ``bf_sync``, ``bf_gray_sync`` and ``bf_sync_word``
   * - ``bf_mac_rx``
     - ``aligned_data``, ``aligned_ctrl``, ``start_capture`` (outputs)
     - 5,800 ps
     - straight from the alignment registers
   * - ``bf_mac_merge_rx``
     - ``data``, ``ctrl``, ``start_cap``, ``max_frame_len`` (inputs)
     - 600 ps
     - the other side of the budget above, and the register of
       ``bf_sync_word``
   * - ``bf_mac_merge_rx``
     - ``fifo_active`` (input)
     - 2,800 ps
     - as for ``bf_mac_rx``
   * - ``bf_mac_merge_rx``
     - ``fifo_valid``, ``fifo_data`` (outputs)
     - 2,800 ps
     - the frame CRC and its compare with the held mCRC or FCS lie between
       ``ctrl`` and ``fifo_valid``, about 2,250 ps before placement
   * - ``bf_buf_writer``
     - ``rx_valid``, ``rx_sop``, ``rx_eop``, ``rx_data``, ``rx_nbytes``,
       ``rx_status`` (inputs)
     - 400 ps
     - flops of ``bf_mac_rx_core`` or ``bf_mac_host_rx`` and their wire
   * - ``bf_buf_writer``
     - ``cell_taken`` (output)
     - 1,900 ps
     - a cell is taken in the cycle of the word that needs it, so the flag
       follows ``rx_nbytes`` through the length check. ``bf_buf`` adds the
       flags of every context (about 300 ps) before ``bf_buf_alloc``, whose
       ``cells_taken`` input keeps half a period
   * - ``bf_buf_writer``
     - ``write_ready``, ``write_last`` (outputs)
     - 2,550 ps
     - the slot logic of ``bf_buf`` turns them into ``write_take`` and
       ``drop_take`` in the same cycle and the writer answers with
       ``retire_valid``, so one path crosses the block boundary three times
       and the writer gets 650 ps here for its staging pointer, whose flops
       also select every bit of the cell word
   * - ``bf_buf_writer``
     - ``drop_ready`` (output)
     - 2,450 ps
     - as above, but ``drop_ready`` also waits for the writer's own last
       cell in its slot and reaches ``drop_take`` through fewer gates (the
       slot's drop and its pick, about seven levels)
   * - ``bf_buf_writer``
     - ``write_take``, ``drop_take`` (inputs)
     - 1,000 ps, 1,350 ps
     - the other side of the budgets above, with 350 ps for the slot and
       pair decode in front of ``write_take`` (about four gate levels) and
       700 ps in front of ``drop_take``, which also waits for the slot's own
       retirement (about ten levels), so that ``retire_valid`` keeps half a
       period for the status write and the buffer stage
   * - ``bf_buf_writer``
     - ``slot_yield`` (input)
     - 700 ps
     - the ``write_ready`` of the port's express writer (650 ps above) and
       50 ps of wire, which leaves the preemptable writer 550 ps from there
       to ``cell_taken``
   * - ``bf_buf_writer``
     - ``write_slot_next`` (input)
     - 2,000 ps
     - the next slot of the wheel is forced to 0 by ``rst`` (1,400 ps at the
       unit) and then compared with the context's own slot, and the writer
       only registers it
   * - ``bf_gate_engine``
     - ``arm`` (input)
     - 400 ps
     - a flop of ``bf_sched_regs`` and its wire. In the cycle of ``arm`` the
       engine zeroes the guard band horizon of every gate, so the input goes
       on to ``horizon``, which ``bf_sched_port`` takes straight into a flop
   * - ``bf_csr_global``
     - ``access``, ``access_we``, ``access_addr``, ``access_wdata``,
       ``access_wstrb`` (inputs)
     - 600 ps
     - registers of the access engine of ``bf_csr`` or one decode behind
       them, with the buffer tree of ``eng_addr``, which also goes to every
       unit's register window
   * - ``bf_csr_global``
     - ``access_rdata``, ``access_err`` (outputs)
     - 500 ps
     - the engine takes both into its registers behind a mux of its state

The budgets of the transmit domain follow one cycle of the XGMII transmit
clock through the FIFO read side, the look-ahead of ``bf_mac_merge_tx`` and
the transmit MAC and back to the FIFO read. The FIFO shows a word, the
look-ahead passes its state on, the MAC decides to start, cut or take a
word, and the look-ahead and the FIFO take it out, all combinational and in
one 6,400 ps cycle. Under half-period budgets each block on the way had no
time left for its part of it.

OpenSTA warns that the XOR, XNOR and half adder cells of the platform's
fast library (a later release than the slow one) have timing groups that
the slow library lacks. We checked one ``XNOR2x2`` instance with
``report_dcalc``, which gives 87 ps at the slow corner and 39 ps at the
fast one, so the fast corner does use fast delays for that cell.

Blocks
~~~~~~

.. list-table:: Layout blocks, all from the reduced build
   :header-rows: 1

   * - block
     - instance in ``bf_bridge``
     - stands for
   * - ``bf_frer``
     - ``u_frer``
     - the whole unit
   * - ``bf_time_phc``
     - ``u_time.u_phc``
     - the PHC with its look-ahead time
   * - ``bf_time_pps``
     - ``u_time.u_pps``
     - the PPS output
   * - ``bf_time_map``
     - ``u_time.u_rx_map``
     - each of the two capture maps (receive and transmit have the same
       parameters)
   * - ``bf_time_txts``
     - ``u_time.u_txts``
     - the two-step timestamp queues
   * - ``bf_time_regs``
     - ``u_time.u_regs``
     - the registers of ``bf_time``
   * - ``bf_sched_port``
     - ``u_sched.g_dest[0].g_port.u_port``
     - the guard band, credit and start decision of each of the eight ports
   * - ``bf_gate_engine``
     - ``u_sched.g_engine[0].u_engine``
     - the gate list engine of each port (sequencer, planner, executor and
       list RAM)
   * - ``bf_sched_ats``
     - ``u_sched.u_ats``
     - the ATS schedulers
   * - ``bf_buf_reader``
     - ``u_buf.g_reader[0].u_reader``
     - each of the 17 egress readers
   * - ``bf_buf_writer``
     - ``u_buf.g_writer[0].u_writer``
     - each of the 17 buffer writers
   * - ``bf_buf_alloc``
     - ``u_buf.u_alloc``
     - the cell allocator with its link RAM
   * - ``bf_buf_stage``
     - ``u_buf.u_stage``
     - the write stage in front of the cell RAM
   * - ``bf_qm_slice``
     - ``u_qm.g_slice[0].g_port.u_slice``
     - each of the eight port queue slices (the host slice differs in its
       payload width)
   * - ``bf_qm_refcount``
     - ``u_qm.u_refcount``
     - the reference count pipeline
   * - ``bf_qm_regs``
     - ``u_qm.u_regs``
     - the registers of ``bf_qm``
   * - ``bf_edit_ctx``
     - ``u_edit.g_ctx[0].u_ctx``
     - each of the 16 editing contexts (the host context passes words
       through)
   * - ``bf_edit_regs``
     - ``u_edit.u_regs``
     - the registers of ``bf_edit``
   * - ``bf_mac_rx``
     - ``u_mac.g_port[0].u_port.u_rx``
     - the receive MAC of each port, on the XGMII receive clock
   * - ``bf_mac_merge_rx``
     - ``u_mac.g_port[0].u_port.u_merge_rx``
     - the receive merge sublayer of each port, on the XGMII receive clock
   * - ``bf_mac_tx``
     - ``u_mac.g_port[0].u_port.u_tx``
     - the transmit MAC of each port, on the XGMII transmit clock
   * - ``bf_mac_merge_tx``
     - ``u_mac.g_port[0].u_port.u_merge_tx``
     - the transmit merge sublayer of each port, on the XGMII transmit clock
   * - ``bf_mac_rx_fifo``
     - ``u_mac.g_port[0].u_port.u_core_rx.u_rx_fifo``
     - each of the two receive FIFOs of a port, from the XGMII receive clock
       to the core clock
   * - ``bf_mac_rx_core``
     - ``u_mac.g_port[0].u_port.u_core_rx.g_rx_ctx[0].u_rx_core``
     - the core side of each receive context
   * - ``bf_mac_tx_core``
     - ``u_mac.g_port[0].u_port.u_core_tx.g_tx_ctx[0].u_tx_core``
     - the core side of each transmit context
   * - ``bf_mac_tx_fifo``
     - ``u_mac.g_port[0].u_port.u_core_tx.g_tx_ctx[0].u_tx_fifo``
     - each of the two transmit FIFOs of a port, from the core clock to the
       XGMII transmit clock
   * - ``bf_mac_core_rx``
     - ``u_mac.g_port[0].u_port.u_core_rx``
     - the core side of both receive contexts of a port with their FIFOs,
       from the XGMII receive clock to the core clock
   * - ``bf_mac_core_tx``
     - ``u_mac.g_port[0].u_port.u_core_tx``
     - the core side of both transmit contexts of a port with their FIFOs,
       from the core clock to the XGMII transmit clock
   * - ``bf_parse_extract``
     - ``u_parse.g_ctx[0].u_extract``
     - each of the 17 header extractors
   * - ``bf_parse_arb``
     - ``u_parse.u_arb``
     - the pipeline arbiter
   * - ``bf_parse_sid_key``
     - ``u_parse.u_sid.u_key``
     - the key build and hashes of stream identification
   * - ``bf_parse_sid_ways``
     - ``u_parse.u_sid.u_lookup.u_ways``
     - the ways of the cuckoo lookup of stream identification, with the
       precedence and the counters
   * - ``bf_parse_sid_stash``
     - ``u_parse.u_sid.u_lookup.u_stash``
     - the register stashes of both lookup tables
   * - ``bf_psfp_meter``
     - ``u_psfp.u_meter``
     - the meters
   * - ``bf_psfp_gates``
     - ``u_psfp.u_gates``
     - the shared stream gate engine of both stream gates
   * - ``bf_psfp_gate_state``
     - ``u_psfp.u_gates.u_state``
     - the per-gate state of the shared stream gate engine
   * - ``bf_psfp_gate_planner``
     - ``u_psfp.u_gates.u_planner``
     - the planner of the shared stream gate engine with its plan RAM
   * - ``bf_psfp_gate_sequencer``
     - ``u_psfp.u_gates.u_sequencer``
     - the change and restart times of the shared stream gate engine
   * - ``bf_fdb_lookup``
     - ``u_fdb.u_lookup``
     - the lookup and table access pipeline with the four table RAMs
   * - ``bf_fdb_learn``
     - ``u_fdb.u_learn``
     - learning and aging
   * - ``bf_csr_global``
     - ``u_csr.u_global``
     - the global registers and interrupts
   * - ``bf_csr_cnt_lane``
     - ``u_csr.u_counters.g_lane[0].u_lane``
     - each of the nine counter lanes of the wire codes (lanes 0 to 8)
   * - ``bf_csr_cnt_merge``
     - ``u_csr.u_counters.g_merge[0].u_merge``
     - the merge registers of each of the nine port indices (they differ
       only in the index they compare)
   * - ``bf_csr_counters_top``
     - ``u_csr.u_counters`` without its lanes and merge registers
     - the source queues, the request matrix, the lane arbiters and the host
       operation of the counters
   * - ``bf_sched_regs_port``
     - ``u_sched.u_regs.g_port[0].u_port``
     - the register bank of each of the eight ports of the scheduler
   * - ``bf_sched_regs_top``
     - ``u_sched.u_regs`` without its port banks
     - the request register, decode, read mux and list access of the
       scheduler's registers
   * - ``bf_csr_cnt_lane_fwd``
     - ``u_csr.u_counters.g_lane[9].u_lane``
     - each of the nine counter lanes of the forwarding codes (lanes 9 to 17)
   * - ``bf_csr_cnt_lane_stream``
     - ``u_csr.u_counters.g_lane[18].u_lane``
     - each of the 16 per-stream counter lanes (lanes 18 to 33), whose
       banks are register file tiles
   * - ``bf_qm_slice_host``
     - ``u_qm.g_slice[8].g_host.u_slice``
     - the host queue slice
   * - ``bf_edit_ctx_host``
     - ``u_edit.g_ctx[16].u_ctx``
     - the host editing context
   * - ``bf_parse_extract_odd``
     - ``u_parse.g_ctx[1].u_extract``
     - each of the eight header extractors of a preemptable context, which
       has no cut-through
   * - ``bf_parse_extract_host``
     - ``u_parse.g_ctx[16].u_extract``
     - the header extractor of the host
   * - ``bf_mac_cnt``
     - ``u_mac.u_cnt``
     - the counter sums of all ports of ``bf_mac``
   * - ``bf_buf_top``
     - ``u_buf`` without its writers, readers, ``u_alloc`` and ``u_stage``
     - the cell RAM, the status RAMs, the wheel, the arbiters and the
       registers of ``bf_buf``
   * - ``bf_qm_top``
     - ``u_qm`` without its slices, ``u_refcount`` and ``u_regs``
     - admission with its thresholds and usage counts, the writer release
       delay, the shared pool usage and the drop counts of ``bf_qm``
   * - ``bf_sched_top``
     - ``u_sched`` without ``u_ats``, the gate engines, the port
       schedulers and ``u_regs``
     - the traffic class stage of the pipeline and the nine transmission
       selectors
   * - ``bf_psfp_top``
     - ``u_psfp`` without ``u_gates`` and ``u_meter``
     - the stream filters with their RAM, the filter and maximum SDU checks
       and the queue of late SDU events
   * - ``bf_parse_top``
     - ``u_parse`` without the extractors, ``u_sid.u_key``,
       ``u_sid.u_lookup`` and ``u_arb``
     - the registers of ``bf_parse`` and the skids of the management
       beats
   * - ``bf_mac_top``
     - ``u_mac`` without its ports and ``u_cnt``
     - the host stream adapter, the transmit capture merge and the
       registers of ``bf_mac``
   * - ``bf_edit_top``
     - ``u_edit`` without its contexts and ``u_regs``
     - the counter events of ``bf_edit``
   * - ``bf_time_top``
     - ``u_time`` without ``u_regs``, ``u_phc``, both maps, ``u_pps`` and
       ``u_txts``
     - the event log of ``bf_time``
   * - ``bf_csr_top``
     - ``u_csr`` without ``u_global`` and ``u_counters``
     - the AXI4-Lite port, the access engine and window 0 of ``bf_csr``
   * - ``bf_fdb_top``
     - ``u_fdb`` without ``u_lookup``, ``u_learn`` and ``u_regs``
     - the counter events of ``bf_fdb``

A block of the MAC runs on an XGMII clock. Its row in ``blocks.txt`` ends in
``xgmii``, ``run.sh`` then sets ``PNR_CLOCK=xgmii`` for the flow, and the SDC
names the block's ``clk`` ``xgmii_clk`` with the 6,400 ps period. Its ports
get half of that (3,200 ps) as their maximum delay and 0 as their minimum.

A clock-crossing FIFO, and ``bf_mac_core_rx`` and ``bf_mac_core_tx`` with
their FIFOs, have a write clock (``wr_clk``) and a read clock (``rd_clk``). Its row names the two domains as write and read
(``xgmii:core`` for a receive FIFO), and the SDC creates one clock per side
(``xgmii_clk_wr`` and ``clk_core_rd``, for example) with that domain's
period. The ``wr_`` ports get the budget of the write clock and the ``rd_``
ports that of the read clock. The two clocks are asynchronous groups, and
the crossing exceptions of Constraints apply as in the whole design: a
3,200 ps data-path limit into every first synchronizer stage and out of the
FIFO storage, and no hold check between the two clocks.

The blocks of the MAC, ``bf_parse``, ``bf_psfp``, ``bf_fdb``, ``bf_csr`` and
of the shared logic of the other units were chosen from Yosys gate counts of
the elaborated reduced bridge (``build/pnr/elab``). Each instance was
flattened, its memories mapped and its cells mapped to Yosys' own gates
(``techmap``) without ABC. That count is only a guide to the count after
synthesis: it is 36,330 for ``bf_time`` against 37,867 cells in the flow's
synthesis, and 27,951 for ``bf_sched_port`` against 15,873 cells after
routing. Every block above was cut with the steps of ``run.sh``. The FIFOs
and the two core-side blocks of the MAC have their two clock ports, and every
other block has a single clock port ``clk``.

.. list-table:: Gate counts after ``techmap`` of the new blocks
   :header-rows: 1

   * - block
     - gates
     - flops
     - macros
   * - ``bf_mac_rx``
     - 9,517
     - 493
     - 0
   * - ``bf_mac_merge_rx``
     - 15,266
     - 451
     - 0
   * - ``bf_mac_tx``
     - 9,400
     - 502
     - 0
   * - ``bf_mac_merge_tx``
     - 2,115
     - 730
     - 0
   * - ``bf_parse_extract``
     - 13,407
     - 3,410
     - 0
   * - ``bf_parse_arb``
     - 11,159
     - 17
     - 0
   * - ``bf_psfp_meter``
     - 14,942
     - 2,430
     - 3
   * - ``bf_fdb_learn``
     - 24,317
     - 3,914
     - 0
   * - ``bf_csr_global``
     - 9,111
     - 1,006
     - 0
   * - ``bf_csr_cnt_lane``
     - 4,978
     - 2,379
     - 0
   * - ``bf_buf_alloc``
     - 3,300
     - 556
     - 2
   * - ``bf_buf_stage``
     - 4,364
     - 2,684
     - 0
   * - ``bf_qm_refcount``
     - 13,265
     - 4,703
     - 0
   * - ``bf_qm_regs``
     - 23,411
     - 2,491
     - 0
   * - ``bf_sched_ats``
     - 25,823
     - 8,784
     - 2
   * - ``bf_edit_regs``
     - 2,635
     - 219
     - 0
   * - ``bf_time_phc``
     - 4,013
     - 855
     - 0
   * - ``bf_time_pps``
     - 4,265
     - 335
     - 0
   * - ``bf_time_map``
     - 5,436
     - 826
     - 16
   * - ``bf_time_txts``
     - 6,381
     - 2,816
     - 0
   * - ``bf_time_regs``
     - 12,635
     - 1,445
     - 0
   * - ``bf_mac_rx_fifo``
     - 2,257
     - 981
     - 0
   * - ``bf_mac_rx_core``
     - 1,649
     - 123
     - 0
   * - ``bf_mac_tx_core``
     - 337
     - 38
     - 0
   * - ``bf_mac_tx_fifo``
     - 6,309
     - 2,917
     - 0
   * - ``bf_fdb_regs``
     - 1,449
     - 162
     - 0

Stream identification, the lookup of ``bf_fdb`` and the core side of the
MAC port had no block either, because their logic was local to
``bf_parse_sid``, ``bf_fdb`` and ``bf_mac_port``. Each is now a module of its
own below an unchanged parent: ``bf_parse_sid_key`` (stages 1 and 2, keys and
CRC hashes) and ``bf_parse_sid_lookup`` (ways, stashes, precedence and
counters) below ``bf_parse_sid``, ``bf_fdb_lookup`` (the initialization sweep
and stages 0 to 6 with the four table RAMs, ``u_bucket`` and ``u_decide``)
below ``bf_fdb``, and ``bf_mac_core_rx`` and ``bf_mac_core_tx`` below
``bf_mac_port``. The stream gates of ``bf_psfp`` now share one engine,
``bf_psfp_gates``, which is a block as a whole and in its three parts. The
gates of these blocks were counted as above but with Yosys' ``opt`` after
each step, which gives lower figures: 737 gates for ``bf_fdb_regs`` against
1,449 without it and 926 cells after routing.

.. list-table:: Gate counts with ``opt`` of the blocks cut in this release
   :header-rows: 1

   * - block
     - gates
     - flops
     - macros
   * - ``bf_mac_core_rx``
     - 4,987
     - 2,212
     - 0
   * - ``bf_mac_core_tx``
     - 13,272
     - 6,276
     - 0
   * - ``bf_parse_sid_key``
     - 6,180
     - 2,102
     - 0
   * - ``bf_parse_sid_lookup``
     - 26,954
     - 10,934
     - 16
   * - ``bf_fdb_lookup``
     - 23,671
     - 9,648
     - 7
   * - ``bf_psfp_gates``
     - 28,656
     - 5,487
     - 4
   * - ``bf_psfp_gate_state``
     - 4,471
     - 1,388
     - 0
   * - ``bf_psfp_gate_planner``
     - 4,339
     - 1,569
     - 2
   * - ``bf_psfp_gate_sequencer``
     - 9,353
     - 1,268
     - 0

The logic of a unit outside its block instances, such as the top of
``bf_buf`` with its cell RAM, wheel and arbiters, is laid out as a block
with those instances cut out. Its row in ``blocks.txt`` names them in a fifth
column, relative to the row's instance and with ``[*]`` for every generate
index (``g_writer[*].u_writer``). ``run.sh`` then turns their modules into
black boxes, flattens the rest, and removes them with Yosys' ``expose
-evert``, so that their connections become ports of the block.
``syn/pnr/cut.py`` drops every port bit that has no path in the block: an
output wired straight to an input, to a constant or to nothing, a second
output on a net that an earlier port already carries, and an input that
nothing reads. Such a bit is a wire between two other blocks, which time it,
and as a pair of ports it would only fail the two half-period budgets. The
read word of the cell RAM, for example, goes to all 17 readers on one net and
is one port of ``bf_buf_top``, and the reset and clock ports of the cut
instances go. The new ports get plain names (``g_writer[3].u_writer.write_word``
becomes ``g_writer_3_u_writer_write_word``), while the names inside the block
stay as they are, because the SDC finds the synchronizers and the FIFO
storage by name. A top pin of the row that the cut removes is dropped from
``PNR_TOP_PINS`` and named in ``steps.log``.

The ports of a block with cut instances get the budgets of every other block
port. A path from one cut instance through logic of the block to another
therefore has no time left and fails the block. It is either registered in
the RTL or given a port budget on both sides.

Every block is synthesized before its layout, and ``make pnr`` stops a block
whose synthesis has more than 40,000 cells. ``make pnr PNR_STOP=synth`` ends
every block there, which is how the blocks below were sized. Its counts
include the macros:

.. list-table:: Cells after synthesis of the blocks with cut instances and the other new blocks (``make pnr PNR_STOP=synth``)
   :header-rows: 1

   * - block
     - cells
     - macros
     - port bits
   * - ``bf_qm_slice_host``
     - 33,029
     - 4
     - 2,584
   * - ``bf_qm_slice``
     - 27,738
     - 3
     - 1,794
   * - ``bf_buf_top``
     - 39,175
     - 80
     - 12,566
   * - ``bf_mac_cnt``
     - 39,149
     - 0
     - 2,843
   * - ``bf_psfp_top``
     - 24,358
     - 0
     - 3,162
   * - ``bf_csr_cnt_lane_fwd``
     - 24,287
     - 0
     - 101
   * - ``bf_parse_extract_host``
     - 19,953
     - 0
     - 733
   * - ``bf_parse_extract_odd``
     - 19,644
     - 0
     - 733
   * - ``bf_sched_top``
     - 13,879
     - 0
     - 3,460
   * - ``bf_qm_top``
     - 7,514
     - 0
     - 1,113
   * - ``bf_edit_ctx_host``
     - 5,111
     - 0
     - 466
   * - ``bf_parse_top``
     - 4,452
     - 0
     - 2,576
   * - ``bf_time_top``
     - 3,701
     - 0
     - 1,126
   * - ``bf_mac_top``
     - 3,149
     - 0
     - 1,534
   * - ``bf_csr_cnt_lane_stream``
     - 2,819
     - 8
     - 105
   * - ``bf_edit_top``
     - 2,421
     - 0
     - 131
   * - ``bf_csr_top``
     - 1,829
     - 0
     - 649
   * - ``bf_fdb_top``
     - 70
     - 0
     - 70

The queue slices of ``bf_qm`` were past the limit at ``QUEUE_ENTRIES=256``,
the earlier size of the reduced bridge: the host slice had 59,528 cells
after synthesis, and the port slice, at 26,095 Yosys gates with ``opt``
against 28,704 for the host slice, was about as large. Nearly half of a slice (12,968 of the 28,704 gates of the host
slice) is three flop arrays of ``QUEUE_ENTRIES`` lines with their read
multiplexers: the next entries, the free list of the entry pool and the trim
counts. The reduced build now has ``QUEUE_ENTRIES=64``, where the slices
have 14,652 and 17,023 Yosys gates and the cells in the table above. A row
can also give sizes of its own in a sixth column (``NAME=value``, comma
separated), and ``run.sh`` then elaborates the bridge once more with them,
into ``build/pnr/elab-<sizes>``, and cuts that block from that design. No
row does so at present.

``bf_buf_top`` and ``bf_mac_cnt`` have less than 900 cells to spare after
synthesis. The flow puts a buffer on every port bit before placement and
removes some of those that synthesis inserted, which took ``bf_csr_top``
from 1,829 to 2,471 cells with its 649 port bits. With 12,566 and 2,843 port
bits both blocks may therefore end above 40,000 cells, and neither has been
laid out. ``bf_buf_top`` keeps the cell RAM because its 72 tiles give
the die the edge for the 17 write words of 527 bits: the top of ``bf_buf``
without them would have 12,588 port bits on a die of about 90 um a side,
which holds about 7,500 pins one track apart.

These parts of the bridge are in no block:

.. list-table:: Parts without a layout block
   :header-rows: 1

   * - part
     - size
     - why
   * - ``bf_mac_port`` outside its six blocks (``u_mac.g_port[0].u_port``)
     - 4,300 Yosys gates with ``opt``, 749 flops, 1,288 port bits
     - it runs on the core clock and both XGMII clocks of its port, and a
       block has one clock or a write and a read clock
   * - the top of ``bf_bridge``
     - a tie cell and two OR4 gates
     - the gates gather the ``init_busy`` flags of the units, so a block of
       them would hold only paths from input to output. They are timed in
       the whole netlist of ``make synth``.

The port glue of ``bf_mac_port`` needs an SDC with three clocks per block.
The merge registers of ``bf_csr_counters`` and the port banks of
``bf_sched_regs`` are now modules of their own (``bf_csr_cnt_merge`` and
``bf_sched_regs_port``), and the rest of each module is a block with those
instances cut out. Outside its lanes and merge registers, ``bf_csr_counters``
still has 36,997 Yosys gates with ``opt`` (5,463 flops and 4,118 port bits),
and ``bf_csr_counters_top`` has 53,438 cells after synthesis (``make pnr
PNR_STOP=synth``), past the limit. Its own logic is about 19,700 of those
gates, its ten source queues about 11,400 and its 34 lane arbiters about
6,000, so a row for one source queue with the queues cut out of
``bf_csr_counters_top`` would still leave it close to the limit. The other
rows of the split modules have these cells after synthesis:
``bf_csr_cnt_merge`` 9,855, ``bf_sched_regs_port`` 5,532,
``bf_sched_regs_top`` 2,910, ``bf_parse_sid_ways`` 20,117 and
``bf_parse_sid_stash`` 20,238. None of them has been laid out.

These new blocks have been laid out, each with ``make pnr
PNR_BLOCKS=<block>`` and ``PNR_CORES=2``, on commit ``4f20b85`` and
``bf_edit_ctx_host`` on ``bfa5b91``. Both have the RTL of ``95933f1``, and
the RTL of these blocks has not changed since. Slacks are in ps
after routing, as in Results below.

.. list-table:: ``make pnr`` of the new blocks
   :header-rows: 1

   * - block
     - cells
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - DRC
     - unrouted
     - result
   * - ``bf_edit_ctx_host``
     - 5,473
     - 776.9
     - 1,201.9
     - 22.4
     - 7.0
     - 0
     - 0
     - PASS
   * - ``bf_time_top``
     - 5,080
     - 981.0
     - 1,289.7
     - 24.4
     - 8.0
     - 0
     - 0
     - PASS
   * - ``bf_mac_top``
     - 4,549
     - -354.3
     - -189.1
     - 19.9
     - 8.3
     - 0
     - 0
     - FAIL
   * - ``bf_csr_cnt_lane_stream``
     - 3,455
     - 748.3
     - 1,190.5
     - 32.6
     - 4.7
     - 0
     - 0
     - PASS
   * - ``bf_edit_top``
     - 2,447
     - 1,147.0
     - 1,364.1
     - 31.9
     - 11.9
     - 0
     - 0
     - PASS
   * - ``bf_csr_top``
     - 2,471
     - -141.2
     - -92.5
     - 14.0
     - 7.2
     - 0
     - 0
     - FAIL
   * - ``bf_fdb_top``
     - 160
     - -139.1
     - -93.0
     - 34.8
     - 8.3
     - 0
     - 0
     - FAIL

The three failures are the port budget case above, each on every endpoint
that fails: in ``bf_mac_top`` the capture arbiter between ``cap_valid`` of one
port and ``cap_ready`` of the others (8 endpoints), in ``bf_csr_top`` the
gating of ``u_counters.host_valid`` by ``u_counters.sweep_busy`` and of
``u_global.done_valid`` by the management beat's valid bit (2 endpoints), and
in ``bf_fdb_top`` an inverter and an AND gate between ``u_lookup.out_beat``
and ``u_learn.rec_valid`` and ``rec_wait`` (2 endpoints). Each path is one or
two gates in the block, and both neighbours of the block already have half
a period. The other new blocks have not been laid out.

Results
~~~~~~~

The table gives the last routed run of every block that has one. Slacks are
in ps after routing, with parasitics from OpenRCX, at the slow (WC) and fast
(BC) corner, and include the uncertainty. The commit is the one whose RTL,
constraints and flow settings the run used, and no block's RTL or settings
have changed since its run. The runs of this release were made with
``make pnr PNR_BLOCKS=<blocks>``, two or three blocks at once with two
threads each, beside synthesis and test runs on the shared eight-core
machine. The six rows of earlier commits are runs of earlier releases whose
RTL is unchanged; ``bf_mac_tx``, run again at ``da988ea``, gave the figures
of its earlier run to the tenth of a ps.

.. list-table:: ``make pnr`` with the sign-off constraints
   :header-rows: 1

   * - block
     - commit
     - cells
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - DRC
     - unrouted
     - result
   * - ``bf_mac_merge_rx``
     - ``50efb5d``
     - 6,864
     - 332.4
     - 674.7
     - 53.1
     - 12.4
     - 0
     - 0
     - PASS
   * - ``bf_buf_writer``
     - ``372e731``
     - 10,645
     - 50.6
     - 133.5
     - 48.1
     - 13.3
     - 0
     - 0
     - PASS
   * - ``bf_csr_global``
     - ``bf43eb5``
     - 7,638
     - 712.5
     - 895.8
     - 41.6
     - 8.2
     - 0
     - 0
     - PASS
   * - ``bf_edit_ctx``
     - ``50efb5d``
     - 5,563
     - 529.3
     - 967.4
     - 29.3
     - 7.8
     - 0
     - 0
     - PASS
   * - ``bf_edit_ctx_host``
     - ``bfa5b91``
     - 5,473
     - 776.9
     - 1,201.9
     - 22.4
     - 7.0
     - 0
     - 0
     - PASS
   * - ``bf_csr_cnt_merge``
     - ``1fb8003``
     - 9,504
     - 303.4
     - 982.0
     - 35.2
     - 16.8
     - 0
     - 0
     - PASS
   * - ``bf_psfp_gate_state``
     - ``1e315cc``
     - 5,888
     - 782.7
     - 1,174.4
     - 33.9
     - 7.9
     - 0
     - 0
     - PASS
   * - ``bf_mac_rx``
     - ``dbaf5f7``
     - 3,850
     - 268.1
     - 454.1
     - 43.6
     - 8.4
     - 0
     - 0
     - PASS
   * - ``bf_mac_tx``
     - ``da988ea``
     - 5,679
     - 297.6
     - 491.2
     - 90.2
     - 24.1
     - 0
     - 0
     - PASS
   * - ``bf_time_phc``
     - ``da988ea``
     - 4,154
     - 1,080.9
     - 1,329.8
     - 28.6
     - 9.8
     - 0
     - 0
     - PASS
   * - ``bf_mac_merge_tx``
     - ``da988ea``
     - 4,305
     - 91.5
     - 177.0
     - 42.6
     - 8.4
     - 0
     - 0
     - PASS
   * - ``bf_mac_rx_fifo``
     - ``da988ea``
     - 5,280
     - 49.6
     - 109.8
     - 42.7
     - 6.6
     - 0
     - 0
     - PASS
   * - ``bf_buf_alloc``
     - ``da988ea``
     - 4,037
     - 404.1
     - 537.8
     - 32.5
     - 8.0
     - 0
     - 0
     - PASS
   * - ``bf_time_pps``
     - ``da988ea``
     - 2,017
     - 869.3
     - 1,232.4
     - 35.8
     - 10.5
     - 0
     - 0
     - PASS
   * - ``bf_csr_cnt_lane_stream``
     - ``4f20b85``
     - 3,455
     - 748.3
     - 1,190.5
     - 32.6
     - 4.7
     - 0
     - 0
     - PASS
   * - ``bf_edit_top``
     - ``4f20b85``
     - 2,447
     - 1,147.0
     - 1,364.1
     - 31.9
     - 11.9
     - 0
     - 0
     - PASS
   * - ``bf_time_top``
     - ``4f20b85``
     - 5,080
     - 981.0
     - 1,289.7
     - 24.4
     - 8.0
     - 0
     - 0
     - PASS
   * - ``bf_edit_regs``
     - ``da988ea``
     - 1,334
     - 932.2
     - 1,283.3
     - 39.3
     - 15.9
     - 0
     - 0
     - PASS
   * - ``bf_fdb_regs``
     - ``da988ea``
     - 964
     - 1,019.1
     - 1,316.4
     - 22.4
     - 10.7
     - 0
     - 0
     - PASS
   * - ``bf_mac_tx_core``
     - ``da988ea``
     - 528
     - 90.1
     - 204.0
     - 31.5
     - 8.5
     - 0
     - 0
     - PASS
   * - ``bf_sched_regs_port``
     - ``a2dfbd2``
     - 6,902
     - -987.5
     - -495.4
     - 34.8
     - 8.2
     - 0
     - 0
     - FAIL
   * - ``bf_mac_top``
     - ``4f20b85``
     - 4,549
     - -354.3
     - -189.1
     - 19.9
     - 8.3
     - 0
     - 0
     - FAIL
   * - ``bf_csr_top``
     - ``4f20b85``
     - 2,471
     - -141.2
     - -92.5
     - 14.0
     - 7.2
     - 0
     - 0
     - FAIL
   * - ``bf_mac_rx_core``
     - ``da988ea``
     - 1,021
     - -263.9
     - -147.9
     - 29.6
     - 8.5
     - 0
     - 0
     - FAIL
   * - ``bf_fdb_top``
     - ``4f20b85``
     - 160
     - -139.1
     - -93.0
     - 34.8
     - 8.3
     - 0
     - 0
     - FAIL
   * - ``bf_mac_tx_fifo``
     - ``95933f1``
     - 16,052
     - -19.5
     - 71.7
     - 50.9
     - 10.7
     - 0
     - 0
     - FAIL

The worst hold paths of ``bf_mac_tx`` at the fast corner are the bits of
``txc`` and ``txd`` against the -200 ps minimum output delay. The block's
clock tree puts its flops about 77 ps after the clock edge, and hold repair
chains up to nine buffers behind each bit. ``pps_out`` of ``bf_time_pps``
meets its -100 ps minimum output delay with 11.2 ps to spare at the fast
corner. The worst setup path of ``bf_buf_writer`` runs from ``drop_take``
to ``retire_valid`` within the port budgets of Flow.

Every failing row fails setup on a combinational path from a block input
to a block output, and so do two blocks that never finished, by the
estimate after global routing:

.. list-table:: Setup misses on paths through a block
   :header-rows: 1

   * - block
     - path
     - slack WC / BC
   * - ``bf_sched_regs_port``
     - ``register`` to ``write_ok``, the write check of a bank from the
       registered request of ``bf_sched_regs``
     - -987.5 / -495.4
   * - ``bf_mac_rx_core``
     - ``fifo_valid`` to ``cnt_add``
     - -263.9 / -147.9
   * - ``bf_mac_top``
     - ``cap_valid`` of one port through the capture arbiter to
       ``cap_ready`` of another
     - -354.3 / -189.1
   * - ``bf_csr_top``
     - ``u_counters.sweep_busy`` to ``u_counters.host_valid``, and the
       management beat's valid to ``u_global.done_valid``
     - -141.2 / -92.5
   * - ``bf_fdb_top``
     - ``u_lookup.out_beat`` to ``u_learn.rec_valid`` and ``rec_wait``
     - -139.1 / -93.0
   * - ``bf_psfp_gates``
     - ``check_gate`` and ``check_len`` to ``check_drop``, 24 levels
     - -769.1 / not timed (estimate)
   * - ``bf_fdb_learn``
     - ``notice`` to ``drop_valid``, 15 levels
     - -816.2 / not timed (estimate)

Each side of such a path has half a period by the budgets of Flow, so the
logic in between has none. OpenSTA on the synthesized netlists of the blocks
with cut instances finds the same kind of path in ``bf_sched_top``
(-619.5 ps), ``bf_qm_top`` (-593.9 ps), ``bf_psfp_top`` (-302.1 ps) and
``bf_parse_top`` (-130.7 ps), before layout and without wires. A path like
this needs a register on one side, or port budgets agreed between the two
blocks (the port budgets of Flow) with both blocks laid out again.

``bf_mac_tx_fifo`` missed setup by 19.5 ps at the slow corner (five
endpoints, ``wr_level`` and ``wr_ready`` behind ``wr_rst``) at 30 %
utilization and a density of 0.45, which routed without a violation in 39
minutes. The setup margin of 50 ps for this block came after that run, and
its two runs with the margin were stopped in detailed routing to leave
memory to other layouts.

Detailed routing ran out of memory on the shared machine for
``bf_psfp_gates`` (9.4 GB), ``bf_fdb_lookup`` (5.6 GB) and ``bf_frer``
(5.1 GB), and ``bf_parse_sid_lookup`` (before its split into
``bf_parse_sid_ways`` and ``bf_parse_sid_stash``), ``bf_fdb_learn`` and
``bf_sched_ats`` were stopped in detailed routing to leave memory to
synthesis and test runs, and so were ``bf_time_map`` (18,858 cells after
synthesis, at 9.3 GB in its first iteration) and ``bf_parse_sid_key``. Of the blocks that reached synthesis in
``make pnr``, ``bf_csr_counters_top`` has 53,438 cells, past the 40,000 of
a layout, and ``bf_buf_top`` (39,175) and ``bf_mac_cnt`` (39,149) are close
enough that the port buffers of layout will take them past it. Every other
block of ``blocks.txt`` has no layout of its present RTL.
