# Layout units of the 256-way build

# Parameters are copied by hand from the LEVELS 8 instances, because the flow
# takes plain values. Units past about 50,000 cells are split into submodules.
# <unit>_FLOW passes flow variables of its own, such as a lower utilization for
# a unit with many ports.

# Control and checkpoint
PNR_UNITS += csr
csr_TOP := ibs_csr_lint
csr_PARAMS :=
csr_EXTRA := dv/unit/csr/ibs_csr_lint.sv

PNR_UNITS += job_engine
job_engine_TOP := ibs_job_lint
job_engine_PARAMS := LEVELS 8
job_engine_EXTRA := dv/unit/job/ibs_job_lint.sv
# 5,958 ports fill about 80 % of the die edge at 20 % utilization. Detailed
# routing of the macro row's clock net takes up to 30 ps of BC hold, so hold
# repair keeps a margin of 40 ps.
job_engine_FLOW := CORE_UTILIZATION=20 PLACE_DENSITY=0.45 HOLD_SLACK_MARGIN=40 \
  MACRO_PLACEMENT_TCL=$(abspath syn/job_engine_macros.tcl)

# The checkpoint manager is laid out as its commit queue, one lane of a count
# table, which stands for the 32 lanes of both tables, and the writer and table
# control. The output registers of the two tables are not laid out.
PNR_UNITS += ckpt_queue
ckpt_queue_TOP := ibs_ckpt_queue
ckpt_queue_PARAMS := LEVELS 8 LANES 16 OWED_W 10

PNR_UNITS += ckpt_lane
ckpt_lane_TOP := ibs_ckpt_lane
ckpt_lane_PARAMS := LINES 16 COUNT_W 32

PNR_UNITS += ckpt_ctrl
ckpt_ctrl_TOP := ibs_ckpt_ctrl
ckpt_ctrl_PARAMS := LEVELS 8 LANES 16 OWED_W 10

# Read scheduler
PNR_UNITS += read_ids
read_ids_TOP := ibs_read_ids
read_ids_PARAMS := ID_COUNT 128

# The burst tags are laid out as their allocation state and their two tables
PNR_UNITS += read_tag_state
read_tag_state_TOP := ibs_read_tag_state
read_tag_state_PARAMS := TAGS 256

PNR_UNITS += read_tag_chain
read_tag_chain_TOP := ibs_read_tag_chain
read_tag_chain_PARAMS := TAGS 256

PNR_UNITS += read_tag_fields
read_tag_fields_TOP := ibs_read_tag_fields
read_tag_fields_PARAMS := LEVELS 8 TAGS 256

PNR_UNITS += read_issue
read_issue_TOP := ibs_read_issue
read_issue_PARAMS := LEVELS 8 AR_DEPTH 5

PNR_UNITS += read_ar
read_ar_TOP := ibs_read_ar
read_ar_PARAMS := AR_DEPTH 5

# The sums are laid out as their four lane CRCs and the per-tag accumulator
define read_sums_lane
PNR_UNITS += read_sums_$(1)
read_sums_$(1)_TOP := ibs_read_sums_lane
read_sums_$(1)_PARAMS := LANE $(1)
endef

$(foreach lane,0 1 2 3,$(eval $(call read_sums_lane,$(lane))))

PNR_UNITS += read_sums_acc
read_sums_acc_TOP := ibs_read_sums_acc
read_sums_acc_PARAMS := TAGS 256

PNR_UNITS += read_timer
read_timer_TOP := ibs_read_timer
read_timer_PARAMS := ID_COUNT 128

PNR_UNITS += read_report
read_report_TOP := ibs_read_report
read_report_PARAMS := LEVELS 8

PNR_UNITS += read_commit
read_commit_TOP := ibs_read_commit_wrap
read_commit_PARAMS := LEVELS 8 TAGS 256 AR_DEPTH 5
read_commit_EXTRA := dv/unit/read/ibs_read_commit_wrap.sv

# The beat path of ibs_read_beats, beside its sums
PNR_UNITS += read_route
read_route_TOP := ibs_read_route
read_route_PARAMS := LEVELS 8 ID_COUNT 128

PNR_UNITS += read_ctrl
read_ctrl_TOP := ibs_read_ctrl
read_ctrl_PARAMS :=
read_ctrl_FLOW := CORE_UTILIZATION=20

