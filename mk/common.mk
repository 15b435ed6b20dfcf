# Shared primitives

LINT_TARGETS += lint-common
TEST_TARGETS += test-common

COMMON_F := rtl/common.f

lint-common:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) --top-module ibs_secded_dec
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) --top-module ibs_fifo
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) --top-module ibs_crc64
	$(SLANG) -q -f $(COMMON_F) --top ibs_secded_dec

test-common:
	@$(RESULT) test-common sh -c '$(VERILATOR_SIM) $(BUILD)/common -f $(COMMON_F) \
	  dv/checkers/ibs_fifo_chk.sv dv/unit/common/tb_common.sv --top-module tb_common -o tb && $(BUILD)/common/tb'
