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
   builds its buffer trees (``syn/repair.tcl``, see Electrical repair
   below), and OpenSTA times the repaired netlist at the slow (``WC``) and
   the fast (``BC``) corner in separate runs. ``syn/timing.tcl`` writes the
   slacks, the total negative slack of each clock and the worst paths of
   each run. Units go largest first, ``SYNTH_TIMING_JOBS`` (2) at once, and
   each holds 1 GB plus 6 KB per cell of ``SYNTH_TIMING_GB`` (12) until it
   is done, so the largest unit runs beside small ones only.
7. ``syn/report.py`` prints them with the cells of each partition, of each
   unit (its partitions multiplied by their instance counts), the macros by
   kind and the buffers inserted per unit. It fails when a report or a
   section is missing or incomplete, when a line cannot be parsed, when the
   instance counts of the stitched netlist differ from those of the split,
   when a unit has no repair report or no timing report at either corner,
   when the repair left a slew, capacitance or fanout violation, when a
   clock has no timed path, or when any slack is negative.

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

The whole netlist cannot be timed in one OpenSTA run on the shared machine.
At 3.95 million cells it would need about 12 GB, going by the 3 KB per cell
that OpenSTA took on ``bf_csr`` alone, and the repair about 24 GB at the
6 KB per cell that OpenROAD took on ``bf_buf`` and ``bf_qm``. Every unit is
therefore linked, repaired and timed alone with its child partitions. The
SDC then sees the unit's ports: ``clk`` is ``clk_core``,
the XGMII ports of ``bf_mac`` keep their top-level clocks and delays, and
every other input and output gets a maximum delay of half a core period
(1,600 ps) and a minimum of 0. A path from one unit to another passes when
each half fits its budget, which is sufficient but not necessary, so a unit
port can show a failure that the whole netlist would not have. A
combinational path from a unit input to a unit output always fails this way.
The top level itself holds a tie cell and two OR4 gates, which gather the
units' ``init_busy`` flags, and these are not timed.

Electrical repair
~~~~~~~~~~~~~~~~~

Yosys builds no buffer trees, so every net of the synthesized netlist is
driven by a single gate, whatever its load. A write mask of the status RAM
tiles in ``bf_buf`` drove 8,195 pins this way, and its slew and delay fell
far outside the library tables, with a slack of -3,219,920 ps. Before timing
we therefore run ``repair_design -pre_placement`` of OpenROAD on every unit
at the slow corner, with the platform's don't-use cells. It builds buffer
trees for slew, capacitance and fanout, as the flow does after global
placement, but it sizes no gate for setup and runs no ``repair_timing``, so
every path keeps the logic depth that synthesis gave it. Nothing is placed
yet, so the nets have no wire load and the trees are sized for pin loads.
The slacks are those of a netlist with ideal wires, and wire delay after
placement comes on top. The logic levels of a path in the report leave out
the inserted buffers, whose instances are named ``gain<n>``.

Every flop has a synchronous reset, so a reset reaches the flops through
their data pins like any other signal, and the netlist holds no flop with an
asynchronous reset and no clock gate. ``syn/timing.tcl`` leaves out the paths
that start at a reset port (``rst``, ``rst_core``, ``xgmii_rx_rst`` and
``xgmii_tx_rst``), because a reset net spans the whole unit, its delay is
only known once the flops are placed, and the half-period budget of a unit
port says nothing about it. Every other path is timed, including those of the clock
crossings.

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

The figures below are from ``make synth`` on the design of this release,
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

Estimate of the stream gates
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The table above predates the shared stream gate engine. Until ``make synth``
runs again, ``bf_psfp`` is estimated with a generic Yosys run at full size
(``yosys -s syn/psfp_stat.ys``, slang front end, register file tiles as
black boxes, ``synth -flatten``, ``stat``). Its generic cells are not ASAP7
cells and run lower than the flow's count, which keeps the hierarchy.

.. list-table::
   :header-rows: 1

   * - design
     - generic cells
     - flip-flops
     - peak memory
     - run time
   * - one gate list engine per stream gate
     - 591,707
     - 154,767
     - 2.2 GB
     - 31 min
   * - shared stream gate engine
     - 242,376
     - 53,636
     - 0.95 GB
     - 20 min

The target of the unit is 150,000 cells, which the shared engine misses
(the bf_psfp unit document, Area of the stream gates, gives the split).

Gate-level
----------

