# Line and branch coverage over the Verilator tests of make test, outside CI
# Include after the test fragments, so that TESTS and each test's files, top, parameters and
# plusargs are known.

COVERAGE_DIR        ?= $(BUILD)/coverage
COVERAGE_EXCLUSIONS ?= dv/coverage/exclusions.txt
COVERAGE_PLAN       ?= doc/verification_plan.rst
COVERAGE_TARGET     ?= 90
VERILATOR_COVERAGE  ?= verilator_coverage

# Cover properties and covergroups count as user points
COVERAGE_FLAGS := --coverage-line --coverage-user

# Programs run as they are (native) hold no RTL, so they have no coverage build
COVERAGE_TESTS   := $(VERILATOR_TESTS)
COVERAGE_OTHERS  := $(foreach test,$(TESTS),$(if $(filter verilator,$(call test_sims,$(test))),,$(test)))

# Tests with a time-out of their own are the long ones, so they go first to shorten the run
COVERAGE_LONG    := $(foreach test,$(COVERAGE_TESTS),$(if $($(test)_TIMEOUT),$(test)))
COVERAGE_ORDER   := $(COVERAGE_LONG) $(filter-out $(COVERAGE_LONG),$(COVERAGE_TESTS))
COVERAGE_RESULTS := $(foreach test,$(COVERAGE_ORDER),$(COVERAGE_DIR)/run/$(test)/result)

coverage_build_dir = $(COVERAGE_DIR)/build/$(call verilator_key,$(1))

.PHONY: coverage coverage-results

coverage:
	@start=$$SECONDS; \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(TEST_MAKE_JOBS) coverage-results || echo "coverage: some results could not be made"; \
	python3 dv/coverage/summarize.py --dir $(COVERAGE_DIR) --tests "$(COVERAGE_TESTS)" --others "$(COVERAGE_OTHERS)" \
	  --builds "$(COVERAGE_BUILDS)" \
	  --known $(KNOWN_FAILURES) --exclusions $(COVERAGE_EXCLUSIONS) --plan $(COVERAGE_PLAN) \
	  --target $(COVERAGE_TARGET) --merge "$(VERILATOR_COVERAGE)" --started $$((SECONDS - start))

coverage-results: $(COVERAGE_RESULTS)

# One instrumented build serves every test of the same file list, top and parameters

define coverage_build
$(call coverage_build_dir,$(1))/status: FORCE
	@dv/run_tests.sh build --dir $$(@D) --files "$($(1)_FILES)" --top "$($(1)_TOP)" --timeout $(BUILD_TIMEOUT) \
	  --command "$(VERILATOR_TEST) $(COVERAGE_FLAGS) -Mdir $$(@D)/obj -o sim --top-module $($(1)_TOP) $(addprefix -f ,$($(1)_FILES)) $(addprefix -G,$($(1)_PARAMS))"

endef

define coverage_test
$(COVERAGE_DIR)/run/$(1)/result: $(call coverage_build_dir,$(1))/status

endef

COVERAGE_BUILDS := $(sort $(foreach test,$(COVERAGE_TESTS),$(call verilator_key,$(test))))
$(foreach key,$(COVERAGE_BUILDS),$(eval $(call coverage_build,$(firstword $(foreach test,$(COVERAGE_TESTS),$(if $(filter $(key),$(call verilator_key,$(test))),$(test)))))))
$(foreach test,$(COVERAGE_TESTS),$(eval $(call coverage_test,$(test))))

# A data file left from an earlier run must never stand in for this one
$(COVERAGE_DIR)/run/%/result: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage.dat
	@dv/run_tests.sh run --name $* --sim verilator --dir $(@D) --files "$($*_FILES)" --top "$($*_TOP)" \
	  --timeout $(call test_timeout,$*) --built $(call coverage_build_dir,$*) \
	  --command "$(call coverage_build_dir,$*)/obj/sim +verilator+seed+$(call test_seed,$*) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(@D)/coverage.dat $(call test_plusargs,$*)"
