# Staging buffer and key normalizer

LINT_TARGETS += lint-staging lint-keynorm
TEST_TARGETS += test-staging test-keynorm

KEYNORM_F := rtl/keynorm.f
STAGING_F := rtl/staging.f
STAGING_ADMIT_WRAP := dv/unit/staging/ibs_staging_admit_wrap.sv
STAGING_POOL_WRAP := dv/unit/staging/ibs_staging_pool_syn.sv

lint-keynorm:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) --top-module ibs_key_norm
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) --top-module ibs_key_norm -GLANES=1
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) --top-module ibs_key_check
	$(SLANG) -q -f $(COMMON_F) -f $(KEYNORM_F) --top ibs_key_norm
	$(SLANG) -q -f $(COMMON_F) -f $(KEYNORM_F) --top ibs_key_check

lint-staging:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) -f $(STAGING_F) dv/unit/staging/ibs_staging_lint.sv --top-module ibs_staging_lint
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(KEYNORM_F) -f $(STAGING_F) dv/unit/staging/ibs_staging_lint.sv --top-module ibs_staging_lint -GLEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(KEYNORM_F) -f $(STAGING_F) dv/unit/staging/ibs_staging_lint.sv --top ibs_staging_lint
	$(SLANG) -q -f $(COMMON_F) -f $(KEYNORM_F) -f $(STAGING_F) dv/unit/staging/ibs_staging_lint.sv --top ibs_staging_lint -G LEVELS=8
	@echo "== verilator and slang, staging layout units at LEVELS=8"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(STAGING_F) --top-module ibs_staging_forecast_core -GLEVELS=8
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(STAGING_F) --top-module ibs_staging_forecast_cmp \
	  -GLEVELS=8 -GFIRST=0 -GCOUNT=4
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(STAGING_F) --top-module ibs_staging_forecast_cmp \
	  -GLEVELS=8 -GFIRST=4 -GCOUNT=12
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(STAGING_F) --top-module ibs_staging_forecast_win -GLEVELS=8
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(STAGING_F) $(STAGING_ADMIT_WRAP) \
	  --top-module ibs_staging_admit_wrap -GLEVELS=8 -GLINES=4096 -GE_LINES=2128
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(STAGING_F) $(STAGING_POOL_WRAP) \
	  --top-module ibs_staging_pool_syn -GLINES=4096
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(STAGING_F) --top-module ibs_staging_raise -GLEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(STAGING_F) --top ibs_staging_forecast_core -G LEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(STAGING_F) --top ibs_staging_forecast_cmp -G LEVELS=8 -G FIRST=0 -G COUNT=4
	$(SLANG) -q -f $(COMMON_F) -f $(STAGING_F) --top ibs_staging_forecast_cmp -G LEVELS=8 -G FIRST=4 -G COUNT=12
	$(SLANG) -q -f $(COMMON_F) -f $(STAGING_F) --top ibs_staging_forecast_win -G LEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(STAGING_F) --top ibs_staging_raise -G LEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(STAGING_F) $(STAGING_ADMIT_WRAP) --top ibs_staging_admit_wrap \
	  -G LEVELS=8 -G LINES=4096 -G E_LINES=2128
	$(SLANG) -q -f $(COMMON_F) -f $(STAGING_F) $(STAGING_POOL_WRAP) --top ibs_staging_pool_syn -G LINES=4096

test-keynorm:
	@$(RESULT) test-keynorm sh -c '$(VERILATOR_QUICK) $(BUILD)/keynorm -f $(COMMON_F) -f $(KEYNORM_F) \
	  dv/unit/keynorm/ibs_keynorm_ref_pkg.sv dv/unit/keynorm/tb_keynorm.sv --top-module tb_keynorm -o tb && \
	  $(BUILD)/keynorm/tb'

STAGING_TB = -f $(COMMON_F) -f $(KEYNORM_F) -f $(STAGING_F) dv/unit/keynorm/ibs_keynorm_ref_pkg.sv \
  dv/checkers/ibs_staging_chk.sv -Idv/unit/staging dv/unit/staging/tb_staging.sv --top-module tb_staging -o tb

test-staging:
	@$(RESULT) test-staging sh -c 'echo "== staging, LEVELS=8" && \
	  $(VERILATOR_QUICK) $(BUILD)/staging/l8 $(STAGING_TB) -GLEVELS=8 && $(BUILD)/staging/l8/tb && \
	  echo "== staging, LEVELS=12" && \
	  $(VERILATOR_QUICK) $(BUILD)/staging/l12 $(STAGING_TB) -GLEVELS=12 && $(BUILD)/staging/l12/tb'

FORMAL_TARGETS += formal-pool
POOL_FORMAL := dv/formal/staging/ibs_pool_formal.sv

formal-pool:
	rm -rf $(BUILD)/staging/formal
	mkdir -p $(BUILD)/staging/formal
	cat $(COMMON_F) $(STAGING_F) | sed 's#^#$(CURDIR)/#' > $(BUILD)/staging/formal/files.f
	echo $(CURDIR)/$(POOL_FORMAL) >> $(BUILD)/staging/formal/files.f
	cp dv/formal/staging/pool.sby $(BUILD)/staging/formal/
	cd $(BUILD)/staging/formal && $(SBY) -f pool.sby
