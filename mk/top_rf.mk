# Top-level run-formation and read-port cases

RF_GEN := $(MODEL_DIR)/gen_runform_cases.py
RF_DIR := $(BUILD)/cases-runform
RF_DONE := $(RF_DIR)/.generated
RF_LARGE_DONE := $(RF_DIR)/.generated-large
RF_CASES := rf_lengths rf_tile_edges rf_types_16b rf_types_32b rf_types_64b rf_equal_tile \
  rf_tile_ends rf_preempt_mid rf_preempt_boundary rf_preempt_table rf_slverr_x3 rf_stage_ecc2 \
  rf_two_pass rf_fill_stops rf_preempt_resumed rf_ckpt_bad rf_desc_align merge_disjoint \
  merge_few_keys

# Group assembly buffer faults planted by the testbench, fresh and resumed
RF_CASES += rf_gab_ecc2 rf_gab_ecc2_resumed
RF_CASE_TARGETS := $(addprefix test-top-,$(RF_CASES))

TEST_TARGETS += $(RF_CASE_TARGETS) test-top-rf-perf-64b test-top-rf-perf-16b test-model-runform

.PHONY: cases-runform cases-runform-large test-model-runform $(RF_CASE_TARGETS) \
  test-top-rf-perf-64b test-top-rf-perf-16b

cases-runform: $(RF_DONE)

cases-runform-large: $(RF_LARGE_DONE)

$(RF_DONE): $(MODEL_SRCS)
	@mkdir -p $(RF_DIR)
	$(PYTHON) $(RF_GEN) --out $(RF_DIR)
	@touch $@

$(RF_LARGE_DONE): $(MODEL_SRCS)
	@mkdir -p $(RF_DIR)
	$(PYTHON) $(RF_GEN) --large --out $(RF_DIR)
	@touch $@

$(RF_CASE_TARGETS): test-top-%: $(RF_DONE) $(TB_OK)
	$(call tb_case,$@,$(RF_DIR)/$*,)

test-top-rf-perf-64b: $(RF_LARGE_DONE) $(TB_OK)
	$(call tb_case,$@,$(RF_DIR)/rf_perf_64b,)

test-top-rf-perf-16b: $(RF_LARGE_DONE) $(TB_OK)
	$(call tb_case,$@,$(RF_DIR)/rf_perf_16b,)

test-model-runform: $(RF_DONE) $(RF_LARGE_DONE)
	@$(RESULT) test-model-runform $(PYTHON) $(MODEL_DIR)/check_runform_cases.py \
	  $(addprefix $(RF_DIR)/,$(RF_CASES) rf_perf_64b rf_perf_16b)
