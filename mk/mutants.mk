# One-line RTL mutants

.PHONY: mutants mutants-all

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

mutants-all:
	$(PYTHON) scripts/mutants.py run --all --jobs $(JOBS)
