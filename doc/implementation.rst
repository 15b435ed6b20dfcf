Ironbridge-Sort implementation
==============================

The block is taken to layout with the stock OpenROAD flow scripts (ORFS) on
the ASAP7 platform. One configuration, ``syn/config.mk``, and one constraint
file, ``syn/ibs.sdc``, serve both the full-size synthesis and the layout
build. The layout build is the 256-way design (``LEVELS=8``), in which
staging is scaled to 256 runs. The full-size design (``LEVELS=12``) is
synthesized and timed but not laid out.

Running the flow
----------------

You need the ORFS installation in ``$FLOW_HOME`` (``/opt/orfs/flow`` by
default), with Yosys and ``read_slang``, OpenROAD and OpenSTA on the path.
Both targets copy ``rtl/`` into their build folder when they start, so you
can keep editing the RTL while a run goes on.

.. list-table::
   :header-rows: 1

   * - Command
     - Does
     - Output
   * - ``make synth``
     - Synthesizes ``LEVELS=12``, times the Yosys netlist at the WC corner and counts cells by unit
     - ``build/syn/synth/timing.rpt``, ``build/syn/synth/units.rpt``
   * - ``make syn-units``
     - Counts cells, flip-flops, macros and area by unit in the last ``synth`` netlist
     - ``build/syn/synth/units.rpt``
   * - ``make pnr``
     - Runs ORFS on ``LEVELS=8`` up to ``finish``
     - ``build/syn/pnr/{logs,reports,results}/asap7/ibs_top/base``
   * - ``make pnr-report``
     - Summarizes the reports of a finished or partial ``pnr`` run
     - standard output
   * - ``make gate-merge``
     - Runs one merge case on the ``LEVELS=8`` netlist in Verilator
     - standard output
   * - ``make gate-merge-rtl``
     - Runs the same bench and case on the RTL
     - standard output
   * - ``make gate-reset``
     - Starts the ``LEVELS=8`` netlist from X in Icarus and checks the control outputs after reset
     - ``build/gate_reset/run.log``
   * - ``make test-ram-tile``
     - Checks the macro tiling against a reference model
     - ``build/results/test-ram-tile.log``

The variables ``SYN_LEVELS``, ``PNR_LEVELS``, ``PNR_TARGET`` (for example
``grt`` to stop after global routing) and ``SYN_PATHS`` (paths listed per
unit) can be set on the command line.

``make synth`` runs the stock flow with ``SYNTH_HIERARCHICAL=1``
(``SYN_HIERARCHICAL=0`` restores the flat run). Every module above 1,000 NAND2
equivalents (the ASAP7 default of ``SYNTH_MINIMUM_KEEP_SIZE``) stays a module
of its own, so ABC maps it alone, and smaller modules are flattened into their
parents. The flat flow hands the whole block to ABC in one piece, which did
not finish at full size. Paths between units are still timed, because OpenSTA
links the hierarchical netlist. Optimization does not cross a kept module
boundary, so the cell count can be higher than from a flat run. The CRC-64
trees of ``ibs_read_beats``, for example, are separate modules that share no
XOR terms.
``make pnr`` still synthesizes flat.

The timing report groups paths by the first-level instance of their endpoint,
or of their startpoint for a path that ends at an output. The tree is split
one level further, so each tree cell (``u_tree.g_level[k]``) and the leaf
units have their own rows. For each unit it
lists the worst register-to-register paths apart from the worst port paths,
then gives one summary table with the worst slack and the count of failing
endpoints of each kind. The depth column counts the cells between the
launching and the capturing point, and the slowest column gives the delay of
the slowest gate on the path.

``make synth`` can also work on one unit or leave units out. Set ``SYN_TOP``
and ``SYN_PARAMS`` for a unit with plain ports, and ``SYN_BLACKBOXES`` to a
list of modules that are kept as black boxes, for example::

   make synth SYN_TOP=ibs_staging_pay SYN_PARAMS="LEVELS 12"
   make synth SYN_BLACKBOXES="ibs_tree_cell ibs_tree_leaf_src ibs_tree_store ibs_stall_predictor"

In a flat netlist ABC names the combinational cells it creates without their
instance path, so ``make syn-units`` can give only the flip-flops of each
unit and counts the other cells under ``top``. In a hierarchical netlist a
unit counts every cell of its kept modules.

A black box cuts every path through it, so a run with black boxes says
nothing about the paths of the units it leaves out. A unit run works in
``build/syn/synth-<unit>``.

``make synth`` stops at the Yosys netlist and does not build the OpenROAD
database, which is only needed for layout. Yosys writes the parameter list of
every black box instance into the netlist, and the OpenSTA Verilog reader
rejects it, so ``syn/timing.tcl`` times a copy of the netlist
(``1_2_yosys_sta.v``) without those lists.

A unit with interface ports can be synthesized through a wrapper with plain
ports that is kept next to its testbench. ``SYN_EXTRA`` lists such files. They
are copied into the run and added to the sources of both ``synth`` and
``pnr``, for example::

   make synth SYN_TOP=ibs_staging_lint SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/staging/ibs_staging_lint.sv

The whole block at ``LEVELS=8`` is well past 40,000 cells, so the layout can
also be run unit by unit from the same configuration and SDC. Set
``PNR_TOP`` to a unit with plain ports and ``PNR_PARAMS`` to its parameters
as name and value pairs, for example::

   make pnr PNR_TOP=ibs_key_norm PNR_PARAMS=
   make pnr PNR_TOP=ibs_read_issue PNR_PARAMS="LEVELS 12"

