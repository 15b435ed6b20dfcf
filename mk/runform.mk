# Run former

LINT_TARGETS += lint-runform
TEST_TARGETS += test-run-former

RUNFORM_F := rtl/runform.f
RUNFORM_LINT := dv/unit/runform/ibs_runform_lint.sv
RUNFORM_TB = -f $(COMMON_F) -f $(RUNFORM_F) dv/checkers/ibs_runform_chk.sv \
  dv/unit/runform/tb_run_former.sv --top-module tb_run_former -o tb

lint-runform:
	@for l in 12 8; do \
	  echo "lint-runform: LEVELS=$$l"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_LINT) \
	    --top-module ibs_runform_lint -GLEVELS=$$l || exit 1; \
	  $(SLANG) -q -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_LINT) --top ibs_runform_lint \
	    -G LEVELS=$$l || exit 1; \
	done

test-run-former:
	@$(RESULT) test-run-former sh -c 'echo "== sorting network" && \
	  $(VERILATOR_SIM) $(BUILD)/runform/net -f $(COMMON_F) -f $(RUNFORM_F) \
	    dv/unit/runform/tb_rf_sort_net.sv --top-module tb_rf_sort_net -o tb && \
	  $(BUILD)/runform/net/tb +seed=1 && \
	  echo "== run former, LEVELS=8" && \
	  $(VERILATOR_SIM) $(BUILD)/runform/l8 $(RUNFORM_TB) -GLEVELS=8 && \
	  $(BUILD)/runform/l8/tb +seed=1 && $(BUILD)/runform/l8/tb +seed=2 && \
	  echo "== run former, LEVELS=12" && \
	  $(VERILATOR_SIM) $(BUILD)/runform/l12 $(RUNFORM_TB) -GLEVELS=12 && \
	  $(BUILD)/runform/l12/tb +seed=3'
