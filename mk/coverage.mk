# Code and functional coverage over the test runs

COVERAGE_MIN ?= 90
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt

.PHONY: coverage coverage-report

# Run the tests on the coverage build, then judge the merged counters
coverage:
	@$(MAKE) --no-print-directory test COVERAGE=1; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report && exit $$status

coverage-report:
	@$(PYTHON) scripts/coverage.py --runs $(COVERAGE_DIR)/runs --out $(COVERAGE_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --results $(BUILD)/results --min $(COVERAGE_MIN) \
	  --known dv/known_issues.txt
