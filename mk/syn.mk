# Synthesis, timing and layout on ASAP7

FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(abspath $(BUILD)/syn)
SYN_CONFIG := $(abspath syn/config.mk)
SYN_LEVELS ?= 12
SYN_TOP ?= ibs_top
SYN_PARAMS ?= LEVELS $(SYN_LEVELS)
SYN_BLACKBOXES ?=
SYN_HIERARCHICAL ?= 1
SYN_EXTRA ?=
SYN_DIR = $(SYN_BUILD)/synth$(if $(filter ibs_top,$(SYN_TOP)),,-$(SYN_TOP))$(if $(filter 12,$(SYN_LEVELS)),,-l$(SYN_LEVELS))
PNR_LEVELS ?= 8
PNR_TARGET ?= finish
PNR_TOP ?=
PNR_PARAMS ?= $(if $(filter ibs_top,$(PNR_TOP)),LEVELS $(PNR_LEVELS))
PNR_NAME ?= $(PNR_TOP)
PNR_FLOW ?=
PNR_DIR = $(SYN_BUILD)/pnr$(if $(filter ibs_top,$(PNR_NAME)),,-$(PNR_NAME))
SYN_PATHS ?= 5
SYN_ORFS = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(JOBS) IBS_EXTRA="$(notdir $(SYN_EXTRA))"

# Take a snapshot of rtl/ so that edits during a long run do not leak in
define syn_snapshot
	@echo "== snapshot of rtl/ into $(1)/src"
	@rm -rf $(1)/src
	@mkdir -p $(1)/src
	@cp -r rtl $(1)/src/
	@mkdir -p $(1)/src/extra
	$(if $(SYN_EXTRA),@cp $(SYN_EXTRA) $(1)/src/extra/)
endef

.PHONY: synth pnr pnr-units

include syn/units.mk

# One flow run per unit, one after the other, each in build/syn/pnr-<unit>.
# A failed unit does not stop the list, but fails the target at the end.
define pnr_unit_run
	@echo "== unit $(1): $($(1)_TOP) ($($(1)_PARAMS))"
	@$(MAKE) --no-print-directory pnr PNR_NAME=$(1) PNR_TOP=$($(1)_TOP) PNR_PARAMS="$($(1)_PARAMS)" \
	  SYN_EXTRA="$($(1)_EXTRA)" PNR_FLOW="$($(1)_FLOW)" || echo $(1) >>$(SYN_BUILD)/pnr-failed.txt

endef

define pnr_unit_report
	@$(PYTHON) scripts/pnr_report.py $(SYN_BUILD)/pnr-$(1) --design $($(1)_TOP) \
	  || echo $(1) >>$(SYN_BUILD)/pnr-report-failed.txt

endef

pnr-units:
	@$(foreach unit,$(PNR_UNITS),printf '%-18s %-22s %s\n' $(unit) $($(unit)_TOP) "$($(unit)_PARAMS)$(if $($(unit)_FLOW), with $($(unit)_FLOW))";)

synth:
	$(call syn_snapshot,$(SYN_DIR))
	@echo "== yosys synthesis of $(SYN_TOP) ($(SYN_PARAMS))"
	cd $(SYN_DIR) && $(SYN_ORFS) WORK_HOME=$(SYN_DIR) IBS_SRC=$(SYN_DIR)/src \
	  IBS_TOP=$(SYN_TOP) IBS_PARAMS="$(SYN_PARAMS)" IBS_BLACKBOXES="$(SYN_BLACKBOXES)" \
	  SYNTH_HIERARCHICAL=$(SYN_HIERARCHICAL) $(SYN_DIR)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v
	@cd $(SYN_DIR) && $(SYN_ORFS) WORK_HOME=$(SYN_DIR) IBS_SRC=$(SYN_DIR)/src \
	  print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p' >libs.txt
	@echo "== OpenSTA at the WC corner"
	cd $(SYN_DIR) && IBS_LIBS="$$(cat libs.txt)" IBS_SDC=$(abspath syn/ibs.sdc) \
	  IBS_TOP=$(SYN_TOP) IBS_NETLIST=results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
	  IBS_PATHS=$(SYN_PATHS) sta -no_init -no_splash -exit $(abspath syn/timing.tcl) 2>&1 | tee timing.rpt
	@grep -q '^worst setup slack' $(SYN_DIR)/timing.rpt
	@echo "== cells and area by unit"
	$(PYTHON) scripts/syn_units.py $(SYN_DIR)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
	  --top $(SYN_TOP) --libs $(SYN_DIR)/libs.txt >$(SYN_DIR)/units.rpt && cat $(SYN_DIR)/units.rpt

