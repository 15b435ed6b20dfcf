# Synthesis, timing and layout on ASAP7

FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(abspath $(BUILD)/syn)
SYN_CONFIG := $(abspath syn/config.mk)
SYN_LEVELS ?= 12
SYN_TOP ?= ibs_top
SYN_PARAMS ?= LEVELS $(SYN_LEVELS)
SYN_BLACKBOXES ?=
SYN_EXTRA ?=
SYN_DIR = $(SYN_BUILD)/synth$(if $(filter ibs_top,$(SYN_TOP)),,-$(SYN_TOP))
PNR_LEVELS ?= 8
PNR_TARGET ?= finish
PNR_TOP ?= ibs_top
PNR_PARAMS ?= LEVELS $(PNR_LEVELS)
PNR_DIR = $(SYN_BUILD)/pnr$(if $(filter ibs_top,$(PNR_TOP)),,-$(PNR_TOP))
SYN_PATHS ?= 5
SYN_ORFS = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(JOBS)

# Take a snapshot of rtl/ so that edits during a long run do not leak in
define syn_snapshot
	@echo "== snapshot of rtl/ into $(1)/src"
	@rm -rf $(1)/src
	@mkdir -p $(1)/src
	@cp -r rtl $(1)/src/
	@mkdir -p $(1)/src/extra
	$(if $(SYN_EXTRA),@cp $(SYN_EXTRA) $(1)/src/extra/)
endef

.PHONY: synth pnr

synth:
	$(call syn_snapshot,$(SYN_DIR))
	@echo "== yosys synthesis of $(SYN_TOP) ($(SYN_PARAMS))"
	cd $(SYN_DIR) && $(SYN_ORFS) WORK_HOME=$(SYN_DIR) IBS_SRC=$(SYN_DIR)/src \
	  IBS_TOP=$(SYN_TOP) IBS_PARAMS="$(SYN_PARAMS)" IBS_BLACKBOXES="$(SYN_BLACKBOXES)" \
	  IBS_EXTRA="$(notdir $(SYN_EXTRA))" synth
	@cd $(SYN_DIR) && $(SYN_ORFS) WORK_HOME=$(SYN_DIR) IBS_SRC=$(SYN_DIR)/src \
	  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' >libs.txt
	@echo "== OpenSTA at the WC corner"
	cd $(SYN_DIR) && IBS_LIBS="$$(cat libs.txt)" IBS_SDC=$(abspath syn/ibs.sdc) \
	  IBS_TOP=$(SYN_TOP) IBS_NETLIST=results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
	  IBS_PATHS=$(SYN_PATHS) sta -no_init -no_splash -exit $(abspath syn/timing.tcl) 2>&1 | tee timing.rpt
	@grep -q '^worst setup slack' $(SYN_DIR)/timing.rpt

pnr:
	$(call syn_snapshot,$(PNR_DIR))
	@echo "== OpenROAD flow on $(PNR_TOP) ($(PNR_PARAMS)), up to $(PNR_TARGET)"
	cd $(PNR_DIR) && $(SYN_ORFS) WORK_HOME=$(PNR_DIR) IBS_SRC=$(PNR_DIR)/src \
	  IBS_TOP=$(PNR_TOP) IBS_PARAMS="$(PNR_PARAMS)" $(PNR_TARGET)

# Macro tiling against a reference model, with the macro simulation models
TEST_TARGETS += test-ram-tile

test-ram-tile:
	@$(RESULT) test-ram-tile sh -c '$(VERILATOR_SIM) $(BUILD)/ram_tile rtl/common/ibs_ram_tile.sv \
	  syn/models/ibs_fake_macros.sv syn/check/tb_ram_tile.sv --top-module tb_ram_tile -o tb && \
	  $(BUILD)/ram_tile/tb +verilator+seed+1 +verilator+rand+reset+2'
