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

Slack is the setup slack at the WC corner in picoseconds, and depth counts
the cells between the launching and the capturing point. Figures before
placement have no wire load and no buffering of high-fanout nets.

Full size without the merge tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The whole block at ``LEVELS=12`` was synthesized with the four tree units as
black boxes::

   make synth SYN_BLACKBOXES="ibs_tree_cell ibs_tree_leaf_src ibs_tree_store ibs_stall_predictor"

Synthesis finished with 691,763 cells and 1,300,196 um\ :sup:`2` (macros
included), but the flow then stops at the step that loads the netlist into
OpenROAD, because OpenSTA does not accept the parameter lists of the black
box instances. The table comes from ``syn/timing.tcl`` run by hand on a copy
of that netlist with those parameter lists removed. The RTL was that of the
commit that added ``SYN_BLACKBOXES``, so it still has the serial CRC-64.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register paths, worst slack
     - Failing endpoints
     - Worst register path
   * - ``u_csr``
     - 567.6
     - 0
     - depth 32, ``u_job_engine.state[2]`` to ``busy_cycles[63]``
   * - ``u_job_engine``
     - 438.7
     - 0
     - depth 40, ``u_write_mgr.timeout[0]`` to ``state[0]``
   * - ``u_out_asm``
     - 214.9
     - 0
     - depth 11, ``fill[2]`` to the output FIFO macro write data
   * - ``u_read_sched``
     - -11,015.1
     - 1,817
     - depth 202, ``u_beats.c1_data[0]`` to ``u_beats.cp_part[0][9]`` (CRC-64)
   * - ``u_integrity``
     - -11,028.5
     - 1,310
     - depth 205, ``stage[0][185]`` to ``crc[10]`` (CRC-64)
   * - ``u_staging``
     - -7,970.0
     - 45,216
     - depth 6, ``u_half.sweeping`` to the key-half macro write data (one flop drives every macro)
   * - ``u_write_mgr``
     - -1,141.9
     - 426
     - depth 67, ``u_out_track.u_payload`` macro read data to ``job.out_sum[63]``

Port paths have at least 827.2 ps of slack in every unit. The CRC-64 paths
are a chain of single-bit steps in ``ibs_crc64``. That module now builds each
output bit as one XOR tree over constant taps, and Yosys maps the 64-byte
case to a longest path of 10 cells (``synth`` on the module alone). With it,
``ibs_read_beats`` has no failing path (see below). The whole block has not
been timed again with it.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - Design
     - Figure
     - Value
     - Command
   * - ``ibs_staging_pay``, ``LEVELS=12``
     - Cells after synthesis
     - 115,887 cells with 240 macros, 821,575 um\ :sup:`2`
     - ``make synth SYN_TOP=ibs_staging_pay SYN_PARAMS="LEVELS 12"``
   * - ``ibs_staging_pay``, ``LEVELS=12``
     - Worst register path
     - 1,369.7 ps, depth 14, ``p2_cw[343]`` to ``p3_data[363]`` (SECDED decode)
     - same run
   * - ``ibs_staging_pay``, ``LEVELS=12``
     - Worst port path
     - -505.3 ps, depth 14, ``rd_run[1]`` to the chip enable of 15 macros in bank 3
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
   * - ``ibs_read_issue``, ``LEVELS=12``
     - Cells after synthesis
     - 18,543 cells with 160 ``fakeregfile_128x64`` macros
     - ``make pnr PNR_TOP=ibs_read_issue PNR_PARAMS="LEVELS 12"``
   * - ``ibs_read_issue``, ``LEVELS=12``
     - Layout progress
     - stopped in macro placement after 30 minutes
     - same run
   * - ``ibs_key_norm``
     - Hold buffers inserted at clock tree synthesis
     - 1,249, with inputs and outputs both on ``port_clk`` (8,786 with both on the ideal clock)
     - ``make pnr PNR_TOP=ibs_key_norm PNR_PARAMS= PNR_TARGET=grt``
   * - ``ibs_key_norm``
     - Worst setup slack after clock tree synthesis
     - 789.6 ps, no negative slack
     - same run
   * - ``ibs_key_norm``
     - Output endpoints with hold violations after global routing, outputs on ``port_clk``
     - 534
     - same run
   * - ``ibs_key_norm``
     - Worst hold slack to an output at BC after clock tree synthesis, outputs on ``core_clk``
     - 280.0 ps (0.01 ps on ``port_clk``, after padding)
     - same run, database timed again in OpenROAD with the current ``syn/ibs.sdc``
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

The ``ibs_key_norm`` run stops after global routing to keep memory free on
a shared build machine. An earlier detailed route of this unit, with port
delays referred to the ideal clock, did not finish its first iteration.

Known limitations
-----------------

``make synth`` has not finished on the whole block with the merge tree. The
tree keeps per-run and per-channel tables in flops, which take most of the
front-end and mapping time and which Yosys infers as memories over the
4,096-bit limit at ``LEVELS=12``. Until they sit behind the RAM wrappers, the
full-size timing comes from the run with the tree as black boxes above.

The following paths fail the 2,222 ps period before placement (full size,
tree as black boxes). The CRC-64 paths of ``u_read_sched`` and
``u_integrity`` are fixed in ``ibs_crc64``. ``ibs_read_beats`` passes with the
fix, and ``u_integrity`` has not been timed again.

.. list-table::
   :header-rows: 1

   * - Path
     - Best slack so far
     - Cause
   * - ``u_write_mgr`` checksum sums (``job.out_sum``, ``acc_sum``)
     - -1,141.9 ps
     - 64-bit ripple-carry add in one cycle
   * - ``u_staging`` macro inputs from ``u_half.sweeping``, ``job.cfg``, ``meta_run`` and ``pay.req_run``
     - -7,970.0 ps
     - unbuffered nets with hundreds of loads, so the figure before placement is not meaningful
   * - ``ibs_staging_pay`` read request to macro chip enable (unit run, 667 ps input delay)
     - -505.3 ps
     - bank decode and 15 macro enables behind one gate, unbuffered

A run with ``SYN_BLACKBOXES`` set stops after synthesis, when the flow loads
the netlist into OpenROAD, because OpenSTA rejects the parameter lists of the
black box instances. The timing above was taken by hand from a copy of the
netlist without them.

Layout of a unit with many macros is slow. ``ibs_read_issue`` at
``LEVELS=12`` places 160 macros and had not left macro placement after 30
minutes. Units without macros, such as ``ibs_key_norm``, get through global
routing within an hour.