# Staging
PNR_UNITS += key_norm
key_norm_TOP := ibs_key_norm
key_norm_PARAMS := LANES 4 KEY_W 132

# One bank stands for all eight, which share their parameters
PNR_UNITS += staging_pay_bank
staging_pay_bank_TOP := ibs_staging_pay_bank
staging_pay_bank_PARAMS := DEPTH 512 WQ_DEPTH 4

PNR_UNITS += staging_keys
staging_keys_TOP := ibs_staging_keys
staging_keys_PARAMS := LEVELS 8 KEY_W 132

PNR_UNITS += staging_half
staging_half_TOP := ibs_staging_half
staging_half_PARAMS := LEVELS 8

# LINES and E_LINES are the pool size and E that ibs_staging derives at LEVELS 8
PNR_UNITS += staging_admit
staging_admit_TOP := ibs_staging_admit_wrap
staging_admit_PARAMS := LEVELS 8 LINES 4096 E_LINES 2128 PICK_LAT 3
staging_admit_EXTRA := dv/unit/staging/ibs_staging_admit_wrap.sv

PNR_UNITS += staging_pool
staging_pool_TOP := ibs_staging_pool_syn
staging_pool_PARAMS := LINES 4096
staging_pool_EXTRA := dv/unit/staging/ibs_staging_pool_syn.sv

PNR_UNITS += staging_raise
staging_raise_TOP := ibs_staging_raise
staging_raise_PARAMS := LEVELS 8 KEY_W 132

# The forecast tree is laid out as its core, the two halves of the compare
# matrix of its group-root minimum and the winner
PNR_UNITS += staging_forecast_core
staging_forecast_core_TOP := ibs_staging_forecast_core
staging_forecast_core_PARAMS := LEVELS 8 KEY_W 132

PNR_UNITS += staging_forecast_cmp_low
staging_forecast_cmp_low_TOP := ibs_staging_forecast_cmp
staging_forecast_cmp_low_PARAMS := LEVELS 8 KEY_W 132 FIRST 0 COUNT 4

PNR_UNITS += staging_forecast_cmp_high
staging_forecast_cmp_high_TOP := ibs_staging_forecast_cmp
staging_forecast_cmp_high_PARAMS := LEVELS 8 KEY_W 132 FIRST 4 COUNT 12

PNR_UNITS += staging_forecast_win
staging_forecast_win_TOP := ibs_staging_forecast_win
staging_forecast_win_PARAMS := LEVELS 8

# Run former. The sorting network is laid out as its four layer groups.
PNR_UNITS += rf_sort_net_a
rf_sort_net_a_TOP := ibs_rf_sort_layers
rf_sort_net_a_PARAMS := KEY_W 132 FIRST 0 COUNT 2

PNR_UNITS += rf_sort_net_b
rf_sort_net_b_TOP := ibs_rf_sort_layers
rf_sort_net_b_PARAMS := KEY_W 132 FIRST 2 COUNT 3

PNR_UNITS += rf_sort_net_c
rf_sort_net_c_TOP := ibs_rf_sort_layers
rf_sort_net_c_PARAMS := KEY_W 132 FIRST 5 COUNT 2

PNR_UNITS += rf_sort_net_d
rf_sort_net_d_TOP := ibs_rf_sort_layers
rf_sort_net_d_PARAMS := KEY_W 132 FIRST 7 COUNT 3

PNR_UNITS += rf_gab
rf_gab_TOP := ibs_rf_gab
rf_gab_PARAMS := KEY_W 132 GROUPS 64

# The chunk loads and the leaf placement have interface ports, so they are laid
# out through wrappers with plain ports. TILE_W is 40 - LEVELS.
PNR_UNITS += rf_fetch
rf_fetch_TOP := ibs_rf_fetch_wrap
rf_fetch_PARAMS := LEVELS 8 GROUPS 64 TILE_W 32
rf_fetch_EXTRA := dv/unit/runform/ibs_rf_fetch_wrap.sv

PNR_UNITS += rf_place
rf_place_TOP := ibs_rf_place_wrap
rf_place_PARAMS := LEVELS 8 KEY_W 132
rf_place_EXTRA := dv/unit/runform/ibs_rf_place_wrap.sv
# 3,056 ports need a die edge of about 300 um, which 30 % utilization does not give
rf_place_FLOW := CORE_UTILIZATION=12

