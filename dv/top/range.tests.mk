# Range sweeps and corner cases at the top level
# A test names its scenario in tests_range.svh with +scenario=NAME in its ARGS.
RANGE_TOP_TESTS :=

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RANGE_TOP_TESTS)
$(foreach test,$(RANGE_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RANGE_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
