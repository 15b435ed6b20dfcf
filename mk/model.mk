# Transaction-level model and generated cases

TEST_TARGETS += test-model

MODEL_DIR := dv/model
MODEL_SRCS := $(wildcard $(MODEL_DIR)/*.py)
CASES_DIR := dv/tests/cases
LARGE_DIR := $(BUILD)/cases
LARGE_DONE := $(LARGE_DIR)/.generated
PERF_64B_CASE := $(LARGE_DIR)/perf_4096x64b
PERF_16B_CASE := $(LARGE_DIR)/perf_4096x16b

.PHONY: cases cases-large test-model

cases:
	$(PYTHON) $(MODEL_DIR)/gen_keynorm.py --out $(CASES_DIR)/keynorm/vectors.txt
	$(PYTHON) $(MODEL_DIR)/gen_cases.py --out $(CASES_DIR)

cases-large: $(LARGE_DONE)

$(LARGE_DONE): $(MODEL_SRCS)
	@mkdir -p $(LARGE_DIR)
	$(PYTHON) $(MODEL_DIR)/gen_cases.py --large --out $(LARGE_DIR)
	@touch $@

test-model: cases-large
	@$(RESULT) test-model sh -c '$(PYTHON) $(MODEL_DIR)/selftest.py && \
	  $(PYTHON) $(MODEL_DIR)/check_cases.py --cases $(CASES_DIR) --build $(BUILD)/model \
	  --large $(LARGE_DIR)'