ifeq ($(PNR_TOP),)
pnr:
	@mkdir -p $(SYN_BUILD)
	@rm -f $(SYN_BUILD)/pnr-failed.txt
	$(foreach unit,$(PNR_UNITS),$(call pnr_unit_run,$(unit)))
	@if [ -f $(SYN_BUILD)/pnr-failed.txt ]; then \
	  echo "FAIL pnr: $$(tr '\n' ' ' <$(SYN_BUILD)/pnr-failed.txt)"; exit 1; fi
	@echo "PASS pnr: $(words $(PNR_UNITS)) units"
else
pnr:
	$(call syn_snapshot,$(PNR_DIR))
	@echo "== OpenROAD flow on $(PNR_TOP) ($(PNR_PARAMS)$(if $(PNR_FLOW), with $(PNR_FLOW))), up to $(PNR_TARGET)"
	cd $(PNR_DIR) && $(SYN_ORFS) WORK_HOME=$(PNR_DIR) IBS_SRC=$(PNR_DIR)/src \
	  IBS_TOP=$(PNR_TOP) IBS_PARAMS="$(PNR_PARAMS)" SYNTH_HIERARCHICAL=$(SYN_HIERARCHICAL) $(PNR_FLOW) $(PNR_TARGET)
endif

# Macro tiling and the layout-build wrappers against a reference model, with the macro simulation models
TEST_TARGETS += test-ram-tile

test-ram-tile:
	@$(RESULT) test-ram-tile sh -c '$(VERILATOR_QUICK) $(BUILD)/ram_tile +define+IBS_ASAP7 \
	  rtl/common/ibs_ram_1r1w.sv rtl/common/ibs_ram_1rw.sv rtl/common/ibs_ram_tile.sv \
	  syn/models/ibs_fake_macros.sv syn/check/tb_ram_tile.sv --top-module tb_ram_tile -o tb && \
	  $(BUILD)/ram_tile/tb +verilator+seed+1 +verilator+rand+reset+2'

# Port budgets of the SDC on a stand-in netlist at both corners
.PHONY: sta-ports

sta-ports:
	@echo "== OpenSTA on syn/check/port_standin.v with syn/ibs.sdc"
	IBS_LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM IBS_STANDIN=$(abspath syn/check/port_standin.v) \
	  IBS_SDC=$(abspath syn/ibs.sdc) sta -no_init -no_splash -exit syn/check/port_timing.tcl

# Summary of a layout run, failing on a missing or unreadable report
PNR_REPORT_DIR ?= $(PNR_DIR)

.PHONY: pnr-report elab-units syn-units gate-merge gate-merge-rtl gate-reset gate-canon

ifeq ($(PNR_TOP),)
pnr-report:
	@rm -f $(SYN_BUILD)/pnr-report-failed.txt
	$(foreach unit,$(PNR_UNITS),$(call pnr_unit_report,$(unit)))
	@if [ -f $(SYN_BUILD)/pnr-report-failed.txt ]; then \
	  echo "FAIL pnr-report: $$(tr '\n' ' ' <$(SYN_BUILD)/pnr-report-failed.txt)"; exit 1; fi
	@echo "PASS pnr-report: $(words $(PNR_UNITS)) units"
else
pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR_REPORT_DIR) --design $(PNR_TOP)
endif

# Word-level cells, flip-flop bits, memories and widest mux select by unit, before mapping
ELAB_UNITS_LEVELS ?= 12
ELAB_UNITS_READ = read_slang --keep-hierarchy -D SYNTHESIS --ignore-assertions \
  -f rtl/ibs.f --top ibs_top -G LEVELS=$(ELAB_UNITS_LEVELS)

elab-units:
	@mkdir -p $(BUILD)/elab
	@echo "== yosys elaboration with the hierarchy kept, LEVELS=$(ELAB_UNITS_LEVELS)"
	$(YOSYS) -q -l $(BUILD)/elab/units.log -p '$(ELAB_UNITS_READ); hierarchy -top ibs_top; proc; opt; memory_collect; tee -q -o $(BUILD)/elab/units.stat stat -width'
	$(PYTHON) syn/elab_units.py $(BUILD)/elab/units.stat

# Cells and area by unit of the last synthesis
syn-units:
	$(PYTHON) scripts/syn_units.py $(SYN_DIR)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v \
	  --top $(SYN_TOP) --libs $(SYN_DIR)/libs.txt >$(SYN_DIR)/units.rpt && cat $(SYN_DIR)/units.rpt

