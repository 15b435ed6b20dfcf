# Random job soak at the top level

SOAK_GEN := $(MODEL_DIR)/gen_soak_cases.py
SOAK_LEVELS ?= 8
SOAK_SEEDS ?= 1 2 3 4
SOAK_DIR := $(BUILD)/soak

# Committed seeds, named soak_l<levels>_s<seed>
SOAK_CASES := $(patsubst $(CASES_DIR)/%/job.txt,%,$(wildcard $(CASES_DIR)/soak_l*_s*/job.txt))
SOAK_L8_TARGETS := $(addprefix test-top-,$(filter soak_l8_%,$(SOAK_CASES)))
SOAK_BENCH = $(if $(filter 8,$(SOAK_LEVELS)),$(TB_L8_OK),$(TB_OK))

TEST_TARGETS += test-model-soak

.PHONY: cases-soak test-model-soak soak-top $(SOAK_L8_TARGETS)

$(TB_OK): dv/tb/tb_soak.svh

# Run the committed LEVELS 8 seeds on the LEVELS 8 bench of mk/top_l8.mk
$(SOAK_L8_TARGETS): test-top-%: $(TB_L8_OK)
	@$(RESULT) $@ sh -c 'test -f $(TB_L8_OK) || { echo "FAIL $@: testbench build failed, see build-top-l8.log"; exit 1; }; \
	  $(TB_L8_DIR)/tb_top +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) +case=$(CASES_DIR)/$* \
	  || { echo "FAIL $@: simulation exited with an error"; exit 1; }'

# Write the committed seeds again
cases: cases-soak

cases-soak:
	$(PYTHON) $(SOAK_GEN) --out $(CASES_DIR) --committed

# Generate the committed seeds into the build folder and compare them with the tree
test-model-soak:
	@$(RESULT) test-model-soak sh -c 'rm -rf $(BUILD)/model/soak && \
	  $(PYTHON) $(SOAK_GEN) --out $(BUILD)/model/soak --committed && \
	  for name in $(SOAK_CASES); do for file in $$(cd $(CASES_DIR)/$$name && ls); do \
	    cmp -s $(CASES_DIR)/$$name/$$file $(BUILD)/model/soak/$$name/$$file \
	    || { echo "FAIL test-model-soak: $$name/$$file differs from a fresh run"; exit 1; }; done; done && \
	  echo "PASS test-model-soak"'

# Generate and run every seed of SOAK_SEEDS at SOAK_LEVELS, outside make test
soak-top: $(SOAK_BENCH)
	@mkdir -p $(SOAK_DIR)
	@for seed in $(SOAK_SEEDS); do \
	  name=soak_l$(SOAK_LEVELS)_s$$seed; \
	  $(PYTHON) $(SOAK_GEN) --out $(SOAK_DIR) --levels $(SOAK_LEVELS) --seed $$seed > /dev/null || exit 1; \
	  $(RESULT) $$name sh -c "$(dir $(SOAK_BENCH))tb_top +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +case=$(SOAK_DIR)/$$name || { echo \"FAIL $$name: simulation exited with an error\"; exit 1; }"; \
	done; \
	scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(foreach seed,$(SOAK_SEEDS),soak_l$(SOAK_LEVELS)_s$(seed))