# Merge tree, one cell and one store per level
TREE_CELL_PARAMS = LEVELS 8 LEVEL $(1) KEY_W 132 LOOK $(if $(filter 8,$(1)),2,3) \
  SRC_LAT $(if $(filter 8,$(1)),4,1) OWED_INIT $(if $(filter 1,$(1)),0,8) \
  OWED_W $(if $(filter 1,$(1)),16,4) REQ_DEPTH 8 CREDITS $(if $(filter 7,$(1)),16,8) TABLE_MAX 256 \
  READ_COPIES $(call TREE_READ_COPIES,$(1))

# Channel copies as ibs_tree sets them at LEVELS 8: nine for the levels of 32
# inputs and more, four at the leaf, none of the push or wake copies
TREE_READ_COPIES = $(if $(filter 5 6 7,$(1)),9,$(if $(filter 8,$(1)),4,1))

define tree_level
PNR_UNITS += tree_cell_$(1)
tree_cell_$(1)_TOP := ibs_tree_cell
tree_cell_$(1)_PARAMS := $(call TREE_CELL_PARAMS,$(1))
endef

define tree_store
PNR_UNITS += tree_store_$(1)
tree_store_$(1)_TOP := ibs_tree_store
tree_store_$(1)_PARAMS := LEVEL $(1) ENT_W 164 FIN_BIT 1 DEPTH 8 LOOK 3 TABLE_MAX 256 READ_COPIES $(call TREE_READ_COPIES,$(1))
endef

$(foreach level,1 2 3 4 5 6 7 8,$(eval $(call tree_level,$(level))))
$(foreach level,1 2 5 6 7,$(eval $(call tree_store,$(level))))

# The stores of levels 3 and 4 keep their banks in flip-flops, because a bank
# is 8 or 16 words deep. One bank stands for the eight of its store.
PNR_UNITS += tree_store_3_bank
tree_store_3_bank_TOP := ibs_ram_1r1w
tree_store_3_bank_PARAMS := WIDTH 164 DEPTH 8

PNR_UNITS += tree_store_4_bank
tree_store_4_bank_TOP := ibs_ram_1r1w
tree_store_4_bank_PARAMS := WIDTH 164 DEPTH 16

PNR_UNITS += tree_leaf_src
tree_leaf_src_TOP := ibs_tree_leaf_src
tree_leaf_src_PARAMS := LEVELS 8 KEY_W 132 READ_COPIES 4

PNR_UNITS += stall_predictor
stall_predictor_TOP := ibs_stall_predictor
stall_predictor_PARAMS := CH_W 7 WINDOW 5 COVER 2 DEPTH 16 CREDITS 8

# The job control and the fault report hold the logic of ibs_tree outside its
# cells, stores, leaf source and predictor. The rest of ibs_tree is wiring.
PNR_UNITS += tree_ctrl
tree_ctrl_TOP := ibs_tree_ctrl
tree_ctrl_PARAMS := LEVELS 8

PNR_UNITS += tree_report
tree_report_TOP := ibs_tree_report
tree_report_PARAMS := LEVELS 8
# 982 ports, about as many pin sites as the die edge holds at 30 % utilization
tree_report_FLOW := CORE_UTILIZATION=15

# Output path. The integrity checker's normalizer is the key_norm unit.
PNR_UNITS += out_asm
out_asm_TOP := ibs_out_asm_wrap
out_asm_PARAMS := LEVELS 8 KEY_W 132
out_asm_EXTRA := dv/unit/out/ibs_out_asm_wrap.sv

PNR_UNITS += out_integrity_in
out_integrity_in_TOP := ibs_integrity_in_wrap
out_integrity_in_PARAMS := LEVELS 8 KEY_W 132
out_integrity_in_EXTRA := dv/unit/out/ibs_integrity_in_wrap.sv

# The line pipeline, checksums and output-order check of the integrity checker
PNR_UNITS += out_integrity_out
out_integrity_out_TOP := ibs_integrity_out
out_integrity_out_PARAMS := KEY_W 132 FIFO_DEPTH 16

# WIDTH is the width of the checker's line record
PNR_UNITS += out_fifo
out_fifo_TOP := ibs_out_ecc_fifo
out_fifo_PARAMS := WIDTH 947 DEPTH 16 GROUP_W 128

PNR_UNITS += out_write_mgr
out_write_mgr_TOP := ibs_write_mgr_wrap
out_write_mgr_PARAMS :=
out_write_mgr_EXTRA := dv/unit/out/ibs_write_mgr_wrap.sv
