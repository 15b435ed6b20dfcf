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
     - Gate-level checks of a ``LEVELS=8`` netlist of the whole block (see below)
     - ``build/gate_*``
   * - ``make gate-reset-units``, ``gate-merge-units``, ``gate-units``
     - The same checks on the netlist of each layout unit (see below)
     - standard output
   * - ``make test-ram-tile``
     - Checks the macro tiling against a reference model
     - ``build/results/test-ram-tile.log``
   * - ``make sta-ports``
     - Times the port budgets of the SDC on a stand-in netlist at WC and BC (see Timing constraints)
     - standard output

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

Each endpoint is listed with its worst path only. In a unit run, where most
inputs are ports, a register endpoint is then often listed with a path from
an input port, and the register paths into it are hidden. The line ``worst
register slack`` therefore gives the worst path that starts at a flip-flop
and does not end at an output port, searched on its own among the 1,000 worst
paths from flip-flops. It reads ``unknown`` when all of them end at outputs.
Paths launched by a macro are not searched.

Layout units
------------

``make pnr`` takes the units of the 256-way build from ``syn/units.mk``, one
at a time, each with its parameters as the ``LEVELS=8`` build sets them. A
unit whose run fails does not stop the list, but the target fails at the end
and names it. ``make pnr PNR_UNITS="rf_gab tree_cell_1"`` runs only the named
units. Each run works in ``build/syn/pnr-<unit>``, and ``make pnr-report``
reads every one of them. ``make pnr-units`` lists the units with their top
modules and parameters.

A unit must stay under about 50,000 cells at ``LEVELS=8``, because a larger
unit needs more than 18 GB in detailed routing. The block is therefore laid
out as submodules with plain ports. A submodule with interface ports is laid
out through a wrapper with plain ports that is kept next to its testbench.

.. list-table::
   :header-rows: 1

   * - Units
     - Top modules
   * - ``csr``, ``job_engine``
     - ``ibs_csr_lint``, ``ibs_job_lint``
   * - ``ckpt_lane``, ``ckpt_queue``, ``ckpt_ctrl``
     - ``ibs_ckpt_lane``, one of the 32 lanes of the two count tables, the commit queue ``ibs_ckpt_queue``, and ``ibs_ckpt_ctrl`` with the checkpoint writer and the table control
   * - ``out_asm``, ``out_integrity_in``, ``out_integrity_out``, ``out_fifo``, ``out_write_mgr``
     - ``ibs_out_asm_wrap``, ``ibs_integrity_in_wrap``, ``ibs_integrity_out`` with the line pipeline, checksums and output-order check of the integrity checker, its output FIFO (``ibs_out_ecc_fifo``) and ``ibs_write_mgr_wrap``
   * - ``read_ids``, ``read_tag_state``, ``read_tag_chain``, ``read_tag_fields``, ``read_issue``, ``read_ar``, ``read_timer``, ``read_report``
     - read scheduler submodules
   * - ``read_sums_0`` to ``read_sums_3``, ``read_sums_acc``
     - ``ibs_read_sums_lane`` for each beat lane and ``ibs_read_sums_acc``
   * - ``read_commit``, ``read_route``, ``read_ctrl``
     - ``ibs_read_commit_wrap``, the beat path of ``ibs_read_beats`` (``ibs_read_route``) and the control reads (``ibs_read_ctrl``)
   * - ``key_norm``, ``staging_keys``, ``staging_half``
     - staging submodules
   * - ``staging_pay_bank``
     - ``ibs_staging_pay_bank``, one of the eight payload banks
   * - ``staging_admit``, ``staging_pool``, ``staging_raise``
     - ``ibs_staging_admit_wrap``, ``ibs_staging_pool_syn`` and ``ibs_staging_raise``
   * - ``staging_forecast_core``, ``staging_forecast_cmp_low``, ``staging_forecast_cmp_high``, ``staging_forecast_win``
     - ``ibs_staging_forecast_core``, ``ibs_staging_forecast_cmp`` with rows 0 to 3 and 4 to 15 of the compare matrix of the group-root minimum, and ``ibs_staging_forecast_win``
   * - ``rf_sort_net_a`` to ``rf_sort_net_d``, ``rf_gab``
     - ``ibs_rf_sort_layers`` with layers 0 and 1, 2 to 4, 5 and 6, and 7 to 9 of the sorting network, and ``ibs_rf_gab``
   * - ``rf_fetch``, ``rf_place``
     - ``ibs_rf_fetch_wrap`` and ``ibs_rf_place_wrap``, the chunk loads and the leaf placement of the run former
   * - ``tree_cell_1`` to ``tree_cell_8``, ``tree_store_1``, ``tree_store_2``, ``tree_store_5`` to ``tree_store_7``, ``tree_leaf_src``, ``stall_predictor``
     - one tree cell per level and the stores of the other levels
   * - ``tree_store_3_bank``, ``tree_store_4_bank``
     - ``ibs_ram_1r1w``, one of the eight banks of the store of level 3 and of level 4
   * - ``tree_ctrl``, ``tree_report``
     - ``ibs_tree_ctrl``, the job state of the tree and the per-level copies of the job controls, and ``ibs_tree_report``, the fault mark on the output and the error and event registers

Identical instances are laid out once. ``staging_pay_bank`` and the two
store bank units stand for all eight banks of their module, ``ckpt_lane``
for every lane of both checkpoint count tables, and ``key_norm``
stands for the normalizer of the staging and ``u_norm4`` of the integrity
checker, which have the same parameters.

Every module that holds logic of its own is a layout unit or part of one,
apart from the glue listed below. ``ibs_read_beats``,
``ibs_staging_forecast`` and ``ibs_staging_forecast_min`` only connect their
units and hold no logic. The parameters in ``syn/units.mk`` are written out
by hand from the instances, because ORFS needs them as plain values, so a
change of a parameter in the RTL must be repeated there.

The glue that joins the laid-out children inside a split parent is not laid
out. It is timed only by ``make synth`` at full size and by ``make synth
SYN_LEVELS=8``, which take the whole block, so its paths are timed before
placement, without wires, and never after a layout. The latest runs of both
were made on older RTL (see Results). The glue is the logic of these parents
outside their laid-out children:

- ``ibs_rf_sort_net`` around its four layer groups, with its seven ``fakeregfile_32x46`` macros
- ``ibs_run_former`` around ``ibs_rf_fetch``, ``ibs_rf_gab``, ``ibs_rf_sort_net`` and ``ibs_rf_place``, which is the group table, the feed of complete groups, the collection of their rows and the buffer fault report
- ``ibs_read_sums`` around its lanes and accumulator
- ``ibs_read_tags`` around its state and two tables, and ``ibs_read_sched`` and ``ibs_read_finish`` around their submodules
- ``ibs_staging_pay`` around its banks, and ``ibs_staging`` around its submodules
- ``ibs_tree_store`` of levels 3 and 4 around their banks
- ``ibs_ckpt`` around its queue, count tables and control, which is the output registers of the two count tables
- ``ibs_integrity`` around ``u_norm4``, its input stage, its output FIFO and ``ibs_integrity_out``, which is the FIFO head handling and the fault reports
- the OR of the event bits in ``ibs_top``

``ibs_tree`` holds only wiring between its laid-out children, because its job
control and fault report are the units ``tree_ctrl`` and ``tree_report``.

A unit can pass flow variables of its own in ``<unit>_FLOW``. ``rf_place``
has 3,056 ports. ``make pnr PNR_UNITS=rf_place PNR_TARGET=floorplan`` at the
default utilization of 30 % gave a die of 59.4 um, and ``place_pins`` with the
layers of the flow, run by hand on its ``2_floorplan.odb``, found only 2,412
pin sites at its spacing of two tracks and asked for a die edge of 293.4 um.
``rf_place`` is therefore laid out at ``CORE_UTILIZATION=12``, which gives a
die of 92.8 um on which the same pin placement succeeds. ``tree_report`` has
982 ports, which at about ten pin sites per micron would fill nearly every
site of its die at 30 %, so it is laid out at ``CORE_UTILIZATION=15``. Its
floorplan has not been run. ``read_ctrl`` holds eight ``fakeregfile_64x64``
macros, which take more area than its cells. At 30 % its global routing
stopped with 451 overflows, 311 of them on M6, although only 17.5 % of the
routing resources were used, so it is laid out at ``CORE_UTILIZATION=20``.