A unit run works in ``build/syn/pnr-<unit>``. Neither ``synth`` nor ``pnr`` is part of
``make test``, because they take far longer than the CI budget.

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
``port_clk``, which carries that insertion delay as source latency. The
minimum input delay then starts 280 ps after the ideal edge, as it does in
silicon, and hold repair does not pad input paths. Before clock tree
synthesis, ``core_clk`` carries the same 280 ps as ideal latency, so input
paths keep their full budget in the synthesis timing.

Output delays stay on ``core_clk``. The clock tree is shorter at the BC
corner (about 200 ps in ``ibs_key_norm``), so a fixed 280 ps on the
capturing side would make hold repair pad every output path instead.

The synthesis timing report leaves out paths from ``rst_n``. The reset net is
unbuffered until placement, so its paths are only meaningful in the layout
flow, where they are timed like every other input. This false path, set in
``syn/timing.tcl``, is the only timing exception. The SDC itself has none.

Every port other than ``clk`` carries both a minimum and a maximum delay. This
was checked on the constraints that OpenSTA writes back (``write_sdc``) for
the ``ibs_fifo`` test layout below, where each of the 35 inputs and 39
outputs has one ``-min`` and one ``-max`` line.

The period is set in a variable named ``clk_period``, because the flow reads
the ABC delay target from a line of that form. Under any other name the
target was empty.

Memory macros
-------------

With ``IBS_ASAP7`` defined, ``ibs_ram_1rw`` and ``ibs_ram_1r1w`` map every
memory over 4,096 bits onto ASAP7 fake macros through ``ibs_ram_tile``.
Smaller memories stay as flops. Without the define, the behavioural model is
used, so simulation is unchanged.

``ibs_ram_tile`` tiles one macro type in width and depth. It picks the macro
with the smallest total footprint, counting a 2 um halo around each macro so
that a few large macros win over many small ones. Two-port memories can only
use the ``fakeregfile_*`` macros, which have one read and one write port.
One-port memories can use any ``fakeram7_*`` or ``fakeregfile_*`` macro. The
row read last is held in a register, so the output mux follows the 1-cycle
registered read and holds between reads.

The platform ships timing and abstract views of these macros only. The
simulation models in ``syn/models/ibs_fake_macros.sv`` assume an ordinary
synchronous SRAM: the output changes only on a read, and a read of the word
being written returns the old word. ``make test-ram-tile`` runs seven memory
shapes from the design through the tiling against a reference model.

The flow keeps its default memory limit of 4,096 bits, so synthesis stops
with an error when Yosys infers a larger memory outside the wrappers. Note
that Yosys infers a memory from an unpacked register array that is written at
a variable index, even when every entry is read in parallel. Such arrays
(``slot_data`` in ``ibs_staging_pay``, ``stage`` in ``ibs_integrity``) are
declared packed and written per entry.

Layout reports
--------------

The flow reports only the worst slack over both corners, which hides the
setup slack at BC and the hold slack at WC. ``syn/config.mk`` therefore has
``syn/corner_slack.tcl`` sourced after detailed placement, clock tree
synthesis, global routing and the final report. It appends the worst setup
and hold slack of each corner to ``corner_slack.rpt`` in the report folder,
named after the metrics file of the step (for example ``4_1_cts``).

``make pnr-report`` reads the reports of a run in ``PNR_REPORT_DIR`` (by
default the folder of ``make pnr``) and prints the cell count and area of
the synthesized netlist from ``synth_stat.txt``. For each timed stage it then
prints the worst setup and hold path with its corner, the total negative
slack, the violation counts, the standard cell and macro area, the
utilization and the power at each corner. It then gives the slack at each corner, the routed nets
and the router DRC count, and judges the finished layout against the release
criteria:

- setup and hold slack of at least 0 ps at WC and at BC after the final report
- as many nets routed by the detailed router as the global router found
- no router DRC violation

A missing report, section or metric, a line it cannot parse, or an unmet
criterion is printed as a ``FAIL`` line, and the target fails. A partial run
therefore always fails, after it has printed what it found.

Gate-level checks
-----------------

The netlist is checked with the top-level bench, ``dv/tb/tb_top.sv``,
compiled with ``IBS_GATE``. That define makes it a port-only bench. It leaves
out the checkpoint plans and the planted faults, which reach into the design,
and it fails on a case key that needs them. It also fails on
``measure_rate``, ``measure_tail_rate`` and ``measure_first_write``, because
these tell completion records from output data by a flag inside the write
manager. The rest is the code that the RTL tests run: the AXI memory models
with their back-pressure and read gaps, the AXI-Lite driver, the checks of
the outputs during reset, the register, counter and interrupt checks, the
memory image check against ``expect.hex``, and the read-port monitor, which
is bound to ``ibs_top`` by module name and so runs on a netlist as well.

``IBS_NETLIST`` instantiates ``ibs_top`` without parameters, because a
netlist has them built in. The signals and the instance of ``ibs_top`` are
declared once, in ``dv/tb/tb_top_dut.svh``, which the reset bench
``syn/check/tb_gate_reset.sv`` includes too. The reset bench is separate
because Icarus does not compile the top-level bench (it has no unpacked
structures).

