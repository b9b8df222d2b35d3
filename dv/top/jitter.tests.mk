# Top-level tests under the synchronizer model (dv/common/sync_jitter.tests.mk makes the copies)
# One test for the reset of each domain, the ratios 1:2 and 1:1 from the ratio sweep (the others
# come with the reset tests), and a stop in a run, each at two seeds of the model. Every copy
# shares one top-level build of the jitter file list.
SYNC_JITTER_TOP_FILES := $(SYNC_JITTER_DIR)/tb_top.f
SYNC_JITTER_TOP_TESTS := top_core_reset_integrate top_mesh_reset_mgmt top_host_reset_mid_step \
	top_array_reset_first_access top_ratio_sweep top_stop_during_run
$(call sync_jitter_copies,$(SYNC_JITTER_TOP_TESTS),$(SYNC_JITTER_TOP_FILES))

# A release held in core (1,1)'s leaf across a mesh reset, with the release's synchronizer and the
# four that raise the core's mesh-reset flag forced to opposite delays, either way round. Each
# sweeps the reset over 8 points 2 mesh cycles apart from the release's arrival at the core.
JITTER_HELD_KNOBS := +scenario=jitter_release_held +ratio=1_4 +steps=18 +sweep_points=8 +sweep_step=2 \
	+sync_jitter_words $(DOUBLE_RESET_KNOBS)
SYNC_JITTER_HELD_TESTS := jitter_top_release_held_slow_release jitter_top_release_held_slow_flag
jitter_top_release_held_slow_release_ARGS = $(JITTER_HELD_KNOBS) +release_extra=1 +flag_extra=0
jitter_top_release_held_slow_flag_ARGS    = $(JITTER_HELD_KNOBS) +release_extra=0 +flag_extra=1
TESTS += $(SYNC_JITTER_HELD_TESTS)
$(foreach test,$(SYNC_JITTER_HELD_TESTS),$(eval $(test)_FILES := $(SYNC_JITTER_TOP_FILES)))
$(foreach test,$(SYNC_JITTER_HELD_TESTS),$(eval $(test)_TOP := tb_top))
$(foreach test,$(SYNC_JITTER_HELD_TESTS),$(eval $(test)_SEED := 47))
$(foreach test,$(SYNC_JITTER_HELD_TESTS),$(eval $(test)_TIMEOUT := 1800))
