Ironbridge-Sort implementation
==============================

The block is taken to layout with the stock OpenROAD flow scripts (ORFS) on
the ASAP7 platform. One configuration, ``syn/config.mk``, and one constraint
file, ``syn/ibs.sdc``, serve both the full-size synthesis and the layout. The
full-size design (``LEVELS=12``) is synthesized and timed. The 256-way build
(``LEVELS=8``), in which staging is scaled to 256 runs, is well past 40,000
cells, so it is laid out unit by unit.

Running the flow
----------------

You need the ORFS installation in ``$FLOW_HOME`` (``/opt/orfs/flow`` by
default), with Yosys and ``read_slang``, OpenROAD and OpenSTA on the path.
``synth`` and ``pnr`` copy ``rtl/`` into their build folder when they start,
so you can keep editing the RTL while a run goes on.

.. list-table::
   :header-rows: 1

   * - Command
     - Does
     - Output
   * - ``make synth``
     - Synthesizes ``LEVELS=12``, times the Yosys netlist at the WC corner and counts cells by unit
     - ``build/syn/synth/timing.rpt``, ``build/syn/synth/units.rpt``
   * - ``make syn-units``
     - Counts cells, flip-flops, macros and area by unit in the last ``synth`` netlist, and the cells of the five largest units by kind and by submodule
     - ``build/syn/synth/units.rpt``
   * - ``make elab-units``
     - Elaborates ``LEVELS=12`` with the hierarchy kept and counts word-level cells, flip-flop bits, memories and the widest multiplexer select by unit, before any mapping, and the cells of the five largest units by kind and by submodule
     - ``build/elab/units.stat`` and standard output
   * - ``make pnr``
     - Lays out every unit of the 256-way build, one after the other, up to ``finish``
     - ``build/syn/pnr-<unit>/{logs,reports,results}``
   * - ``make pnr-report``
     - Summarizes and judges the reports of every unit run
     - standard output
   * - ``make pnr-units``
     - Lists the units with their top modules and parameters
     - standard output
   * - ``make gate-merge``, ``gate-merge-rtl``, ``gate-reset``, ``gate-canon``
     - Gate-level checks of a ``LEVELS=8`` netlist (see below)
     - ``build/gate_*``
   * - ``make test-ram-tile``
     - Checks the macro tiling against a reference model
     - ``build/results/test-ram-tile.log``

``SYN_LEVELS``, ``PNR_TARGET`` (for example ``grt`` to stop after global
routing), ``SYN_PATHS`` (paths listed per unit) and ``ELAB_UNITS_LEVELS`` can
be set on the command line. Neither ``synth`` nor ``pnr`` is part of ``make
test``, because they take far longer than the CI budget.

Unit runs
~~~~~~~~~

``make synth`` and ``make pnr`` also work on a single module. Set ``SYN_TOP``
or ``PNR_TOP`` to a module with plain ports and ``SYN_PARAMS`` or
``PNR_PARAMS`` to its parameters as name and value pairs. A unit with
interface ports is synthesized through a wrapper with plain ports that is kept
next to its testbench, and ``SYN_EXTRA`` lists such files, for example::

   make synth SYN_TOP=ibs_staging_keys SYN_PARAMS="LEVELS 12 KEY_W 132"
   make synth SYN_TOP=ibs_ckpt_lint SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/ckpt/ibs_ckpt_lint.sv
   make pnr PNR_TOP=ibs_rf_gab PNR_PARAMS="KEY_W 132 GROUPS 64"

A unit synthesis works in ``build/syn/synth-<top>`` and a single layout in
``build/syn/pnr-<top>``. ``make pnr PNR_TOP=ibs_top`` lays out the whole
256-way block, and ``SYN_BLACKBOXES`` keeps the listed modules as black boxes
in ``make synth``. A black box cuts every path through it. In a unit run the
inputs are ports with the input delay of the SDC, where the whole block drives
most of them from registers.

``make synth`` runs with ``SYNTH_HIERARCHICAL=1``. Every module above 1,000
NAND2 equivalents stays a module of its own, so ABC maps it alone, and
smaller modules are flattened into their parents. Paths between modules are
still timed, because OpenSTA links the hierarchical netlist, but optimization
does not cross a kept boundary. ``SYN_HIERARCHICAL=0`` restores the flat run,
which did not finish at full size. ``make synth`` stops at the Yosys netlist.
The timing report groups paths by the first-level instance of their endpoint,
or of their startpoint for a path that ends at an output, and splits the tree
by level. For each unit it lists the worst register paths apart from the
worst port paths. The depth column counts the cells between the launching and
the capturing point, and the slowest column gives the delay of the slowest
gate on the path. A failing path with a gate slower than 400 ps is counted as
load-bound, because before placement such a gate drives an unbuffered net
with many loads.

Layout units
------------

``make pnr`` takes the units of the 256-way build from ``syn/units.mk``, one
at a time, each with its parameters as the ``LEVELS=8`` build sets them. A
unit whose run fails does not stop the list, but the target fails at the end
and names it. ``make pnr PNR_UNITS="rf_gab ckpt"`` runs only the named units.
Each run works in ``build/syn/pnr-<unit>``, and ``make pnr-report`` reads
every one of them. ``make pnr-units`` lists the units with their top modules
and parameters.

A unit must stay under about 50,000 cells at ``LEVELS=8``, because a larger
unit needs more than 18 GB in detailed routing. The block is therefore laid
out as submodules with plain ports. A submodule with interface ports is laid
out through a wrapper with plain ports that is kept next to its testbench.