.. list-table::
   :header-rows: 1

   * - Target
     - Simulator
     - Design and models
     - Defines
   * - ``make gate-merge``
     - Verilator
     - ``GATE_NETLIST``, ASAP7 combinational cell models, ``syn/models/ibs_asap7_flops.v``, ``syn/models/ibs_fake_macros.sv``
     - ``IBS_GATE``, ``IBS_NETLIST``
   * - ``make gate-merge-rtl``
     - Verilator
     - RTL at ``GATE_LEVELS`` (8), with ``GATE_ASAP7=1`` also ``rtl/common/ibs_ram_tile.sv`` and ``syn/models/ibs_fake_macros.sv``
     - ``IBS_GATE``, with ``GATE_ASAP7=1`` also ``IBS_ASAP7``
   * - ``make gate-reset``
     - Icarus
     - ``GATE_NETLIST``, every ASAP7 cell model including the flip-flops, ``syn/models/ibs_fake_macros.sv``
     - ``IBS_NETLIST``
   * - ``make gate-canon``
     - Yosys
     - writes ``build/gate_canon/ibs_top.v`` from ``GATE_RTLIL``
     - none

``GATE_NETLIST`` is the ``1_2_yosys.v`` of ``make pnr`` by default, and
``GATE_CASE`` is ``dv/tests/cases/merge_7runs``. The cases are written for
the 4,096-way build, so a job of more than 256 runs ends in an error record
at ``LEVELS=8``. ``two_jobs``, whose second job has 300 runs, fails there
for that reason. ``GATE_ARGS`` passes further options to the bench, for
example ``GATE_ARGS=+reset_first`` for an AXI-Lite read and write in the
first cycle after reset, or ``GATE_ARGS="+reset_port=rd +reset_at=500"`` for
a reset while the read port is busy. ``make gate-merge-rtl``
runs the same bench and case on the RTL, so that a fault of the bench can be
told from a fault of the netlist. The library flip-flops are UDP tables,
which Verilator does not read, so ``syn/models/ibs_asap7_flops.v`` gives the
same functions without the timing checks. The simulation has no delays. Both
Verilator targets build without coverage counters, and each writes its
output to ``run.log`` in its build folder.

The layout's synthesis writes the design as it elaborated it
(``1_1_yosys_canonicalize.rtlil``, the default ``GATE_RTLIL``) within a few
minutes of its start, long before the netlist. ``make gate-canon`` turns it
into Verilog, which both gate targets take as ``GATE_NETLIST``. That checks
the hookup, the macro tiling that only ``IBS_ASAP7`` selects, and the macro
models at ``LEVELS=8`` while synthesis is still running. Its registers and
multiplexers are Yosys cells written as Verilog expressions, so Icarus
propagates X through them as it does through RTL, not through the library
cells. Such a run does not replace the check of the netlist.

``make gate-reset`` builds the netlist in Icarus with the library models, so
every flip-flop and macro word starts at X. Reset is held for 16 cycles with
every VALID input low and every other input at X. At the end of reset and for
64 idle cycles after it, ``irq`` and every VALID and READY output must be
known, and the attributes of any AXI request whose VALID is high must be
known too. The bench then reads the ID register over AXI-Lite.

Results
-------

Slack is the setup slack at the WC corner in picoseconds, and depth counts
the cells between the launching and the capturing point. Figures before
placement have no wire load and no buffering of high-fanout nets.

Full size without the merge tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole block at ``LEVELS=12`` was synthesized with the four tree units as
black boxes, with the tree CRC-64, the split checksum adds of the write
manager and the registered payload read request of ``ibs_staging_pay``::

   make synth SYN_BLACKBOXES="ibs_tree_cell ibs_tree_leaf_src ibs_tree_store ibs_stall_predictor"

The RTL predates the registered macro ports of the staging half tables, the
key-slot banks, the integrity last-key table and the fetch-state table of the
read scheduler, whose unit runs are listed under Units. Synthesis gave 888,141 cells and 1,391,114 um\ :sup:`2`, macros included
(240 ``fakeram7_2048x39``, 1,660 ``fakeregfile_128x64``, 53
``fakeregfile_32x46`` and 13 ``fakeregfile_64x64``). OpenSTA timed 239,156
endpoints. The table gives the worst register path of each unit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register paths, worst slack
     - Failing endpoints
     - Worst register path
   * - ``u_tree`` (glue around the black boxes)
     - 1,218.5
     - 0
     - depth 18, ``u_job_engine.job.cfg[427]`` to ``local_mode``
   * - ``top``
     - 961.2
     - 0
     - depth 28, ``u_job_engine.job.cfg[397]`` to a register of the top level
   * - ``u_out_asm``
     - 591.1
     - 0
     - depth 29, ``u_job_engine.job.cfg[424]`` to ``esz[0]``
   * - ``u_csr``
     - 487.5
     - 0
     - depth 32, ``out_entries[0]`` to ``out_entries[63]``
   * - ``u_write_mgr``
     - 384.8
     - 0
     - depth 34, ``u_out_track.u_payload`` macro read data to ``job.out_sum[30]``
   * - ``u_job_engine``
     - 374.8
     - 0
     - depth 33, ``u_resume.beat_data[66]`` to ``u_resume.quad[32]``
   * - ``u_ckpt``
     - 360.0
     - 0
     - depth 21, ``u_job_engine.u_resume.load_we`` to the write address of the ``u_arrived`` macros
   * - ``u_integrity``
     - -1,263.6
     - 929
     - depth 18, ``u_in.seed_rd_ptr[0]`` to the write data of the ``u_in.u_last`` macros
   * - ``u_read_sched``
     - -1,493.3
     - 1,446
     - depth 10, ``u_issue.s3_valid`` to the write address of the ``u_issue.u_state`` macros
   * - ``u_run_former``
     - -2,437.8
     - 512
     - depth 5, ``u_place.step[1]`` to the write data of the ``u_place.u_tags`` macros
   * - ``u_staging``
     - -23,374.0
     - 43,937
     - depth 19, ``u_job_engine.job.cfg[427]`` to the write address of the ``u_keys`` macros

