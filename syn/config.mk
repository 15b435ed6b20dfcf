# Ironbridge-Sort on ASAP7

IBS_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
IBS_SRC ?= $(abspath $(IBS_SYN_DIR)/..)
IBS_LEVELS ?= 8
IBS_TOP ?= ibs_top
IBS_PARAMS ?= LEVELS $(IBS_LEVELS)
IBS_EXTRA ?=

export PLATFORM = asap7
export DESIGN_NAME = $(IBS_TOP)
export DESIGN_NICKNAME = $(IBS_TOP)

# Design sources
export VERILOG_FILES = $(shell $(IBS_SYN_DIR)/flist.sh $(IBS_SRC) rtl/ibs.f) \
  $(IBS_SRC)/rtl/common/ibs_ram_tile.sv \
  $(foreach file,$(IBS_EXTRA),$(IBS_SRC)/extra/$(file))
export VERILOG_DEFINES = -D IBS_ASAP7
export VERILOG_TOP_PARAMS = $(IBS_PARAMS)
export SDC_FILE = $(IBS_SYN_DIR)/ibs.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

export ADDER_MAP_FILE :=

# Units left as black boxes, to time the rest of the block without them
export SYNTH_BLACKBOXES = $(IBS_BLACKBOXES)

# Memory macros
IBS_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
  fakeram7_256x34 fakeram7_256x32 fakeram7_64x28 fakeram7_64x25 fakeram7_64x21 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
IBS_PLATFORM = $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(foreach macro,$(IBS_MACROS),$(IBS_PLATFORM)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(IBS_MACROS),$(IBS_PLATFORM)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Let every detailed placement move repeaters and clock buffers off the macros.
# Repair and clock tree synthesis insert them on the straight line of a net, and
# between tightly packed macros the nearest free site can be farther than the
# default displacement allows. The stage hooks also let hold repair insert as
# many buffers as it needs.
export IBS_MAX_DISPLACEMENT = 2000
export DETAIL_PLACEMENT_ARGS = -max_displacement $(IBS_MAX_DISPLACEMENT)
export IBS_MAX_BUFFER_PERCENT = 100
IBS_STAGE_HOOKS = $(IBS_SYN_DIR)/stage_hooks.tcl
export PRE_CTS_TCL = $(IBS_STAGE_HOOKS)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(IBS_STAGE_HOOKS)
export PRE_GLOBAL_ROUTE_TCL = $(IBS_STAGE_HOOKS)

# Leave hold repair a margin for the change in parasitics from global to
# detailed routing, after which the flow repairs no more
export HOLD_SLACK_MARGIN = 10
export TNS_END_PERCENT = 100

# Worst slack by corner after every timed stage
IBS_CORNER_SLACK = $(IBS_SYN_DIR)/corner_slack.tcl
export POST_DETAIL_PLACE_TCL = $(IBS_CORNER_SLACK)
export POST_CTS_TCL = $(IBS_CORNER_SLACK)
export POST_GLOBAL_ROUTE_TCL = $(IBS_CORNER_SLACK)
export POST_FINAL_REPORT_TCL = $(IBS_CORNER_SLACK)