``make gl`` simulates the netlist of ``make synth SYNTH_SIZE=small``
(``build/synth-small/results/asap7/bf_bridge/base/1_2_yosys.v``) from X in
Icarus Verilog 13. The netlist is compiled with the ASAP7 RVT cell models and
``empty.v`` of the platform, the register file wrappers of ``dv/models`` and
a line store from ``dv/gl`` that starts unknown. A macro write with an
unknown enable or address makes every line it could reach unknown. Cells
have zero delay, because Icarus ignores their specify blocks, so the
testbench samples every output at the falling edge of its clock. The target
fails when ``FLOW_HOME``, a cell model, ``iverilog``, ``vvp`` or the netlist
is missing, or when the netlist is older than the RTL.

The testbench ``tb_gl`` first checks that the bridge leaves reset known and
quiet, and prints the first failing output as ``FAIL gl reset``.

.. list-table:: Reset check
   :header-rows: 1

   * - item
     - value
   * - clocks
     - core 3.2 ns, XGMII 6.4 ns, each with its own phase and an offset of up
       to 87.5 ppm
   * - resets
     - asserted from time 0, each released 0.4 ns after the 32nd rising edge
       of its own clock
   * - inputs
     - idle XGMII, no AXI4-Lite or AXI4-Stream request, ``m_axis_tready``
       high
   * - window
     - 3,000 core cycles after ``rst_core`` falls, and 1,500 cycles of each
       ``xgmii_tx_clk`` after its own reset falls
   * - known in every core cycle
     - ``s_axis_tready``, ``m_axis_tvalid``, ``s_axil_awready``,
       ``s_axil_wready``, ``s_axil_arready``, ``irq``, ``pps_out``
   * - low in every core cycle
     - ``s_axil_bvalid`` and ``s_axil_rvalid``
   * - every cycle of each port
     - ``xgmii_txc`` 0xFF and ``xgmii_txd`` 0x07 in every lane

It then runs one main-path test. The host reads ``ID``, waits for
``INIT_STATUS`` to clear and writes VLAN 1 through the table access
registers, with ports 0 to 7 as untagged members, FID 1 and learning on.
Every port keeps its reset PVID of 1 and has cut-through off. Eight frames of
64, 65, 127, 300, 1,518, 64, 1,000 and 71 bytes go into port 0 to a station
that is never learned. The testbench expects each on ports 1 to 7, in order
and byte for byte, and nothing on port 0, and checks every FCS with its own
CRC-32.

``make gl`` has no result in this release. One run of it compiled the
reduced netlist of 4,739,542 cells, which then held all 32 stream gates,
with ``GL_MEMORY_GB=6``, and Icarus stopped on an allocation failure after 30
seconds. The reduced build now sets ``STREAM_GATES=2``, but the port, context
and queue slice counts are fixed in ``bf_pkg``, so the netlist is still
expected at about 2.7 million cells. That netlist has not been synthesized
yet. Icarus took 10.5 KB per instance to compile the reduced ``bf_fdb``
netlist (569 MB for 54,374 instances) and a Verilator build 25 KB, so the
whole would need about 28 GB or 68 GB, more than the shared machine has free.
Neither the reset check nor the main-path test has run on the whole netlist.
``make gl`` caps Icarus at the free memory (``GL_MEMORY_GB``) so that it
fails instead of pushing the machine into swap.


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

Flow
~~~~

``syn/pnr/run.sh`` runs these steps:

1. The flow's canonicalize step elaborates the whole reduced bridge once,
   into ``build/pnr/elab``, so that every block keeps exactly the parameters
   it gets inside the bridge.
2. For each block, Yosys cuts the block's instance and everything below it
   out of that design and renames it to the block name (``cut.ys`` in the
   block folder). The cut is written after the flow's clock period file, so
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

The steps of the flow are only redone when their inputs are newer. After a
change of ``syn/pnr/config.mk`` the block folder has to be removed.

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
   * - ``CORE_MARGIN``
     - 2 um
     - space between the core and the pins
   * - ``PLACE_PINS_ARGS``
     - pins one track apart
     - the 2,862 port bits of ``bf_buf_reader`` do not fit on the die edge
       two tracks apart
   * - ``HOLD_SLACK_MARGIN``
     - 10 ps
     - covers the step from estimated to extracted parasitics
   * - ``TNS_END_PERCENT``
     - 100
     - setup repair works on every failing endpoint
   * - resizer buffer limit (``PNR_MAX_BUFFER_PERCENT``)
     - 60 % of the instances
     - see the port timing below

