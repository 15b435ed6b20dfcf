# Payload pool cases and the merge rate model

POOL_GEN := $(MODEL_DIR)/gen_pool_cases.py
POOL_DIR := $(BUILD)/cases-pool
POOL_DONE := $(POOL_DIR)/.generated
POOL_LARGE_DONE := $(LARGE_DIR)/.pool_generated
PERF_32B_CASE ?= $(LARGE_DIR)/perf_4096x32b

POOL_CASES := pool_slverr_16b pool_slverr_32b pool_slverr_64b pool_stale_late pool_resume_16b pool_resume_32b pool_resume_64b \
  pool_resume_seed_16b pool_resume_seed_32b pool_resume_seed_64b \
  pool_offsets_pay pool_offsets_pay_16b pool_offsets_pay_64b pool_offsets_order \
  pool_offsets_order_16b pool_abort_fill pool_abort_fill_16b \
  pool_abort_fill_32b pool_tag_flip pool_tag_flip_16b pool_tag_flip_64b \
  pool_free_ecc
POOL_CASES += $(foreach size,16b 32b 64b,pool_equal_$(size) pool_presorted_$(size) \
  pool_split_$(size) pool_len1_len5_$(size))
POOL_TARGETS := $(addprefix test-top-,$(POOL_CASES))

TEST_TARGETS += test-top-perf-32b $(POOL_TARGETS)

# Plant free-line list errors only once the path in dv/tb/tb_ckpt.svh names the pooled RAM
TB_POOL_FREE ?= 1
TB_DEFINES += $(if $(filter 1,$(TB_POOL_FREE)),+define+TB_POOL_FREE)

.PHONY: cases-pool test-top-perf-32b $(POOL_TARGETS)

# The pool cases hold 4,096 runs each, so they are written into the build folder
cases-pool: $(POOL_DONE)

$(POOL_DONE): $(MODEL_SRCS)
	@mkdir -p $(POOL_DIR)
	$(PYTHON) $(POOL_GEN) --out $(POOL_DIR)
	@touch $@

$(POOL_LARGE_DONE): $(MODEL_SRCS)
	@mkdir -p $(LARGE_DIR)
	$(PYTHON) $(POOL_GEN) --large --out $(LARGE_DIR)
	@touch $@

$(POOL_TARGETS): test-top-%: $(POOL_DONE) $(TB_OK)
	$(call tb_case,$@,$(POOL_DIR)/$*,)

test-top-perf-32b: $(POOL_LARGE_DONE) $(TB_OK)
	$(call tb_case,$@,$(PERF_32B_CASE),)

# Cross-check the pool cases with the others
test-model: $(POOL_DONE) $(POOL_LARGE_DONE)
