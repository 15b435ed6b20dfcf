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
     - Synthesizes ``LEVELS=12`` and times the netlist at the WC corner
     - ``build/syn/synth/timing.rpt``
   * - ``make pnr``
     - Runs ORFS on ``LEVELS=8`` up to ``finish``
     - ``build/syn/pnr/{logs,reports,results}/asap7/ibs_top/base``
   * - ``make test-ram-tile``
     - Checks the macro tiling against a reference model
     - ``build/results/test-ram-tile.log``

The variables ``SYN_LEVELS``, ``PNR_LEVELS``, ``PNR_TARGET`` (for example
``grt`` to stop after global routing) and ``SYN_PATHS`` (paths listed per
unit) can be set on the command line.

The timing report groups paths by the first-level instance of their endpoint,
or of their startpoint for a path that ends at an output. For each unit it
lists the worst register-to-register paths apart from the worst port paths,
then gives one summary table with the worst slack and the count of failing
endpoints of each kind. The depth column counts the cells between the
launching and the capturing point.

``make synth`` can also work on one unit or leave units out. Set ``SYN_TOP``
and ``SYN_PARAMS`` for a unit with plain ports, and ``SYN_BLACKBOXES`` to a
list of modules that are kept as black boxes, for example::

   make synth SYN_TOP=ibs_staging_pay SYN_PARAMS="LEVELS 12"
   make synth SYN_BLACKBOXES="ibs_tree_cell ibs_tree_leaf_src ibs_tree_store ibs_stall_predictor"

A black box cuts every path through it, so a run with black boxes says
nothing about the paths of the units it leaves out. A unit run works in
``build/syn/synth-<unit>``.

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
     - 2,222 ps, 280 ps source latency, reference for every port delay
   * - Input delay, maximum and minimum
     - 667 ps and 111 ps (30 % and 5 % of the period)
   * - Output delay, maximum and minimum
     - 667 ps and 44 ps (30 % and 2 % of the period)
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

The block that drives an input launches it from its own clock tree, which is
about as deep as the tree of this block (280 ps at the WC corner after clock
tree synthesis of ``ibs_key_norm``). Port delays are therefore referred to
``port_clk``, which carries that insertion delay as source latency. The
minimum input delay then starts 280 ps after the ideal edge, as it does in
silicon, and hold repair does not pad input paths. Before clock tree
synthesis, ``core_clk`` carries the same 280 ps as ideal latency, so port
paths keep their full budget in the synthesis timing.

The synthesis timing report leaves out paths from ``rst_n``. The reset net is
unbuffered until placement, so its paths are only meaningful in the layout
flow, where they are timed like every other input.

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

Results
-------

Every figure below names the command that produced it. The tree-cell
figures come from the flow's synthesis step started directly with this
configuration and parameters, which is the step that the named target runs.
Slack is the setup
slack at the WC corner in picoseconds, and depth counts the cells between the
launching and the capturing point. Figures before placement have no wire
load.

.. list-table::
   :header-rows: 1

   * - Design
     - Figure
     - Value
     - Command
   * - ``ibs_tree_cell``, ``LEVELS=12``, ``LEVEL=1``
     - Cells and area after synthesis
     - 7,556 cells, 1,143 um\ :sup:`2`
     - ``make pnr PNR_TOP=ibs_tree_cell PNR_PARAMS="LEVELS 12 LEVEL 1" PNR_TARGET=synth``
   * - ``ibs_tree_cell``, ``LEVELS=12``, ``LEVEL=1``
     - Worst setup path before placement
     - 464.8 ps, depth 8, ``q_b_fin`` to ``pop_key[130]`` (input to output)
     - same run, timed with ``syn/timing.tcl``
   * - ``ibs_tree_cell``, ``LEVELS=12``, ``LEVEL=1``
     - Worst path into a register before placement
     - 984.4 ps, depth 11, ``snap_a[83]`` to ``par_bad_a_q[0]``
     - same run, timed with ``syn/timing.tcl``
   * - ``ibs_key_norm``
     - Cells and area after synthesis
     - 47,883 cells, 5,245 um\ :sup:`2`
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS=``
   * - ``ibs_key_norm``
     - Worst setup path before placement
     - 930.6 ps, depth 14, ``cols[9]`` to ``s1_sel[395]``
     - same run, timed with ``syn/timing.tcl``
   * - ``ibs_key_norm``
     - Worst setup slack after clock tree synthesis, WC
     - 895.3 ps, no negative slack
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS=``
   * - ``ibs_key_norm``
     - Hold buffers inserted at clock tree synthesis
     - 8,786
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS=``
   * - ``ibs_key_norm``
     - After global route: instances, die area, wirelength
     - 55,770 cells, 18,017 um\ :sup:`2`, 462,951 um
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS=``
   * - ``ibs_key_norm``
     - After global route: worst setup and hold slack over both corners
     - 824.4 ps and 0.4 ps, no negative slack
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS=``
   * - ``ibs_key_norm``
     - Detailed route
     - not finished, first iteration at 50 % with 5,547 violations left to repair
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS=``
   * - ``ibs_top``, ``LEVELS=8``
     - Layout progress
     - synthesis not finished (technology mapping)
     - ``make pnr``
   * - ``ibs_top``, ``LEVELS=12``
     - Worst setup slack before placement
     - not measured, synthesis not finished
     - ``make synth``

Known limitations
-----------------

The whole block does not get through the flow in one sitting. At
``LEVELS=8`` the ABC mapping step alone ran for over 45 minutes, and the full
size spends over 30 minutes in the front end. Most of that time goes into
the per-run and per-channel tables of the merge tree (``ibs_tree_leaf_src``,
``ibs_tree_cell``, ``ibs_tree_store``), which are built from flops with a
loop over every entry. These tables should move into RAM wrappers.
