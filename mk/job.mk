# Job engine and CSR block

LINT_TARGETS += lint-job lint-csr
TEST_TARGETS += test-job test-csr

JOB_F := rtl/job.f
CSR_F := rtl/csr.f
JOB_KEY_CHECK := rtl/keynorm/ibs_key_check.sv

lint-job:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) $(JOB_KEY_CHECK) -f $(JOB_F) \
	  dv/unit/job/ibs_job_lint.sv --top-module ibs_job_lint
	$(SLANG) -q -f $(COMMON_F) $(JOB_KEY_CHECK) -f $(JOB_F) dv/unit/job/ibs_job_lint.sv --top ibs_job_lint

lint-csr:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(CSR_F) \
	  dv/unit/csr/ibs_csr_lint.sv --top-module ibs_csr_lint
	$(SLANG) -q -f $(COMMON_F) -f $(CSR_F) dv/unit/csr/ibs_csr_lint.sv --top ibs_csr_lint

test-job:
	@$(RESULT) test-job sh -c '$(VERILATOR_QUICK) $(BUILD)/job/sim -f $(COMMON_F) $(JOB_KEY_CHECK) \
	  -f $(JOB_F) dv/checkers/ibs_job_chk.sv dv/unit/job/tb_job.sv --top-module tb_job -o tb \
	  && $(BUILD)/job/sim/tb'

test-csr:
	@$(RESULT) test-csr sh -c '$(VERILATOR_QUICK) $(BUILD)/csr/sim -f $(COMMON_F) -f $(CSR_F) \
	  dv/checkers/ibs_csr_chk.sv dv/unit/csr/tb_csr.sv --top-module tb_csr -o tb \
	  && $(BUILD)/csr/sim/tb'
