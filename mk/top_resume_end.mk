# Resumes that end near their check and their start

RESUME_END_GEN := $(MODEL_DIR)/gen_resume_end_cases.py
RESUME_END_CASES := $(patsubst $(CASES_DIR)/%/job.txt,%,$(wildcard $(CASES_DIR)/resume_end_*/job.txt))
RESUME_END_L8_TARGETS := $(addprefix test-top-l8-,$(RESUME_END_CASES))
RESUME_END_PROBE_DIR := $(BUILD)/resume-end-probe
PROBE_JOBS ?= 2

# Run only these at LEVELS 12 as well. The run formation case is written for LEVELS 8.
RESUME_END_L12 := resume_end_l12

TEST_TARGETS := $(filter-out $(addprefix test-top-,$(filter-out $(RESUME_END_L12),$(RESUME_END_CASES))), \
  $(TEST_TARGETS))
TEST_TARGETS += test-model-resume-end $(RESUME_END_L8_TARGETS)

.PHONY: cases-resume-end test-model-resume-end probe-resume-end $(RESUME_END_L8_TARGETS)

$(TB_OK) $(TB_L8_OK): dv/tb/tb_job_rules.svh

# Run one case on the LEVELS 8 bench of mk/top_l8.mk
$(RESUME_END_L8_TARGETS): test-top-l8-%: $(TB_L8_OK)
	@$(RESULT) $@ sh -c 'test -f $(TB_L8_OK) || { echo "FAIL $@: testbench build failed, see build-top-l8.log"; exit 1; }; \
	  $(TB_L8_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +case=$(CASES_DIR)/$* +name=l8_$* \
	  || { echo "FAIL $@: simulation exited with an error"; exit 1; }'

# Write the committed cases again from the generator
cases-resume-end:
	$(PYTHON) $(RESUME_END_GEN) --out $(CASES_DIR)

# Regenerate into the build folder, compare with the committed files and cross-check the merges
test-model-resume-end:
	@$(RESULT) test-model-resume-end sh -c 'rm -rf $(BUILD)/model/resume-end && \
	  $(PYTHON) $(RESUME_END_GEN) --out $(BUILD)/model/resume-end && \
	  for name in $(RESUME_END_CASES); do for file in $$(cd $(CASES_DIR)/$$name && ls); do \
	    cmp -s $(CASES_DIR)/$$name/$$file $(BUILD)/model/resume-end/$$name/$$file \
	    || { echo "FAIL test-model-resume-end: $$name/$$file differs from a fresh run"; exit 1; }; done; done && \
	  test "$$(ls $(BUILD)/model/resume-end | sort)" = "$$(echo $(RESUME_END_CASES) | tr " " "\n" | sort)" \
	  || { echo "FAIL test-model-resume-end: the generator and dv/tests/cases hold other cases"; exit 1; }; \
	  $(PYTHON) $(MODEL_DIR)/cross_check.py $(addprefix $(CASES_DIR)/,$(filter-out %_rf,$(RESUME_END_CASES))) \
	  && echo "PASS test-model-resume-end"'

# Write and run the whole probe on the LEVELS 8 bench, outside make test. Each
# case leaves its log beside it, and the summary lists every failing case.
probe-resume-end: $(TB_L8_OK)
	@rm -rf $(RESUME_END_PROBE_DIR) && mkdir -p $(RESUME_END_PROBE_DIR)
	@$(PYTHON) $(RESUME_END_GEN) --probe --out $(RESUME_END_PROBE_DIR)
	@ls -d $(RESUME_END_PROBE_DIR)/*/ | xargs -P $(PROBE_JOBS) -I{} sh -c \
	  '$(TB_L8_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +case={} > {}/run.log 2>&1; \
	   echo "$$(grep -E "^(PASS|FAIL)" {}/run.log || echo "FAIL {}: no verdict")"'
	@failed=$$(grep -L "^PASS" $(RESUME_END_PROBE_DIR)/*/run.log | wc -l); \
	  echo "== $$(ls -d $(RESUME_END_PROBE_DIR)/*/ | wc -l) probe cases, $$failed without PASS"; \
	  test $$failed -eq 0
