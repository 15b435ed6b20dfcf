# Merge tree

LINT_TARGETS += lint-tree
FORMAL_TARGETS += formal-tree

TREE_F := rtl/tree.f
TREE_WRAP := dv/formal/tree/ibs_tree_formal.sv
TREE_SYN_WRAP := dv/unit/tree/ibs_tree_level_syn.sv
TREE_BUILDS := 3,1,4 8,7,132 12,7,132
TREE_PROOFS := sorted conserve fifo shallow shallow_full settled latency

lint-tree:
	@for b in $(TREE_BUILDS); do \
	  set -- $$(echo $$b | tr , ' '); \
	  echo "lint-tree: LEVELS=$$1 DEEP_LEVELS=$$2 KEY_W=$$3"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(TREE_F) $(TREE_WRAP) \
	    --top-module ibs_tree_formal -GLEVELS=$$1 -GDEEP_LEVELS=$$2 -GKEY_W=$$3 || exit 1; \
	  $(SLANG) -q -f $(COMMON_F) -f $(TREE_F) $(TREE_WRAP) --top ibs_tree_formal \
	    -G LEVELS=$$1 -G DEEP_LEVELS=$$2 -G KEY_W=$$3 || exit 1; \
	done
	@for level in 5 8 10 11 12; do \
	  echo "lint-tree: synthesis wrapper, LEVEL=$$level"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(TREE_F) $(TREE_SYN_WRAP) \
	    --top-module ibs_tree_level_syn -GLEVEL=$$level || exit 1; \
	done
	@for top in ibs_tree_ctrl ibs_tree_report; do \
	  echo "lint-tree: layout unit $$top, LEVELS=8"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(COMMON_F) -f $(TREE_F) \
	    --top-module $$top -GLEVELS=8 || exit 1; \
	  $(SLANG) -q -f $(COMMON_F) -f $(TREE_F) --top $$top -G LEVELS=8 || exit 1; \
	done

formal-tree:
	@mkdir -p $(BUILD)/tree/formal
	@for p in $(TREE_PROOFS); do \
	  echo "formal-tree: proof $$p"; \
	  timeout 600 $(SBY) -f -d $(BUILD)/tree/formal/$$p dv/formal/tree/tree_$$p.sby || exit 1; \
	done
	@echo "formal-tree: all proofs passed"

# Equivalence proofs of surviving tree mutants
TREE_PROOF_ROWS := tree-cell-table-loop:M48:ibs_tree_cell_table tree-store-loop:M50:ibs_tree_store \
  tree-table-forward-reset:M46:ibs_tree_table
TREE_PROOF_TARGETS := $(foreach p,$(TREE_PROOF_ROWS),prove-$(word 1,$(subst :, ,$(p))))

.PHONY: $(TREE_PROOF_TARGETS)

$(TREE_PROOF_TARGETS): prove-%:
	@set -- $(subst :, ,$(filter $*:%,$(TREE_PROOF_ROWS))); \
	  name=$$(echo $$1 | tr - _); dir=build/equiv/$$name; \
	  echo "== yosys equiv, row $$2 in $$3"; \
	  rm -rf $$dir && mkdir -p $$dir; \
	  $(PYTHON) scripts/mutants.py apply $$2 $$dir/$$3.sv \
	    || { echo "FAIL prove-$*: row $$2 does not apply"; exit 1; }; \
	  yosys -q -l $$dir/yosys.log dv/mutants/$$name.ys > /dev/null 2>&1 \
	    && grep -q "Equivalence successfully proven" $$dir/yosys.log \
	    && echo "PASS prove-$*" \
	    || { tail -5 $$dir/yosys.log; echo "FAIL prove-$*"; exit 1; }
