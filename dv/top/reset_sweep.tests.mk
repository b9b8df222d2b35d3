# Mesh resets swept over the delivery of a step at 1:4 and 1:1, and over a release's arrival at a core
# that walks its buffer (the dense network at 1:4, as in top_release_held_mesh_reset)
RESET_SWEEP_TOP_TESTS := top_mesh_reset_delivery_1_4 top_mesh_reset_delivery_1_1 top_release_window

top_mesh_reset_delivery_1_4_ARGS := +scenario=mesh_reset_delivery +ratio=1_4 +sweep_points=16
top_mesh_reset_delivery_1_4_SEED := 61
top_mesh_reset_delivery_1_1_ARGS := +scenario=mesh_reset_delivery +ratio=1_1 +sweep_points=16
top_mesh_reset_delivery_1_1_SEED := 62

top_release_window_ARGS := +scenario=release_window +ratio=1_4 +steps=4 +release_points=9 \
	$(DOUBLE_RESET_KNOBS)
top_release_window_SEED := 47

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(RESET_SWEEP_TOP_TESTS)
$(foreach test,$(RESET_SWEEP_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(RESET_SWEEP_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
