# Init command written to a core during a gated run, at points of one step swept over a test
# A test names its scenario in tests_run_init.svh with +scenario=NAME in its ARGS. Three cores are
# enabled, and the one that takes the init is a sink that only the host's unicast spikes reach.
# +init_points lists one run a point: dN writes the init N host cycles after the release of the
# step has reached the host, and pN once the core reads phase N of the step (3 once it is done).
RUN_INIT_TOP_TESTS :=

RUN_INIT_TOP_TESTS += top_init_during_run
top_init_during_run_ARGS := +scenario=init_during_run +ratio=2_3 +init_points=d0,d60,d150,d400
top_init_during_run_SEED := 62

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RUN_INIT_TOP_TESTS)
$(foreach test,$(RUN_INIT_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RUN_INIT_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
