# Ironbridge-Sort build and test entry points

BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

# Simulations carry line, branch and cover-group counters unless COVERAGE=0
COVERAGE ?= 1
COVERAGE_DIR = $(BUILD)/coverage
COVERAGE_RUNS = $(if $(filter 1,$(COVERAGE)),$(abspath $(COVERAGE_DIR))/runs)

# Options for the C++ build of every simulator, such as OPT_FAST=-O0 for a quick build
SIM_MAKEFLAGS ?=

VERILATOR_SIM = env VERILATOR=$(VERILATOR) IBS_COVERAGE_DIR=$(COVERAGE_RUNS) scripts/verilate.sh \
  $(if $(SIM_MAKEFLAGS),-MAKEFLAGS "$(SIM_MAKEFLAGS)") --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-UNOPTFLAT --x-assign unique --x-initial unique -O2 -j $(JOBS) \
  --Mdir
RESULT = scripts/result.sh $(BUILD)/results

LINT_TARGETS :=
TEST_TARGETS :=
ELAB_TARGETS :=
FORMAL_TARGETS :=

include $(sort $(wildcard mk/*.mk))

.PHONY: all lint test elab formal clean

all: lint test elab

lint: $(LINT_TARGETS)

test:
	@rm -rf $(BUILD)/results $(COVERAGE_DIR)/runs
	@mkdir -p $(BUILD)/results
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(TEST_TARGETS)
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(TEST_TARGETS)

elab: $(ELAB_TARGETS)

# Run every proof side by side. A time-out or an undecided proof fails.
formal:
	@rm -rf $(FORMAL_RESULTS)
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(FORMAL_CHECKS)
	@scripts/summary.sh $(FORMAL_RESULTS) dv/known_issues.txt $(patsubst formal-verdict-%,%,$(FORMAL_CHECKS))

clean:
	rm -rf $(BUILD)