.. list-table::
   :header-rows: 1

   * - Units
     - Top modules
   * - ``csr``, ``job_engine``, ``ckpt``
     - ``ibs_csr_lint``, ``ibs_job_lint``, ``ibs_ckpt_lint``
   * - ``out_asm``, ``out_integrity_in``, ``out_fifo``, ``out_write_mgr``
     - ``ibs_out_asm_wrap``, ``ibs_integrity_in_wrap``, the output FIFO of the integrity checker (``ibs_out_ecc_fifo``) and ``ibs_write_mgr_wrap``
   * - ``read_ids``, ``read_tags``, ``read_issue``, ``read_ar``, ``read_timer``, ``read_report``
     - read scheduler submodules
   * - ``read_sums_0`` to ``read_sums_3``, ``read_sums_acc``
     - ``ibs_read_sums_lane`` for each beat lane and ``ibs_read_sums_acc``
   * - ``key_norm``, ``staging_keys``, ``staging_half``
     - staging submodules
   * - ``staging_pay_bank``
     - ``ibs_staging_pay_bank``, one of the eight payload banks
   * - ``rf_sort_net_a`` to ``rf_sort_net_d``, ``rf_gab``
     - ``ibs_rf_sort_layers`` with layers 0 and 1, 2 to 4, 5 and 6, and 7 to 9 of the sorting network, and ``ibs_rf_gab``
   * - ``tree_cell_1`` to ``tree_cell_8``, ``tree_store_1``, ``tree_store_2``, ``tree_store_5`` to ``tree_store_7``, ``tree_leaf_src``, ``stall_predictor``
     - one tree cell per level and the stores of the other levels
   * - ``tree_store_3_bank``, ``tree_store_4_bank``
     - ``ibs_ram_1r1w``, one of the eight banks of the store of level 3 and of level 4

Identical instances are laid out once. ``staging_pay_bank`` and the two
store bank units stand for all eight banks of their module, and ``key_norm``
stands for the normalizer of the staging and ``u_norm4`` of the integrity
checker, which have the same parameters.

The glue of the split units is not laid out. Neither are the modules with
interface ports and no wrapper (``ibs_read_commit``, ``ibs_staging_admit``,
``ibs_staging_pool``, ``ibs_staging_forecast``, ``ibs_rf_fetch``,
``ibs_rf_place`` and the tree glue) or the part of ``ibs_read_beats`` beside
its sums. The parameters in ``syn/units.mk`` are written out by hand from
the instances, because ORFS needs them as plain values, so a change of a
parameter in the RTL must be repeated there.

Split units
~~~~~~~~~~~

The netlist of ``make synth SYN_LEVELS=8`` gives the size of each instance
at ``LEVELS=8``, counted over its submodules. It was made on the RTL before
the two-stage table reads of the read scheduler, the packed free-line list,
the channel copies of the tree and the macro mapping of every wrapper memory
deeper than 64 words. Nine layout units were past 50,000 cells in it.

.. list-table:: Layout units past 50,000 cells in the ``make synth SYN_LEVELS=8`` netlist
   :header-rows: 1

   * - Unit
     - Cells
     - Largest part
   * - ``ckpt``
     - 176,149
     - the two count tables, 62,392 and 62,355 (flip-flops at ``LEVELS=8``)
   * - ``out``
     - 157,249
     - the integrity checker, 110,392, of which 47,471 in its normalizer
   * - ``staging_pay``
     - 154,643
     - eight banks of 36 macros with their write queues and tile multiplexers
   * - ``rf_sort_net``
     - 119,149
     - 20 register stages of 16 keys
   * - ``tree_store_4``
     - 118,414
     - bank tables held in flip-flops, under the macro limit at ``LEVELS=8``
   * - ``tree_leaf_src``
     - 93,647
     - the run tables, 88,668, three copies of 22,094 each for the arrival port
   * - ``read_sums``
     - 70,966
     - the CRC-64 sums of 256 tags
   * - ``tree_store_3``
     - 64,844
     - as ``tree_store_4``
   * - ``read_tags``
     - 51,533
     - the tag tables and their two-stage reads

Six of them have been replaced by smaller units:

- The sorting network (``ibs_rf_sort_net``) chains four ``ibs_rf_sort_layers``
  groups. Layers with fewer compare-exchanges share a group, so the groups
  are of similar size. The side RAM, the packing and the output data
  multiplexer stay in ``ibs_rf_sort_net``.
- The read sums (``ibs_read_sums``) hold one ``ibs_read_sums_lane`` per
  16-byte lane of the beat, with the lane register and its 16-, 32- and
  64-byte CRCs, and ``ibs_read_sums_acc`` with the lane adders, both sum RAMs
  and the forwarding. The CRC trees are split by lane rather than by tag,
  because they hold most of the cells and every tag uses all of them.
- Each payload bank of the staging (``ibs_staging_pay_bank``) holds its
  write queue, its drain and its RAM. The encoders, the read request
  register, the forwarding multiplexer and the decoders stay in
  ``ibs_staging_pay``.
- The output side is laid out as its assembler, write manager, input-order
  check and output FIFO, without any change to the RTL.
- The stores of levels 3 and 4 are laid out as one of their eight bank RAMs
  (``ibs_ram_1r1w``), also without a change to the RTL.

The macro mapping of every wrapper memory deeper than 64 words was merged
before the other five units were measured again. It puts the run tables of
``tree_leaf_src`` onto 10 macros, so that unit falls to 6,775 cells
(``make synth SYN_TOP=ibs_tree_leaf_src SYN_PARAMS="LEVELS 8 KEY_W 132"
JOBS=2``) and stays whole. It does not reach ``ckpt`` and the stores. A
count table of the checkpoint manager keeps 16 lines of one lane per RAM at
``LEVELS=8``, and a bank of the level-3 or level-4 store
holds 8 or 16 words, so all of them stay in flip-flops. ``ckpt`` is still
past 50,000 cells (175,107), with 62,399 and 62,389 cells in ``u_arrived``
and ``u_committed``. It cannot be split further without new submodules in
``ibs_ckpt_table``, for example one per group of eight lanes, so it stays
one unit and can be expected to need more than 18 GB in detailed routing.
``read_tags`` has no wrapper memory and has grown to 75,065 cells with the
two-stage table reads, of which 52,474 are in its own flip-flop tables and
their reads. It also stays one unit until ``ibs_read_tags`` is split.

