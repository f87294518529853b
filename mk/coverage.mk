# Coverage build of the tests, merged and checked per unit

PKD_COVERAGE_TESTS ?=
PKD_COVERAGE_JOBS ?=
PKD_COVERAGE_DIR = $(or $(PKD_BUILD_DIR),$(BUILD_DIR))/coverage

.PHONY: coverage coverage-report

# Run the tests with coverage, then report even when a test failed, so both verdicts are shown
coverage:
	@status=0; \
	  $(PYTHON) dv/run_tests.py --coverage $(if $(PKD_COVERAGE_JOBS),-j $(PKD_COVERAGE_JOBS)) \
	    $(PKD_COVERAGE_TESTS) || status=1; \
	  $(PYTHON) dv/coverage/report.py --dir $(PKD_COVERAGE_DIR) || status=1; \
	  exit $$status

# Report again on the data of the last coverage build
coverage-report:
	$(PYTHON) dv/coverage/report.py --dir $(PKD_COVERAGE_DIR)
