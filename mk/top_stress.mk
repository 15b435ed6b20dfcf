# Read-port and payload pool stress cases

STRESS_GEN := $(MODEL_DIR)/gen_stress_cases.py
STRESS_POOL_DIR := $(BUILD)/cases-stress
STRESS_POOL_DONE := $(STRESS_POOL_DIR)/.generated
STRESS_FRESH_DIR := $(BUILD)/model-stress

# The read cases are committed in dv/tests/cases, so mk/top.mk gives them their targets
STRESS_READ_CASES := $(foreach size,16b 64b,rd_ids_all_$(size) rd_interleave_$(size) \
  rd_fast_reuse_$(size) rd_retry_mid_$(size))
STRESS_READ_TARGETS := $(addprefix test-top-,$(STRESS_READ_CASES))

# Only 64-byte entries can take the admission count to the pool
STRESS_POOL_CASES := pool_limit_16b pool_limit_32b
STRESS_POOL_TARGETS := $(addprefix test-top-,$(STRESS_POOL_CASES))
POOL_LIMIT_TARGET := test-top-pool_limit_64b
POOL_LIMIT_POINT := flow_cg.pool_admission_limit.at_limit

TEST_TARGETS += $(STRESS_POOL_TARGETS) $(POOL_LIMIT_TARGET) test-model-stress
TEST_CASES += cases-stress

.PHONY: cases-stress test-stress test-model-stress $(STRESS_POOL_TARGETS) $(POOL_LIMIT_TARGET)

# The pool cases hold 4,096 runs each, so they are written into the build folder
cases-stress: $(STRESS_POOL_DONE)

$(STRESS_POOL_DONE): $(MODEL_SRCS)
	@mkdir -p $(STRESS_POOL_DIR)
	$(PYTHON) $(STRESS_GEN) --pool --out $(STRESS_POOL_DIR)
	@touch $@

$(STRESS_POOL_TARGETS): test-top-%: $(STRESS_POOL_DONE) $(TB_OK)
	$(call tb_case,$@,$(STRESS_POOL_DIR)/$*,)

# Run the case, then read the cover point from this run's own coverage file
$(POOL_LIMIT_TARGET): test-top-%: $(STRESS_POOL_DONE) $(TB_OK)
	@rm -f $(if $(COVERAGE_RUNS),$(COVERAGE_RUNS)/$@.*.dat)
	@$(RESULT) $@ sh -c 'test -f $(TB_OK) || { echo "FAIL $@: testbench build failed, see build-top.log"; exit 1; }; \
	  test -f $(STRESS_POOL_DIR)/$*/job.txt || { echo "FAIL $@: case $(STRESS_POOL_DIR)/$* is missing"; exit 1; }; \
	  $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +case=$(STRESS_POOL_DIR)/$* \
	  || { echo "FAIL $@: simulation exited with an error"; exit 1; }; \
	  $(PYTHON) scripts/cover_hit.py --runs "$(COVERAGE_RUNS)" --test $@ --point $(POOL_LIMIT_POINT)'

# Run the stress cases one after another, since the pool cases are full-size simulations
test-stress:
	@for target in $(STRESS_READ_TARGETS) $(STRESS_POOL_TARGETS) $(POOL_LIMIT_TARGET); do \
	  $(MAKE) --no-print-directory $$target || true; done
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(STRESS_READ_TARGETS) \
	  $(STRESS_POOL_TARGETS) $(POOL_LIMIT_TARGET)

# Regenerate the committed read cases, then cross-check every stress case against NumPy's stable sort
test-model-stress: $(STRESS_POOL_DONE)
	@$(RESULT) $@ sh -c 'rm -rf $(STRESS_FRESH_DIR) && $(PYTHON) $(STRESS_GEN) --out $(STRESS_FRESH_DIR) && \
	  for name in $(STRESS_READ_CASES); do for file in mem.hex expect.hex job.txt; do \
	  cmp -s $(CASES_DIR)/$$name/$$file $(STRESS_FRESH_DIR)/$$name/$$file \
	  || { echo "FAIL $@: $(CASES_DIR)/$$name/$$file differs from a fresh run of the generator"; exit 1; }; \
	  done; done; \
	  for name in $(STRESS_POOL_CASES) pool_limit_64b; do test -f $(STRESS_POOL_DIR)/$$name/job.txt \
	  || { echo "FAIL $@: $$name is missing"; exit 1; }; done; \
	  $(PYTHON) $(MODEL_DIR)/cross_check.py $(addprefix $(CASES_DIR)/,$(STRESS_READ_CASES)) \
	  $(addprefix $(STRESS_POOL_DIR)/,$(STRESS_POOL_CASES) pool_limit_64b) && echo "PASS $@"'