.. list-table:: Split units at ``LEVELS=8`` before placement
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
   * - ``rf_sort_net_a``
     - 26,644
     - 8,820
     - 0
   * - ``rf_sort_net_b``
     - 30,687
     - 13,206
     - 0
   * - ``rf_sort_net_c``
     - 24,391
     - 8,814
     - 0
   * - ``rf_sort_net_d``
     - 38,717
     - 13,209
     - 0
   * - glue of ``ibs_rf_sort_net``
     - 6,620
     - 5
     - 7 ``fakeregfile_32x46``
   * - ``read_sums_0``
     - 13,260
     - 192
     - 0
   * - ``read_sums_1`` to ``read_sums_3``, each
     - 13,244
     - 192
     - 0
   * - ``read_sums_acc``
     - 15,648
     - 945
     - 8 ``fakeregfile_128x64``
   * - glue of ``ibs_read_sums``
     - 2,277
     - 0
     - 0
   * - ``staging_pay_bank``
     - 16,301
     - 2,234
     - 36 ``fakeregfile_128x64``
   * - glue of ``ibs_staging_pay``
     - 23,134
     - 1,636
     - 0
   * - ``out_asm``
     - 18,810
     - 4,699
     - 22
   * - ``out_write_mgr``
     - 39,850
     - 6,753
     - 18
   * - ``out_integrity_in``
     - 11,339
     - 2,570
     - 6
   * - ``out_fifo``
     - 16,699
     - 2,058
     - 23
   * - ``u_norm4`` of the integrity checker, laid out as ``key_norm``
     - 46,830
     - 2,683
     - 0
   * - glue of ``ibs_integrity``, its CRC trees and line pipeline
     - 34,332
     - 5,664
     - 0
   * - ``tree_store_3_bank``
     - 7,300
     - 1,476
     - 0
   * - glue of ``ibs_tree_store`` at level 3
     - 6,150
     - 72
     - 0
   * - ``tree_store_4_bank``
     - 14,202
     - 2,788
     - 0
   * - glue of ``ibs_tree_store`` at level 4
     - 6,800
     - 136
     - 0
   * - ``ckpt``, not split
     - 175,107
     - 29,859
     - 48
   * - ``read_tags``, not split
     - 75,065
     - 11,798
     - 0

The run former rows come from ``make synth SYN_TOP=ibs_rf_sort_net
SYN_PARAMS="KEY_W 132 META_W 14 DATA_W 17" JOBS=2``, which keeps every layer
group as a module of its own and counts it by instance. The network holds
127,059 cells in that run, against 119,149 in the census. ``rf_sort_net_d``
holds 7,872 inverters and buffers, more than twice as many as any other
group. Its last layer is the only one that loads its 2,192 flip-flops under
an enable. No endpoint
fails before placement. The worst register path has 1,503.5 ps of slack and
the worst port path 1,046.4 ps. The largest group alone (``make synth
SYN_TOP=ibs_rf_sort_layers SYN_PARAMS="KEY_W 132 FIRST 7 COUNT 3" JOBS=2``)
gives the same 38,717 cells and 13,209 flip-flops.

The read sums rows come from ``make synth SYN_TOP=ibs_read_sums
SYN_PARAMS="TAGS 256" JOBS=2`` in the same way (70,917 cells, 70,966 in the
census). The glue is mostly the entry-size multiplexer of each lane, which is
too small to stay a module of its own and is flattened into the parent, so a
lane laid out alone is slightly larger than its row. Note that 11,164 of the
accumulator cells are in ``u_zero32`` and ``u_zero64``, whose result is a
constant. Both are kept as modules of their own, so their zero input is not
propagated into them.

The payload bank row comes from ``make synth SYN_TOP=ibs_staging_pay_bank
SYN_PARAMS="DEPTH 512 WQ_DEPTH 4" JOBS=2``. Of its cells, 4,223 are in the
macro tiling and the rest in the write queue, its drain and its forwarding
lookup. The glue row comes from ``make synth SYN_TOP=ibs_staging_pay
SYN_PARAMS="LINES 4096" JOBS=2`` (160,022 cells), in which each bank counts
17,111 cells.

The output rows come from ``make synth SYN_TOP=ibs_out_lint_top
SYN_PARAMS="LEVELS 8 KEY_W 132" SYN_EXTRA=dv/unit/out/ibs_out_lint_top.sv
JOBS=2`` (167,893 cells, 157,249 in the census), counted by instance, so the
wrappers add nothing to them. The CRC trees of the integrity checker
(22,554 cells) and its line pipeline have no module of their own and stay in
its glue, which is therefore not laid out. No endpoint fails before
placement.

