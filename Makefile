# Ironbridge-Sort build and test entry points

BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
SBY ?= sby
JOBS ?= $(shell nproc)
export TMPDIR := /tmp

VERILATOR_SIM = env VERILATOR=$(VERILATOR) scripts/verilate.sh --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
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
	@rm -rf $(BUILD)/results
	@mkdir -p $(BUILD)/results
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(TEST_TARGETS)
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(TEST_TARGETS)

elab: $(ELAB_TARGETS)

formal: $(FORMAL_TARGETS)

clean:
	rm -rf $(BUILD)