``job_engine`` has 5,958 ports and the five ``fakeregfile_64x64`` macros of
its beat buffer. In its layout at ``CORE_UTILIZATION=20`` and
``PLACE_DENSITY=0.45`` (``make pnr PNR_UNITS=job_engine``) the ports filled
the left and top die edges at one pin every two tracks, and the macro placer
put the macros in a row in the top left corner, 2 um from both edges and 4 um apart. Every one of the 65 overflows of
its global routing lay in the strip just below that row, where the nets of
the edge pins above and beside the macros and of the macro pins in the 4 um
channels come down on M3, M5 and M7. ``syn/job_engine_macros.tcl`` therefore
places the macros in one row across the middle of the core, 16 um apart with
their pins to the left, and the unit keeps 20 % and 0.45. With this placement
global routing finishes without overflow (``make pnr PNR_UNITS=job_engine
PNR_TARGET=grt``), at 15.1 % of the routing resources. Note that
``ROUTING_LAYER_ADJUSTMENT`` has no effect in this flow, because the
platform's ``FASTROUTE_TCL`` sets an adjustment of 0.25 on M2 to M7.

The sizes below come from ``make synth`` runs of the parent module at
``LEVELS=8``, counted by instance, for example ``make synth
SYN_TOP=ibs_rf_sort_net SYN_PARAMS="KEY_W 132 META_W 14 DATA_W 17" JOBS=2``
and ``make synth SYN_TOP=ibs_out_lint_top SYN_PARAMS="LEVELS 8 KEY_W 132"
SYN_EXTRA=dv/unit/out/ibs_out_lint_top.sv JOBS=2`` and ``make synth
SYN_TOP=ibs_read_tags SYN_PARAMS="LEVELS 8 TAGS 256" SYN_LEVELS=8 JOBS=2``,
and for the checkpoint units from ``make synth SYN_TOP=ibs_ckpt_lane
SYN_PARAMS="LINES 16 COUNT_W 32"`` and ``make synth SYN_TOP=ibs_ckpt_queue
SYN_PARAMS="LEVELS 8 LANES 16 OWED_W 10"``. No
endpoint of these runs fails before placement. The rows of ``ckpt_ctrl`` and
``out_integrity_out`` come from unit runs of those modules, ``make synth
SYN_TOP=ibs_ckpt_ctrl SYN_PARAMS="LEVELS 8 LANES 16 OWED_W 10" SYN_LEVELS=8
JOBS=2`` and ``make synth SYN_TOP=ibs_integrity_out SYN_PARAMS="KEY_W 132
FIFO_DEPTH 16" SYN_LEVELS=8 JOBS=2``. Their worst register paths have
1,746.7 ps (``bursts_total`` to ``write_ok``) and 1,406.7 ps (the entry CRCs
to their pair sums) of slack, and their worst port paths 311.7 ps and
835.1 ps.

