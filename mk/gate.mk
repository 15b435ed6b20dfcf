# Gate-level checks unit by unit

.PHONY: gate-units gate-synth-units gate-reset-units gate-merge-units

# Every layout unit, the checked ones first, roughly smallest first. The lane
# CRCs of the read sums, the two store banks (ibs_ram_1r1w), staging_keys and
# the two halves of the forecast compare matrix are left out, because their
# outputs are data alone, so the check would have nothing to look at.
GATE_UNIT_ORDER = ckpt_lane csr read_ar read_timer read_ids read_report read_issue stall_predictor \
  job_engine tree_cell_1 tree_cell_8 staging_half ckpt_queue out_fifo rf_gab out_write_mgr key_norm \
  tree_cell_2 tree_cell_3 tree_cell_4 tree_cell_5 tree_cell_6 tree_cell_7 \
  read_tag_state tree_leaf_src out_integrity_in \
  read_sums_acc staging_pay_bank out_asm tree_store_1 tree_store_2 \
  tree_store_5 tree_store_6 tree_store_7 rf_sort_net_c rf_sort_net_a rf_sort_net_b read_tag_fields \
  read_tag_chain rf_sort_net_d
GATE_DATA_UNITS = read_sums_0 read_sums_1 read_sums_2 read_sums_3 staging_keys tree_store_3_bank tree_store_4_bank \
  staging_forecast_cmp_low staging_forecast_cmp_high
GATE_UNITS ?= $(GATE_UNIT_ORDER) $(filter-out $(GATE_UNIT_ORDER) $(GATE_DATA_UNITS),$(PNR_UNITS))

# Units whose top is the RTL module itself, with plain ports. The units with
# a wrapper as their top (csr, job_engine, out_asm, out_integrity_in,
# out_write_mgr, read_commit, rf_fetch, rf_place, staging_admit and
# staging_pool) cannot stand in for their RTL this way, and neither can
# read_timer and read_tag_fields, whose RTL has unpacked array ports where the
# netlist has vectors.
GATE_MERGE_UNITS ?= ckpt_lane stall_predictor read_ids tree_cell_8 rf_gab key_norm tree_cell_1 \
  ckpt_queue read_issue staging_half out_fifo read_ar read_report read_tag_state \
  tree_leaf_src read_sums_acc staging_pay_bank tree_store_1 tree_cell_2 tree_cell_3 tree_cell_4 \
  tree_cell_5 tree_cell_6 tree_cell_7 tree_store_2 tree_store_5 tree_store_6 tree_store_7 \
  tree_store_3_bank tree_store_4_bank read_sums_0 read_sums_1 read_sums_2 read_sums_3 \
  staging_keys read_tag_chain rf_sort_net_a rf_sort_net_b rf_sort_net_c rf_sort_net_d \
  read_route ckpt_ctrl tree_ctrl tree_report out_integrity_out staging_forecast_core \
  staging_forecast_win staging_forecast_cmp_low staging_forecast_cmp_high read_ctrl staging_raise

