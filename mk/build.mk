# Whole-block lint and elaboration

LINT_TARGETS += lint-top
ELAB_TARGETS += elab-top

TOP_F := rtl/ibs.f

lint-top:
	@echo "== verilator lint, product build"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module ibs_top
	@echo "== verilator lint, layout build"
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(TOP_F) --top-module ibs_top -GLEVELS=8
	@echo "== slang, product and layout builds"
	$(SLANG) -q -f $(TOP_F) --top ibs_top
	$(SLANG) -q -f $(TOP_F) --top ibs_top -G LEVELS=8

elab-top:
	@mkdir -p $(BUILD)/elab
	@echo "== yosys elaboration, product build"
	$(YOSYS) -q -l $(BUILD)/elab/product.log -p 'read_slang -f $(TOP_F) --top ibs_top; tcl syn/elab_check.tcl'
	@echo "== yosys elaboration, layout build"
	$(YOSYS) -q -l $(BUILD)/elab/layout.log -p 'read_slang -f $(TOP_F) --top ibs_top -G LEVELS=8; tcl syn/elab_check.tcl'
