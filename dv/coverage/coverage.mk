# Line and branch coverage

COVERAGE_TESTS ?=

.PHONY: coverage coverage-all

# Run the registered tests with coverage and report each RTL unit
coverage:
	@$(PYTHON) dv/coverage/run_coverage.py --jobs $(JOBS) --build $(BUILD)/coverage \
	  $(if $(COVERAGE_TESTS),--tests $(COVERAGE_TESTS))

# Run every test, the left-out ones too, and show what each left-out run adds
coverage-all:
	@$(PYTHON) dv/coverage/run_coverage.py --all --jobs $(JOBS) --build $(BUILD)/coverage_all; \
	  status=$$?; $(PYTHON) dv/coverage/coverage_gain.py --build $(BUILD)/coverage_all && exit $$status