``CORNERS`` is ``WC BC`` as for ``make synth``, so placement, CTS, timing
repair and the final report see the slow and the fast corner. The register
file macros come in through ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` with
a halo of 2 um. Their input hold times (50 ps in the platform's libraries)
are checked like any other hold check. The platform has one library per
macro, which both corners use.

At a block the SDC takes its branch for a unit timed alone: ``clk`` is
``clk_core`` at 3,200 ps, and every other port has a maximum delay of half
a core period (1,600 ps) and a minimum delay of 0. These delays are counted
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

A combinational path from a unit input to a unit output has no time left
once both halves of the period are spent, so it always fails setup. Such a
path is listed as a failure of its block and is left to the RTL.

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
   * - ``bf_time``
     - ``u_time``
     - the whole unit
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
   * - ``bf_parse_extract``
     - ``u_parse.g_ctx[0].u_extract``
     - each of the 17 header extractors
   * - ``bf_parse_arb``
     - ``u_parse.u_arb``
     - the pipeline arbiter
   * - ``bf_psfp_meter``
     - ``u_psfp.u_meter``
     - the meters
   * - ``bf_fdb_learn``
     - ``u_fdb.u_learn``
     - learning and aging
   * - ``bf_csr_global``
     - ``u_csr.u_global``
     - the global registers and interrupts
   * - ``bf_csr_cnt_lane``
     - ``u_csr.u_counters.g_lane[0].u_lane``
     - each of the 25 counter lanes

A block of the MAC runs on an XGMII clock. Its row in ``blocks.txt`` ends in
``xgmii``, ``run.sh`` then sets ``PNR_CLOCK=xgmii`` for the flow, and the SDC
names the block's ``clk`` ``xgmii_clk`` with the 6,400 ps period. Its ports
get half of that (3,200 ps) as their maximum delay and 0 as their minimum.

The blocks of the MAC, ``bf_parse``, ``bf_psfp``, ``bf_fdb``, ``bf_csr`` and
of the shared logic of the other units were chosen from Yosys gate counts of
the elaborated reduced bridge (``build/pnr/elab``). Each instance was
flattened, its memories mapped and its cells mapped to Yosys' own gates
(``techmap``) without ABC. That count is only a guide to the count after
synthesis: it is 36,330 for ``bf_time`` against 37,867 cells in the flow's
synthesis, and 27,951 for ``bf_sched_port`` against 15,873 cells after
routing. Every block above was cut with the steps of ``run.sh`` and has a
single clock port ``clk``.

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

Some parts of the bridge still have no block. They are larger than 40,000
gates at the same count, have no clock or have two:

.. list-table:: Parts without a layout block
   :header-rows: 1

   * - instance
     - gates
     - why
   * - ``u_mac.g_port[0].u_port``
     - 60,108
     - too large. Its receive side (MAC, merge sublayer, two receive cores
       and two FIFOs) comes to about 32,600 gates and its transmit side to
       about 25,600, but neither is a single instance
   * - ``u_mac.g_port[0].u_port.g_tx_ctx[0].u_tx_fifo``
     - 6,259
     - two clocks (``wr_clk`` and ``rd_clk``), which the unit branch of the
       SDC does not constrain. The same holds for the receive FIFOs
   * - ``u_mac.u_cnt``
     - 41,148
     - too large
   * - ``u_parse.u_sid``
     - 42,194
     - too large. Its four ways are 4,158 gates together, so the
       stream identification logic itself is about 38,000
   * - ``u_psfp.u_gates.g_gate[0].u_engine``
     - 52,189
     - too large (each of the two stream gates of the reduced build). The
       instance is gone, because the stream gates now share one engine,
       which has not been counted at this size
   * - ``u_fdb``
     - 53,790
     - too large as a whole. ``u_fdb.u_bucket`` (7,849) and
       ``u_fdb.u_decide`` (2,111) have no clock
   * - ``u_csr.u_counters``
     - 105,868
     - too large as a whole. One of its 25 lanes is a block
       (``bf_csr_cnt_lane``)
   * - ``u_sched.u_regs``
     - 118,052
     - too large

The cell RAM of ``bf_buf`` is not a block, because its tile array does not
fit one run, and the local logic of a unit outside its instances (the
top of ``bf_buf`` with its wheel and arbiters, for example) cannot be cut
by instance.

Results
~~~~~~~

Each block was run with ``make pnr PNR_BLOCKS=<block>`` on the shared
eight-core machine, one layout at a time, with ``PNR_CORES`` of 3 (the first
runs of ``bf_frer`` and ``bf_sched_port``), 4 (``bf_time`` and the first
run of ``bf_edit_ctx``) or 5 (the others). Slacks are in ps after routing, with
parasitics from OpenRCX, and cover every path of the block, including the
port paths. The area of the ``bf_frer`` run was not kept.

.. list-table:: ``make pnr``
   :header-rows: 1

   * - block
     - cells
     - macros
     - area (um2)
     - utilization
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - DRC
     - unrouted
     - result
   * - ``bf_frer``
     - 20,242
     - 2
     - 
     - 45.8 %
     - 461.7
     - 30.7
     - 1,094.1
     - 4.9
     - 0
     - 0
     - PASS
   * - ``bf_edit_ctx``
     - 5,154
     - 0
     - 754.1
     - 41.6 %
     - 807.1
     - 24.0
     - 1,212.6
     - 7.5
     - 0
     - 0
     - PASS
   * - ``bf_edit_ctx``, skid buffer outside
     - 4,547
     - 0
     - 616.2
     - 41.8 %
     - -237.4
     - 25.4
     - -110.8
     - 11.7
     - 0
     - 0
     - FAIL, setup at ``in_ready``
   * - ``bf_sched_port``
     - 19,801
     - 0
     - 2,457.0
     - 41.9 %
     - 149.2
     - 28.5
     - 937.3
     - 11.1
     - 0
     - 0
     - PASS
   * - ``bf_sched_port``, before the registered outputs
     - 15,873
     - 0
     - 1,962.7
     - 43.0 %
     - -829.6
     - 32.4
     - -384.0
     - 15.4
     - 0
     - 0
     - FAIL, setup at ``may_start``

The macro input hold of ``bf_frer`` was 4.9 ps, at the fast corner.

``bf_edit_ctx`` passes with its skid buffer inside the block, so that
``in_ready`` comes from the buffer's register. It took 15 minutes from
synthesis to the signoff report. Its worst setup path at the slow corner
runs from ``in_meta[46]`` to the side register of ``u_vlan``. In the run
before, with the skid buffer outside, the only failing endpoint was
``in_ready``, then combinational from ``in_meta`` in the netlist. The worst path started at ``in_meta[47]`` (the
``untag`` field), decided ``vlan_splice`` through ``tag_out`` and reached
``in_ready`` of the VLAN realigner ``u_vlan`` through its ``skip`` term, in
six cells and 236 ps at the slow corner. ``skip`` reads ``plan_splice`` and
``plan_at``, which are the incoming ``in_splice`` and ``in_splice_at`` only
while no word is held, and ``skip`` itself needs a held word, so the path
can never be sensitized. Synthesis keeps it all the same. Taking ``splice``
and ``splice_at`` (the held word's own) into ``skip`` directly would remove
it from the netlist without a change of behaviour. The skid buffer passes its
input through while it is empty, so inside the block the path now ends at
the buffer's register.

``bf_sched_port`` passes since every output of the block comes from a
register and the gate states are applied in ``bf_sched_select``. It took 38
minutes from synthesis to the signoff report, 22 of them in detailed
routing, which peaked at 7.3 GB. Its worst setup path at the slow corner
runs from the input ``hold`` to the guard band backlog
(``backlog_preemptable``). In its first run the only failing endpoints were
the eight bits of ``may_start``, then combinational from the block's
inputs. The worst path started at ``tick[0]`` and passed 21 cells (842 ps at
the slow corner) to ``may_start[4]``.

``bf_time`` has no result. Its first run had 43,474 cells after global
routing, more than the 40,000 that ``report.py`` allows, with 37,867 after
synthesis and 2,816 tie cells from the floorplan. Detailed routing took
14 GB and was stopped after 21 minutes in its first iteration, to give the
slot to the other blocks. The unit splits into ``u_time.u_regs`` (12,636
gates at the count of Blocks above), ``u_rx_map`` and ``u_tx_map`` (5,418
gates and 16 macros each), ``u_txts`` (6,398), ``u_pps`` (4,265) and
``u_phc`` (3,819).

``bf_gate_engine``, ``bf_buf_writer``, ``bf_buf_reader``, ``bf_qm_slice``
and the blocks chosen from the gate counts have no result yet.