# Gate-level checks of the 256-way netlist, outside CI
GATE_NETLIST ?= $(SYN_BUILD)/synth-l8/results/asap7/ibs_top/base/1_2_yosys.v
GATE_LEVELS ?= 8
GATE_CASE ?= dv/tests/cases/merge_7runs
GATE_CELLS = $(foreach group,AO_RVT_TT_201020 INVBUF_RVT_TT_201020 OA_RVT_TT_201020 SIMPLE_RVT_TT_201020,\
  $(IBS_PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_$(group).v)
IBS_PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
GATE_TB = dv/tb/tb_pkg.sv dv/tb/tb_axi_rd_sub.sv dv/tb/tb_axi_wr_sub.sv dv/tb/tb_axil_drv.sv \
  dv/tb/tb_port_mon.sv dv/tb/tb_top.sv
GATE_TB_FLAGS = -Idv/tb +define+IBS_GATE --timescale 1ns/1ps --top-module tb_top -GLEVELS=$(GATE_LEVELS)
GATE_ARGS ?=
GATE_RUN = +verilator+seed+1 +verilator+rand+reset+2 +case=$(GATE_CASE) $(GATE_ARGS)

# Counters in a netlist say nothing about the RTL
gate-merge gate-merge-rtl: override COVERAGE = 0

gate-merge:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate-merge: no netlist at $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(BUILD)/gate_merge
	@echo "== Verilator build of $(GATE_NETLIST)"
	$(VERILATOR_SIM) $(BUILD)/gate_merge rtl/common/ibs_pkg.sv $(GATE_TB) $(GATE_NETLIST) $(GATE_CELLS) \
	  syn/models/ibs_asap7_flops.v syn/models/ibs_fake_macros.sv +define+IBS_NETLIST -Wno-SPECIFYIGN \
	  $(GATE_TB_FLAGS) -o tb
	@echo "== merge case $(GATE_CASE) on the netlist"
	$(BUILD)/gate_merge/tb $(GATE_RUN) | tee $(BUILD)/gate_merge/run.log
	@grep -q '^PASS' $(BUILD)/gate_merge/run.log

# The same bench on the RTL, to tell a bench fault from a netlist fault.
# GATE_ASAP7=1 maps the memories onto the macro models as synthesis does.
GATE_ASAP7 ?= 0
GATE_RTL_MACROS = $(if $(filter 1,$(GATE_ASAP7)),+define+IBS_ASAP7 rtl/common/ibs_ram_tile.sv syn/models/ibs_fake_macros.sv)

gate-merge-rtl:
	@mkdir -p $(BUILD)/gate_merge_rtl
	@echo "== Verilator build of the RTL with the port-only bench"
	$(VERILATOR_SIM) $(BUILD)/gate_merge_rtl -f rtl/ibs.f $(GATE_RTL_MACROS) $(GATE_TB) $(GATE_TB_FLAGS) -o tb
	@echo "== merge case $(GATE_CASE) on the RTL"
	$(BUILD)/gate_merge_rtl/tb $(GATE_RUN) | tee $(BUILD)/gate_merge_rtl/run.log
	@grep -q '^PASS' $(BUILD)/gate_merge_rtl/run.log

gate-reset:
	@test -f $(GATE_NETLIST) || { echo "FAIL gate-reset: no netlist at $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(BUILD)/gate_reset
	@echo "== Icarus build of $(GATE_NETLIST)"
	iverilog -g2012 -o $(BUILD)/gate_reset/tb -s tb_gate_reset -Idv/tb -DIBS_NETLIST rtl/common/ibs_pkg.sv syn/check/tb_gate_reset.sv \
	  $(GATE_NETLIST) $(GATE_CELLS) $(IBS_PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v \
	  syn/models/ibs_fake_macros.sv
	@echo "== reset from X"
	vvp -n $(BUILD)/gate_reset/tb | tee $(BUILD)/gate_reset/run.log
	@grep -q '^PASS gate-reset' $(BUILD)/gate_reset/run.log

# Verilog of the design as the 256-way synthesis elaborated it, before any mapping.
# write_verilog has no form for $bwmux, and it writes $shiftx as a part-select whose
# base can be negative, which neither Verilator nor Icarus reads as Yosys means it.
# Both are mapped to gates first.
GATE_RTLIL ?= $(SYN_BUILD)/synth-l8/results/asap7/ibs_top/base/1_1_yosys_canonicalize.rtlil
GATE_CANON = $(BUILD)/gate_canon/ibs_top.v

gate-canon:
	@test -f $(GATE_RTLIL) || { echo "FAIL gate-canon: no elaborated design at $(GATE_RTLIL)"; exit 1; }
	@mkdir -p $(BUILD)/gate_canon
	@echo "== Verilog of $(GATE_RTLIL)"
	$(YOSYS) -q -p 'read_rtlil $(GATE_RTLIL); simplemap t:$$bwmux; techmap t:$$shiftx; opt_clean; write_verilog -noattr $(GATE_CANON)'
	@echo "PASS gate-canon: $(GATE_CANON)"
