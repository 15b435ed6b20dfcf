# Top-level testbench

TB_RTL_F ?= rtl/ibs.f
TB_DIR := $(BUILD)/tb
TB_BIN := $(TB_DIR)/tb_top
TB_OK := $(TB_DIR)/tb_top.ok
TB_SRCS := dv/tb/tb_pkg.sv dv/tb/tb_axi_rd_sub.sv dv/tb/tb_axi_wr_sub.sv dv/tb/tb_axil_drv.sv dv/tb/tb_port_mon.sv dv/tb/tb_top.sv
TB_CHECKERS := $(sort $(wildcard dv/checkers/*.sv))

# Compile the staging fault injector where the tree has it
TB_STAGE_FAULT := $(wildcard dv/tb/tb_stage_fault.sv)
TB_SRCS += $(TB_STAGE_FAULT)
TB_STAGE_DEFINE := $(if $(TB_STAGE_FAULT),+define+TB_STAGE_FAULT)
TB_DEPS := $(TB_SRCS) dv/tb/tb_ckpt.svh dv/tb/tb_top_dut.svh $(TB_CHECKERS) $(wildcard $(TB_RTL_F)) $(shell find rtl -name '*.sv' 2>/dev/null)
TB_SEED ?= 1

# Plant count-table errors only in a build that has the checkpoint manager
TB_DEFINES := $(if $(wildcard rtl/ckpt/ibs_ckpt.sv),+define+IBS_TB_CKPT_TABLES)

# Follow the commit queue into its own module once the checkpoint manager has one
TB_DEFINES += $(if $(wildcard rtl/ckpt/ibs_ckpt_queue.sv),+define+IBS_TB_CKPT_QUEUE_SPLIT)

TOP_CASES := $(filter-out soak_l8_%,$(patsubst dv/tests/cases/%/job.txt,%,$(wildcard dv/tests/cases/*/job.txt)))
TOP_CASE_TARGETS := $(addprefix test-top-,$(TOP_CASES))
PERF_64B_CASE ?= $(BUILD)/cases/perf_4096x64b
PERF_16B_CASE ?= $(BUILD)/cases/perf_4096x16b
RESET_CASE ?= dv/tests/cases/tb_smoke_merge1
RESET_AT ?= 1000

RESUME_CASES := resume_fill resume_mid resume_final resume_ckpt_bad
RESUME_TARGETS := $(addprefix test-top-,$(RESUME_CASES))

TEST_TARGETS += $(TOP_CASE_TARGETS) test-top-perf-64b test-top-perf-16b test-top-reset-mid test-top-reset-first
TEST_TARGETS += $(RESUME_TARGETS)

.PHONY: tb-build $(TOP_CASE_TARGETS) test-top-perf-64b test-top-perf-16b test-top-reset-mid test-top-reset-first
.PHONY: $(RESUME_TARGETS)

tb-build: $(TB_OK)

# A failed build leaves no .ok file, so every top-level test then reports it.
# The .ok file takes the start time, so a source edited during the build is rebuilt.
$(TB_OK): $(TB_DEPS)
	@mkdir -p $(TB_DIR)
	-@rm -f $@
	@touch $(TB_DIR)/build.start
	-@$(RESULT) build-top sh -c '$(VERILATOR_LONG) $(TB_DIR) -f $(TB_RTL_F) $(TB_SRCS) $(TB_CHECKERS) \
	  --timescale 1ns/1ps -Idv/tb $(TB_DEFINES) $(TB_STAGE_DEFINE) --top-module tb_top -o tb_top && touch -r $(TB_DIR)/build.start $(TB_OK) \
	  && echo "PASS build-top"'

# Run one case directory through the prebuilt bench
define tb_case
	@$(RESULT) $(1) sh -c 'test -f $(TB_OK) || { echo "FAIL $(1): testbench build failed, see build-top.log"; exit 1; }; \
	  test -f $(2)/job.txt || { echo "FAIL $(1): case $(2) is missing"; exit 1; }; \
	  $(TB_BIN) +verilator+rand+reset+2 +verilator+seed+$(or $(4),$(TB_SEED)) +case=$(2) $(3) || { echo "FAIL $(1): simulation exited with an error"; exit 1; }'
endef

$(TOP_CASE_TARGETS): test-top-%: $(TB_OK)
	$(call tb_case,$@,dv/tests/cases/$*,)

test-top-perf-64b: cases-large $(TB_OK)
	$(call tb_case,$@,$(PERF_64B_CASE),)

test-top-perf-16b: cases-large $(TB_OK)
	$(call tb_case,$@,$(PERF_16B_CASE),)

test-top-reset-mid: $(TB_OK)
	$(call tb_case,$@,$(RESET_CASE),+reset_at=$(RESET_AT) +name=reset_mid,3)

test-top-reset-first: $(TB_OK)
	$(call tb_case,$@,$(RESET_CASE),+reset_first +name=reset_first,7)

# Resume from checkpoints that the model wrote
$(RESUME_TARGETS): test-top-%: cases-future $(TB_OK)
	$(call tb_case,$@,$(FUTURE_DIR)/$*,)