Port paths have at least 344.5 ps of slack in every unit. Every one of the
46,824 failing paths contains a gate slower than 400 ps, which drives an
unbuffered net into the pins of many macros of a tiled memory. The table
below gives that gate's delay for the worst path of each failing unit, and
the slack the path would have if the gate took 50 ps. The estimate is
negative where a second stage of the path also drives a large load.

.. list-table::
   :header-rows: 1

   * - Unit
     - Worst slack
     - Slowest gate
     - Slack with a 50 ps gate
   * - ``u_staging``
     - -23,374.0
     - 24,536.3
     - about 1,110
   * - ``u_read_sched``
     - -1,493.3
     - 3,083.3
     - about 1,540
   * - ``u_integrity``
     - -1,263.6
     - 1,040.8
     - about -270
   * - ``u_run_former``
     - -2,437.8
     - 2,060.2
     - about -430

The slowest gate is the ``slowest`` column of the timing report, and the
summary counts the failing paths with a gate over 400 ps as load-bound. These
two columns were added to ``syn/timing.tcl`` after the run, and the netlist of
the run was timed again with it.

Full size with the merge tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures were measured with the large store and channel tables of the
tree in ``ibs_ram_1r1w``, before the later change that reads a register-file
store beside its tables.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
     - Command
   * - Product-build elaboration, wall time and peak memory
     - 44.7 s and 938 MB, no problems found (344 s before the change)
     - ``make elab-full``
   * - Whole-block synthesis, memory check
     - passed, the largest memory Yosys infers is 4,096 bits
     - ``make synth``
   * - Whole-block synthesis, timing
     - not measured, the run was stopped after 25 minutes in the Yosys passes before technology mapping, because ABC alone took 50 minutes on the block without the tree
     - same run

Full size, hierarchical synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth JOBS=2`` with ``SYNTH_HIERARCHICAL=1`` was run on the RTL
before the payload pool, the four write IDs, the output FIFO codes and the
tile-end skips (tree included), in a memory cgroup capped at 7 GB. The passes
before technology mapping, where a flat run had been stopped after 25
minutes, took about 45 minutes on a machine loaded to about 50 runnable
processes, and ABC mapped each kept module alone. Yosys finished after 2
hours 30 minutes with a peak of 4.0 GB. The netlist holds 1,873,829 cells
and 1,677,122 um\ :sup:`2` with the macros, and OpenSTA timed 422,501
endpoints at the WC corner before placement, so high-fanout nets are
unbuffered.

.. list-table:: ``make synth`` (``LEVELS=12``, hierarchical), worst setup slack in ps
   :header-rows: 1

   * - Unit
     - Register paths
     - Failing endpoints, load-bound
     - Port paths
   * - ``u_csr``
     - 1,614.2
     - 0
     - 1,110.9
   * - ``u_tree`` levels 1 to 4 and the glue
     - 783.2 to 1,197.3
     - 0
     - -
   * - ``u_write_mgr``
     - 890.7
     - 0
     - 851.8
   * - ``u_out_asm``
     - 721.8
     - 0
     - -
   * - ``u_job_engine``
     - 714.9
     - 0
     - 1,267.8
   * - ``u_integrity``
     - 636.6
     - 0
     - -
   * - ``u_read_sched``
     - 133.3
     - 0
     - 290.2
   * - ``u_tree`` levels 8 and 9
     - 109.6 and 0.8
     - 0
     - -
   * - ``u_tree`` levels 5, 6 and 7
     - -485.6, -5.6 and -227.0
     - 40, 12 and 28, all load-bound
     - -
   * - ``u_ckpt``
     - -727.6
     - 462, all load-bound
     - -
   * - ``u_tree`` level 10
     - -898.6
     - 62, all load-bound
     - -
   * - ``u_tree`` level 11
     - -2,903.5
     - 811, all load-bound
     - -
   * - ``u_staging``
     - -4,147.9
     - 5,376
     - -
   * - ``u_tree`` level 12
     - -5,975.3
     - 1,163, all load-bound
     - -
   * - ``u_run_former``
     - -6,967.6
     - 832, all load-bound
     - -

A load-bound path holds a gate slower than 400 ps, which drives an unbuffered
net with many loads, for example ``job.stop`` into every table copy of tree
levels 10 to 12 (3,600 ps for one gate) and the state register of ``u_ckpt``
into its count-table read lines. The worst path of ``u_run_former`` ends at the
write data of its payload tag table, which the pooled design no longer has.
The ``u_staging`` paths start at the leaf table's ``item_chan`` and end at the
key-slot read addresses, which the pooled design now registers beside every
bank. Both changes came after this run, so a second full-size run on the
current RTL is needed to show whether they close. That run has not been
made.

The memory report of the same run (``results/.../mem.json``, written before
technology mapping) lists 211 memories that Yosys maps to flip-flops, all at
or below 4,096 bits, with 153,928 bits in all. The deep ones need a read
multiplexer far wider than the 64:1 byte multiplexer allowed in one stage:

