# Line and branch coverage from the Verilator runs of make test
# Include after the test fragments and the test rules. The Verilator test builds count coverage,
# and each Verilator run writes coverage.dat into its own result folder.

COVERAGE_DIR        ?= $(BUILD)/coverage
COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.txt
COVERAGE_MISSED     ?= dv/coverage/missed_points.txt
COVERAGE_PLAN       ?= doc/verification_plan.rst
COVERAGE_TARGET     ?= 90
VERILATOR_COVERAGE  ?= verilator_coverage

# Tests without a Verilator run hold no coverage (native programs, tests that name the simulator)
COVERAGE_OTHERS  := $(filter-out $(VERILATOR_TESTS),$(TESTS))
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
	@python3 dv/coverage/summarize.py --dir $(COVERAGE_DIR) --results $(BUILD)/test/verilator \
	  --tests "$(foreach test,$(VERILATOR_TESTS),$(test)=$(call verilator_dir,$(test)))" --others "$(COVERAGE_OTHERS)" \
	  --known $(KNOWN_FAILURES) --exclusions $(COVERAGE_EXCLUSIONS) --missed $(COVERAGE_MISSED) \
	  --plan $(COVERAGE_PLAN) --target $(COVERAGE_TARGET) --merge "$(VERILATOR_COVERAGE)"
