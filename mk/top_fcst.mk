# Forecast request order cases

FCST_GEN := $(MODEL_DIR)/gen_fcst_cases.py
FCST_DIR := $(BUILD)/cases-fcst
FCST_DONE := $(FCST_DIR)/.generated

FCST_CASES := fcst_random_200 fcst_random_64 fcst_equal_64b fcst_presorted_64b fcst_lone_64b fcst_lone_16b \
  fcst_slverr_x1 fcst_slverr_x2
FCST_CASES += $(foreach kind,abort preempt reset,fcst_$(kind)_fill fcst_$(kind)_steady)
FCST_CASES += fcst_node_parity
FCST_TARGETS := $(addprefix test-top-,$(FCST_CASES))

TEST_TARGETS += $(FCST_TARGETS) test-model-fcst
TEST_CASES += cases-fcst

# Rebuild the bench when the forecast checks change
$(TB_OK): dv/tb/tb_fcst.svh

# Plant forecast node faults only in a staging that has the forecast tree and its raise unit
TB_FCST_PLANT ?= $(if $(wildcard rtl/staging/ibs_staging_raise.sv),1,0)
TB_DEFINES += $(if $(filter 1,$(TB_FCST_PLANT)),+define+TB_FCST_PLANT)

.PHONY: cases-fcst test-fcst test-model-fcst $(FCST_TARGETS)

# Every case holds 64 to 4,096 runs of 64-byte entries, so they go into the build folder
cases-fcst: $(FCST_DONE)

$(FCST_DONE): $(MODEL_SRCS)
	@mkdir -p $(FCST_DIR)
	$(PYTHON) $(FCST_GEN) --out $(FCST_DIR)
	@touch $@

$(FCST_TARGETS): test-top-%: $(FCST_DONE) $(TB_OK)
	$(call tb_case,$@,$(FCST_DIR)/$*,)

# Run the forecast cases one after another, since each one is a full-size simulation
test-fcst:
	@for target in $(FCST_TARGETS); do $(MAKE) --no-print-directory $$target || true; done
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(FCST_TARGETS)

# Cross-check every forecast case against NumPy's stable sort
test-model-fcst: $(FCST_DONE)
	@$(RESULT) test-model-fcst sh -c 'for name in $(FCST_CASES); do \
	  test -f $(FCST_DIR)/$$name/job.txt || { echo "FAIL test-model-fcst: $$name is missing"; exit 1; }; done; \
	  $(PYTHON) $(MODEL_DIR)/cross_check.py $(addprefix $(FCST_DIR)/,$(FCST_CASES)) \
	  && echo "PASS test-model-fcst"'

# Trace a drain case and give the round trip of a run drained alone stage by stage. The case's
# own rate verdict belongs to its test-top target, so only the trace analysis decides here.
FCST_TRACE_TARGETS := trace-top-fcst_equal_64b trace-top-fcst_presorted_64b

.PHONY: $(FCST_TRACE_TARGETS)

$(FCST_TRACE_TARGETS): trace-top-%: $(FCST_DONE) $(TB_OK)
	@mkdir -p $(TRACE_DIR)
	@rm -f $(TRACE_DIR)/$*.trace
	-@$(RESULT) $@-sim sh -c '$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
	  +case=$(FCST_DIR)/$* +idle_trace=$(abspath $(TRACE_DIR))/$*.trace'
	@$(RESULT) $@ sh -c '$(PYTHON) $(MODEL_DIR)/drain_trace.py $(TRACE_DIR)/$*.trace'; status=$$?; \
	  grep -h '^drain trace\|^MEASURE' $(BUILD)/results/$@.log; exit $$status