.. list-table::
   :header-rows: 1

   * - Table
     - Shape, copies
     - Read select
   * - ``u_tree.g_level[12].u_cell.u_table`` taken and woken bits
     - 2,048 x 2, two copies each
     - 2,048:1
   * - ``u_tree.g_level[11].u_cell.u_table`` taken and woken bits
     - 1,024 x 2, two copies each
     - 1,024:1
   * - ``u_tree.g_level[10].u_cell.u_table`` cell words, taken and woken bits
     - 512 x 8 and 512 x 2, two copies each
     - 512:1
   * - ``u_tree.g_level[10].g_store.u_store`` push and pop tables
     - 512 x 7 and 512 x 5, three copies each
     - 512:1
   * - ``u_tree.g_level[9]`` cell table, admit queues and store tables
     - 256 rows, 1 to 9 bits
     - 256:1
   * - ``u_read_sched.u_tags`` and the commit and retry queues
     - 256 x 12, 256 x 8, 256 x 2, two queues of 256 x 8
     - 256:1

The read address of these tables is registered, so each read is one stage of
about 8 to 11 multiplexer levels plus the fan-out of the address. Whether
they meet 2,222 ps is not known until the run ends. Packing the copies of one
table into one wider word would take the level 11 and 12 tables over 4,096
bits and onto register-file macros.

Broadcast controls and the count-table read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two of the load-bound paths of the run above were changed in the RTL after it.

Every tree level now takes its own registered copy of the job start, the flush,
the run enable and the run-formation flag (``cell_start``, ``cell_clear``,
``cell_run`` and ``cell_local`` in ``ibs_tree``). The leaf source, the stores
and the stall predictor take the flush copy of their level. Start, flush and
the rise of the run enable reach the cells one cycle later than before, all
together, so their order is kept. A stop takes effect one cycle later, and
``tree_idle`` follows the registered stop and stays low while the flush copy is
in flight. Entries that the tree returns after a stop are dropped by the
output assembler, as before. The copies carry the ``keep`` attribute, because
Yosys merges flip-flops with equal inputs otherwise. Note that each copy still
drives every load of its own cell, and the cell passes the run enable on to
the write enables of its tables.

The checkpoint count tables register the read request once per lane, so each
copy drives the address pins of its own lane's macros only. Table data now
arrives three cycles after the request. The writer already counts the reads in
flight, and the resume lookup waits for the valid flag, so neither needed a
change.

The checkpoint manager was synthesized on its own through its lint top at
``LEVELS=12``, before and after the change, the run former once on the RTL
without its tag table, and one tree cell at level 10, the
smallest level with tables in ``ibs_tree_table``, after the change. In a unit
run the control inputs are ports with the 667 ps input delay of the SDC, where
the whole block drives them from registers.

.. list-table:: Unit runs before placement, worst setup slack in ps
   :header-rows: 1

   * - Design
     - Figure
     - Value
     - Command
   * - ``ibs_ckpt`` through ``ibs_ckpt_lint``, ``LEVELS=12``, shared read request
     - Register paths, port paths
     - 1,100.8 and -1,160.2, 462 failing port endpoints from ``lookup_line`` through the read address multiplexer (a 2,070.1 ps gate) to the count-table macros, 65,762 cells, 8,286 flip-flops, 112 macros
     - ``make synth SYN_TOP=ibs_ckpt_lint SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/ckpt/ibs_ckpt_lint.sv``
   * - ``ibs_ckpt`` through ``ibs_ckpt_lint``, ``LEVELS=12``, read request registered per lane
     - Register paths, port paths
     - 1,100.8 and 167.3, no failing endpoint, 66,325 cells, 8,574 flip-flops, 112 macros
     - same command
   * - ``ibs_run_former`` through ``ibs_runform_lint``, ``LEVELS=12``, without the tag table
     - Register paths, port paths
     - 1,265.2 (``u_gab`` macro read data to ``rd_key``) and 639.9, no failing endpoint, 162,357 cells, 24 macros
     - ``make synth SYN_TOP=ibs_runform_lint SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/runform/ibs_runform_lint.sv``
   * - ``ibs_tree_cell``, ``LEVELS=12``, ``LEVEL=10``
     - Worst path, worst path from the ``run`` port
     - 256.5 (``wake_chan`` to ``rd_chan``), 659.6 (to ``rd_chan``), no failing endpoint
     - ``make synth SYN_TOP=ibs_tree_cell SYN_PARAMS="LEVELS 12 LEVEL 10 KEY_W 132 LOOK 2 SRC_LAT 1 OWED_INIT 2 OWED_W 4 REQ_DEPTH 8 CREDITS 8 TABLE_MAX 256"``

The slack from the ``run`` port was read from the same netlist with
``report_checks -from [get_ports run]`` in OpenSTA. The 288 extra flip-flops
of the checkpoint run are the 32 request copies of 9 bits, so the ``keep``
attribute held. Its worst port path now starts at ``load_we``, which selects the
write address of every lane through one net (a 1,049.4 ps gate). In the whole
block that input comes from a register of the resume unit.

