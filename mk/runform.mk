# Run former

LINT_TARGETS += lint-runform
TEST_TARGETS += test-run-former

RUNFORM_F := rtl/runform.f
RUNFORM_LINT := dv/unit/runform/ibs_runform_lint.sv
RUNFORM_SYN_WRAP := dv/unit/runform/ibs_runform_syn.sv
RUNFORM_FETCH_WRAP := dv/unit/runform/ibs_rf_fetch_wrap.sv
RUNFORM_PLACE_WRAP := dv/unit/runform/ibs_rf_place_wrap.sv
RUNFORM_TB = -f $(COMMON_F) -f $(RUNFORM_F) dv/checkers/ibs_runform_chk.sv \
  dv/unit/runform/tb_run_former.sv --top-module tb_run_former -o tb
RUNFORM_PLACE_TB = -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_PLACE_WRAP) dv/unit/runform/tb_rf_place.sv \
  --top-module tb_rf_place -o tb

lint-runform:
	@for l in 12 8; do \
	  echo "lint-runform: LEVELS=$$l"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_LINT) \
	    --top-module ibs_runform_lint -GLEVELS=$$l || exit 1; \
	  $(SLANG) -q -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_LINT) --top ibs_runform_lint \
	    -G LEVELS=$$l || exit 1; \
	  echo "lint-runform: synthesis wrapper, LEVELS=$$l"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_SYN_WRAP) \
	    --top-module ibs_runform_syn -GLEVELS=$$l || exit 1; \
	  $(SLANG) -q -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_SYN_WRAP) --top ibs_runform_syn \
	    -G LEVELS=$$l || exit 1; \
	  echo "lint-runform: layout wrapper of the chunk loads, LEVELS=$$l"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_FETCH_WRAP) \
	    --top-module ibs_rf_fetch_wrap -GLEVELS=$$l -GTILE_W=$$((40 - l)) || exit 1; \
	  $(SLANG) -q -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_FETCH_WRAP) --top ibs_rf_fetch_wrap \
	    -G LEVELS=$$l -G TILE_W=$$((40 - l)) || exit 1; \
	  echo "lint-runform: layout wrapper of the leaf placement, LEVELS=$$l"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_PLACE_WRAP) \
	    --top-module ibs_rf_place_wrap -GLEVELS=$$l || exit 1; \
	  $(SLANG) -q -f $(COMMON_F) -f $(RUNFORM_F) $(RUNFORM_PLACE_WRAP) --top ibs_rf_place_wrap \
	    -G LEVELS=$$l || exit 1; \
	done

test-run-former:
	@$(RESULT) test-run-former sh -c 'echo "== sorting network" && \
	  $(VERILATOR_SIM) $(BUILD)/runform/net -f $(COMMON_F) -f $(RUNFORM_F) \
	    dv/unit/runform/tb_rf_sort_net.sv --top-module tb_rf_sort_net -o tb && \
	  $(BUILD)/runform/net/tb +seed=1 && \
	  for l in 8 12; do \
	    echo "== leaf placement, LEVELS=$$l" && \
	    $(VERILATOR_QUICK) $(BUILD)/runform/place_l$$l $(RUNFORM_PLACE_TB) -GLEVELS=$$l && \
	    $(BUILD)/runform/place_l$$l/tb +seed=$$l || exit 1; \
	  done && \
	  echo "== run former, LEVELS=8" && \
	  $(VERILATOR_SIM) $(BUILD)/runform/l8 $(RUNFORM_TB) -GLEVELS=8 && \
	  $(BUILD)/runform/l8/tb +seed=1 && $(BUILD)/runform/l8/tb +seed=2 && \
	  echo "== run former, LEVELS=12" && \
	  $(VERILATOR_SIM) $(BUILD)/runform/l12 $(RUNFORM_TB) -GLEVELS=12 && \
	  $(BUILD)/runform/l12/tb +seed=3'

# The same bench with the memories on the macro models, as synthesis maps them, to run the
# registered buffer write. The fault cases flip words of the RTL memory model and are left out.
TEST_TARGETS += test-run-former-macros
RUNFORM_MACROS := +define+IBS_ASAP7 rtl/common/ibs_ram_tile.sv syn/models/ibs_fake_macros.sv

test-run-former-macros:
	@$(RESULT) test-run-former-macros sh -c 'echo "== run former on macro models, LEVELS=8" && \
	  $(VERILATOR_QUICK) $(BUILD)/runform/macros $(RUNFORM_MACROS) $(RUNFORM_TB) -GLEVELS=8 && \
	  for test in sizes disorder rate resume stop sweep_stop reset; do \
	    $(BUILD)/runform/macros/tb +seed=4 +test=$$test || exit 1; \
	  done'

# Whole-block run-formation jobs on cases from the reference model
RF_TOP_DIR := $(BUILD)/cases-future
RF_TOP_TB := $(BUILD)/tb/tb_top.ok
RF_TOP_TARGETS := test-top-runform-1tile test-top-runform-short-last test-top-runform-32tiles

TEST_TARGETS += $(RF_TOP_TARGETS)

.PHONY: $(RF_TOP_TARGETS)

$(RF_TOP_DIR)/%/job.txt: $(MODEL_SRCS)
	@mkdir -p $(RF_TOP_DIR)
	$(PYTHON) dv/model/gen_cases.py --future --only $* --out $(RF_TOP_DIR)

test-top-runform-1tile: $(RF_TOP_DIR)/runform_1tile/job.txt $(RF_TOP_TB)
	$(call tb_case,$@,$(RF_TOP_DIR)/runform_1tile,)

test-top-runform-short-last: $(RF_TOP_DIR)/runform_short_last/job.txt $(RF_TOP_TB)
	$(call tb_case,$@,$(RF_TOP_DIR)/runform_short_last,)

test-top-runform-32tiles: $(RF_TOP_DIR)/runform_32tiles/job.txt $(RF_TOP_TB)
	$(call tb_case,$@,$(RF_TOP_DIR)/runform_32tiles,)
