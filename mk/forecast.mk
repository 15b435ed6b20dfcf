# Staging forecast tree

LINT_TARGETS += lint-forecast
TEST_TARGETS += test-forecast test-forecast-parity test-forecast-rate

FORECAST_RTL := rtl/staging/ibs_staging_forecast_take.sv rtl/staging/ibs_staging_forecast_slots.sv \
  rtl/staging/ibs_staging_forecast_level.sv rtl/staging/ibs_staging_forecast_cmp.sv \
  rtl/staging/ibs_staging_forecast_win.sv rtl/staging/ibs_staging_forecast_min.sv \
  rtl/staging/ibs_staging_forecast_core.sv rtl/staging/ibs_staging_forecast.sv
FORECAST_LINT = $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) $(FORECAST_RTL) \
  --top-module ibs_staging_forecast

lint-forecast:
	$(FORECAST_LINT)
	$(FORECAST_LINT) -GLEVELS=8
	$(FORECAST_LINT) -GLEVELS=4 -GKEY_W=4
	$(FORECAST_LINT) -GLEVELS=3 -GKEY_W=4
	$(SLANG) -q -f $(COMMON_F) $(FORECAST_RTL) --top ibs_staging_forecast
	$(SLANG) -q -f $(COMMON_F) $(FORECAST_RTL) --top ibs_staging_forecast -G LEVELS=8

FORECAST_BENCH = -f $(COMMON_F) $(FORECAST_RTL) dv/unit/forecast/tb_forecast.sv --top-module tb_forecast -o tb
FORECAST_TB = $(FORECAST_BENCH) dv/checkers/ibs_forecast_chk.sv

# Build one bench under a lock, because test-forecast and the rate cases share it
forecast_bench = mkdir -p $(BUILD)/forecast && flock $(BUILD)/forecast/l$(1).lock \
  $(VERILATOR_SIM) $(BUILD)/forecast/l$(1) $(FORECAST_TB) -GLEVELS=$(1)

test-forecast:
	@$(RESULT) test-forecast sh -c 'echo "== forecast tree, LEVELS=8" && \
	  $(call forecast_bench,8) && $(BUILD)/forecast/l8/tb +seed=1 && \
	  echo "== forecast tree, LEVELS=12" && \
	  $(call forecast_bench,12) && $(BUILD)/forecast/l12/tb +seed=2'

# Planted faults break the invariants that the bound checker asserts, so this build leaves it out.
test-forecast-parity:
	@$(RESULT) test-forecast-parity sh -c 'echo "== forecast tree faults, LEVELS=8" && \
	  $(VERILATOR_SIM) $(BUILD)/forecast/faults $(FORECAST_BENCH) -GLEVELS=8 && \
	  $(BUILD)/forecast/faults/tb +seed=3 +faults'

# The rate cases alone, which fail below 0.25 picks per cycle with requests over eight groups or more
test-forecast-rate:
	@$(RESULT) test-forecast-rate sh -c 'status=0; \
	  echo "== forecast pick rate, LEVELS=12" && \
	  $(call forecast_bench,12) && $(BUILD)/forecast/l12/tb +seed=4 +rate || status=1; \
	  echo "== forecast pick rate, LEVELS=8" && \
	  $(call forecast_bench,8) && $(BUILD)/forecast/l8/tb +seed=5 +rate || status=1; \
	  exit $$status'

FORMAL_TARGETS += formal-forecast-once formal-forecast-live
FORECAST_FORMAL_DIR = $(BUILD)/forecast/formal

.PHONY: formal-forecast formal-forecast-once formal-forecast-live

formal-forecast: formal-forecast-once formal-forecast-live

# Each proof has its own folder, so both can run side by side. Sby leaves a failed or undecided run non-zero.
formal-forecast-once formal-forecast-live: formal-forecast-%:
	rm -rf $(FORECAST_FORMAL_DIR)/$*
	mkdir -p $(FORECAST_FORMAL_DIR)/$*
	cat $(COMMON_F) | sed 's#^#$(CURDIR)/#' > $(FORECAST_FORMAL_DIR)/$*/files.f
	for file in $(FORECAST_RTL) dv/formal/forecast/ibs_forecast_formal.sv; do \
	  echo $(CURDIR)/$$file >> $(FORECAST_FORMAL_DIR)/$*/files.f; done
	cp dv/formal/forecast/forecast_$*.sby $(FORECAST_FORMAL_DIR)/$*/
	@echo "== forecast tree proof $*"
	cd $(FORECAST_FORMAL_DIR)/$* && $(SBY) -f forecast_$*.sby