Cells at levels 11 and 12 and the whole tree were not synthesized after the
change, so this does not show that the tree levels close. Whether the run
enable inside a level 11 or 12 cell, and the write enables of its tables, are
load-bound needs the full-size run.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - Design
     - Figure
     - Value
     - Command
   * - ``ibs_staging_pay``, ``LEVELS=12``
     - Cells after synthesis, read request registered before the bank decode
     - 116,228 cells with 240 ``fakeram7_2048x39``, 821,347 um\ :sup:`2`
     - ``make synth SYN_TOP=ibs_staging_pay SYN_PARAMS="LEVELS 12"``
   * - ``ibs_staging_pay``, ``LEVELS=12``
     - Worst register path
     - 288.5 ps, depth 15, ``req_run[0]`` to the chip enable of the bank 5 macros, no negative slack
     - same run
   * - ``ibs_staging_pay``, ``LEVELS=12``
     - Worst port path
     - 431.7 ps, depth 10, ``wr_run[1]`` to ``wr_ready``
     - same run
   * - ``ibs_staging_pay``, ``LEVELS=12``
     - Worst port path, read request decoded from the ports (before the fix)
     - -505.3 ps, depth 14, ``rd_run[1]`` to the chip enable of 15 macros in bank 3
     - same command
   * - ``ibs_staging`` through ``ibs_staging_lint``, ``LEVELS=12``
     - Cells, worst register path, with registered macro ports in every half table and key-slot bank
     - 304,464 cells, 1,280.1 ps (``u_norm`` stage 3), no failing register endpoint
     - ``make synth SYN_TOP=ibs_staging_lint SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/staging/ibs_staging_lint.sv``
   * - ``ibs_staging`` through ``ibs_staging_lint``, ``LEVELS=12``
     - Worst port path
     - -10,830.2 ps, ``rd_chan`` to the read address of the 768 key-slot macros, 6,831 failing port endpoints
     - same run
   * - ``ibs_integrity`` through ``ibs_integrity_wrap``, ``LEVELS=12``
     - Cells, worst register path, with the last-key table write port registered
     - 103,822 cells, 582.8 ps (table read address to the seed queue search register), no failing endpoint
     - ``make synth SYN_TOP=ibs_integrity_wrap SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/out/ibs_integrity_wrap.sv``
   * - ``ibs_read_sched`` through ``ibs_read_sched_flat``, ``LEVELS=12``
     - Cells, worst register path, with the fetch-state read request and write port registered
     - 180,098 cells, 133.3 ps (``u_issue.refill_hold_run`` to the write data of the request queue macros), no failing endpoint
     - ``make synth SYN_TOP=ibs_read_sched_flat SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/read/ibs_read_sched_flat.sv``
   * - ``ibs_read_sched`` through ``ibs_read_sched_flat``, ``LEVELS=12``
     - Worst port path
     - 144.4 ps, depth 29, ``job_cfg`` to ``u_ids.stale``
     - same run
   * - ``ibs_read_beats``, ``LEVELS=12``
     - Cells after synthesis
     - 62,175 cells
     - ``make pnr PNR_TOP=ibs_read_beats PNR_PARAMS="LEVELS 12"``
   * - ``ibs_read_beats``, ``LEVELS=12``
     - Worst register path, serial CRC-64 (before the fix)
     - -9,288.9 ps, depth 166, ``c1_data[5]`` to ``cp_part[0][52]``
     - same run, timed with ``syn/timing.tcl``
   * - ``ibs_read_beats``, ``LEVELS=12``
     - Cells after synthesis, tree CRC-64
     - 49,757 cells
     - ``make synth SYN_TOP=ibs_read_beats SYN_PARAMS="LEVELS 12"``
   * - ``ibs_read_beats``, ``LEVELS=12``
     - Worst register path, tree CRC-64
     - 1,060.1 ps, depth 20, ``done_tag[6]`` to ``c5_sum[63]``, no negative slack
     - same run
   * - ``ibs_read_beats``, ``LEVELS=12``, hierarchical
     - Cells, worst register path, worst port path
     - 101,751 cells with 12 macros (70,925 cells in ``u_sums``), 1,052.2 ps (``u_sums``), 303.7 ps
     - ``make synth SYN_TOP=ibs_read_beats SYN_PARAMS="LEVELS 12"``, ``make syn-units SYN_TOP=ibs_read_beats``
   * - ``ibs_read_issue``, ``LEVELS=12``
     - Cells after synthesis
     - 18,543 cells with 160 ``fakeregfile_128x64`` macros
     - ``make pnr PNR_TOP=ibs_read_issue PNR_PARAMS="LEVELS 12"``
   * - ``ibs_read_issue``, ``LEVELS=12``
     - Layout progress
     - stopped in macro placement after 30 minutes
     - same run
   * - ``ibs_key_norm``
     - Output endpoints with hold violations after global routing, outputs on ``port_clk``
     - 534
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS= PNR_TARGET=grt``
   * - ``ibs_key_norm``
     - Clock insertion delay after clock tree synthesis, WC
     - 289 ps to 350 ps
     - same run
   * - ``ibs_tree_cell``, ``LEVELS=12``, ``LEVEL=1``
     - Worst path into a register before placement
     - 984.4 ps, depth 11, ``snap_a[83]`` to ``par_bad_a_q[0]``
     - ``make pnr PNR_TOP=ibs_tree_cell PNR_PARAMS="LEVELS 12 LEVEL 1" PNR_TARGET=synth``
   * - ``ibs_top``, ``LEVELS=12``
     - Worst setup slack before placement, tree included
     - not measured
     - ``make synth``

The output hold figure above comes from an earlier constraint set, with
output delays on ``port_clk``. It is the reason they are now on ``core_clk``.

Layout of ``ibs_key_norm``
~~~~~~~~~~~~~~~~~~~~~~~~~~

``ibs_key_norm`` was taken through the flow with the current ``syn/ibs.sdc``
and no macros::

   make pnr PNR_TOP=ibs_key_norm PNR_PARAMS= PNR_TARGET=finish

