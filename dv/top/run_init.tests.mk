# Init command written to a core during a gated run, at points of one step swept over a test
# A test names its scenario in tests_run_init.svh with +scenario=NAME in its ARGS. Three cores are
# enabled, and the one that takes the init is a sink that only the host's unicast spikes reach.
# +init_points lists one run a point: dN writes the init N host cycles after the release of the
# step has reached the host, and pN once the core reads phase N of the step (3 once it is done).
RUN_INIT_TOP_TESTS :=

# The delay swept at 2:3, and at 1:4, where the host sees the release well before the core takes it
RUN_INIT_TOP_TESTS += top_init_during_run top_init_during_run_1_4
top_init_during_run_ARGS     := +scenario=init_during_run +ratio=2_3 +init_points=d0,d60,d150,d400
top_init_during_run_SEED     := 62
top_init_during_run_1_4_ARGS := +scenario=init_during_run +ratio=1_4 +init_points=d0,d30,d120,d300
top_init_during_run_1_4_SEED := 65

# The init written once the core reads integrate, update and done, with the core at 1:2
RUN_INIT_TOP_TESTS += top_init_phases
top_init_phases_ARGS := +scenario=init_during_run +ratio=1_2 +init_points=p1,p2,p3,d250
top_init_phases_SEED := 66

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RUN_INIT_TOP_TESTS)
$(foreach test,$(RUN_INIT_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RUN_INIT_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