The glue rows of ``ibs_ckpt`` and ``ibs_integrity`` come from flat runs of
their wrappers with the laid-out children as black boxes, because the
hierarchical run stops on a black box without cost information. The
``ibs_ckpt`` row is ``make synth SYN_TOP=ibs_ckpt_lint SYN_PARAMS="LEVELS 8"
SYN_EXTRA=dv/unit/ckpt/ibs_ckpt_lint.sv SYN_BLACKBOXES="ibs_ckpt_lane
ibs_ckpt_queue ibs_ckpt_ctrl" SYN_HIERARCHICAL=0 SYN_LEVELS=8 JOBS=2``.
``ibs_integrity_in`` has interface ports and cannot be a black box, so the
``ibs_integrity`` row is the flat run of ``ibs_integrity_wrap`` with
``SYN_BLACKBOXES="ibs_key_norm ibs_integrity_out ibs_out_ecc_fifo"`` less
the flat run of ``ibs_integrity_in_wrap`` (``SYN_PARAMS="LEVELS 8 KEY_W
132" SYN_HIERARCHICAL=0``), which makes it approximate. Both glue runs fail
in their last step, because ``scripts/syn_units.py`` cannot read a black-box
instance, so their counts were read from the flow's ``synth_stat.txt``.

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
   * - ``out_integrity_out``
     - 35,489
     - 5,566
     - 0
   * - glue of ``ibs_integrity``
     - about 330
     - about 100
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
   * - ``ckpt_lane``
     - 3,756
     - 668
     - 0
   * - ``ckpt_queue``
     - 18,174
     - 2,348
     - 48
   * - ``ckpt_ctrl``
     - 33,288
     - 5,087
     - 0
   * - glue of ``ibs_ckpt``, the output registers of its two count tables
     - 3,422
     - 1,058
     - 0
   * - ``read_tag_chain``
     - 33,610
     - 5,756
     - 0
   * - ``read_tag_fields``
     - 33,085
     - 5,253
     - 0
   * - ``read_tag_state``
     - 7,605
     - 791
     - 0
   * - ``read_commit``
     - 29,093
     - 5,026
     - 6 ``fakeregfile_128x64``
   * - ``read_route``
     - 34,690
     - 6,791
     - 6 ``fakeregfile_128x64``
   * - ``read_ctrl``
     - 9,805
     - 1,607
     - 8 ``fakeregfile_64x64``
   * - ``staging_admit``
     - 2,599
     - 371
     - 10 ``fakeregfile_128x64``
   * - ``staging_pool``
     - 7,221
     - 764
     - 11 ``fakeregfile_128x64``
   * - ``staging_raise``
     - 1,572
     - 93
     - 16 ``fakeregfile_128x64``
   * - ``staging_forecast_core``
     - 28,419
     - 6,124
     - 13 ``fakeregfile_128x64``, 4 ``fakeregfile_32x46``, 3 ``fakeregfile_64x64``
   * - ``staging_forecast_cmp_low``
     - 24,547
     - 1,282
     - 0
   * - ``staging_forecast_cmp_high``
     - 29,242
     - 1,038
     - 0
   * - ``staging_forecast_win``
     - 823
     - 298
     - 0

   * - ``rf_fetch``
     - 2,374
     - 261
     - 0
   * - ``rf_place``
     - 7,640
     - 642
     - 0
   * - glue of ``ibs_run_former``
     - 14,682
     - 3,461
     - 0
   * - ``tree_ctrl``
     - 143
     - 50
     - 0
   * - ``tree_report``
     - 1,187
     - 88
     - 0

``rf_fetch``, ``rf_place``, ``tree_ctrl`` and ``tree_report`` were
synthesized on their own, with the parameters of ``syn/units.mk``, by ``make
synth SYN_TOP=<top> SYN_PARAMS="<parameters>" SYN_EXTRA=<wrapper>
SYN_LEVELS=8 JOBS=2``, for example::

   make synth SYN_TOP=ibs_rf_place_wrap SYN_PARAMS="LEVELS 8 KEY_W 132" SYN_EXTRA=dv/unit/runform/ibs_rf_place_wrap.sv SYN_LEVELS=8 JOBS=2
   make synth SYN_TOP=ibs_tree_ctrl SYN_PARAMS="LEVELS 8" SYN_LEVELS=8 JOBS=2

Their inputs are ports, so their worst register path is the ``worst register
slack`` line of the timing report. No endpoint fails in any of the four runs.
The glue of ``ibs_run_former`` is the part of ``u_former`` outside its
submodules in ``make synth SYN_TOP=ibs_runform_syn SYN_PARAMS="LEVELS 8"
SYN_EXTRA=dv/unit/runform/ibs_runform_syn.sv SYN_LEVELS=8 JOBS=2``. That run
holds 166,884 cells, 51,826 flip-flops and 31 macros, launches every input from
a register, and has no failing endpoint. Its worst register path, 887.1 ps,
runs from ``tiles_out`` through the issue decision of ``rf_fetch`` to the
group table.

.. list-table:: Slack of the run former and tree units before placement, in ps
   :header-rows: 1

   * - Unit
     - Worst register path
     - Worst port path
   * - ``rf_fetch``
     - 1,277.2, ``left`` to ``chunks_out``, 15 cells
     - 77.1, ``tiles_out`` through the issue decision to ``alloc_valid``
   * - ``rf_place``
     - 1,754.6, ``sweep_lane`` to itself
     - 1,081.3, ``in_loc`` through the last-reader mark to ``wr_tag``
   * - ``tree_ctrl``
     - 1,953.6, ``fin_seen`` to ``cell_run``
     - 612.9, ``store_clearing`` to ``tree_idle``
   * - ``tree_report``
     - 1,977.5, ``fault_seen`` to itself
     - 644.6, ``evt_parity`` to ``out_bad``

The port path of ``rf_fetch`` runs from an input to an output, so it carries
both the input and the output delay of the SDC. In the block, ``tiles_out``
comes from a register of ``ibs_run_former`` and ``alloc_valid`` writes its
group table in the same cycle. A layout of the unit can fail on this path
although the block would not.

The staging and read units in the rows from ``read_commit`` down were
synthesized on their own at ``LEVELS=8``, each with the top and parameters
that ``syn/units.mk`` gives it. The whole forecast tree first came to 80,604
cells, 52,660 of them in its group-root minimum (``make synth
SYN_TOP=ibs_staging_forecast SYN_PARAMS="LEVELS 8 KEY_W 132" SYN_LEVELS=8
JOBS=2``), so the compare matrix of the minimum was split by rows into two
units and its winner into a third. A compare unit registers the lower key
halves of every group it needs, so the two hold 1,120 and 840 of these flops
where the minimum held one set of 1,120.

.. list-table:: Staging and read units at ``LEVELS=8`` before placement, slack in ps
   :header-rows: 1

   * - Unit
     - Worst register path
     - Worst port path
     - Command
   * - ``read_commit``
     - 1,246.5
     - 372.6
     - ``make synth SYN_TOP=ibs_read_commit_wrap SYN_PARAMS="LEVELS 8 TAGS 256 AR_DEPTH 5" SYN_EXTRA=dv/unit/read/ibs_read_commit_wrap.sv SYN_LEVELS=8 JOBS=2``
   * - ``read_route``
     - 1,144.7
     - 311.8
     - ``make synth SYN_TOP=ibs_read_route SYN_PARAMS="LEVELS 8 ID_COUNT 128" SYN_LEVELS=8 JOBS=2``
   * - ``read_ctrl``
     - 1,290.2
     - -82.2 (3 endpoints), ``beat_slot`` to ``slverr``, ``decerr`` and ``fail``
     - ``make synth SYN_TOP=ibs_read_ctrl SYN_PARAMS="" SYN_LEVELS=8 JOBS=2``
   * - ``staging_admit``
     - 1,567.0
     - 526.1
     - ``make synth SYN_TOP=ibs_staging_admit_wrap SYN_PARAMS="LEVELS 8 LINES 4096 E_LINES 2128 PICK_LAT 3" SYN_EXTRA=dv/unit/staging/ibs_staging_admit_wrap.sv SYN_LEVELS=8 JOBS=2``
   * - ``staging_pool``
     - 1,377.3
     - 973.8
     - ``make synth SYN_TOP=ibs_staging_pool_syn SYN_PARAMS="LINES 4096" SYN_EXTRA=dv/unit/staging/ibs_staging_pool_syn.sv SYN_LEVELS=8 JOBS=2``
   * - ``staging_raise``
     - 1,793.1
     - 603.1
     - ``make synth SYN_TOP=ibs_staging_raise SYN_PARAMS="LEVELS 8 KEY_W 132" SYN_LEVELS=8 JOBS=2``
   * - ``staging_forecast_core``
     - 1,235.8
     - 595.8
     - ``make synth SYN_TOP=ibs_staging_forecast_core SYN_PARAMS="LEVELS 8 KEY_W 132" SYN_LEVELS=8 JOBS=2``
   * - ``staging_forecast_cmp_low``
     - 1,547.8
     - 993.5
     - ``make synth SYN_TOP=ibs_staging_forecast_cmp SYN_PARAMS="LEVELS 8 KEY_W 132 FIRST 0 COUNT 4" SYN_LEVELS=8 JOBS=2``
   * - ``staging_forecast_cmp_high``
     - 1,530.0
     - 982.5
     - ``make synth SYN_TOP=ibs_staging_forecast_cmp SYN_PARAMS="LEVELS 8 KEY_W 132 FIRST 4 COUNT 12" SYN_LEVELS=8 JOBS=2``
   * - ``staging_forecast_win``
     - 2,053.4
     - 1,152.7
     - ``make synth SYN_TOP=ibs_staging_forecast_win SYN_PARAMS="LEVELS 8" SYN_LEVELS=8 JOBS=2``

No register path of these units fails. The port path of ``read_ctrl`` runs
from the control beat's slot through the slot state to the error outputs,
which in the block are a path from the beat pipeline's registers to the
error register of ``ibs_read_report``. In the unit run it has only the
838.8 ps that the input and output delays and the clock uncertainty leave of
the period, and it takes 921.0 ps, so the unit will miss setup on it in
layout unless buffering shortens its slowest gate (276.8 ps, a NOR2 that
drives the write enable of the eight macros of the held beats).

``ibs_staging_pool_syn`` registers the inputs of the pool, so the
``staging_pool`` unit holds 15 flops that the block does not have. None of
these units has been laid out. As a check of the flow's front end on a
wrapper, ``make pnr PNR_UNITS=staging_admit PNR_TARGET=floorplan JOBS=2`` ran
synthesis, floorplan, macro placement and the power grid without error in 4
minutes 49 seconds, with a peak of 334 MB.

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
     - ``MACRO_PLACE_HALO = 2 2``, ``MACRO_PLACEMENT_TCL = syn/job_engine_macros.tcl`` for ``job_engine``
   * - Floorplan
     - ``CORE_UTILIZATION = 30`` (12 for ``rf_place``, 15 for ``tree_report`` and 20 for ``read_ctrl`` and ``job_engine``), ``PLACE_DENSITY = 0.55`` (0.45 for ``job_engine``)
   * - Detailed placement
     - ``-max_displacement 2000`` in every stage that places cells, through ``syn/stage_hooks.tcl``
   * - Hold repair
     - ``HOLD_SLACK_MARGIN = 10`` (40 for ``job_engine``), no limit on the share of hold buffers (``syn/stage_hooks.tcl``)

Repair and clock tree synthesis put repeaters and clock buffers on the
straight line of a net, and between tightly packed macros the nearest free
site can be farther than the default displacement of detailed placement
allows (``DPL-0036``). Clock tree synthesis and the repairs call detailed
placement without the flow's arguments, so ``syn/stage_hooks.tcl`` adds the
displacement to every call. The fake macros load each clock pin with 25 fF,
so their clock arrives later than the clock of the registers that write
them (134 ps at BC in ``staging_keys``). Every short path from a write
register to a macro pin then needs hold buffers, more than the 20% of the
design that hold repair inserts by default. The 10 ps hold margin covers the
change in parasitics from global to detailed routing, after which the flow
repairs nothing.

Timing constraints
------------------

The SDC holds one clock on ``clk`` and budgets for every other port. ASAP7
libraries use picoseconds.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``core_clk``
     - 2,222 ps (450 MHz), 50 ps uncertainty
   * - Reference of the port delays
     - the clock pin of one flip-flop of the design, the first by name
   * - Input delay, maximum and minimum
     - 667 ps and 111 ps (30 % and 5 % of the period)
   * - Output delay, maximum and minimum
     - 667 ps and 44 ps (30 % and 2 % of the period)
   * - Input-to-output budget
     - 838.8 ps, the period less both maximum delays and the uncertainty
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R``, 2 fF

The block on the other side of a port runs on a clock tree as deep as the
tree of this block, at every corner. Every input and output delay is
therefore given with ``-reference_pin``, counted from the arrival of
``core_clk`` at a flip-flop of the design. Before clock tree synthesis that
arrival is the ideal clock edge. Once the tree is propagated it is the
insertion delay of the tree at the corner being timed, so a hold check at a
port sees exactly the minimum delay against the same clock edge as the
flip-flop behind it, and a path from an input to an output keeps 838.8 ps at
WC and at BC. The skew between the reference flip-flop and the other
flip-flops of a unit is not modelled and enters every port check as it is.

``make sta-ports`` reads the SDC with OpenSTA on a stand-in netlist of
ASAP7 cells (``syn/check/port_standin.v``: six ``BUFx4`` as the clock tree, a
``DFFHQNx1`` from an input, an ``INVx1`` to an output and a ``BUFx2`` from an
input to an output) with ``core_clk`` propagated, at the RVT SS and FF
libraries, and fails when a figure below is more than 5 ps off its budget.
The 5 ps cover the spread between the early and late clock arrival at the
reference pin. The target is not part of ``make test``.

.. list-table:: ``make sta-ports``, in ps
   :header-rows: 1

   * - Corner
     - Clock at the flip-flop
     - Input minimum delay seen, hold slack
     - Output minimum delay seen, hold slack
     - Input-to-output budget, slack through ``BUFx2``
   * - WC
     - 184.1
     - 108.5, 42.0
     - 47.0, 84.1
     - 838.8, 805.8
   * - BC
     - 95.5
     - 110.1, 50.6
     - 45.5, 36.7
     - 838.8, 823.7

Every port other than ``clk`` carries a minimum and a maximum delay, and
``make pnr-report`` checks this on the constraints that the flow writes back
for every unit. The period is set in a variable named ``clk_period``, because
the flow reads the ABC delay target from a line of that form.

Before clock tree synthesis the clock is ideal and reaches every flip-flop
at the same time, so a unit run of ``make synth`` gives the budgets of the
layout. ``make synth SYN_TOP=ibs_read_ctrl
SYN_PARAMS="" SYN_LEVELS=8 JOBS=2`` again misses setup by 82.2 ps on 3
endpoints, on the path from ``beat_slot`` to ``slverr``, ``decerr`` and
``fail``, which needs 921.0 ps of the 838.8 ps. ``make synth
SYN_TOP=ibs_rf_fetch_wrap SYN_PARAMS="LEVELS 8 GROUPS 64 TILE_W 32"
SYN_EXTRA=dv/unit/runform/ibs_rf_fetch_wrap.sv SYN_LEVELS=8 JOBS=2`` keeps
77.1 ps on its input-to-output path from ``tiles_out`` to ``alloc_valid``.
Both paths keep the same 838.8 ps after clock tree synthesis, so
``rf_fetch`` is expected to meet setup in layout and ``read_ctrl`` to miss it
unless buffering shortens its slowest gate (see Layouts).

Reset
~~~~~

``ibs_reset_fanout`` registers ``rst_n`` once at the top and copies it into
one register per unit instance, marked ``(* keep *)`` so that synthesis does
not merge the copies. Every unit therefore takes its reset from a register
of its own over one net, and the layout of each unit times its own reset
tree from its ``rst_n`` port with the input delay of the SDC. ``make
synth`` times the port register and the copies. It cuts the reset paths at
the ``rst_n`` pins of the units (``set_false_path -through`` in
``syn/timing.tcl``), because each of these nets reaches thousands of
flip-flops and is buffered only at placement. This cut is the only timing
exception, and it needs the kept hierarchy, so ``syn/timing.tcl`` stops with
an error on a flat netlist of ``ibs_top``. A unit run of ``make synth`` cuts
the paths from its ``rst_n`` port for the same reason.

Inside a split unit, the reset reaches the laid-out children and the glue
through the glue's own nets, which no layout holds. These nets are timed by
no run after placement, like the rest of the glue (see Layout units).

Memory macros
-------------

With ``IBS_ASAP7`` defined, ``ibs_ram_1rw`` and ``ibs_ram_1r1w`` map a
memory onto ASAP7 fake macros through ``ibs_ram_tile`` when it is deeper than
64 words or holds more than 4,096 bits. Other memories stay as flops. The
depth limit keeps the read multiplexer of a flop table within the 64:1 that
one pipeline stage can hold at 450 MHz. A narrow table of 256 words (the
key-slot tables of ``ibs_staging_half`` at ``LEVELS=8``, for example) is
therefore placed in macros although it holds fewer than 4,096 bits. Without
the define, the behavioural model is used, so simulation is unchanged.

``ibs_ram_tile`` tiles one macro type in width and depth. It picks the macro
with the smallest total footprint, counting a 2 um halo around each macro.
Two-port memories can only use the ``fakeregfile_*`` macros. One-port
memories can use any macro. The row read last is held in a register, so the
output follows the 1-cycle registered read and holds between reads.

With ``REG_WRITE`` set, ``ibs_ram_1r1w`` registers the write port once for
every group of rows, with at most 16 macro pins on each register bit. The
copies carry ``(* keep *)`` so that Yosys does not merge them. The write then
lands one cycle late, so the tile holds a copy of the pending write and
returns its data to a read of the same word in the next cycle. Every user
therefore sees the read and write behaviour of the plain wrapper. The
free-line list of the payload pool and the group assembly buffer of the run
former set ``REG_WRITE``. It is not available for one-port memories, because
the late write would take the port from a read.

The platform ships timing and abstract views of these macros only. The
simulation models in ``syn/models/ibs_fake_macros.sv`` assume an ordinary
synchronous SRAM: the output changes only on a read, and a read of the word
being written returns the old word. ``make test-ram-tile`` runs nine memory
shapes from the design through the tiling against a reference model, two of
them registered, and nine more through the wrappers with ``IBS_ASAP7``
defined, each of which also fails if its wrapper does not pick the storage
that the case expects.

The flow keeps its default memory limit of 4,096 bits, so synthesis stops
with an error when Yosys infers a larger memory outside the wrappers. Note
that Yosys infers a memory from an unpacked register array that is written at
a variable index, even when every entry is read in parallel. Such arrays
(``slot_data`` in ``ibs_staging_pay_bank``, ``stage`` in ``ibs_integrity_out``) are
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
   * - ``make gate-reset-units``
     - Icarus
     - the netlist of each unit in ``GATE_UNITS`` with the same models as ``gate-reset``
   * - ``make gate-merge-units``
     - Verilator
     - the RTL at ``LEVELS=8`` with the macro tiling, and the netlist of one unit of ``GATE_MERGE_UNITS`` at a time in place of its RTL
   * - ``make gate-synth-units``
     - Yosys
     - runs ``make synth`` for each unit in ``GATE_UNITS`` that has no netlist
   * - ``make gate-units``
     - both
     - ``gate-reset-units`` and then ``gate-merge-units``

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
RTL does, so it does not replace the check of the netlist. To run the checks on a netlist::

   make gate-reset GATE_NETLIST=<run>/results/asap7/ibs_top/base/1_2_yosys.v
   make gate-merge GATE_NETLIST=<run>/results/asap7/ibs_top/base/1_2_yosys.v JOBS=2

Unit checks
~~~~~~~~~~~

The builds of the whole 256-way netlist need more than 12 GB in both
simulators, so the block is also checked on the netlists of its layout units
(``syn/units.mk``), which are synthesized from the same ``syn/config.mk`` and
``syn/ibs.sdc``. Both unit targets take the netlist of a unit from
``build/syn/pnr-<unit>`` when a layout run of the unit has written one, and
otherwise run ``make synth`` with the unit's top, parameters and wrapper into
``build/syn/synth-unit-<unit>``. ``GATE_NETLIST_<unit>`` names any other
netlist. Every unit writes its files to ``build/gate_units/<unit>``. A unit
that fails does not stop the list, but the target fails at the end and names
it. You pick the units with ``GATE_UNITS`` and ``GATE_MERGE_UNITS``, for
example::

   make gate-reset-units GATE_UNITS="csr read_ids" JOBS=2
   make gate-merge-units GATE_MERGE_UNITS=stall_predictor JOBS=2

``make gate-reset-units`` reads the port list of the unit's netlist with
Yosys, and ``syn/check/gate_unit.py`` writes a bench for it into
``tb_gate_unit.sv``. The bench holds ``rst_n`` low for 16 cycles with the
strobe inputs low and every other input at X. It then sets every input to
zero, with reset still asserted, and the control outputs must be known
before the next clock edge and at every falling edge of the 64 idle cycles
after reset is released. A unit without ``rst_n`` (``rf_gab``) runs the same
sequence with only its strobes held low. A control output that is unknown
while the inputs are X, but known once they are zero, is printed as a note
and does not fail the unit, because in the block another unit drives that
input. The log gives the first and last cycle in which each output was
unknown.

.. list-table::
   :header-rows: 1

   * - Port
     - Rule
   * - Control output
     - Every output of one bit, and every wider output whose name ends in ``valid``, ``vld``, ``ready``, ``rdy``, ``take``, ``req``, ``request``, ``ack``, ``grant``, ``err``, ``error``, ``errors``, ``fault``, ``corr``, ``corrected``, ``uncorrectable``, ``irq``, ``busy``, ``idle``, ``done``, ``full``, ``empty``, ``hold``, ``stall``, ``count``, ``credits``, ``state``, ``evt`` or ``_we``
   * - Attribute
     - An output named in ``<unit>_GATE_QUALIFIED`` with its VALID. It is checked only where its VALID is high, bit by bit for a VALID vector of its own width.
   * - Strobe input
     - An input of one bit whose name ends in ``valid`` or ``vld``, or whose last word is ``we``, ``re``, ``req``, ``push``, ``pop``, ``start`` or ``send``. It is low during reset.
   * - Other input
     - X during reset and zero after it

The exceptions to the rule are set in ``mk/gate.mk``. A wider output that
holds control state is added to the control outputs
(``<unit>_GATE_CONTROL``), and an output of one bit that describes a request,
a line or a read result is made an attribute of that VALID:

.. list-table::
   :header-rows: 1

   * - Unit
     - Added control outputs
     - Attributes and their VALID
   * - ``csr``
     - ``control_fold``, ``ring_base_fold`` (the wrapper folds the register outputs, ``enable``, ``abort`` and ``preempt`` among them)
     - ``s_axil_bresp`` (``s_axil_bvalid``), ``s_axil_rresp`` (``s_axil_rvalid``)
   * - ``ckpt_queue``
     - ``owed``
     -
   * - ``ckpt_ctrl``
     -
     - ``rec_last`` (``rec_valid``)
   * - ``read_ids``
     - ``r_open``, ``stale``
     - ``cand`` (``cand_valid``), ``is_ctrl`` (``r_open``, bit by bit)
   * - ``read_ar``
     -
     - ``retry_q``, ``ctrl_q`` (``valid_q``), the AR attributes (``m_axi_rd_arvalid``)
   * - ``read_timer``
     - ``sweep_row``
     - ``hit_id`` (``hit_bank``), ``pending_tag`` (``pending``)
   * - ``read_ctrl``
     -
     - ``send_retry`` (``send``)
   * - ``read_issue``
     -
     - ``alloc_take_count`` (``alloc_take``), ``burst_urgent`` and ``burst_prev_valid`` (``burst_valid``)
   * - ``read_commit``
     -
     - ``retry_hold_req`` (``retry_hold``), ``chunk_half``, ``chunk_count``, ``chunk_last`` (``chunk_valid``), ``arrive_count`` (``arrive_valid``)
   * - ``read_report``
     - ``err``
     -
   * - ``read_route``
     -
     - ``end_stale``, ``end_ctrl`` (``end_valid``), ``ctrl_last`` (``ctrl_valid``), ``beat_half``, ``beat_seed``, ``beat_seed_only``, ``beat_line_valid`` (``beat_valid``), ``pop_last`` (``pop``)
   * - ``read_tag_fields``
     - ``sweep_open``
     -
   * - ``staging_half``
     -
     - ``first_half``, ``first_count``, ``first_last`` (``first_valid``), ``free_half``, ``free_last``, ``free_left``, ``free_credited`` (``free_valid``)
   * - ``staging_forecast_core``
     -
     - ``pick_dry`` (``pick_valid``)
   * - ``staging_admit``
     -
     - ``raise_half`` (``raise_push``)
   * - ``rf_place``
     -
     - ``wr_half`` (``wr_valid``)
   * - ``out_asm``
     - ``err_out``
     - ``line_count``, ``line_last``, ``line_eot``, ``line_eos``, ``line_bad`` (``line_valid``), ``pay_req_free`` (``pay_req_valid``)
   * - ``out_integrity_out``
     -
     - ``push_count``, ``push_last``, ``push_eot``, ``push_eos``, ``push_bad`` (``push``)
   * - ``out_write_mgr``
     - ``err_out``
     - WLAST and WSTRB (``m_axi_wr_wvalid``), the AW attributes (``m_axi_wr_awvalid``)

``make gate-merge-units`` runs ``GATE_CASE`` on the top-level bench with the
RTL of the block, where the netlist of one unit stands in for every instance
whose parameters are the unit's. Yosys renames each module of the netlist
with a ``gate_`` prefix. ``syn/check/gate_unit.py`` renames the unit's RTL
module to ``<module>_rtl`` in a copy of its file and writes an adapter with
the RTL module's own name, parameters and ports, which instantiates the
netlist where the parameters match those in ``syn/units.mk`` and the renamed
RTL elsewhere. Each netlist instance prints a ``GATE`` line when the
simulation starts and counts the clock cycles in which its inputs change. A
run fails when no instance took the netlist, or when no instance saw its
inputs change in more than two cycles, because the case then leaves the unit
idle and says nothing about it. The rest of the
block is built as in ``make gate-merge-rtl GATE_ASAP7=1``, with the macro
tiling and models. Only units whose top is the RTL module itself with plain
ports can be placed this way, because the adapter connects the netlist by
port name.

Unit results
~~~~~~~~~~~~

The netlists are those of ``make synth`` runs of each unit into
``build/syn/synth-unit-<unit>``. The RTL column names the commit whose
``rtl/`` was synthesized. The units whose RTL changed after commit
``ddfef81``, and the units added since, were checked on the RTL of commit
``140c00e`` with the port constraints of that commit. ``job_engine`` and
``rf_place`` were checked again on the RTL and constraints of commit
``e7ff5c4``, with the synthesis netlist of their layout runs
(``build/syn/pnr-<unit>``, which ``make gate-reset-units`` takes when it
exists). The rows at
``ddfef81`` were made with the constraints of that time, and the RTL of those
units has not changed since. The merge builds were made with
``SIM_MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"``, which shortens
the C++ compile of the whole block to a few minutes, and ``merge_7runs`` then
runs in seconds. Every merge run passes in the cycle count that ``make
gate-merge-rtl GATE_ASAP7=1`` gives on the RTL of the same commit, 6,231
cycles at ``ddfef81`` and 6,241 at ``140c00e``. The input changes are those
of the busiest netlist instance, counted in clock cycles. The case is short,
so units whose inputs change in fewer than 100 cycles (``ckpt_lane``,
``ckpt_queue``, ``rf_gab`` and ``key_norm``) are exercised only lightly.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Reset from X
     - Merge test
     - Make targets
   * - ``ckpt_lane``
     - ``ddfef81``
     - fails, ``corrected`` and ``uncorrectable`` unknown in cycles 16 to 80
     - passes, 32 instances, inputs changed in up to 75 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``csr``
     - ``140c00e``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``read_ar``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 2,676 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``read_timer``
     - ``ddfef81``
     - passes
     - not run, unpacked array ports
     - ``gate-reset-units``
   * - ``read_ids``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 6,122 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``read_report``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 6,119 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``read_issue``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 219 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``stall_predictor``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 473 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``job_engine``
     - ``e7ff5c4``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``tree_cell_1``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 389 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_cell_8``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 569 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``staging_half``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 459 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``ckpt_queue``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 84 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``out_fifo``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 134 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``rf_gab``
     - ``ddfef81``
     - fails, ``rd_corr`` and ``rd_uncorr`` unknown in cycles 16 to 80
     - passes, 1 instance, inputs changed in up to 70 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``out_write_mgr``
     - ``140c00e``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``key_norm``
     - ``ddfef81``
     - passes
     - passes, 2 instances, inputs changed in up to 67 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_cell_2``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 417 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_cell_3``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 408 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_cell_4``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 453 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_cell_5``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 511 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_cell_6``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 607 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_cell_7``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 630 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``read_tag_state``
     - ``ddfef81``
     - fails, ``done_orphan`` unknown in cycle 16
     - passes, 1 instance, inputs changed in up to 389 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_leaf_src``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 630 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``out_integrity_in``
     - ``ddfef81``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``read_sums_acc``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 150 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``staging_pay_bank``
     - ``ddfef81``
     - passes
     - passes, 8 instances, inputs changed in up to 203 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``out_asm``
     - ``ddfef81``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``tree_store_1``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 345 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_store_2``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``tree_store_5``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``tree_store_6``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``tree_store_7``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``rf_sort_net_c``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``rf_sort_net_a``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``rf_sort_net_b``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``rf_sort_net_d``
     - ``ddfef81``
     - passes
     - not run
     - ``gate-reset-units``
   * - ``read_tag_fields``
     - ``ddfef81``
     - fails, ``sweep_open`` unknown in cycle 16
     - not run, unpacked array ports
     - ``gate-reset-units``
   * - ``read_tag_chain``
     - ``ddfef81``
     - passes
     - passes, 1 instance, inputs changed in up to 215 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``read_route``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 271 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``ckpt_ctrl``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 122 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``read_commit``
     - ``140c00e``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``read_ctrl``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 129 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``staging_admit``
     - ``140c00e``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``staging_pool``
     - ``140c00e``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``staging_raise``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 199 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``staging_forecast_core``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 247 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``staging_forecast_win``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 144 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``rf_fetch``
     - ``140c00e``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``rf_place``
     - ``e7ff5c4``
     - passes
     - not run, wrapper top
     - ``gate-reset-units``
   * - ``tree_ctrl``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 612 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``tree_report``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 533 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``out_integrity_out``
     - ``140c00e``
     - passes
     - passes, 1 instance, inputs changed in up to 186 cycles
     - ``gate-reset-units``, ``gate-merge-units``
   * - ``staging_forecast_cmp_low``
     - ``140c00e``
     - not run, data alone
     - passes, 1 instance, inputs changed in up to 23 cycles
     - ``gate-merge-units``
   * - ``staging_forecast_cmp_high``
     - ``140c00e``
     - not run, data alone
     - passes, 1 instance, inputs changed in up to 23 cycles
     - ``gate-merge-units``

The reset check was not run on ``read_sums_0`` to ``read_sums_3``,
``staging_keys``, ``tree_store_3_bank``, ``tree_store_4_bank``,
``staging_forecast_cmp_low`` and ``staging_forecast_cmp_high``, whose outputs
are data alone. At ``ddfef81`` the merge test was not run, for lack of time,
on the units marked so in the table and on the first seven of those units.
The units with a wrapper as their top cannot take part in it, and neither can
``read_timer`` and ``read_tag_fields``, whose RTL modules have unpacked array
ports (``sweep_id [2]`` in ``ibs_read_timer``), which the adapter cannot
connect by name to the vectors of the netlist. The Verilator builds of both
units stop on that connection. The inputs of the two forecast compare halves
change in only 23 cycles of ``merge_7runs``, so their merge runs say little.
The checks of the whole netlist (``make gate-reset`` and ``make gate-merge``)
were not tried again.

The naming rule would take the register outputs of the ``job_engine``
wrapper (``ckpt_info``, ``status_fold`` and ``event_fold``) as data, so
``mk/gate.mk`` names them as control outputs, and the record beats and
``ckpt_cycles`` are checked while ``rec_valid`` and ``ckpt_cycles_valid``
are high. With these, 27 control outputs of that unit are known through 64
idle cycles (``make gate-reset-units GATE_UNITS=job_engine``).

The four failing units, all at ``ddfef81``, fall into two groups. In
``ckpt_lane`` and ``rf_gab`` the error flags of the read port come from RAM
words that have never been written, and they have no VALID of their own, so
they are unknown in every idle cycle. The parent must qualify them with its own read strobe, or the
flags must be reset. In ``read_tag_state`` and ``read_tag_fields``
one output is unknown at the end of reset, with the inputs already at zero,
and known one cycle later, which points to a register without reset that
samples an input. In the block that input comes from another unit, which
can hold it known during reset, so the unit check is stricter than the block
needs there.

The merge test catches a faulty netlist. At ``ddfef81`` a copy of the
``tree_cell_8`` netlist with the compare result of the cell tied to 0 failed
``merge_7runs`` with 38 errors, the first of them an ``EQ_TAIL`` mismatch in
cycle 6,282. The copy was made in ``build/plant`` by replacing the ``.a_lt_b(a_lt_b)`` output
connection of ``u_cmp`` with an open one and adding ``assign a_lt_b = 1'b0;``,
and it was run with::

   make gate-merge-units GATE_MERGE_UNITS=tree_cell_8 GATE_NETLIST_tree_cell_8=build/plant/tree_cell_8.v GATE_UNIT_DIR=build/gate_plant JOBS=2

Results
-------

Slack is the setup slack at the WC corner in picoseconds. Figures before
placement have no wire load and no buffering of high-fanout nets.

Full-size synthesis
~~~~~~~~~~~~~~~~~~~

The latest full-size run (``make synth JOBS=2``) is the fifth attempt at
closing timing in the RTL. It ran on the RTL and constraints of commit
``e7ff5c4``, shared the machine with a unit layout and test builds, took 53
minutes in Yosys with a peak of 5.1 GB and 5 minutes in OpenSTA, and holds
1,775,763 cells, 249,307 flip-flops and 3,327 macros. No endpoint fails at
the WC corner. The worst register path keeps 11.6 ps, from ``q_chan`` of the
level-12 cell through a buffer of 641.1 ps in the level-11 store, which also
carries the store's macro read address, to the wake match of the level-11
cell. The path is load-bound, so the margin depends on how placement buffers
that net. Earlier runs of this attempt on older RTL gave the same worst path.
The fourth attempt, on the RTL before the reset distribution and the
job engine, run former and write manager mends, failed on the same endpoint
by 20.6 ps, the third by 28.9 ps, the second by 574.6 ps over 295 endpoints
and the first by 10,673.9 ps.

The reset paths inside the units are cut at the 43 kept ``rst_n`` pins of
the units and their submodules, as ``syn/timing.tcl`` prints. The path from
the ``rst_n`` port to the port register of ``ibs_reset_fanout`` keeps
1,485.0 ps and the paths from it to the ten unit copies 2,038.9 ps. The net
from each copy to its unit's pin and the unit's own reset tree are timed in
the unit layouts, where ``rst_n`` is an input with the input delay of the
SDC. Port paths keep 375.0 ps or more.

.. list-table:: ``make synth``, ``LEVELS=12``, by unit
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Worst register path, ps
     - Failing endpoints
   * - ``u_staging``
     - 539,312
     - 51,494
     - 1,930
     - 43.9
     - 0
   * - ``u_read_sched``
     - 246,343
     - 29,533
     - 158
     - 235.9
     - 0
   * - ``u_run_former``
     - 165,151
     - 50,346
     - 31
     - 28.1
     - 0
   * - ``u_tree`` level 4
     - 133,035
     - 24,449
     - 0
     - 803.4
     - 0
   * - ``u_integrity``
     - 117,765
     - 13,043
     - 119
     - 51.2
     - 0
   * - ``u_tree`` levels 1 to 3
     - 167,527
     - 29,742
     - 0
     - 1,021.6 to 1,197.4
     - 0
   * - ``u_tree`` levels 5 to 10
     - 165,188
     - 16,939
     - 262
     - 575.4 to 803.9
     - 0
   * - ``u_tree`` level 11
     - 24,469
     - 1,892
     - 256
     - 11.6
     - 0
   * - ``u_tree`` level 12
     - 29,589
     - 3,079
     - 384
     - 40.7
     - 0
   * - ``u_tree`` links, control and glue
     - 5,782
     - 365
     - 0
     - 1,065.0 to 1,716.6
     - 0
   * - ``u_ckpt``
     - 67,689
     - 8,929
     - 112
     - 50.8
     - 0
   * - ``u_write_mgr``
     - 44,431
     - 7,508
     - 18
     - 361.8
     - 0
   * - ``u_job_engine``
     - 38,079
     - 5,572
     - 5
     - 702.5
     - 0
   * - ``u_out_asm``
     - 21,094
     - 4,763
     - 52
     - 184.1
     - 0
   * - ``u_csr``, ``u_reset`` and the top
     - 10,309
     - 1,653
     - 0
     - 1,614.7
     - 0

``make syn-units`` also counts the cells of the five largest units by kind.
In ``u_staging`` the forecast tree (23,010 flip-flops and 260 macros), the
payload banks (19,599 flip-flops and 240 macros) and the key slots (768
macros) dominate, and the normalizer holds 2,683 flip-flops. In
``u_read_sched`` the beat path holds 61,104 XOR gates, which are the CRC-64
sums of the four beat lanes, and the burst tags 11,800 flip-flops. In
``u_run_former`` the sorting network holds 44,054 of the 50,346 flip-flops, its
pipeline registers of ten layers of 16 keys. Level 4 of the tree is nearly all
its store (22,984 flip-flops), whose 16-word banks stay in flip-flops. In
``u_integrity`` the normalizer and the CRC trees of the three entry sizes
(21,980 XOR gates) dominate.

Unit syntheses
~~~~~~~~~~~~~~

Every run below was made at ``LEVELS=12`` with ``JOBS=2`` on a shared
machine. The tree-level and run former tops launch every input from a
register, so their paths start at a flip-flop as in the whole block.

.. list-table:: Unit syntheses before placement, slack in ps
   :header-rows: 1

   * - Unit
     - Cells, flip-flops, macros
     - Worst register path before the change
     - Worst register path after it
     - Command
   * - Tree level 5
     - 21,398, 2,160, 32
     - -772.4 (42 failing endpoints), push channel of the cell below through the wake compare to every bank address
     - 191.0
     - ``make synth SYN_TOP=ibs_tree_level_syn SYN_PARAMS="LEVELS 12 LEVEL 5" SYN_EXTRA=dv/unit/tree/ibs_tree_level_syn.sv JOBS=2``
   * - Tree level 8, with the stall predictor
     - 43,059, 5,710, 12
     - -374.6 (14), predictor queue through 51 cells to the store's snapshot count
     - 629.8
     - same with ``LEVEL 8``
   * - Tree level 11
     - 25,275, 2,110, 256
     - -305.7 (656), push channel of the cell below through admission to a bank tile's read address
     - 41.3, store pop table read through the pop to the pop table write data (1,152.1 ps gate). 57.9 before the toggle tables moved onto macros.
     - same with ``LEVEL 11``
   * - Tree level 12
     - 30,083, 3,180, 384
     - -762.3 (570), request queue read pointer through the admission and the loaded item channel to ``wake_flight``, with the toggle tables on macros
     - 65.1, with the leaf arrival registers and item channel copies (pending-pop match through the winner select to ``leaf_pop_pos``)
     - same with ``LEVEL 12``
   * - Run former
     - 165,902, 51,424, 31
     - 812.6, with every ``rf.key_run`` bit on 24 macro address pins
     - 801.1, with the buffer write registered in its tiles
     - ``make synth SYN_TOP=ibs_runform_syn SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/runform/ibs_runform_syn.sv JOBS=2``
   * - Read scheduler
     - 246,418, 29,530, 158
     - not run on the RTL before the change
     - 449.6, with the commit and retry queues read over two stages
     - ``make synth SYN_TOP=ibs_read_sched_flat SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/read/ibs_read_sched_flat.sv JOBS=2``

The run former unit does not reproduce the full-size failure, because in the
block the same staging register also drives the staging's own last-key
table. The tree-level wrapper leaves the refill outputs of the leaf open, as
``ibs_tree`` does, so the level-12 port path to ``ref_next_chan`` (-576.1 ps
in the earlier run) no longer appears. Its worst port path has 689.6 ps.

Layouts
~~~~~~~

Each layout below was read with ``make pnr-report PNR_UNITS=<unit>``. Slack
is given at WC and BC in picoseconds after the furthest stage. The first
table holds the runs on the current RTL and constraints. Unless a row says
otherwise, they ran with ``JOBS=2`` under ``nice``, two at a time, beside
test builds of other work on the same machine.

.. list-table:: Unit layouts of the 256-way build on the current RTL and constraints
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Furthest stage
     - Setup slack
     - Hold slack
     - Result
   * - ``tree_ctrl``
     - 143
     - final report
     - 558.7, 714.3
     - 62.2, 7.5
     - every release criterion met, all 304 nets routed, no DRC violation, every port constrained. 16 minutes, 1.1 GB.
   * - ``ckpt_lane``
     - 3,756
     - final report
     - 863.2, 1,204.2
     - 78.1, 12.9
     - every release criterion met, all 4,180 nets routed, no DRC violation, every port constrained. 53 minutes, 2.1 GB.
   * - ``rf_fetch``
     - 2,374
     - final report
     - 114.2, 503.8
     - 70.3, 8.3
     - every release criterion met, all 2,795 nets routed, no DRC violation, every port constrained. The worst WC path is the input-to-output path from ``tiles_out`` through the issue decision to ``alloc_valid``, launched 125.1 ps after the clock edge by the reference flip-flop. 33 minutes, 1.8 GB.
   * - ``rf_place``
     - 7,648
     - final report
     - 873.0, 1,213.7
     - 47.6, 9.8
     - every release criterion met, all 12,696 nets routed, no DRC violation, every port constrained, on the RTL of commit ``e7ff5c4``. Laid out at ``CORE_UTILIZATION=12`` (``syn/units.mk``) for its 3,056 ports. 37 minutes, 6.1 GB.
   * - ``read_ctrl``
     - 9,813 with 8 ``fakeregfile_64x64``
     - final report
     - 117.9, 506.3
     - 69.8, 1.8
     - every release criterion met, all 13,412 nets routed, no DRC violation, every port constrained. Laid out at ``CORE_UTILIZATION=20`` (``syn/units.mk``). The port path from ``beat_slot`` to the error outputs, which misses by 82.2 ps in the unit synthesis before placement, meets setup once repair has buffered it. 50 minutes, 6.4 GB. The first attempt at 30 % stopped in global routing on congestion (``GRT-0116``, 451 overflows), and the second was stopped in detailed routing when the shell that ran it ended.
   * - ``tree_cell_8``
     - 15,625
     - global routing
     - 176.9, 528.1 after global routing
     - 72.8, 10.2 after global routing
     - not signed off after two attempts on these constraints. The first was stopped at 90 % of the first detailed routing iteration, with 787 violations left, when the shell that ran it ended. The second stopped in clock tree synthesis when the disk of the machine filled. The unit met every release criterion with the earlier port constraints. The miss is listed as a known issue.
   * - ``tree_cell_5``
     - 11,583
     - final report
     - 272.3, 558.5
     - 68.3, 5.4
     - every release criterion met, all 13,261 nets routed, no DRC violation, every port constrained. 25 minutes, 4.8 GB.
   * - ``csr``
     - 9,676
     - final report
     - 866.9, 1,207.8
     - 67.8, 7.7
     - every release criterion met, all 10,003 nets routed, no DRC violation, every port constrained. 24 minutes, 4.0 GB.
   * - ``read_ar``
     - 3,154
     - final report
     - 461.1, 662.6
     - 77.0, 9.0
     - every release criterion met, all 3,641 nets routed, no DRC violation, every port constrained. 9 minutes.
   * - ``read_route``
     - 34,696
     - detailed routing
     - 25.7, 434.1 after global routing
     - 71.7, 10.0 after global routing
     - not signed off after two attempts. The first was stopped at 50 % of the first detailed routing iteration, with 1,250 violations left and 11.7 GB in use, to give the CI run the machine. The second took detailed routing up again from the same global routing (same RTL and flow). Its first iteration left 7,181 violations and its second 2,003 at 90 %, where the kernel killed it at 15.0 GB, when a second layout had started beside it. The miss is listed as a known issue.
   * - ``out_write_mgr``
     - 44,305
     - detailed routing
     - 221.9, 566.9 after global routing
     - 57.5, 10.6 after global routing
     - not signed off after two attempts. The second, on the RTL with the run and offset of each burst, reached detailed routing after 44 minutes. Its first iteration left 9,961 violations at 16.6 GB (peak 17.3 GB), and it was stopped at 20 % of the second iteration to give the CI run the machine. The first attempt, on the RTL before that change, was stopped at 10 % of the first iteration for the same reason. The miss is listed as a known issue.
   * - ``job_engine``
     - 38,654 with 5 macros
     - final report
     - 95.9, 534.9
     - 32.3, 2.9
     - every release criterion met, all 58,334 nets routed, no DRC violation, every port constrained, on the RTL of commit ``e7ff5c4``. One whole ``make pnr PNR_UNITS=job_engine`` with the unit's settings of ``syn/units.mk`` (``CORE_UTILIZATION=20``, ``PLACE_DENSITY=0.45``, the macro row of ``syn/job_engine_macros.tcl`` and ``HOLD_SLACK_MARGIN=40``), run with ``JOBS=6``, 1 hour 20 minutes. Clock tree synthesis and global routing inserted 5,363 hold buffers. Detailed routing took 34 minutes and peaked at 22.4 GB, so the unit needs the machine to itself. Earlier attempts on older RTL stopped in global routing on congestion, with the macros placed by the flow in a corner, which ``syn/job_engine_macros.tcl`` replaced by a row across the core.

The second table holds the runs on the same unit RTL with the earlier port
constraints, which referred the inputs to a virtual clock with a fixed
source latency of 280 ps and the outputs to ``core_clk``. Once the tree was
propagated, a path from an input to an output kept only 558.8 ps of the
838.8 ps budget, and the hold margins at the ports did not follow the
corner. These runs shared the machine with a full-size synthesis, a second
layout and test builds, and ran with ``JOBS=3``.

.. list-table:: Unit layouts of the 256-way build with the earlier port constraints
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Furthest stage
     - Setup slack
     - Hold slack
     - Result
   * - ``tree_cell_8``
     - 15,625
     - final report
     - 34.6, 275.3
     - 69.1, 4.2
     - every release criterion met, all 16,937 nets routed, no DRC violation, every port constrained
   * - ``ckpt_queue``
     - 18,222 with 48 macros
     - global routing
     - none
     - none
     - global routing stopped on congestion (``GRT-0116``). The unit needs a lower placement density or a larger core.
   * - ``out_fifo``
     - 16,699
     - detailed routing
     - none
     - none
     - killed by the kernel at 7.6 GB in detailed routing while other jobs shared the machine
   * - ``out_integrity_in``
     - 11,223
     - detailed routing
     - 654.8, 978.4 after global routing
     - 61.2, 8.4 after global routing
     - killed by the kernel at 7.3 GB at 70% of the first detailed routing iteration, 409 violations left

The third table holds the runs on older RTL, before the tree's registered
channel copies and leaf registers, the macro mapping of deep memories and the
unit splits.

.. list-table:: Unit layouts of the 256-way build
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Furthest stage
     - Setup slack
     - Hold slack
     - Result
   * - ``rf_gab``
     - 8,032 with 24 ``fakeregfile_128x64``
     - final report
     - 374.7, 873.3
     - 82.5, 12.6
     - every release criterion met, all 14,704 nets routed, no DRC violation. Run on the RTL before the buffer registered its write.
   * - ``tree_cell_1``
     - 8,942
     - final report
     - 25.9, 286.6
     - 73.1, 9.2
     - every release criterion met, all 10,770 nets routed, no DRC violation, every port constrained. 29 minutes, 4.7 GB. The first run, before the 10 ps hold margin, missed hold at BC by 0.3 ps on 2 endpoints after detailed routing, which the flow does not repair.
   * - ``tree_cell_2``
     - 8,783
     - final report
     - 32.2, 296.4
     - 49.4, -0.7
     - all 10,614 nets routed, no DRC violation, every port constrained. Misses only hold at BC, by 0.7 ps on 1 endpoint, as ``tree_cell_1``. Run before the 10 ps hold margin. 31 minutes, 7.3 GB.
   * - ``tree_cell_3``
     - 9,130
     - final report
     - 28.5, 268.1
     - 61.2, 6.2
     - every release criterion met, all 10,972 nets routed, no DRC violation, every port constrained. 28 minutes, 4.8 GB.
   * - ``tree_store_1``
     - 36,284
     - global routing
     - 171.7, 350.9
     - 79.0, 11.6
     - detailed routing was killed by the kernel's out-of-memory killer at 14.7 GB after 60 minutes, with 2,655 violations left at 90% of its first iteration, while ``tree_store_2`` was routed and the CI run went on beside it. ``tree_store_2`` (the same size) was stopped in detailed routing.
   * - ``staging_keys``
     - 20,191 with 48 ``fakeregfile_128x64``
     - clock tree synthesis
     - 494.4, 971.1 after detailed placement
     - -1.6, -51.6 after detailed placement
     - The first run stopped in detailed placement on 17 repeaters on top of macros (``DPL-0036``). The second stopped in clock tree synthesis on 5 clock buffers for the same reason, because that stage placed them with the default displacement. With the displacement hook, hold repair then found 3,985 endpoints failing by up to 200.8 ps at BC at the macro write pins, because the macro clock arrives 134 ps after the register clock, and stopped at its buffer limit. Without the limit it cleared them with 21,925 buffers, but the detailed placement after it had not finished after 50 minutes and was stopped.
   * - ``key_norm``
     - 47,310
     - global routing
     - 771.0, 1,049.1
     - 51.1, 0.2
     - detailed routing had not finished after 31 minutes (9,467 violations left at 60% of its first iteration, 11.7 GB)
   * - ``read_sums`` (now split)
     - 70,946
     - global routing
     - 379.2, 828.6
     - 51.2, 0.1
     - detailed routing killed by the kernel at 18.0 GB. The unit is now laid out as ``read_sums_0`` to ``read_sums_3`` and ``read_sums_acc``.
   * - ``staging_pay`` (now split)
     - 157,384 with 288 macros
     - macro placement
     - none
     - none
     - stopped. The unit is now laid out as ``staging_pay_bank``.

The other units of ``syn/units.mk`` have not been laid out. A 32-bit,
16-deep ``ibs_fifo`` (``make pnr PNR_TOP=ibs_fifo PNR_PARAMS="WIDTH 32 DEPTH
16"``) was routed with 577.8 ps of setup slack at WC, 1.6 ps of hold slack at
BC, all 2,728 nets routed and no DRC violation.

Known limitations
-----------------

Full-size timing before placement is met with 11.6 ps on one load-bound
endpoint of tree level 11 (see Full-size synthesis), and the block has not
been placed whole. Levels 11 and 12 keep only 41.3 and 65.1 ps in their unit
runs, each through a gate of over 1,000 ps on a heavily loaded net.

Most layout units have not been laid out on the current RTL (see Layouts).
A small unit takes 30 to 80 minutes on a shared machine, and two layouts
beside a full-size synthesis exceed the machine's memory in detailed routing.
``staging_keys`` has not passed clock tree synthesis with its hold repair,
and ``ckpt_queue`` needs a lower density. The glue of the split units is
timed only by ``make synth``.

The gate-level checks run unit by unit (see Gate-level checks). The units
whose RTL has not changed since the older run were not checked again, and no
check has run on a netlist of the whole ``ibs_top``.

The checkpoint count tables take their write ports straight from the
checkpoint manager's multiplexer, with the ``+ 1`` of the committed count and
the SECDED encoder between the registers and the macro pins. The path has
1,001.7 ps of slack in the checkpoint run, so it was left in place.
Registering the write port would move every table write one cycle later,
after the point where a lookup that follows the sweep or the load may read
the same line.