The run passed global routing about 80 minutes after its start on a loaded
machine. Detailed routing spent the next 51 minutes in pin access, and its
first iteration reached 50% with 4,686 violations after another 31 minutes
at 11.3 GB. The run was stopped there to keep memory free for the test
runs, so there is no routed figure and no final DRC count. The figures below
are the last ones the flow reported.

.. list-table::
   :header-rows: 1

   * - Stage
     - Figure
     - Value
   * - Placement, after resizing
     - Worst setup slack (WC), worst hold slack (BC)
     - 770.4 ps, -13.3 ps
   * - Clock tree synthesis
     - Worst setup slack (WC), worst hold slack (BC)
     - 789.6 ps, 0.1 ps
   * - Clock tree synthesis
     - Hold buffers inserted, instances
     - 100, 47,054
   * - Global routing
     - Worst setup slack (WC), total negative setup slack
     - 744.1 ps, 0
   * - Global routing
     - Worst hold slack (BC), hold violations
     - 0.5 ps, 0
   * - Global routing
     - Hold buffers inserted after clock tree synthesis
     - 5
   * - Global routing
     - Standard cell area, core area
     - 5,201.8 um\ :sup:`2`, 17,453.3 um\ :sup:`2`
   * - Detailed routing, first iteration at 50%
     - Violations
     - 4,686 (run stopped, no final DRC count)

Layout of the 256-way block
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr JOBS=3`` (``LEVELS=8``, flat synthesis) was run in a memory
cgroup capped at 10 GB. It reached ABC technology mapping of the flattened
block about 36 minutes after its start, at a peak of 5.74 GB, and the cap was
never reached. The run was later started again and stopped after 14 minutes
of Yosys synthesis, to free memory for test builds on the shared machine. A
third run with hierarchical synthesis (``make pnr JOBS=4``, the default
``SYN_HIERARCHICAL=1``) was still in ABC, mapping one kept module after the
other, 3 hours 20 minutes after its start on a machine shared with the test
builds and a full-size synthesis, at a peak of 3.4 GB. No netlist was
written, so there is no cell count after synthesis and no layout figure for
the whole block.

Layout of ``ibs_fifo``
~~~~~~~~~~~~~~~~~~~~~~

A 32-bit, 16-deep ``ibs_fifo`` (2,762 cells, no macros) was taken through
the whole flow to try the corner slack report and ``make pnr-report`` on a
finished run::

   make pnr PNR_TOP=ibs_fifo PNR_PARAMS="WIDTH 32 DEPTH 16"
   make pnr-report PNR_TOP=ibs_fifo

The run took 57 minutes on a loaded machine, 46 of them in detailed routing,
with a peak of 1.8 GB. ``corner_slack.tcl`` was changed to name its stage
while the run was in placement, so the report has no corner line for the
placement step and ``make pnr-report`` fails on that, as it should. Every
other report was read.

.. list-table::
   :header-rows: 1

   * - Stage
     - Setup slack, WC and BC
     - Hold slack, WC and BC
     - Standard cell area, utilization
   * - Clock tree synthesis
     - 585.6 ps, 1,037.2 ps
     - 54.6 ps, 2.3 ps
     - 407.4 um\ :sup:`2`, 31.4 %
   * - Global routing
     - 541.0 ps, 1,018.8 ps
     - 55.3 ps, 2.5 ps
     - 407.4 um\ :sup:`2`, 31.4 %
   * - Final report
     - 577.8 ps, 1,036.7 ps
     - 54.1 ps, 1.6 ps
     - 407.4 um\ :sup:`2`, 31.4 %

All 2,728 nets were routed, with no router DRC violation and no antenna
violation. Power at the final report was 0.59 mW at WC and 0.94 mW at BC.

Known limitations
-----------------

The only full-size synthesis with the merge tree ran on the RTL before the
payload pool and times every unit before placement (table above). Tree
levels 5 to 7 and 10 to 12, the checkpoint manager, the staging and the run
former fail the 2,222 ps period there, most of them behind unbuffered nets
with many loads. A second full-size run (``make synth JOBS=2``) on the pooled
RTL, before the broadcast copies below, was still in ABC 3 hours 20 minutes
after its start, so the current RTL has no full-size figure. The
broadcast copies of the tree and the per-lane read request of the checkpoint
tables were only timed in the unit runs listed under Broadcast controls and
the count-table read.

The gate-level checks have not been run on the ``LEVELS=8`` netlist of
``ibs_top``. The hierarchical layout run that writes it was still in
technology mapping 110 minutes after its start, so neither ``make
gate-merge`` nor ``make gate-reset`` has read that netlist, and their build
time and memory on it are not known.

The first Verilog of the elaborated design of that run failed the merge
check. The job of ``merge_7runs`` ended in cycle 2,665 instead of 5,988,
with one output order fault (``OUT_ORDER``), an error record, 1,909 bytes
that differ from ``expect.hex`` and 37 lines written that should not be,
whatever the initial register values. The RTL with the same macro tiling and
macro models (``GATE_ASAP7=1``) passes in the same 6,332 cycles as without
them. That Verilog wrote the Yosys ``$shiftx`` cells of ``u_run_former``
and ``u_out_asm`` as part-selects with a negative base
(``a[$signed(s) +: 16]``), and Verilator 5.052 reads such a select wrongly.
With ``a = 4'b1010`` and ``s = -2`` it gives ``16'h0002`` where the in-range
bits make ``16'h0028``, and Icarus gives all X. The failure is therefore
most likely an artefact of the conversion. ``make gate-canon`` now maps
``$shiftx`` to gates before it writes the Verilog, which takes 3 minutes
and 7.0 GB in Yosys. The Verilator build of the merge check on that Verilog
ran out of its 8 GB cap (``ulimit -v``) after 62 s, and the Icarus build of
the reset check on it was stopped after 12 minutes at 4.6 GB, so both
questions are still open. They need more memory and time than the shared
machine had free.

