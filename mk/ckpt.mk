# Checkpoint manager

LINT_TARGETS += lint-ckpt
TEST_TARGETS += test-ckpt

CKPT_F := rtl/ckpt.f

lint-ckpt:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(CKPT_F) \
	  dv/unit/ckpt/ibs_ckpt_lint.sv --top-module ibs_ckpt_lint
	$(SLANG) -q -f $(COMMON_F) -f $(CKPT_F) dv/unit/ckpt/ibs_ckpt_lint.sv --top ibs_ckpt_lint
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(CKPT_F) --top-module ibs_ckpt_ctrl
	$(SLANG) -q -f $(COMMON_F) -f $(CKPT_F) --top ibs_ckpt_ctrl

test-ckpt:
	@$(RESULT) test-ckpt sh -c '$(VERILATOR_QUICK) $(BUILD)/ckpt/sim -f $(COMMON_F) \
	  -f $(CKPT_F) dv/checkers/ibs_fifo_chk.sv dv/checkers/ibs_ckpt_chk.sv dv/unit/ckpt/tb_ckpt.sv --top-module tb_ckpt -o tb \
	  && $(BUILD)/ckpt/sim/tb +verilator+rand+reset+2'
