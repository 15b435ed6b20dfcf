# One-line RTL mutants

.PHONY: mutants mutants-all mutants-check

LINT_TARGETS += mutants-check

# Rows run when their test passed in the last make test, or passes here without a mutant.
# With MUTANTS_WAIT set, the verdicts come from a make test started beside this one.
MUTANTS_WAIT ?= 0
MUTANTS_TIMEOUT ?= 1800

# Wall-clock seconds for the whole target, 0 for none. A row not done by then fails.
MUTANTS_DEADLINE ?= 0

# Row selection: MUTANTS_ROWS=M58,M60 runs those rows, MUTANTS_ONLY=rtl/job/ the rows below a path
MUTANTS_ROWS ?=
MUTANTS_ONLY ?=
MUTANTS_SELECT = $(if $(MUTANTS_ROWS),--rows $(MUTANTS_ROWS)) $(if $(MUTANTS_ONLY),--only $(MUTANTS_ONLY))

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --results $(BUILD)/results --wait $(MUTANTS_WAIT) \
	  --timeout $(MUTANTS_TIMEOUT) --deadline $(MUTANTS_DEADLINE) $(MUTANTS_SELECT)

mutants-all:
	$(PYTHON) scripts/mutants.py run --all --jobs $(JOBS) --results $(BUILD)/results --timeout $(MUTANTS_TIMEOUT) \
	  $(MUTANTS_SELECT)

# Every row's line must still be found in its file
mutants-check:
	$(PYTHON) scripts/mutants.py check

# Equivalence proofs of surviving mutants with eqy: target name, row, module.
# The .eqy files read the mutated copy from build/eqy, so these run with BUILD=build.
EQY ?= eqy
EQY_PROOF_ROWS := ckpt-lane-loop:M43:ibs_ckpt_queue read-route-lane-loop:M58:ibs_read_route
EQY_PROOF_TARGETS := $(foreach p,$(EQY_PROOF_ROWS),prove-$(word 1,$(subst :, ,$(p))))

.PHONY: $(EQY_PROOF_TARGETS)

$(EQY_PROOF_TARGETS): prove-%:
	@set -- $(subst :, ,$(filter $*:%,$(EQY_PROOF_ROWS))); \
	  name=$$(echo $$1 | tr - _); dir=$(BUILD)/eqy/$$name; \
	  echo "== eqy, row $$2 in $$3"; \
	  rm -rf $$dir && mkdir -p $$dir; \
	  $(PYTHON) scripts/mutants.py apply $$2 $$dir/$$3.sv \
	    || { echo "FAIL prove-$*: row $$2 does not apply"; exit 1; }; \
	  TMPDIR=/tmp $(EQY) -j $(JOBS) -f dv/mutants/$$name.eqy -d $$dir/work > $$dir/eqy.log 2>&1 \
	    && grep -q "Successfully proved designs equivalent" $$dir/eqy.log \
	    && echo "PASS prove-$*" \
	    || { tail -20 $$dir/eqy.log; echo "FAIL prove-$*"; exit 1; }