What was run on the shared bench is listed below, on a machine loaded to
about 30 runnable processes.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Command
   * - Port-only bench on the RTL, ``merge_7runs``
     - passed in 6,332 cycles, build 7 min 30 s wall with a peak of 652 MB
     - ``make gate-merge-rtl``
   * - Port-only bench on the RTL, other cases
     - ``merge_2runs`` and ``wr_bresp_err`` passed, ``ckpt_bad`` was refused for its checkpoint keys, ``two_jobs`` failed with the expected error record
     - ``build/gate_merge_rtl/tb +case=<case>`` after ``make gate-merge-rtl``
   * - Port-only bench on the RTL, ``merge_7runs`` with a reset in the first cycle, in mid-traffic and on each of the three ports
     - passed with ``+reset_first``, ``+reset_at=1000`` and ``+reset_port=rd``, ``wr`` and ``axil`` (each with ``+reset_at=500``), seed 3
     - ``build/gate_merge_rtl/tb +case=dv/tests/cases/merge_7runs <options>``
   * - Port-only bench on the RTL with the macro tiling and models, ``merge_7runs``
     - passed in 6,332 cycles
     - ``make gate-merge-rtl GATE_ASAP7=1``
   * - Reset bench on the elaborated design of the layout run (``LEVELS=8``, macros and their models), ``$shiftx`` written as part-selects
     - passed, ID read in cycle 84, 49 s wall with a peak of 1.1 GB
     - ``make gate-canon``, then ``make gate-reset GATE_NETLIST=build/gate_canon/ibs_top.v``
   * - Port-only bench on the same design, ``$shiftx`` written as part-selects, ``merge_7runs``
     - failed (see above), build and run 25 min wall with a peak of 1.5 GB
     - ``make gate-merge GATE_NETLIST=build/gate_canon/ibs_top.v JOBS=2`` before the change to ``gate-canon``
   * - RTL bench after the move of the DUT hookup
     - passed
     - ``make test-top-merge_7runs test-top-merge_2runs test-top-ckpt_bad test-top-reset-mid``
   * - Reset bench in Icarus with the shared hookup, against a stand-in ``ibs_top`` whose outputs are registers cleared by reset
     - compiled, the output checks passed, and the ID read failed because the stand-in has no register file
     - ``iverilog`` and ``vvp`` as in ``make gate-reset``, with the stand-in as ``GATE_NETLIST``
   * - Layout reports of the run in progress
     - failed on the missing ``synth_stat.txt`` and every later report, as it should
     - ``make pnr-report PNR_REPORT_DIR=<run>``

Earlier, the ASAP7 cell models were read by Icarus and by Verilator with the
flip-flops of ``syn/models/ibs_asap7_flops.v`` on an ``ibs_fifo`` netlist,
and the reset bench reported a stand-in with ``irq`` left out of the reset at
the end of reset. To run both checks on a netlist, with the memory of each
build capped at 8 GB::

   ulimit -v 8388608
   make gate-reset GATE_NETLIST=<run>/results/asap7/ibs_top/base/1_2_yosys.v
   make gate-merge GATE_NETLIST=<run>/results/asap7/ibs_top/base/1_2_yosys.v JOBS=2

After ``make synth SYN_LEVELS=8``, the netlist of your own synthesis is
``build/syn/synth-l8/results/asap7/ibs_top/base/1_2_yosys.v``, because a run
with ``SYN_LEVELS`` other than 12 works in ``build/syn/synth-l<levels>``.

The following paths fail the 2,222 ps period before placement (full size,
tree as black boxes). The write manager's checksum sums, which failed by
1,141.9 ps with a 64-bit add in one cycle, now pass with 384.8 ps.

.. list-table::
   :header-rows: 1

   * - Path
     - Best slack so far
     - Cause
   * - ``u_staging`` key-slot macro write address from ``u_job_engine.job.cfg``
     - -23,374.0 ps (whole block), no failing register path in the unit run with registered macro ports
     - one unbuffered gate drives the address pins of every macro (24,536 ps)
   * - ``ibs_staging`` tree read request ``rd_chan`` to the read address of the 768 key-slot macros (unit run)
     - -10,830.2 ps
     - one request drives every key-slot bank, unbuffered
   * - ``u_read_sched`` ``u_issue.u_state`` macro write address from ``u_issue.s3_valid``
     - -1,493.3 ps (whole block), 133.3 ps in the unit run with the fetch-state ports registered
     - one unbuffered gate drives every macro of the table (3,083 ps)
   * - ``u_integrity`` ``u_in.u_last`` macro write data from ``u_in.seed_rd_ptr``
     - -1,263.6 ps (whole block), 582.8 ps in the unit run with the table write port registered
     - unbuffered macro load, and about -270 ps at depth 18 without it
   * - ``u_run_former`` ``u_place.u_tags`` macro write data from ``u_place.step``
     - -2,437.8 ps
     - more than one stage drives a large load, about -430 ps without the slowest

Layout of a unit with many macros is slow. ``ibs_read_issue`` at
``LEVELS=12`` places 160 macros and had not left macro placement after 30
minutes. ``ibs_key_norm``, which has no macros, reached the end of global
routing about 80 minutes after the start of its run on a loaded machine.
