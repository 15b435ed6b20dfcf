# Resumes whose own checkpoint write is refused

RESUME_OWN_GEN := $(MODEL_DIR)/gen_resume_own_cases.py
RESUME_OWN_CASES := $(patsubst $(CASES_DIR)/%/job.txt,%,$(filter-out $(CASES_DIR)/resume_own_rf_%,\
  $(wildcard $(CASES_DIR)/resume_own_*/job.txt)) $(wildcard $(CASES_DIR)/resume_part_chunk_*/job.txt))
RESUME_OWN_L8 := $(filter-out %_l12,$(RESUME_OWN_CASES))
RESUME_OWN_L8_TARGETS := $(addprefix test-top-l8-,$(RESUME_OWN_L8))

# The _l8 cases hold LEVELS 8 area sizes and images, so they stay off the LEVELS 12 bench
TEST_TARGETS := $(filter-out $(addprefix test-top-,$(filter %_l8,$(RESUME_OWN_CASES))),$(TEST_TARGETS))
TEST_TARGETS += test-model-resume-own $(RESUME_OWN_L8_TARGETS)

# cross_check.py reads a starting checkpoint at LEVELS 12 only
RESUME_OWN_CROSS := $(filter-out resume_own_totals_l8 resume_part_chunk_l8,$(RESUME_OWN_CASES))

.PHONY: cases-resume-own test-model-resume-own $(RESUME_OWN_L8_TARGETS)

# Run one case on the LEVELS 8 bench of mk/top_l8.mk
$(RESUME_OWN_L8_TARGETS): test-top-l8-%: $(TB_L8_OK)
	@$(RESULT) $@ sh -c 'test -f $(TB_L8_OK) || { echo "FAIL $@: testbench build failed, see build-top-l8.log"; exit 1; }; \
	  $(TB_L8_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +case=$(CASES_DIR)/$* +name=l8_$* \
	  || { echo "FAIL $@: simulation exited with an error"; exit 1; }'

# Write the committed cases again from the generator
cases-resume-own:
	$(PYTHON) $(RESUME_OWN_GEN) --out $(CASES_DIR)

# Regenerate into the build folder, compare with the committed files and cross-check the merges
test-model-resume-own:
	@$(RESULT) test-model-resume-own sh -c 'rm -rf $(BUILD)/model/resume-own && \
	  $(PYTHON) $(RESUME_OWN_GEN) --out $(BUILD)/model/resume-own && \
	  for name in $(RESUME_OWN_CASES); do for file in $$(cd $(CASES_DIR)/$$name && ls); do \
	    cmp -s $(CASES_DIR)/$$name/$$file $(BUILD)/model/resume-own/$$name/$$file \
	    || { echo "FAIL test-model-resume-own: $$name/$$file differs from a fresh run"; exit 1; }; done; done && \
	  test "$$(ls $(BUILD)/model/resume-own | sort)" = "$$(echo $(RESUME_OWN_CASES) | tr " " "\n" | sort)" \
	  || { echo "FAIL test-model-resume-own: the generator and dv/tests/cases hold other cases"; exit 1; }; \
	  $(PYTHON) $(MODEL_DIR)/cross_check.py $(addprefix $(CASES_DIR)/,$(RESUME_OWN_CROSS)) \
	  && echo "PASS test-model-resume-own"'
