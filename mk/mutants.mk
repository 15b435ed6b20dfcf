# One-line RTL mutants

.PHONY: mutants mutants-all

# Rows run when their test passed in the last make test, or passes here without a mutant.
# With MUTANTS_WAIT set, the verdicts come from a make test started beside this one.
MUTANTS_WAIT ?= 0
MUTANTS_TIMEOUT ?= 1800

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --results $(BUILD)/results --wait $(MUTANTS_WAIT) \
	  --timeout $(MUTANTS_TIMEOUT)

mutants-all:
	$(PYTHON) scripts/mutants.py run --all --jobs $(JOBS) --results $(BUILD)/results --timeout $(MUTANTS_TIMEOUT)

# Equivalence proofs of surviving mutants
EQY ?= eqy
EQY_LANE_LOOP := $(BUILD)/eqy/ckpt_lane_loop

.PHONY: prove-ckpt-lane-loop

prove-ckpt-lane-loop:
	@echo "== eqy, ckpt lane-write loop run once past the last lane"
	@rm -rf $(EQY_LANE_LOOP) && mkdir -p $(EQY_LANE_LOOP)
	@$(PYTHON) scripts/mutants.py apply M43 $(EQY_LANE_LOOP)/ibs_ckpt_queue.sv \
	  || { echo "FAIL prove-ckpt-lane-loop: row M43 does not apply"; exit 1; }
	@TMPDIR=/tmp $(EQY) -j $(JOBS) -f dv/mutants/ckpt_lane_loop.eqy -d $(EQY_LANE_LOOP)/work > $(EQY_LANE_LOOP)/eqy.log 2>&1 \
	  && grep -q "Successfully proved designs equivalent" $(EQY_LANE_LOOP)/eqy.log \
	  && echo "PASS prove-ckpt-lane-loop" \
	  || { tail -20 $(EQY_LANE_LOOP)/eqy.log; echo "FAIL prove-ckpt-lane-loop"; exit 1; }
