# Layout units of the 256-way build

# Parameters are copied by hand from the LEVELS 8 instances, because the flow
# takes plain values. Units past about 50,000 cells are split into submodules.

# Control and checkpoint
PNR_UNITS += csr
csr_TOP := ibs_csr_lint
csr_PARAMS :=
csr_EXTRA := dv/unit/csr/ibs_csr_lint.sv

PNR_UNITS += job_engine
job_engine_TOP := ibs_job_lint
job_engine_PARAMS := LEVELS 8
job_engine_EXTRA := dv/unit/job/ibs_job_lint.sv

PNR_UNITS += ckpt
ckpt_TOP := ibs_ckpt_lint
ckpt_PARAMS := LEVELS 8
ckpt_EXTRA := dv/unit/ckpt/ibs_ckpt_lint.sv

# Read scheduler
PNR_UNITS += read_ids
read_ids_TOP := ibs_read_ids
read_ids_PARAMS := ID_COUNT 128

PNR_UNITS += read_tags
read_tags_TOP := ibs_read_tags
read_tags_PARAMS := LEVELS 8 TAGS 256

PNR_UNITS += read_issue
read_issue_TOP := ibs_read_issue
read_issue_PARAMS := LEVELS 8 AR_DEPTH 5

PNR_UNITS += read_ar
read_ar_TOP := ibs_read_ar
read_ar_PARAMS := AR_DEPTH 5

PNR_UNITS += read_sums
read_sums_TOP := ibs_read_sums
read_sums_PARAMS := TAGS 256

PNR_UNITS += read_timer
read_timer_TOP := ibs_read_timer
read_timer_PARAMS := ID_COUNT 128

PNR_UNITS += read_report
read_report_TOP := ibs_read_report
read_report_PARAMS := LEVELS 8

# Staging
PNR_UNITS += key_norm
key_norm_TOP := ibs_key_norm
key_norm_PARAMS := LANES 4 KEY_W 132

PNR_UNITS += staging_pay
staging_pay_TOP := ibs_staging_pay
staging_pay_PARAMS := LINES 4096

PNR_UNITS += staging_keys
staging_keys_TOP := ibs_staging_keys
staging_keys_PARAMS := LEVELS 8 KEY_W 132

PNR_UNITS += staging_half
staging_half_TOP := ibs_staging_half
staging_half_PARAMS := LEVELS 8

# Run former
PNR_UNITS += rf_sort_net
rf_sort_net_TOP := ibs_rf_sort_net
rf_sort_net_PARAMS := KEY_W 132 META_W 14 DATA_W 17

PNR_UNITS += rf_gab
rf_gab_TOP := ibs_rf_gab
rf_gab_PARAMS := KEY_W 132 GROUPS 64

# Merge tree, one cell and one store per level
TREE_CELL_PARAMS = LEVELS 8 LEVEL $(1) KEY_W 132 LOOK $(if $(filter 8,$(1)),2,3) \
  SRC_LAT $(if $(filter 8,$(1)),4,1) OWED_INIT $(if $(filter 1,$(1)),0,8) \
  OWED_W $(if $(filter 1,$(1)),16,4) REQ_DEPTH 8 CREDITS $(if $(filter 7,$(1)),16,8) TABLE_MAX 256

define tree_level
PNR_UNITS += tree_cell_$(1)
tree_cell_$(1)_TOP := ibs_tree_cell
tree_cell_$(1)_PARAMS := $(call TREE_CELL_PARAMS,$(1))
endef

define tree_store
PNR_UNITS += tree_store_$(1)
tree_store_$(1)_TOP := ibs_tree_store
tree_store_$(1)_PARAMS := LEVEL $(1) ENT_W 164 FIN_BIT 1 DEPTH 8 LOOK 3 TABLE_MAX 256
endef

$(foreach level,1 2 3 4 5 6 7 8,$(eval $(call tree_level,$(level))))
$(foreach level,1 2 3 4 5 6 7,$(eval $(call tree_store,$(level))))

PNR_UNITS += tree_leaf_src
tree_leaf_src_TOP := ibs_tree_leaf_src
tree_leaf_src_PARAMS := LEVELS 8 KEY_W 132

PNR_UNITS += stall_predictor
stall_predictor_TOP := ibs_stall_predictor
stall_predictor_PARAMS := CH_W 7 WINDOW 5 COVER 2 DEPTH 16 CREDITS 8

# Output path
PNR_UNITS += out
out_TOP := ibs_out_lint_top
out_PARAMS := LEVELS 8 KEY_W 132
out_EXTRA := dv/unit/out/ibs_out_lint_top.sv
