# Line and branch coverage from the Verilator runs of make test
# Include after the test fragments and the test rules. The Verilator test builds count coverage,
# and each Verilator run writes coverage.dat into its own result folder. verilator_coverage merges
# the files and writes them as lcov files, and lcov sums them up. dv/coverage/check.py holds the
# totals to target and checks the cover points of the verification plan, which the tools cannot do.

COVERAGE_DIR        ?= $(BUILD)/coverage
COVERAGE_MISSED     ?= dv/coverage/missed_points.txt
COVERAGE_PLAN       ?= doc/verification_plan.rst
COVERAGE_TARGET     ?= 90
VERILATOR_COVERAGE  ?= verilator_coverage
LCOV                ?= lcov

COVERAGE_RESULTS := $(patsubst verilator/%,$(BUILD)/test/verilator/%/result,$(filter verilator/%,$(TEST_ORDER)))

.PHONY: coverage

# Results that make test has already written are taken as they are
coverage:
	+@missing=; \
	for result in $(COVERAGE_RESULTS); do test -f $$result || missing="$$missing $$result"; done; \
	if [ -n "$$missing" ]; then \
	  echo "coverage: running the Verilator tests that have no result"; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(TEST_MAKE_JOBS) $$missing \
	    || echo "coverage: some results could not be made"; \
	fi
	@python3 dv/coverage/check.py --dir $(COVERAGE_DIR) --results $(BUILD)/test/verilator \
	  --tests "$(foreach test,$(VERILATOR_TESTS),$(test)=$(call verilator_dir,$(test)))" \
	  --known $(KNOWN_FAILURES) --missed $(COVERAGE_MISSED) --plan $(COVERAGE_PLAN) \
	  --target $(COVERAGE_TARGET) --tool "$(VERILATOR_COVERAGE)" --lcov "$(LCOV)"
