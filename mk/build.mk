# Whole-block lint and elaboration

LINT_TARGETS += lint-top
ELAB_TARGETS += elab-top elab-full

.PHONY: elab-top elab-full

TOP_F := rtl/ibs.f

lint-top:
	@echo "== verilator lint, product build"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module ibs_top
	@echo "== verilator lint, layout build"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module ibs_top -GLEVELS=8
	@echo "== slang, product and layout builds"
	$(SLANG) -q -f $(TOP_F) --top ibs_top
	$(SLANG) -q -f $(TOP_F) --top ibs_top -G LEVELS=8

# The leaf cell clears and updates its 4,096-entry per-run tables in loops, so
# read_slang needs a higher unroll limit than its default of 4,000. The
# hierarchy is kept, as in synthesis, so that two submodules driving one
# interface field are seen before flattening merges them.
ELAB_SLANG := read_slang --keep-hierarchy --unroll-limit=16384 -f $(TOP_F) --top ibs_top

elab-top:
	@mkdir -p $(BUILD)/elab
	@echo "== yosys elaboration, layout build"
	$(YOSYS) -q -l $(BUILD)/elab/layout.log -p '$(ELAB_SLANG) -G LEVELS=8; tcl syn/elab_check.tcl'

elab-full:
	@mkdir -p $(BUILD)/elab
	@echo "== yosys elaboration, product build"
	$(YOSYS) -q -l $(BUILD)/elab/product.log -p '$(ELAB_SLANG); tcl syn/elab_check.tcl'