The store rows come from ``make synth SYN_TOP=ibs_tree_store
SYN_PARAMS="LEVEL 4 ENT_W 164 FIN_BIT 1 DEPTH 8 LOOK 3 TABLE_MAX 256" JOBS=2``
(120,262 cells) and the same command with ``LEVEL 3`` (64,550 cells), in
which every bank is a module of its own. The ``ckpt`` row comes from ``make
synth SYN_TOP=ibs_ckpt_lint SYN_PARAMS="LEVELS 8"
SYN_EXTRA=dv/unit/ckpt/ibs_ckpt_lint.sv JOBS=2`` and the ``read_tags`` row
from ``make synth SYN_TOP=ibs_read_tags SYN_PARAMS="LEVELS 8 TAGS 256"
JOBS=2``.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Front end
     - ``SYNTH_HDL_FRONTEND = slang`` with ``-D IBS_ASAP7``
   * - Synthesis
     - ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``
   * - Corners
     - ``CORNERS = WC BC``, ``CORNER = WC``, macro Liberty files in both
   * - Macros
     - ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` for every macro the tiling can pick, ``GDS_ALLOW_EMPTY = fake.*``
   * - Macro placement
     - ``MACRO_PLACE_HALO = 2 2``
   * - Floorplan
     - ``CORE_UTILIZATION = 30``, ``PLACE_DENSITY = 0.55``

Timing constraints
------------------

The SDC holds one clock on ``clk`` and budgets for every other port. ASAP7
libraries use picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``core_clk``
     - 2,222 ps (450 MHz), 50 ps uncertainty, 280 ps ideal latency until the clock tree is built
   * - Virtual clock ``port_clk``
     - 2,222 ps, 280 ps source latency, reference for the input delays
   * - Input delay, maximum and minimum
     - 667 ps and 111 ps (30 % and 5 % of the period)
   * - Output delay, maximum and minimum
     - 667 ps and 44 ps (30 % and 2 % of the period)
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

The block that drives an input launches it from its own clock tree, which is
about as deep as the tree of this block (280 ps at the WC corner after clock
tree synthesis of ``ibs_key_norm``). Input delays are therefore referred to
``port_clk``, which carries that insertion delay as source latency, so hold
repair does not pad input paths. Before clock tree synthesis, ``core_clk``
carries the same 280 ps as ideal latency. Output delays stay on ``core_clk``,
because the tree is shorter at the BC corner (about 200 ps in
``ibs_key_norm``) and a fixed latency on the capturing side would make hold
repair pad every output path.

Every port other than ``clk`` carries a minimum and a maximum delay, and
``make pnr-report`` checks this on the constraints that the flow writes back
for every unit. The synthesis timing report leaves out paths from ``rst_n``,
because the reset net is unbuffered until placement. This false path, set in
``syn/timing.tcl``, is the only timing exception. The period is set in a
variable named ``clk_period``, because the flow reads the ABC delay target
from a line of that form.

Memory macros
-------------

With ``IBS_ASAP7`` defined, ``ibs_ram_1rw`` and ``ibs_ram_1r1w`` map a
memory onto ASAP7 fake macros through ``ibs_ram_tile`` when it is deeper than
64 words or holds more than 4,096 bits. Other memories stay as flops. The
depth limit keeps the read multiplexer of a flop table within the 64:1 that
one pipeline stage can hold at 450 MHz. A narrow table of 256 words (the
key-slot tables of ``ibs_staging_half`` at ``LEVELS=8``, for example) is
therefore placed in macros although it holds fewer than 4,096 bits. Such a
table uses little of each macro. The 2-bit tables of 2,048 words in tree level
12 at full size take 16 rows of ``fakeregfile_128x64`` each. Without the
define, the behavioural model is used, so simulation is unchanged.

``ibs_ram_tile`` tiles one macro type in width and depth. It picks the macro
with the smallest total footprint, counting a 2 um halo around each macro so
that a few large macros win over many small ones. Two-port memories can only
use the ``fakeregfile_*`` macros. One-port memories can use any macro. The
row read last is held in a register, so the output follows the 1-cycle
registered read and holds between reads.

A deep tile drives the write data and address of every macro row from one
net. With ``REG_WRITE`` set, ``ibs_ram_1r1w`` registers the write port once
for every group of rows, with at most 16 macro pins on each register bit
(16 rows of one column, fewer when a word spans several columns). The copies
carry ``(* keep *)`` so that Yosys does not merge them. The write then lands
one cycle late, so the tile holds a copy of the pending write and returns its
data to a read of the same word in the next cycle. Every user therefore sees
the read and write behaviour of the plain wrapper. Only the free-line list of
the payload pool (``u_staging.u_pool.u_list``, 86 rows of
``fakeregfile_128x64`` at full size) sets ``REG_WRITE``. It is not available
for one-port memories, because the late write would take the port from a
read. ``make test-ram-tile`` includes two registered shapes and checks reads
in the cycle of a write, the cycle after it and the cycle after that.

The platform ships timing and abstract views of these macros only. The
simulation models in ``syn/models/ibs_fake_macros.sv`` assume an ordinary
synchronous SRAM: the output changes only on a read, and a read of the word
being written returns the old word. ``make test-ram-tile`` runs nine memory
shapes from the design through the tiling against a reference model, and
nine more through the wrappers with ``IBS_ASAP7`` defined. The wrapper cases
are narrow memories of 128 to 2,048 words, two of them one-port, and one of
64 words. Each case also fails if its wrapper does not pick the storage that
the case expects, macros for the deep memories and flops for the 64-word one.

The flow keeps its default memory limit of 4,096 bits, so synthesis stops
with an error when Yosys infers a larger memory outside the wrappers. Note
that Yosys infers a memory from an unpacked register array that is written at
a variable index, even when every entry is read in parallel. Such arrays
(``slot_data`` in ``ibs_staging_pay_bank``, ``stage`` in ``ibs_integrity``) are
declared packed and written per entry.

Layout reports
--------------

The flow reports only the worst slack over both corners, which hides the
setup slack at BC and the hold slack at WC. ``syn/config.mk`` therefore has
``syn/corner_slack.tcl`` sourced after detailed placement, clock tree
synthesis, global routing and the final report. It appends the worst setup
and hold slack of each corner to ``corner_slack.rpt`` in the report folder.

For each run, ``make pnr-report`` prints the cell count and area from
``synth_stat.txt``, then for each timed stage the worst setup and hold path
with its corner, the total negative slack, the violation counts, the area,
the utilization and the power at each corner. It then gives the slack at
each corner, the routed nets and the router DRC count, and the ports of
``6_final.v`` that lack a minimum or a maximum delay in ``6_final.sdc``. It
judges the finished layout against the release criteria:

- setup and hold slack of at least 0 ps at WC and at BC after the final report
- as many nets routed by the detailed router as the design holds when the detailed router reads it, which counts the buffers that the repair after global routing inserts
- no router DRC violation
- a minimum and a maximum delay on every port other than the clock

A missing report, section or metric, a line it cannot parse, or an unmet
criterion is printed as a ``FAIL`` line, and the target fails. A partial run
therefore always fails, after it has printed what it found.
``PNR_REPORT_DIR`` and ``PNR_TOP`` point it at a single run.

Gate-level checks
-----------------

The netlist is checked with the top-level bench, ``dv/tb/tb_top.sv``,
compiled with ``IBS_GATE``. That define makes it a port-only bench, which
leaves out the checkpoint plans and the planted faults and fails on a case
that needs them or that tells records from data inside the write manager
(``measure_rate``, ``measure_tail_rate``, ``measure_first_write``). The cases
are written for the 4,096-way build, so a job of more than 256 runs ends in
an error record at ``LEVELS=8`` (``two_jobs`` fails for that reason).

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Design and models
   * - ``make gate-merge``
     - Verilator
     - ``GATE_NETLIST``, the ASAP7 combinational cells, ``syn/models/ibs_asap7_flops.v`` and ``syn/models/ibs_fake_macros.sv``
   * - ``make gate-merge-rtl``
     - Verilator
     - the RTL at ``LEVELS=8``, with ``GATE_ASAP7=1`` also the macro tiling and models
   * - ``make gate-reset``
     - Icarus
     - ``GATE_NETLIST`` with every ASAP7 cell model, flip-flops included, and the macro models
   * - ``make gate-canon``
     - Yosys
     - writes ``build/gate_canon/ibs_top.v`` from ``GATE_RTLIL``

``GATE_NETLIST`` is the ``1_2_yosys.v`` of ``make synth SYN_LEVELS=8`` by
default, and ``GATE_CASE`` is ``dv/tests/cases/merge_7runs``. ``GATE_ARGS``
passes further options to the bench, for example ``+reset_first`` or
``+reset_port=rd +reset_at=500``. ``make gate-reset`` holds reset for 16
cycles with every VALID input low and every other input at X. At the end of
reset and for 64 idle cycles after it, ``irq`` and every VALID and READY
output must be known, and so must the attributes of any AXI request whose
VALID is high. The bench then reads the ID register over AXI-Lite.

``make gate-canon`` turns the design as that synthesis elaborated it
(``1_1_yosys_canonicalize.rtlil``) into Verilog within minutes of the start of
a run, long before the netlist. It maps ``$bwmux`` and ``$shiftx`` to gates
first, because ``write_verilog`` writes ``$shiftx`` as a part-select whose
base can be negative, and Verilator 5.052 reads such a select wrongly. Note
that the result checks the hookup and the macro tiling but propagates X as
RTL does, so it does not replace the check of the netlist. To run the checks
on a netlist with the memory of each build capped at 12 GB::

   ulimit -v 12582912
   make gate-reset GATE_NETLIST=<run>/results/asap7/ibs_top/base/1_2_yosys.v
   make gate-merge GATE_NETLIST=<run>/results/asap7/ibs_top/base/1_2_yosys.v JOBS=2

Neither check fits that cap on the netlist of ``make synth SYN_LEVELS=8``
(1,731,833 cells, 237 MB of Verilog). The Icarus build of ``make gate-reset``
stopped with ``std::bad_alloc`` after 9 minutes 48 seconds at a peak of
12.6 GB, and the Verilator build of ``make gate-merge`` stopped in the same
way after 2 minutes 41 seconds at 12.5 GB, before it wrote any C++. The same
cell and macro models compile in Icarus and pass Verilator's lint with the
20,143-cell netlist of ``ibs_staging_keys``, so the models are not the cause.
On the RTL, ``make gate-merge-rtl GATE_ASAP7=1 JOBS=2`` passes ``merge_7runs``
in 6,231 cycles (6 minutes 37 seconds, 451 MB). The netlist checks need a
machine with more memory free than the cap.

Results
-------

Slack is the setup slack at the WC corner in picoseconds. Figures before
placement have no wire load and no buffering of high-fanout nets.

Word-level census at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make elab-units`` took 2 minutes 16 seconds with a peak of 369 MB. No unit
holds a loop that ``read_slang`` unrolls once per run, so the layout
configuration does not raise its unroll limit. The table gives word-level
cells (before technology mapping, so a 132-bit compare is one cell),
flip-flop bits, memories behind the RAM wrappers and the widest multiplexer
select of each unit. A select of 6 bits is the 64:1 multiplexer that one
pipeline stage can hold.

.. list-table:: ``make elab-units``, ``LEVELS=12``
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flop bits
     - Memories
     - Widest select
   * - ``u_staging``
     - 11,228
     - 59,039
     - 55
     - 12
   * - ``u_run_former``
     - 6,849
     - 49,999
     - 5
     - 6
   * - ``u_tree``, all levels
     - 16,671
     - 30,141
     - 279
     - 5
   * - ``u_integrity``
     - 11,507
     - 12,757
     - 3
     - 3
   * - ``u_read_sched``
     - 7,485
     - 10,340
     - 32
     - 8
   * - ``u_ckpt``
     - 12,313
     - 5,485
     - 35
     - 3
   * - ``u_job_engine``
     - 1,547
     - 5,294
     - 2
     - 4
   * - ``u_out_asm``
     - 562
     - 3,314
     - 5
     - 2
   * - ``u_write_mgr``
     - 5,561
     - 2,779
     - 6
     - 2
   * - ``u_csr``
     - 451
     - 834
     - 1
     - 6
   * - Whole block
     - 74,187
     - 179,982
     - 423
     - 12

For the five units with the most cells, the target then counts the cells by
kind (flip-flop bits, multiplexers, XOR, NOT, memories and the rest) and
names the six largest submodules. A submodule is the path below the unit up
to its first instance, with loop indices dropped, so ``g_par[].g_pos[].u_ram``
stands for all 16 key-slot banks. ``make syn-units`` gives the same two views
of a mapped netlist, with ASAP7 cells sorted into flip-flops, AND-OR and
OR-AND gates (the library has no multiplexer cell), XOR and XNOR, inverters
and buffers, macros and the rest. ABC leaves the gates it makes without a
name, so in a netlist only the flip-flops and the kept modules can be placed
in a submodule, and the other gates of a flattened submodule are counted as
unnamed cells of the module that holds them.

Most of the flip-flops of the run former (44,280) are the 20 register stages
of the sorting network. The staging holds two large groups. The payload
banks (``u_pay``, 23,975 bits) are mostly the write queues of eight
single-port banks, which drain in parallel (17,536 bits), and the read
registers of the bank models. The forecast order (``u_forecast``, 23,348
bits) keeps three flags per run (``waiting``, ``dry`` and ``queued``, 12,288
bits), which are set and cleared one run at a time through 12-bit decoders
and read as 64-bit rows. These decoders give the unit its 12-bit select, which
is a write enable and not a read multiplexer. The stage pipeline of the
integrity checker (5,750 bits) carries each line while its order and checksum
are checked.

Three changes have taken out logic that no function needed. The payload
locations and placement fields of the sorting network wait in a 32-word RAM
instead of passing through all 20 stages, which saved 5,795 flip-flop bits.
The integrity checker lost its two one-lane normalizers, because the
four-lane normalizer already places its lanes at 32-byte and 64-byte entries
(2,570 bits and their byte multiplexers). The leaf placement of the run
former kept a second copy of every sorted group, 16 keys with their payload
locations and placement fields, while it wrote the four leaves. The last
layer of the network now holds its group until the next one, which comes at
least seven cycles later, and the placement reads the group there. This took
the run former from 52,416 to 49,999 flip-flop bits.

The table was made before the read scheduler read its tables over two
registered stages. It then read 256-entry and 128-entry flip-flop tables in
``u_tags``, ``u_timer``, ``u_beats``, ``u_ids`` and the scheduler itself
through single multiplexers of up to 256:1. A Yosys elaboration of
``ibs_read_sched_flat`` with the same options after the change gives a
widest select of 7 bits, the RID lookup of the outstanding mask, which the
read scheduler page explains. ``make elab-units`` has not been run since.

Netlist census of the 256-way build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYN_LEVELS=8 JOBS=2`` was run on the RTL before the placement
read the network output, the two-stage table reads of the read scheduler, the
packed free-line list and the channel copies of the tree. It shared the
machine with unit syntheses, test builds and a layout. Yosys took 1 hour 38
minutes with a peak of 4.3 GB, and the whole target 1 hour 44 minutes with a
peak of 5.3 GB.
``make syn-units SYN_LEVELS=8`` on its netlist counts 1,731,833 cells,
283,570 flip-flops and 677 macros (244,559 um\ :sup:`2` of cells and
164,997 um\ :sup:`2` of macros).

.. list-table:: ``make syn-units SYN_LEVELS=8``
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
   * - ``u_staging``
     - 467,676
     - 62,927
     - 404
   * - ``u_tree``, all levels, links and glue
     - 495,815
     - 82,874
     - 84
   * - ``u_read_sched``
     - 228,627
     - 27,978
     - 36
   * - ``u_ckpt``
     - 176,101
     - 29,536
     - 48
   * - ``u_run_former``
     - 159,676
     - 51,013
     - 31
   * - ``u_integrity``
     - 110,363
     - 12,975
     - 29
   * - ``u_job_engine``, ``u_write_mgr``, ``u_out_asm``, ``u_csr`` and the top
     - 93,575
     - 16,267
     - 45

At ``LEVELS=8`` most per-run memories hold 256 words and fall under the
4,096-bit limit for a macro, so the RAM wrappers build them from flip-flops
with a 256:1 read multiplexer. The 35 wrapper instances that the synthesis
kept hold 82,756 flip-flops, among them the key-slot tables of
``u_staging.u_half`` (four of 3,341 and 3,855), the first-line table of
``u_staging.u_admit`` (3,341), the arrival tables of the level-8 leaves
(three of 4,128) and the banks of the level-4 store (2,788 each). The two
checkpoint count tables, ``u_ckpt.u_arrived`` and ``u_ckpt.u_committed``,
hold 11,212 flip-flops each. The read scheduler has 61,036 XOR and XNOR
cells in ``u_beats``, more than the rest of the block, and the staging
forecast order holds 11,860 flip-flops. Only the run former and
``u_tree.g_level[4]`` have a single submodule with most of their cells
(``u_net``, 43,628 flip-flops, and ``g_store.u_store``, 22,440).

Before placement the worst register path of that netlist is -640.4 ps. It
fails in tree levels 5, 6 and 7 (-640.4, -393.7 and -361.2 ps, 108
endpoints, all load-bound), from the push channel of the cell below through
the admission logic to the read address of every bank of the store, and in
the checkpoint manager (-389.7 ps, 16 endpoints), from the integrity
checker's output FIFO to the write data of the commit queue. Every other unit
has at least 159.3 ps. The registered commit-queue codewords address the
checkpoint path. The channel copies of the tree do not address the tree
paths, because a level k takes copies only where 2\ :sup:`k` exceeds
``TABLE_MAX`` (256), which no level of the 256-way build does.

Full-size synthesis
~~~~~~~~~~~~~~~~~~~

The latest full-size run (``make synth JOBS=2``) was made on the RTL with the
forecast request order, the packed free-line list, the registered commit-queue
codewords, the tree channel copies and the two-stage read-scheduler tables,
but before the tree marked entries after a parity fault and before the write
manager sent record addresses ahead of their data. It shared the machine with
test builds, unit syntheses, a CI run and a unit layout. It took 2 hours 27
minutes of wall time, Yosys 2 hours 20 minutes with a peak of 5.2 GB, and the
whole target a peak of 7.2 GB. The netlist holds 2,229,868 cells, 327,592
flip-flops and 3,105 macros (302,405 um\ :sup:`2` of cells and
1,572,035 um\ :sup:`2` of macros). The worst register path is -574.6 ps and
the total negative slack -82,424.5 ps, over 295 failing endpoints, all
load-bound.

.. list-table:: ``make synth``, ``LEVELS=12``, by unit
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Worst register path, ps
     - Failing endpoints
   * - ``u_staging``
     - 546,291
     - 50,438
     - 1,930
     - 36.3
     - 0
   * - ``u_read_sched``
     - 244,887
     - 29,395
     - 158
     - 467.6
     - 0
   * - ``u_tree`` levels 10, 11 and 12
     - 202,051, 96,479 and 173,964
     - 33,985, 14,069 and 27,439
     - 68, 208 and 288
     - 679.0, 356.4 and -411.6
     - 38 at level 12
   * - ``u_tree`` levels 5, 7 and 8
     - 19,968, 35,478 and 39,009
     - 1,895, 3,858 and 5,259
     - 32, 24 and 12
     - -374.8, -220.0 and -574.6
     - 40, 28 and 45
   * - ``u_tree`` levels 1 to 4, 6 and 9, links and glue
     - 434,072
     - 74,333
     - 48
     - 269.6 to 1,283.1
     - 0
   * - ``u_run_former``
     - 158,440
     - 48,616
     - 31
     - -387.4
     - 144
   * - ``u_integrity``
     - 117,111
     - 13,043
     - 119
     - 51.2
     - 0
   * - ``u_ckpt``
     - 65,868
     - 8,911
     - 112
     - 116.7
     - 0
   * - ``u_job_engine``, ``u_write_mgr``, ``u_out_asm``, ``u_csr`` and the top
     - 96,250
     - 16,351
     - 75
     - 114.8 to 1,601.3
     - 0

The staging, which failed by 10,673.9 ps in the run before, now passes. Its
cells grew with the forecast order (``u_forecast``, 21,954 flip-flops and 260
macros). The remaining failures are all nets from one register to many pins:

- Tree levels 5 and 7 drive the read address of every bank macro of their
  store from the push channel register of the cell above, because levels
  below 9 take no channel copies.
- Tree level 8 runs from the window of the stall predictor through 49 cells
  of admission to the snapshot count of its store.
- Tree level 12 runs from a leaf pop-table macro through the pop decision to
  the pop write registers.
- The run former's group assembly buffer takes its write address from
  ``rf.key_run`` in the staging, one register that also drives the key-slot
  banks.

The run before this one, on the RTL before the forecast request order, took
1 hour 30 minutes with a peak of 6.6 GB. Its netlist held
2,051,194 cells, 312,398 flip-flops and 2,912 macros, and its worst register
path was -10,673.9 ps, from ``u_staging.u_pool.ret_line_q`` through the
SECDED encoder of the free-line list to the write data of all 256 rows of its
tiles. Tree levels 5 to 9 failed by -256.4 to -720.5 ps and levels 10 to 12
by -1,873.5, -4,068.6 and -2,063.7 ps, from the channel registers of the
neighbouring cell to the address and data pins of every bank copy, and the
checkpoint manager by -387.2 ps into the commit queue.

Unit syntheses at full size
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every run below times the RTL as it stands and was run with ``JOBS=2`` on a
shared machine.

.. list-table:: Unit syntheses at ``LEVELS=12`` before placement, slack in ps
   :header-rows: 1

   * - Unit
     - Cells, flip-flops, macros
     - Worst register path
     - Worst port path
     - Command
   * - ``ibs_staging_keys``
     - 97,087, 3,656, 768 ``fakeregfile_128x64``
     - 1,616.4, the row register of a bank tile to ``rd_cw_a0``
     - 842.1, ``wr_key`` to a bank write register
     - ``make synth SYN_TOP=ibs_staging_keys SYN_PARAMS="LEVELS 12 KEY_W 132"``
   * - ``ibs_run_former`` through ``ibs_runform_lint``
     - 159,245, 51,033, 24 ``fakeregfile_128x64`` and 7 ``fakeregfile_32x46``
     - 1,265.2, ``u_gab`` macro read data to ``rd_key``
     - 639.9, ``cfg`` to ``u_fetch.addr``
     - ``make synth SYN_TOP=ibs_runform_lint SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/runform/ibs_runform_lint.sv``
   * - ``ibs_run_former`` through ``ibs_runform_syn``
     - 165,902, 51,424, 24 ``fakeregfile_128x64`` and 7 ``fakeregfile_32x46``
     - 801.1, ``tiles_out`` through the load issue to the group table
     - 1,363.9, ``err`` to ``err_out``
     - ``make synth SYN_TOP=ibs_runform_syn SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/runform/ibs_runform_syn.sv JOBS=2``
   * - ``ibs_ckpt`` through ``ibs_ckpt_lint``
     - 66,437, 8,911, 112
     - 1,103.6, ``u_commit.drain_entries`` to the read enable of the commit queue macros
     - 189.6, ``load_we`` to the write address of the count-table macros
     - ``make synth SYN_TOP=ibs_ckpt_lint SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/ckpt/ibs_ckpt_lint.sv``
   * - ``ibs_staging_pool`` through ``ibs_staging_pool_syn``
     - 19,346, 930, 86 ``fakeregfile_128x64``
     - 728.7, ``rd_ptr`` to its own increment
     - 956.8, ``supply_rd`` to ``line``
     - ``make synth SYN_TOP=ibs_staging_pool_syn SYN_PARAMS="LINES 32768" SYN_EXTRA=dv/unit/staging/ibs_staging_pool_syn.sv``
   * - ``ibs_integrity`` through ``ibs_integrity_wrap``
     - 116,736, 13,043, 119
     - 632.0, ``u_in.pop_run`` to ``u_in.queue_key_q``
     - 508.1, output FIFO to ``out_eos``
     - ``make synth SYN_TOP=ibs_integrity_wrap SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/out/ibs_integrity_wrap.sv``
   * - ``ibs_read_tags``
     - 76,842, 11,798, 0
     - 1,605.8, the orphan read's group register to ``done_retry_attempt_q``
     - 862.1, ``name_tag`` to the sweep's run read
     - ``make synth SYN_TOP=ibs_read_tags SYN_PARAMS="LEVELS 12 TAGS 256"``
   * - ``ibs_read_beats``, hierarchical
     - 101,751 with 12 macros, 70,925 cells in ``u_sums``
     - 1,052.2, in ``u_sums``
     - 303.7
     - ``make synth SYN_TOP=ibs_read_beats SYN_PARAMS="LEVELS 12"``
   * - Tree level 11 through ``ibs_tree_level_syn``, hierarchical
     - 97,133, 14,287, 208
     - -305.7, the push channel of the cell below through admission to the read address of one bank tile (656 failing endpoints, all load-bound)
     - -48.2, to ``req_take``
     - ``make synth SYN_TOP=ibs_tree_level_syn SYN_PARAMS="LEVELS 12 LEVEL 11" SYN_EXTRA=dv/unit/tree/ibs_tree_level_syn.sv JOBS=2``
   * - Tree level 12 through ``ibs_tree_level_syn``, hierarchical
     - 174,556, 27,541, 288
     - -552.7, the leaf pop table read through the decision to the pop write register (38 failing endpoints, all load-bound)
     - -898.8, to ``ref_next_chan``
     - ``make synth SYN_TOP=ibs_tree_level_syn SYN_PARAMS="LEVELS 12 LEVEL 12" SYN_EXTRA=dv/unit/tree/ibs_tree_level_syn.sv JOBS=2``

No unit other than the tree levels has a failing endpoint. The pool,
tree-level and ``ibs_runform_syn`` tops launch every input from a register,
so their paths start at a flip-flop as in the whole block. The other units
take their inputs from ports with the 667 ps input delay of the SDC.

.. list-table:: The same commands before the last change of each unit
   :header-rows: 1

   * - Unit
     - Before
     - Change
   * - ``ibs_staging_pool_syn``
     - 17,190 cells, 256 ``fakeregfile_128x64``, -10,049.4 ps from ``ret_line_q`` through the encoder to every list macro, 8,990 failing endpoints
     - three codewords per row through gather and scatter registers, registered write port per group of rows
   * - ``ibs_tree_level_syn``, level 11
     - 96,385 cells, -4,356.1 ps, 801 failing endpoints, one admission gate of 3,628 ps on 112 macro pins
     - per-bank copies of the item channel and of the push channel of the cell below
   * - ``ibs_tree_level_syn``, level 12
     - 173,931 cells, -3,119.5 ps, 1,006 failing endpoints, the pop write data on 48 pins
     - write registers per copy of the leaf run tables
   * - ``ibs_tree_level_syn``, level 10
     - 203,129 cells, 34,148 flip-flops, 68 macros, -494.4 ps, 29 failing endpoints
     - not run after the change
   * - ``ibs_read_tags``
     - 60,310 cells, no register path, port path 5.0 ps through two 256:1 reads in series
     - reads over two registered stages of at most 64 entries
   * - ``ibs_integrity_wrap``
     - 178,547 cells, 15,529 flip-flops
     - one four-lane normalizer instead of three (61,811 cells fewer)
   * - ``ibs_runform_syn``
     - 160,306 cells, 50,120 flip-flops, 812.6 ps, no failing endpoint, each ``rf.key_run`` register on 24 macro address pins
     - group assembly buffer write registered in its macro tiles

Layouts
~~~~~~~

Each layout below was run with ``JOBS=2`` and read with ``make pnr-report
PNR_TOP=<top> PNR_REPORT_DIR=build/syn/pnr-<unit>``. Slack is given at WC
and BC in picoseconds.

.. list-table:: Unit layouts of the 256-way build
   :header-rows: 1

   * - Unit
     - Instances at floorplan
     - Furthest stage
     - Setup slack
     - Hold slack
     - Result
   * - ``rf_gab``
     - 8,032 cells after synthesis with 24 ``fakeregfile_128x64``
     - final report
     - 374.7, 873.3
     - 82.5, 12.6
     - every release criterion met, all 14,704 nets routed, no DRC violation, every port with a minimum and a maximum delay
   * - ``staging_keys``
     - 20,191 with 48 ``fakeregfile_128x64``
     - detailed placement
     - 494.4, 971.1
     - -1.6, -51.6 (before clock tree synthesis)
     - the first run stopped in detailed placement (``DPL-0036``), because 17 repeaters that repair had put on top of macros were farther from a free site than the default displacement allows. With ``-max_displacement 2000``, now in ``syn/config.mk``, detailed placement passes. The later steps have not been run.
   * - ``read_sums``
     - 70,946
     - global routing
     - 379.2, 828.6
     - 51.2, 0.1
     - detailed routing was stopped by the kernel's out-of-memory killer 40 minutes after the start of the step, at a peak of 18.0 GB, on a machine shared with a CI run and a full-size synthesis. The unit is past 50,000 cells.
   * - ``key_norm``
     - 47,310
     - global routing
     - 771.0, 1,049.1
     - 51.1, 0.2
     - detailed routing had not finished after 31 minutes (9,467 violations left at 60% of its first iteration, 11.7 GB)
   * - ``staging_pay``
     - 157,384 with 288 macros
     - macro placement
     - none
     - none
     - stopped by hand after 25 minutes of macro placement, because the unit is three times past 50,000 cells and cannot be routed in 24 GB

The ``rf_gab`` layout was run before the buffer registered its write.
``rf_gab`` took 49 minutes to global routing and 48 minutes of detailed
routing, with a peak of 10.0 GB. A 32-bit, 16-deep ``ibs_fifo`` (``make pnr
PNR_TOP=ibs_fifo PNR_PARAMS="WIDTH 32 DEPTH 16"``) was routed in 57 minutes
with 577.8 ps of setup slack at WC, 1.6 ps of hold slack at BC, all 2,728
nets routed and no DRC violation.

Known limitations
-----------------

Full-size timing is not closed after two attempts (see Full-size
synthesis). Tree levels 5 to 8 still drive every bank of their store from one
channel register, level 8 has 49 cells from the stall predictor to its store,
level 12 goes from a macro through the pop decision into its write
registers. Each needs a registered copy near its macros, with the launch moved
a cycle earlier where the copy would add a cycle. The run former's buffer now
registers its write in the macro tiles, which has not been timed at full size.

Only ``rf_gab`` has a finished layout. A unit of about 30,000 cells takes
about an hour and a half and up to 10 GB, and ``read_sums`` (70,946 cells)
needed more than 18 GB in detailed routing before it was split. None of the
split units of ``syn/units.mk`` has been laid out yet, and ``ckpt`` and
``read_tags`` are still past 50,000 cells (see Split units). The units need a machine of their own
for about two days. The gate-level checks have not run on a netlist of
``ibs_top``, because the builds need more than 12 GB.

At ``LEVELS=8`` the per-run memories of 256 words stay under the 4,096-bit
macro limit and become flip-flop tables read through 256:1 multiplexers,
which is past the 64:1 budget of one pipeline stage.

The checkpoint count tables still take their write ports straight from the
checkpoint manager's multiplexer, with the ``+ 1`` of the committed count and
the SECDED encoder between the registers and the macro pins. The path has
1,001.7 ps of slack in the checkpoint run (from ``u_commit.commit_offset``,
read with OpenSTA from its netlist), so it was left in place. Registering the
write port would move every table write one cycle later, after the point
where a lookup that follows the sweep or the load may read the same line.
