# Read scheduler

LINT_TARGETS += lint-read
TEST_TARGETS += test-read test-read-fifo
FORMAL_TARGETS += formal-read

READ_F := rtl/read.f
READ_TB := dv/unit/read/ibs_read_tags_chk.sv dv/unit/read/tb_read_pkg.sv dv/unit/read/tb_read_axi_mem.sv \
  dv/unit/read/tb_read_stage_sink.sv dv/unit/read/tb_read.sv
READ_FORMAL := dv/formal/read/ibs_read_formal.sv
READ_COMMIT_WRAP := dv/unit/read/ibs_read_commit_wrap.sv

lint-read:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(READ_F) $(READ_FORMAL) \
	  --top-module ibs_read_formal
	$(SLANG) -q -f $(COMMON_F) -f $(READ_F) $(READ_FORMAL) --top ibs_read_formal
	@echo "== verilator and slang, read layout units at LEVELS=8"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(READ_F) --top-module ibs_read_route -GLEVELS=8
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(READ_F) $(READ_COMMIT_WRAP) \
	  --top-module ibs_read_commit_wrap -GLEVELS=8 -GAR_DEPTH=5
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(READ_F) --top-module ibs_read_ctrl
	$(SLANG) -q -f $(COMMON_F) -f $(READ_F) --top ibs_read_route -G LEVELS=8
	$(SLANG) -q -f $(COMMON_F) -f $(READ_F) --top ibs_read_ctrl
	$(SLANG) -q -f $(COMMON_F) -f $(READ_F) $(READ_COMMIT_WRAP) --top ibs_read_commit_wrap -G LEVELS=8 -G AR_DEPTH=5

READ_SEEDS ?= 1 2 3

# Every seed starts from its own random flop and RAM contents
test-read:
	@$(RESULT) test-read sh -c '$(VERILATOR_SIM) $(BUILD)/read/tb -f $(COMMON_F) -f $(READ_F) \
	  dv/checkers/ibs_read_chk.sv $(READ_TB) --top-module tb_read -o tb && \
	  for seed in $(READ_SEEDS); do \
	    echo "running seed $$seed"; \
	    $(BUILD)/read/tb/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	  done'

# The commit and retry queues are read over two stages, so their FIFO has its own bench
test-read-fifo:
	@$(RESULT) test-read-fifo sh -c '$(VERILATOR_SIM) $(BUILD)/read/fifo -f $(COMMON_F) rtl/read/ibs_read_split.sv \
	  rtl/read/ibs_read_fifo.sv dv/unit/read/tb_read_fifo.sv --top-module tb_read_fifo -o tb && \
	  for seed in $(READ_SEEDS); do \
	    echo "running seed $$seed"; \
	    $(BUILD)/read/fifo/tb +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	  done'

formal-read:
	rm -rf $(BUILD)/read/formal
	mkdir -p $(BUILD)/read/formal
	cat $(COMMON_F) $(READ_F) | sed 's#^#$(CURDIR)/#' > $(BUILD)/read/formal/files.f
	echo $(CURDIR)/$(READ_FORMAL) >> $(BUILD)/read/formal/files.f
	cp dv/formal/read/read.sby $(BUILD)/read/formal/
	cd $(BUILD)/read/formal && $(SBY) -f read.sby

# Word-level cells and the widest select of the full-size read scheduler, before mapping
ELAB_READ_SCRIPT = read_slang --keep-hierarchy -D SYNTHESIS --ignore-assertions -f $(COMMON_F) -f $(READ_F) \
  dv/unit/read/ibs_read_sched_flat.sv --top ibs_read_sched_flat -G LEVELS=12; hierarchy -top ibs_read_sched_flat; \
  proc; opt; memory_collect; tee -q -o $(BUILD)/elab/read.stat stat -width

.PHONY: elab-read
elab-read:
	@mkdir -p $(BUILD)/elab
	@echo "== yosys elaboration of ibs_read_sched_flat, LEVELS=12"
	$(YOSYS) -q -l $(BUILD)/elab/read.log -p '$(ELAB_READ_SCRIPT)'
	$(PYTHON) syn/elab_units.py $(BUILD)/elab/read.stat --top ibs_read_sched_flat
