# Output assembler, integrity checker and write manager

LINT_TARGETS += lint-out
TEST_TARGETS += test-out-asm test-integrity test-write-mgr

OUT_F := rtl/out.f
KEYNORM_F := rtl/keynorm.f
OUT_LINT_TOP := dv/unit/out/ibs_out_lint_top.sv
OUT_CHK := dv/checkers/ibs_fifo_chk.sv dv/checkers/ibs_out_chk.sv dv/checkers/ibs_out_count_chk.sv

lint-out:
	@echo "== verilator lint, output side"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) -f $(OUT_F) \
	  $(OUT_LINT_TOP) --top-module ibs_out_lint_top
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) -f $(OUT_F) \
	  $(OUT_LINT_TOP) --top-module ibs_out_lint_top -GLEVELS=8
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) -f $(OUT_F) \
	  dv/unit/out/ibs_integrity_wrap.sv --top-module ibs_integrity_wrap
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(OUT_F) --top-module ibs_integrity_out
	@echo "== verilator, output layout wrappers"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(OUT_F) dv/unit/out/ibs_out_asm_wrap.sv \
	  --top-module ibs_out_asm_wrap -GLEVELS=8
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) -f $(OUT_F) \
	  dv/unit/out/ibs_integrity_in_wrap.sv --top-module ibs_integrity_in_wrap -GLEVELS=8
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(OUT_F) dv/unit/out/ibs_write_mgr_wrap.sv \
	  --top-module ibs_write_mgr_wrap
	@echo "== slang, output side"
	$(SLANG) -q -f $(COMMON_F) -f $(KEYNORM_F) -f $(OUT_F) $(OUT_LINT_TOP) --top ibs_out_lint_top
	$(SLANG) -q -f $(COMMON_F) -f $(OUT_F) --top ibs_integrity_out
	$(SLANG) -q -f $(COMMON_F) -f $(OUT_F) dv/unit/out/ibs_out_asm_wrap.sv --top ibs_out_asm_wrap -G LEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(KEYNORM_F) -f $(OUT_F) dv/unit/out/ibs_integrity_in_wrap.sv \
	  --top ibs_integrity_in_wrap -G LEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(OUT_F) dv/unit/out/ibs_write_mgr_wrap.sv --top ibs_write_mgr_wrap

test-out-asm:
	@$(RESULT) test-out-asm sh -c '$(VERILATOR_QUICK) $(BUILD)/out/asm -f $(COMMON_F) -f $(OUT_F) \
	  $(OUT_CHK) dv/unit/out/tb_out_asm.sv --top-module tb_out_asm -o tb && $(BUILD)/out/asm/tb'

test-integrity:
	@$(RESULT) test-integrity sh -c '$(VERILATOR_QUICK) $(BUILD)/out/integrity -f $(COMMON_F) \
	  -f $(KEYNORM_F) -f $(OUT_F) $(OUT_CHK) dv/unit/out/tb_integrity.sv \
	  --top-module tb_integrity -o tb && $(BUILD)/out/integrity/tb && \
	  $(VERILATOR_QUICK) $(BUILD)/out/integrity8 -f $(COMMON_F) -f $(KEYNORM_F) -f $(OUT_F) \
	  $(OUT_CHK) dv/unit/out/tb_integrity.sv --top-module tb_integrity -GLEVELS=8 -o tb && \
	  $(BUILD)/out/integrity8/tb'

test-write-mgr:
	@$(RESULT) test-write-mgr sh -c '$(VERILATOR_QUICK) $(BUILD)/out/write -f $(COMMON_F) -f $(OUT_F) \
	  $(OUT_CHK) dv/unit/out/tb_write_mgr.sv --top-module tb_write_mgr -o tb && $(BUILD)/out/write/tb'
