# Idle budget of short run formations at LEVELS 12

RF_BUDGET_GEN := $(MODEL_DIR)/gen_rf_budget_cases.py
RF_BUDGET_CASES := $(patsubst $(CASES_DIR)/%/job.txt,%,$(wildcard $(CASES_DIR)/rf_budget_*/job.txt))
RF_BUDGET_PROBE_DIR := $(BUILD)/rf-budget-probe
RF_BUDGET_PROBE_JOBS ?= 2

TEST_TARGETS += test-model-rf-budget

.PHONY: cases-rf-budget test-model-rf-budget probe-rf-budget

$(TB_OK): dv/tb/tb_idle_budget.svh

# Write the committed cases again
cases: cases-rf-budget

cases-rf-budget:
	$(PYTHON) $(RF_BUDGET_GEN) --out $(CASES_DIR)

# Regenerate into the build folder and compare with the committed files
test-model-rf-budget:
	@$(RESULT) test-model-rf-budget sh -c 'rm -rf $(BUILD)/model/rf-budget && \
	  $(PYTHON) $(RF_BUDGET_GEN) --out $(BUILD)/model/rf-budget && \
	  test "$$(ls $(BUILD)/model/rf-budget | sort)" = "$$(echo $(RF_BUDGET_CASES) | tr " " "\n" | sort)" \
	  || { echo "FAIL test-model-rf-budget: the generator and dv/tests/cases hold other cases"; exit 1; }; \
	  for name in $(RF_BUDGET_CASES); do for file in job.txt mem.hex expect.hex; do \
	    cmp -s $(CASES_DIR)/$$name/$$file $(BUILD)/model/rf-budget/$$name/$$file \
	    || { echo "FAIL test-model-rf-budget: $$name/$$file differs from a fresh run"; exit 1; }; done; done \
	  && echo "PASS test-model-rf-budget"'

# Write and run the size and stop distance sweep on the LEVELS 12 bench, outside
# make test. Each case leaves its log beside it, and the summary gives the worst
# budget over every stopped job and fails on any case without PASS.
probe-rf-budget: $(TB_OK)
	@rm -rf $(RF_BUDGET_PROBE_DIR) && mkdir -p $(RF_BUDGET_PROBE_DIR)
	@$(PYTHON) $(RF_BUDGET_GEN) --probe --out $(RF_BUDGET_PROBE_DIR)
	@ls -d $(RF_BUDGET_PROBE_DIR)/*/ | xargs -P $(RF_BUDGET_PROBE_JOBS) -I{} sh -c \
	  '$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +case={} > {}/run.log 2>&1; \
	   echo "$$(grep -E "^(PASS|FAIL)" {}/run.log || echo "FAIL {}: no verdict")"'
	@measured=$$(cat $(RF_BUDGET_PROBE_DIR)/*/run.log | grep -c "^MEASURE .*_idle_budget_job"); \
	  worst=$$(cat $(RF_BUDGET_PROBE_DIR)/*/run.log | grep "^MEASURE .*_idle_budget_job" \
	    | sort -n -k3 | tail -n 1); \
	  failed=$$(grep -L "^PASS" $(RF_BUDGET_PROBE_DIR)/*/run.log | wc -l); \
	  echo "== $$(ls -d $(RF_BUDGET_PROBE_DIR)/*/ | wc -l) probe cases, $$measured stopped jobs measured, $$failed without PASS"; \
	  echo "== worst: $${worst:-none}"; \
	  test $$failed -eq 0 -a $$measured -gt 0