GATE_UNIT_DIR = $(BUILD)/gate_units
GATE_SEQ_CELLS = $(IBS_PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
GATE_UNIT_TOOL = $(PYTHON) syn/check/gate_unit.py

# A netlist of the unit's own layout run is taken first, then the unit synthesis.
# GATE_NETLIST_<unit> names another one.
gate_unit_synth_dir = $(SYN_BUILD)/synth-unit-$(1)
gate_unit_netlist = $(or $(GATE_NETLIST_$(1)),$(wildcard $(SYN_BUILD)/pnr-$(1)/results/asap7/$($(1)_TOP)/base/1_2_yosys.v),$(call gate_unit_synth_dir,$(1))/results/asap7/$($(1)_TOP)/base/1_2_yosys.v)

# Exceptions to the naming rule of syn/check/gate_unit.py. <unit>_GATE_QUALIFIED
# gives attributes that are checked only while their VALID is high, as
# VALID:name+name. <unit>_GATE_CONTROL, _GATE_DATA and _GATE_STROBE add
# control outputs, data outputs and strobe inputs by name.

# The wrapper folds the register outputs, enable, abort and preempt among them
csr_GATE_CONTROL := control_fold ring_base_fold
csr_GATE_QUALIFIED := s_axil_bvalid:s_axil_bresp s_axil_rvalid:s_axil_rresp

# The wrapper folds the job engine's register outputs, CKPT_INFO among them
job_engine_GATE_CONTROL := ckpt_info status_fold event_fold
job_engine_GATE_QUALIFIED := rec_valid:rec_data+rec_addr+rec_beats+rec_last \
  ckpt_cycles_valid:ckpt_cycles

# The commit queue owes the count tables a number of writes
ckpt_queue_GATE_CONTROL := owed

# A checkpoint beat carries its LAST beside its VALID
ckpt_ctrl_GATE_QUALIFIED := rec_valid:rec_last

# A line and a payload request carry their marks beside their VALID
out_asm_GATE_CONTROL := err_out
out_asm_GATE_QUALIFIED := line_valid:line_count+line_last+line_eot+line_eos+line_bad pay_req_valid:pay_req_free

# A pushed line carries its marks beside the push
out_integrity_out_GATE_QUALIFIED := push:push_count+push_last+push_eot+push_eos+push_bad

# The write port attributes count while their VALID is high, as in make gate-reset
out_write_mgr_GATE_CONTROL := err_out
out_write_mgr_GATE_QUALIFIED := m_axi_wr_wvalid:m_axi_wr_wlast+m_axi_wr_wstrb \
  m_axi_wr_awvalid:m_axi_wr_awid+m_axi_wr_awaddr+m_axi_wr_awlen+m_axi_wr_awsize+m_axi_wr_awburst+m_axi_wr_awcache+m_axi_wr_awprot

# The queued AR carries its kind beside valid_q, and the AR port its attributes
read_ar_GATE_QUALIFIED := valid_q:retry_q+ctrl_q \
  m_axi_rd_arvalid:m_axi_rd_arid+m_axi_rd_araddr+m_axi_rd_arlen+m_axi_rd_arsize+m_axi_rd_arburst+m_axi_rd_arcache+m_axi_rd_arprot

# The open and stale flags are state of every ID
read_ids_GATE_CONTROL := r_open stale
read_ids_GATE_QUALIFIED := cand_valid:cand r_open:is_ctrl

# The open flags of the two tags of a swept row
read_tag_fields_GATE_CONTROL := sweep_open

# The sweep row is a counter
read_timer_GATE_CONTROL := sweep_row
read_timer_GATE_QUALIFIED := hit_bank:hit_id pending:pending_tag

# A control read sent to the AR stage carries its retry mark beside send
read_ctrl_GATE_QUALIFIED := send:send_retry

# A take carries its line count, and a burst its kind and predecessor
read_issue_GATE_QUALIFIED := alloc_take:alloc_take_count burst_valid:burst_urgent+burst_prev_valid

# A held retry carries its request, and a chunk or arrival event its fields, beside their VALID
read_commit_GATE_QUALIFIED := retry_hold:retry_hold_req chunk_valid:chunk_half+chunk_count+chunk_last \
  arrive_valid:arrive_count

# The error record has no VALID of its own
read_report_GATE_CONTROL := err

# A burst end, a control beat, a staging beat and a sums pop carry their marks beside their VALID
read_route_GATE_QUALIFIED := end_valid:end_stale+end_ctrl ctrl_valid:ctrl_last \
  beat_valid:beat_half+beat_seed+beat_seed_only+beat_line_valid pop:pop_last

# A forecast pick carries its dry mark beside its VALID
staging_forecast_core_GATE_QUALIFIED := pick_valid:pick_dry

# A raised run and a placed leaf write carry their half beside their VALID
staging_admit_GATE_QUALIFIED := raise_push:raise_half
rf_place_GATE_QUALIFIED := wr_valid:wr_half

# The first key and the freed half of a run are read with their VALID
staging_half_GATE_QUALIFIED := first_valid:first_half+first_count+first_last \
  free_valid:free_half+free_last+free_left+free_credited

# Synthesize the unit unless a netlist is there
define gate_unit_synth
	@if [ -f $(call gate_unit_netlist,$(1)) ]; then echo "== unit $(1): netlist $(call gate_unit_netlist,$(1))"; \
	else echo "== unit $(1): make synth of $($(1)_TOP) ($($(1)_PARAMS))"; \
	  $(MAKE) --no-print-directory synth SYN_TOP=$($(1)_TOP) SYN_PARAMS="$($(1)_PARAMS)" SYN_EXTRA="$($(1)_EXTRA)" \
	    SYN_DIR=$(call gate_unit_synth_dir,$(1)) >$(GATE_UNIT_DIR)/$(1)/synth.log 2>&1 \
	  || { echo "FAIL synth of unit $(1), see $(GATE_UNIT_DIR)/$(1)/synth.log"; echo $(1) >>$(GATE_UNIT_DIR)/synth-failed.txt; }; fi

endef

# Port list of the netlist top, read by Yosys
define gate_unit_ports
	$(YOSYS) -q -p 'read_verilog $(call gate_unit_netlist,$(1)); hierarchy -top $($(1)_TOP); write_json $(GATE_UNIT_DIR)/$(1)/netlist.json'
endef

define gate_unit_reset
	@echo "== unit $(1): reset from X"
	@mkdir -p $(GATE_UNIT_DIR)/$(1)
	@rm -f $(GATE_UNIT_DIR)/$(1)/reset.log $(GATE_UNIT_DIR)/$(1)/tb
	@{ test -f $(call gate_unit_netlist,$(1)) || { echo "FAIL gate-reset $(1): no netlist at $(call gate_unit_netlist,$(1))"; false; }; } && \
	  $(call gate_unit_ports,$(1)) && \
	  $(GATE_UNIT_TOOL) bench --json $(GATE_UNIT_DIR)/$(1)/netlist.json --top $($(1)_TOP) --unit $(1) \
	    --control "$($(1)_GATE_CONTROL)" --data "$($(1)_GATE_DATA)" --strobe "$($(1)_GATE_STROBE)" --qualified "$($(1)_GATE_QUALIFIED)" \
	    --out $(GATE_UNIT_DIR)/$(1)/tb_gate_unit.sv && \
	  iverilog -g2012 -o $(GATE_UNIT_DIR)/$(1)/tb -s tb_gate_unit $(GATE_UNIT_DIR)/$(1)/tb_gate_unit.sv \
	    $(call gate_unit_netlist,$(1)) $(GATE_CELLS) $(GATE_SEQ_CELLS) syn/models/ibs_fake_macros.sv \
	    >$(GATE_UNIT_DIR)/$(1)/iverilog.log 2>&1 && \
	  vvp -n $(GATE_UNIT_DIR)/$(1)/tb >$(GATE_UNIT_DIR)/$(1)/reset.log 2>&1; \
	  cat $(GATE_UNIT_DIR)/$(1)/reset.log 2>/dev/null; \
	  grep -q '^PASS gate-reset $(1)$$' $(GATE_UNIT_DIR)/$(1)/reset.log 2>/dev/null \
	  || { echo "FAIL gate-reset $(1)"; echo $(1) >>$(GATE_UNIT_DIR)/reset-failed.txt; }

endef

gate-synth-units:
	@mkdir -p $(foreach unit,$(GATE_UNITS),$(GATE_UNIT_DIR)/$(unit))
	@rm -f $(GATE_UNIT_DIR)/synth-failed.txt
	$(foreach unit,$(GATE_UNITS),$(call gate_unit_synth,$(unit)))
	@if [ -f $(GATE_UNIT_DIR)/synth-failed.txt ]; then \
	  echo "FAIL gate-synth-units: $$(tr '\n' ' ' <$(GATE_UNIT_DIR)/synth-failed.txt)"; exit 1; fi
	@echo "PASS gate-synth-units: $(words $(GATE_UNITS)) units"

gate-reset-units:
	@mkdir -p $(foreach unit,$(GATE_UNITS),$(GATE_UNIT_DIR)/$(unit))
	@rm -f $(GATE_UNIT_DIR)/reset-failed.txt
	$(foreach unit,$(GATE_UNITS),$(call gate_unit_synth,$(unit))$(call gate_unit_reset,$(unit)))
	@if [ -f $(GATE_UNIT_DIR)/reset-failed.txt ]; then \
	  echo "FAIL gate-reset-units: $$(tr '\n' ' ' <$(GATE_UNIT_DIR)/reset-failed.txt)"; exit 1; fi
	@echo "PASS gate-reset-units: $(words $(GATE_UNITS)) units"

# The top-level bench on the RTL with one unit's netlist in place of every
# instance whose parameters are the unit's. The netlist modules are renamed
# with a gate_ prefix, and an adapter with the RTL module's name and ports
# picks the netlist or a renamed copy of the RTL by the instance parameters.
gate_unit_rtl = $(firstword $(wildcard rtl/*/$($(1)_TOP).sv))
GATE_MERGE_RTL = +define+IBS_ASAP7 rtl/common/ibs_ram_tile.sv syn/models/ibs_fake_macros.sv

define gate_unit_merge
	@echo "== unit $(1): merge case $(GATE_CASE) with the netlist in place of $($(1)_TOP)"
	@mkdir -p $(GATE_UNIT_DIR)/$(1)/merge
	@rm -f $(GATE_UNIT_DIR)/$(1)/merge/run.log $(GATE_UNIT_DIR)/$(1)/merge/obj/tb
	@{ test -f $(call gate_unit_netlist,$(1)) || { echo "FAIL gate-merge $(1): no netlist at $(call gate_unit_netlist,$(1))"; false; }; } && \
	  { test -n "$(call gate_unit_rtl,$(1))" || { echo "FAIL gate-merge $(1): no RTL file of $($(1)_TOP)"; false; }; } && \
	  $(call gate_unit_ports,$(1)) && \
	  $(GATE_UNIT_TOOL) rename --json $(GATE_UNIT_DIR)/$(1)/netlist.json --top $($(1)_TOP) --out $(GATE_UNIT_DIR)/$(1)/merge/rename.ys && \
	  $(YOSYS) -q -p 'read_verilog $(call gate_unit_netlist,$(1)); hierarchy -top $($(1)_TOP); script $(GATE_UNIT_DIR)/$(1)/merge/rename.ys; write_verilog -noattr $(GATE_UNIT_DIR)/$(1)/merge/netlist.v' && \
	  $(GATE_UNIT_TOOL) adapter --rtl $(call gate_unit_rtl,$(1)) --module $($(1)_TOP) --unit $(1) --params "$($(1)_PARAMS)" \
	    --netlist-top $($(1)_TOP) --json $(GATE_UNIT_DIR)/$(1)/netlist.json --out $(GATE_UNIT_DIR)/$(1)/merge/adapter.sv --rtl-out $(GATE_UNIT_DIR)/$(1)/merge/$($(1)_TOP)_rtl.sv && \
	  syn/flist.sh . rtl/ibs.f | grep -v '/$($(1)_TOP)\.sv$$' >$(GATE_UNIT_DIR)/$(1)/merge/rtl.f && \
	  echo "== Verilator build, log in $(GATE_UNIT_DIR)/$(1)/merge/build.log" && \
	  $(VERILATOR_SIM) $(GATE_UNIT_DIR)/$(1)/merge/obj -f $(GATE_UNIT_DIR)/$(1)/merge/rtl.f $(GATE_MERGE_RTL) \
	    $(GATE_UNIT_DIR)/$(1)/merge/$($(1)_TOP)_rtl.sv $(GATE_UNIT_DIR)/$(1)/merge/adapter.sv $(GATE_UNIT_DIR)/$(1)/merge/netlist.v \
	    $(GATE_CELLS) syn/models/ibs_asap7_flops.v $(GATE_TB) -Wno-SPECIFYIGN $(GATE_TB_FLAGS) -o tb \
	    >$(GATE_UNIT_DIR)/$(1)/merge/build.log 2>&1 && \
	  echo "== merge case $(GATE_CASE)" && \
	  $(GATE_UNIT_DIR)/$(1)/merge/obj/tb $(GATE_RUN) >$(GATE_UNIT_DIR)/$(1)/merge/run.log 2>&1; \
	  grep -E '^(GATE|PASS|FAIL|ERROR)' $(GATE_UNIT_DIR)/$(1)/merge/run.log 2>/dev/null | head -20; \
	  instances=$$(grep -c 'is the netlist of unit' $(GATE_UNIT_DIR)/$(1)/merge/run.log 2>/dev/null); \
	  changes=$$(sed -n 's/.*inputs changed in \([0-9]*\) cycles/\1/p' $(GATE_UNIT_DIR)/$(1)/merge/run.log 2>/dev/null | sort -n | tail -1); \
	  if ! grep -q '^PASS' $(GATE_UNIT_DIR)/$(1)/merge/run.log 2>/dev/null; then \
	    echo "FAIL gate-merge $(1)"; echo $(1) >>$(GATE_UNIT_DIR)/merge-failed.txt; \
	  elif [ "$${instances:-0}" -eq 0 ]; then \
	    echo "FAIL gate-merge $(1): no instance took the netlist"; echo $(1) >>$(GATE_UNIT_DIR)/merge-failed.txt; \
	  elif [ "$${changes:-0}" -le 2 ]; then \
	    echo "FAIL gate-merge $(1): the case leaves the netlist idle"; echo $(1) >>$(GATE_UNIT_DIR)/merge-failed.txt; \
	  else echo "PASS gate-merge $(1): $$instances instances, inputs changed in up to $$changes cycles"; fi

endef

# Counters in a netlist say nothing about the RTL
gate-merge-units: override COVERAGE = 0

gate-merge-units:
	@mkdir -p $(foreach unit,$(GATE_MERGE_UNITS),$(GATE_UNIT_DIR)/$(unit))
	@rm -f $(GATE_UNIT_DIR)/merge-failed.txt
	$(foreach unit,$(GATE_MERGE_UNITS),$(call gate_unit_synth,$(unit))$(call gate_unit_merge,$(unit)))
	@if [ -f $(GATE_UNIT_DIR)/merge-failed.txt ]; then \
	  echo "FAIL gate-merge-units: $$(tr '\n' ' ' <$(GATE_UNIT_DIR)/merge-failed.txt)"; exit 1; fi
	@echo "PASS gate-merge-units: $(words $(GATE_MERGE_UNITS)) units"

gate-units: gate-reset-units gate-merge-units
