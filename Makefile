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

# Compiler processes of one simulator build
SIM_JOBS ?= $(JOBS)

# Compile through ccache when it is installed, so that a mutant row, built in a
# copy of the tree, takes the objects of every file that its change leaves alone
OBJCACHE ?= $(if $(shell command -v ccache 2>/dev/null),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_SLOPPINESS

# Keep one object per generated file. Verilator would otherwise group the files
# by the job count, and a build with another JOBS would share no object.
SIM_OPTIONS = --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-UNOPTFLAT --x-assign unique \
  --x-initial unique -O2 -j $(SIM_JOBS) --output-groups 0
VERILATOR_SIM = env VERILATOR=$(VERILATOR) IBS_COVERAGE_DIR=$(COVERAGE_RUNS) scripts/verilate.sh \
  $(foreach flag,$(SIM_MAKEFLAGS),-MAKEFLAGS $(flag)) $(SIM_OPTIONS) --Mdir

# Compile a bench at -O0 when it simulates for a few seconds at most, because
# such a bench spends nearly all its CPU time in the C++ compiler
VERILATOR_QUICK = env VERILATOR=$(VERILATOR) IBS_COVERAGE_DIR=$(COVERAGE_RUNS) scripts/verilate.sh \
  -MAKEFLAGS OPT_FAST=-O0 $(foreach flag,$(SIM_MAKEFLAGS),-MAKEFLAGS $(flag)) $(SIM_OPTIONS) --Mdir

# Compile a bench at -O2 when its simulations take most of its CPU time, because
# there -O2 runs faster than the default -Os and compiles no slower
VERILATOR_LONG = env VERILATOR=$(VERILATOR) IBS_COVERAGE_DIR=$(COVERAGE_RUNS) scripts/verilate.sh \
  -MAKEFLAGS OPT_FAST=-O2 $(foreach flag,$(SIM_MAKEFLAGS),-MAKEFLAGS $(flag)) $(SIM_OPTIONS) --Mdir

RESULT = scripts/result.sh $(BUILD)/results

LINT_TARGETS :=
TEST_TARGETS :=
ELAB_TARGETS :=
FORMAL_TARGETS :=

# Tests that make test starts first, longest first
TEST_FIRST := test-top-rf_two_pass test-run-former test-top-rf-perf-64b test-top-rf-perf-16b \
  test-top-perf-64b test-top-perf-32b test-top-perf-16b test-top-runform-32tiles test-ckpt test-tree-l12 \
  test-read test-top-ckpt_points_a test-top-ckpt_points_b test-top-ckpt_points_c test-top-ckpt_points_d \
  test-top-pool_free_ecc test-top-ckpt_bad test-top-ckpt_codes_resumed test-top-pool_limit_64b

# Generated cases that make test writes beside the top-level bench build
TEST_CASES = cases-large cases-future cases-runform cases-runform-large cases-pool $(POOL_LARGE_DONE)

# Unit tests that the mutant rows name
MUTANT_TESTS := $(shell awk -F'\t' '$$8 ~ /^test-/ { print $$8 }' dv/mutants/table.tsv | sort -u)

include $(sort $(wildcard mk/*.mk))

.PHONY: all lint test elab formal clean

all: lint test elab

lint: $(LINT_TARGETS)

# Build the top-level bench and write the generated cases before any top-level test
# starts. Make defers a goal whose prerequisites are still being made behind every
# goal after it, so the long cases would otherwise start last.
# The unit tests that mutant rows name run beside the bench build, so that the rows
# find their verdicts early and never run a test again without a mutant. Every build
# of this step takes two compiler processes, to bound the memory of the builds.
test: EARLY = $(filter $(MUTANT_TESTS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(filter $(MUTANT_TESTS),$(TEST_TARGETS)))
test:
	@rm -rf $(BUILD)/results $(COVERAGE_DIR)/runs
	@mkdir -p $(BUILD)/results
	-@$(MAKE) --no-print-directory -k -j $(JOBS) SIM_JOBS=2 $(TB_OK) $(TEST_CASES) $(EARLY)
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(filter-out $(EARLY),$(filter $(TEST_TARGETS),$(TEST_FIRST))) \
	  $(filter-out $(TEST_FIRST) $(EARLY),$(TEST_TARGETS))
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(TEST_TARGETS)

elab: $(ELAB_TARGETS)

# Run every proof side by side. A time-out or an undecided proof fails.
formal:
	@rm -rf $(FORMAL_RESULTS)
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(FORMAL_CHECKS)
	@scripts/summary.sh $(FORMAL_RESULTS) dv/known_issues.txt $(patsubst formal-verdict-%,%,$(FORMAL_CHECKS))

clean:
	rm -rf $(BUILD)
