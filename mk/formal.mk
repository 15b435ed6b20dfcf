# Formal proofs, each its own target so that they can run side by side

FORMAL_TIMEOUT ?= 600
FORMAL_RESULTS = $(BUILD)/formal/results
FORMAL_CHECKS = $(addprefix formal-tree-,$(TREE_PROOFS)) \
  $(addprefix formal-verdict-,$(filter-out formal-tree,$(FORMAL_TARGETS)))

# One tree proof
formal-tree-%:
	@mkdir -p $(BUILD)/tree/formal
	@scripts/result.sh $(FORMAL_RESULTS) $@ sh -c 'timeout $(FORMAL_TIMEOUT) $(SBY) -f \
	  -d $(BUILD)/tree/formal/$* dv/formal/tree/tree_$*.sby \
	  && grep -q "DONE (PASS" $(BUILD)/tree/formal/$*/logfile.txt && echo "PASS $@"'

# Any other proof target, with a verdict file
formal-verdict-%:
	@scripts/result.sh $(FORMAL_RESULTS) $* sh -c 'timeout $(FORMAL_TIMEOUT) \
	  $(MAKE) --no-print-directory $* && echo "PASS $*"'
