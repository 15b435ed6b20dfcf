# Transaction-level model and generated cases

TEST_TARGETS += test-model

MODEL_DIR := dv/model
MODEL_SRCS := $(wildcard $(MODEL_DIR)/*.py)
CASES_DIR := dv/tests/cases
LARGE_DIR := $(BUILD)/cases
LARGE_DONE := $(LARGE_DIR)/.generated
PERF_64B_CASE := $(LARGE_DIR)/perf_4096x64b
PERF_16B_CASE := $(LARGE_DIR)/perf_4096x16b
FUTURE_DIR := $(BUILD)/cases-future
FUTURE_DONE := $(FUTURE_DIR)/.generated

.PHONY: cases cases-large cases-future test-model

cases:
	$(PYTHON) $(MODEL_DIR)/gen_keynorm.py --out $(CASES_DIR)/keynorm/vectors.txt
	$(PYTHON) $(MODEL_DIR)/gen_cases.py --out $(CASES_DIR)
	$(PYTHON) $(MODEL_DIR)/gen_ckpt.py --out $(CASES_DIR)

cases-large: $(LARGE_DONE)

$(LARGE_DONE): $(MODEL_SRCS)
	@mkdir -p $(LARGE_DIR)
	$(PYTHON) $(MODEL_DIR)/gen_cases.py --large --out $(LARGE_DIR)
	@touch $@

# Run-formation and resume cases stay out of dv/tests/cases until their units exist
cases-future: $(FUTURE_DONE)

$(FUTURE_DONE): $(MODEL_SRCS)
	@mkdir -p $(FUTURE_DIR)
	$(PYTHON) $(MODEL_DIR)/gen_cases.py --future --out $(FUTURE_DIR)
	@touch $@

test-model: cases-large cases-future
	@$(RESULT) test-model sh -c '$(PYTHON) $(MODEL_DIR)/selftest.py && \
	  $(PYTHON) $(MODEL_DIR)/check_cases.py --cases $(CASES_DIR) --build $(BUILD)/model \
	  --large $(LARGE_DIR) --future $(FUTURE_DIR) --pool $(BUILD)/cases-pool'
