# Job sequences at the top level

SEQ_GEN := $(MODEL_DIR)/gen_seq_cases.py
SEQ_CASES := doorbell_sweep doorbell_strays desc_timeout_reset_300 desc_timeout_reset_1500 \
  desc_timeout_stale budget_table_decerr budget_chunk_decerr
SEQ_TARGETS := $(addprefix test-top-,$(SEQ_CASES))

.PHONY: cases-seq test-top-seq

# Build the bench again when the sequence driver changes
$(TB_OK): dv/tb/tb_seq.svh

# Write the committed cases again
cases: cases-seq

cases-seq:
	$(PYTHON) $(SEQ_GEN) --out $(CASES_DIR)

# Run the sequence cases one after another
test-top-seq:
	@for target in $(SEQ_TARGETS); do $(MAKE) --no-print-directory $$target || true; done
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(SEQ_TARGETS)

# Start the long sweeps early in make test
TEST_FIRST += test-top-doorbell_sweep test-top-doorbell_strays
