# Line and branch coverage

COVERAGE_TESTS ?=

.PHONY: coverage

# Run the registered tests with coverage and report each RTL unit
coverage:
	@$(PYTHON) dv/coverage/run_coverage.py --jobs $(JOBS) --build $(BUILD)/coverage \
	  $(if $(COVERAGE_TESTS),--tests $(COVERAGE_TESTS))
