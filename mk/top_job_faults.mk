# Resume, run-table and write fault cases at the top level

JOB_FAULT_GEN := $(MODEL_DIR)/gen_job_fault_cases.py
JOB_FAULT_CASES := resume_desc_abort resume_desc_preempt resume_run_bad_8 resume_run_bad_12 \
  resume_walk_abort resume_walk_preempt resume_start_abort_4 resume_start_preempt_4 resume_start_abort_3 \
  resume_start_preempt_3 resume_chunk_early_a resume_chunk_early_b resume_chunk_late \
  rf_table_slverr rf_table_decerr wr_fault_offsets wr_fault_ckpt wr_fault_records

$(TB_OK): dv/tb/tb_job_rules.svh

TEST_TARGETS += test-model-job-faults

# Each stop sweep at LEVELS 12 loads the full checkpoint 86 times and takes about three minutes
TEST_FIRST += test-top-resume_start_preempt_3 test-top-resume_start_abort_3 \
  test-top-resume_start_preempt_4 test-top-resume_start_abort_4

.PHONY: cases-job-faults test-model-job-faults

# Write the committed cases again from the generator
cases-job-faults:
	$(PYTHON) $(JOB_FAULT_GEN) --out $(CASES_DIR)

# Regenerate into the build folder, compare with the committed files and cross-check the order
test-model-job-faults:
	@$(RESULT) test-model-job-faults sh -c 'rm -rf $(BUILD)/model/job-faults && \
	  $(PYTHON) $(JOB_FAULT_GEN) --out $(BUILD)/model/job-faults && \
	  for name in $(JOB_FAULT_CASES); do for file in job.txt mem.hex expect.hex \
	    $$(test -f $(BUILD)/model/job-faults/$$name/order.txt && echo order.txt); do \
	    cmp -s $(CASES_DIR)/$$name/$$file $(BUILD)/model/job-faults/$$name/$$file \
	    || { echo "FAIL test-model-job-faults: $$name/$$file differs from a fresh run"; exit 1; }; done; done && \
	  $(PYTHON) $(MODEL_DIR)/cross_check.py $(addprefix $(CASES_DIR)/,$(filter-out rf_%,$(JOB_FAULT_CASES))) && \
	  $(PYTHON) $(MODEL_DIR)/check_runform_cases.py $(addprefix $(CASES_DIR)/,$(filter rf_%,$(JOB_FAULT_CASES))) \
	  && echo "PASS test-model-job-faults"'
