# Run-formation resumes whose own checkpoint write fails apart from the loaded one

RESUME_OWN_RF_GEN := $(MODEL_DIR)/gen_resume_own_rf_cases.py
RESUME_OWN_RF_CASES := $(patsubst $(CASES_DIR)/%/job.txt,%,$(wildcard $(CASES_DIR)/resume_own_rf_*/job.txt))
RESUME_OWN_RF_L8 := $(filter-out %_l12,$(RESUME_OWN_RF_CASES))
RESUME_OWN_RF_L8_TARGETS := $(addprefix test-top-l8-,$(RESUME_OWN_RF_L8))

# The LEVELS 12 cases run on the usual bench, so only the LEVELS 8 ones leave its targets
TEST_TARGETS := $(filter-out $(addprefix test-top-,$(RESUME_OWN_RF_L8)),$(TEST_TARGETS))
TEST_TARGETS += test-model-resume-own-rf $(RESUME_OWN_RF_L8_TARGETS)

.PHONY: cases-resume-own-rf test-model-resume-own-rf $(RESUME_OWN_RF_L8_TARGETS)

# Run one case on the LEVELS 8 bench of mk/top_l8.mk
$(RESUME_OWN_RF_L8_TARGETS): test-top-l8-%: $(TB_L8_OK)
	@$(RESULT) $@ sh -c 'test -f $(TB_L8_OK) || { echo "FAIL $@: testbench build failed, see build-top-l8.log"; exit 1; }; \
	  $(TB_L8_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +case=$(CASES_DIR)/$* +name=l8_$* \
	  || { echo "FAIL $@: simulation exited with an error"; exit 1; }'

# Write the committed cases again from the generator
cases: cases-resume-own-rf

cases-resume-own-rf:
	$(PYTHON) $(RESUME_OWN_RF_GEN) --out $(CASES_DIR)

# Regenerate into the build folder and compare with the committed files
test-model-resume-own-rf:
	@$(RESULT) test-model-resume-own-rf sh -c 'rm -rf $(BUILD)/model/resume-own-rf && \
	  $(PYTHON) $(RESUME_OWN_RF_GEN) --out $(BUILD)/model/resume-own-rf && \
	  for name in $(RESUME_OWN_RF_CASES); do for file in $$(cd $(CASES_DIR)/$$name && ls); do \
	    cmp -s $(CASES_DIR)/$$name/$$file $(BUILD)/model/resume-own-rf/$$name/$$file \
	    || { echo "FAIL test-model-resume-own-rf: $$name/$$file differs from a fresh run"; exit 1; }; done; done && \
	  test "$$(ls $(BUILD)/model/resume-own-rf | sort)" = "$$(echo $(RESUME_OWN_RF_CASES) | tr " " "\n" | sort)" \
	  || { echo "FAIL test-model-resume-own-rf: the generator and dv/tests/cases hold other cases"; exit 1; }; \
	  echo "PASS test-model-resume-own-rf"'
