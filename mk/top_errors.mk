# Top-level error and recovery cases

ERROR_GEN := $(MODEL_DIR)/gen_error_cases.py
ERROR_DIR := $(BUILD)/cases-errors
ERROR_DONE := $(ERROR_DIR)/.generated

ERROR_KINDS := pay_ecc key_ecc free_ecc fcst_parity tree_parity tree_table
ERROR_CASES := $(foreach kind,$(ERROR_KINDS),err_$(kind)_64b err_$(kind)_16b)
ERROR_TARGETS := $(addprefix test-top-,$(ERROR_CASES))

TEST_TARGETS += $(ERROR_TARGETS) test-model-errors
TEST_CASES += cases-errors

.PHONY: cases-errors test-top-errors test-model-errors $(ERROR_TARGETS)

# The free-line list and forecast cases hold 4,096 runs each, so they go into the build folder
cases-errors: $(ERROR_DONE)

$(ERROR_DONE): $(MODEL_SRCS)
	@mkdir -p $(ERROR_DIR)
	$(PYTHON) $(ERROR_GEN) --out $(ERROR_DIR)
	@touch $@

$(ERROR_TARGETS): test-top-%: $(ERROR_DONE) $(TB_OK)
	$(call tb_case,$@,$(ERROR_DIR)/$*,)

# Run the error cases one after another, since the large ones are full-size simulations
test-top-errors:
	@for target in $(ERROR_TARGETS); do $(MAKE) --no-print-directory $$target || true; done
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(ERROR_TARGETS)

# Cross-check every error case against NumPy's stable sort
test-model-errors: $(ERROR_DONE)
	@$(RESULT) test-model-errors sh -c 'for name in $(ERROR_CASES); do \
	  test -f $(ERROR_DIR)/$$name/job.txt || { echo "FAIL test-model-errors: $$name is missing"; exit 1; }; done; \
	  $(PYTHON) $(MODEL_DIR)/cross_check.py $(addprefix $(ERROR_DIR)/,$(ERROR_CASES)) \
	  && echo "PASS test-model-errors"'
