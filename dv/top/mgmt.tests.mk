# Management path, resets and host interface at the top level
# A test names its scenario in tests_mgmt.svh with +scenario=NAME in its ARGS.
MGMT_TOP_TESTS :=

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(MGMT_TOP_TESTS)
$(foreach test,$(MGMT_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(MGMT_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
