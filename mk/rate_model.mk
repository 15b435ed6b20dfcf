# Merge rate model and the root idle trace

RATE_DIR := $(BUILD)/rate
RATE_MODEL := $(MODEL_DIR)/rate_model.py
TRACE_DIR := $(BUILD)/trace

# Each configuration is NAME:OPTIONS, with commas for spaces
RATE_RUNS := \
  classes_64b:--case,perf_4096x64b,--order,classes \
  classes_16b:--case,perf_4096x16b,--entry,16,--order,classes \
  forecast_64b:--case,perf_4096x64b,--order,forecast \
  forecast_32b:--entry,32,--order,forecast \
  forecast_16b:--case,perf_4096x16b,--entry,16,--order,forecast \
  forecast_200runs:--runs,200,--length,320,--order,forecast \
  forecast_64runs:--runs,64,--length,1000,--order,forecast \
  forecast_equal:--keys,equal,--length,24,--order,forecast \
  forecast_presorted:--keys,presorted,--length,24,--order,forecast \
  forecast_64b_pick16:--case,perf_4096x64b,--order,forecast,--pick-ahead,16 \
  forecast_64b_every_cycle:--case,perf_4096x64b,--order,forecast,--pick-interval,1 \
  forecast_64b_dry_skip:--case,perf_4096x64b,--order,forecast,--dry-skip \
  dry_in_order_64b:--case,perf_4096x64b,--order,forecast,--dry-order,forecast \
  dry_in_order_32b:--entry,32,--order,forecast,--dry-order,forecast \
  dry_in_order_16b:--case,perf_4096x16b,--entry,16,--order,forecast,--dry-order,forecast \
  dry_in_order_200runs:--runs,200,--length,320,--order,forecast,--dry-order,forecast \
  dry_in_order_64runs:--runs,64,--length,1000,--order,forecast,--dry-order,forecast \
  dry_in_order_equal:--keys,equal,--length,24,--order,forecast,--dry-order,forecast \
  dry_in_order_presorted:--keys,presorted,--length,24,--order,forecast,--dry-order,forecast \
  dry_in_order_small_pool:--case,perf_4096x64b,--order,forecast,--dry-order,forecast,--pool,28672 \
  dry_in_order_64b_pick4:--case,perf_4096x64b,--order,forecast,--dry-order,forecast,--pick-interval,4 \
  dry_in_order_32b_pick4:--entry,32,--order,forecast,--dry-order,forecast,--pick-interval,4 \
  dry_in_order_16b_pick4:--case,perf_4096x16b,--entry,16,--order,forecast,--dry-order,forecast,--pick-interval,4
RATE_NAMES := $(foreach run,$(RATE_RUNS),$(firstword $(subst :, ,$(run))))
RATE_OUTS := $(addprefix $(RATE_DIR)/,$(addsuffix .txt,$(RATE_NAMES)))
rate_options = $(subst $(comma), ,$(lastword $(subst :, ,$(filter $(1):%,$(RATE_RUNS)))))
comma := ,

.PHONY: rate-model rate-model-runs trace-top-perf-64b

# Not part of CI, because the model takes minutes per configuration
rate-model:
	@mkdir -p $(RATE_DIR)
	@rm -f $(RATE_OUTS)
	@$(MAKE) --no-print-directory -j$(JOBS) rate-model-runs
	@cat $(RATE_OUTS)

rate-model-runs: $(RATE_OUTS)

$(RATE_DIR)/%.txt:
	@echo "rate model: running $*"
	@$(PYTHON) $(RATE_MODEL) --name $* $(call rate_options,$*) > $@.part || \
	  { cat $@.part; echo "FAIL rate-model: $* did not complete"; exit 1; }
	@mv $@.part $@

# Run the 64-byte rate case with the event trace and name the cause of every idle root cycle.
# The bench's own rate verdict on this case belongs to test-top-perf-64b, so only a trace
# that stops before the job's end fails here.
trace-top-perf-64b: cases-large tb-build
	@mkdir -p $(TRACE_DIR)
	@rm -f $(TRACE_DIR)/perf_64b.trace
	-@$(RESULT) $@ sh -c '$(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(TB_SEED) \
	  +case=$(PERF_64B_CASE) +idle_trace=$(abspath $(TRACE_DIR))/perf_64b.trace'
	@$(PYTHON) $(MODEL_DIR)/idle_trace.py $(TRACE_DIR)/perf_64b.trace > $(TRACE_DIR)/perf_64b.txt || \
	  { cat $(TRACE_DIR)/perf_64b.txt; echo "FAIL $@: trace analysis"; exit 1; }
	@cat $(TRACE_DIR)/perf_64b.txt
