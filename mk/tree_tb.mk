# Merge tree testbench

TREE_TB_DIR := $(BUILD)/tree-tb
TREE_TB_RTL ?= -f rtl/tree.f
TREE_TB_SRC := dv/unit/tree/tb_tree_pkg.sv dv/unit/tree/tb_tree_ref.sv \
  dv/unit/tree/tb_tree_leaves.sv dv/unit/tree/tb_tree_root.sv dv/unit/tree/tb_tree.sv
TREE_TB_CHK = $(wildcard dv/checkers/ibs_fifo_chk.sv dv/checkers/ibs_tree_chk.sv) \
  dv/unit/tree/tb_tree_copy_chk.sv

# Only the LEVELS 12 build runs simulations of more than a few seconds
tree_tb_verilator = $(if $(filter l12,$(1)),$(VERILATOR_SIM),$(VERILATOR_QUICK))

# Build one bench configuration under a lock, because several tests share it
tree_tb_run = mkdir -p $(TREE_TB_DIR) && \
  flock $(TREE_TB_DIR)/$(1).lock $(call tree_tb_verilator,$(1)) $(TREE_TB_DIR)/$(1) \
  -f rtl/common.f $(TREE_TB_RTL) $(TREE_TB_CHK) $(TREE_TB_SRC) \
  --top-module tb_tree $(2) -o tb && \
  $(TREE_TB_DIR)/$(1)/tb +verilator+seed+$(4) +seed=$(4) +test=$(3) $(5)

tree_tb_l3 = $(call tree_tb_run,l3,-GLEVELS=3,$(1),$(2),$(3))
tree_tb_l3k4 = $(call tree_tb_run,l3k4,-GLEVELS=3 -GKEY_W=4,$(1),$(2),$(3))
tree_tb_l8 = $(call tree_tb_run,l8,-GLEVELS=8,$(1),$(2),$(3))
tree_tb_l12 = $(call tree_tb_run,l12,-GLEVELS=12,$(1),$(2),$(3))

TREE_TESTS := test-tree-basic test-tree-l8 test-tree-l12 test-tree-equal test-tree-deep \
  test-tree-deep-rate test-tree-backpressure test-tree-ecc test-tree-abort test-tree-rate test-tree-local \
  test-tree-local-rate test-tree-table

TEST_TARGETS += $(TREE_TESTS)

.PHONY: $(TREE_TESTS)

test-tree-basic:
	@$(RESULT) $@ sh -c '$(call tree_tb_l3,random,101,+jobs=16) && \
	  $(call tree_tb_l3,equal,102,+jobs=6) && \
	  $(call tree_tb_l3k4,random,103,+jobs=16)'

test-tree-l8:
	@$(RESULT) $@ sh -c '$(call tree_tb_l8,random,201,+jobs=4)'

test-tree-l12:
	@$(RESULT) $@ sh -c '$(call tree_tb_l12,random,301,+jobs=2)'

test-tree-equal:
	@$(RESULT) $@ sh -c '$(call tree_tb_l12,equal,401,+jobs=2)'

test-tree-deep:
	@$(RESULT) $@ sh -c '$(call tree_tb_l12,deep,501,)'

# The deep-channel rate is checked against the cycle model's depth-8 figures, written first
TREE_DEEP_MODEL := $(TREE_TB_DIR)/deep_rate_model.txt

$(TREE_DEEP_MODEL): dv/unit/tree/deep_rate_bound.py
	@mkdir -p $(TREE_TB_DIR)
	$(PYTHON) dv/unit/tree/deep_rate_bound.py --figures $@.tmp && mv $@.tmp $@

test-tree-deep-rate: $(TREE_DEEP_MODEL)
	@$(RESULT) $@ sh -c '$(call tree_tb_l12,deep_rate,501,+deep_model=$(abspath $(TREE_DEEP_MODEL)))'

test-tree-backpressure:
	@$(RESULT) $@ sh -c '$(call tree_tb_l8,backpressure,601,+jobs=4)'

test-tree-ecc:
	@$(RESULT) $@ sh -c '$(call tree_tb_l8,ecc,701,)'

test-tree-abort:
	@$(RESULT) $@ sh -c '$(call tree_tb_l8,abort,801,) && $(call tree_tb_l3,abort,802,) && \
	  $(call tree_tb_l12,abort,803,)'

test-tree-rate:
	@$(RESULT) $@ sh -c '$(call tree_tb_l12,rate,901,+length=48)'

test-tree-local:
	@$(RESULT) $@ sh -c '$(call tree_tb_l3,local,1001,) && $(call tree_tb_l8,local,1002,)'

test-tree-local-rate:
	@$(RESULT) $@ sh -c '$(call tree_tb_l12,local_rate,1003,)'

test-tree-table:
	@$(RESULT) $@ sh -c '$(call tree_tb_l8,table,1101,) && $(call tree_tb_l12,table,1102,)'

# Rate that depth-8 FIFOs allow one deep channel, from a cycle model of the cells above the boundary
.PHONY: tree-deep-bound

tree-deep-bound:
	$(PYTHON) dv/unit/tree/deep_rate_bound.py
