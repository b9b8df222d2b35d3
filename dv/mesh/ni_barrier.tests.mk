# Network interface and barrier tests

# Network interface at core:mesh clock ratios, with the mesh at 600 MHz
NI_MESH_PERIOD := 1.666

TESTS += ni_ratio_1_4
ni_ratio_1_4_FILES := dv/mesh/ni/tb_ni.f
ni_ratio_1_4_TOP   := tb_ni
ni_ratio_1_4_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=6.664
ni_ratio_1_4_SEED  := 1

TESTS += ni_ratio_1_3
ni_ratio_1_3_FILES := dv/mesh/ni/tb_ni.f
ni_ratio_1_3_TOP   := tb_ni
ni_ratio_1_3_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=5.0
ni_ratio_1_3_SEED  := 2

TESTS += ni_ratio_2_3
ni_ratio_2_3_FILES := dv/mesh/ni/tb_ni.f
ni_ratio_2_3_TOP   := tb_ni
ni_ratio_2_3_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=2.5
ni_ratio_2_3_SEED  := 3

TESTS += ni_ratio_1_1
ni_ratio_1_1_FILES := dv/mesh/ni/tb_ni.f
ni_ratio_1_1_TOP   := tb_ni
ni_ratio_1_1_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=1.671
ni_ratio_1_1_SEED  := 4

# Barrier on 4x4 with stub participants, reporting its latency figure
TESTS += barrier_4x4_r2_3
barrier_4x4_r2_3_FILES := dv/mesh/barrier/tb_barrier.f
barrier_4x4_r2_3_TOP   := tb_barrier
barrier_4x4_r2_3_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=2.5 +figure=barrier_latency_4x4_r2_3
barrier_4x4_r2_3_SEED  := 1

TESTS += barrier_4x4_r1_3
barrier_4x4_r1_3_FILES := dv/mesh/barrier/tb_barrier.f
barrier_4x4_r1_3_TOP   := tb_barrier
barrier_4x4_r1_3_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=5.0 +figure=barrier_latency_4x4_r1_3
barrier_4x4_r1_3_SEED  := 2

# The same figure on the full-size 8x8 tree
TESTS += barrier_8x8_r2_3
barrier_8x8_r2_3_FILES  := dv/mesh/barrier/tb_barrier.f
barrier_8x8_r2_3_TOP    := tb_barrier
barrier_8x8_r2_3_PARAMS := MESH_X=8 MESH_Y=8
barrier_8x8_r2_3_ARGS   := +mesh_period=$(NI_MESH_PERIOD) +core_period=2.5 +figure=barrier_latency_8x8_r2_3
barrier_8x8_r2_3_SEED   := 3

TESTS += barrier_8x8_r1_3
barrier_8x8_r1_3_FILES  := dv/mesh/barrier/tb_barrier.f
barrier_8x8_r1_3_TOP    := tb_barrier
barrier_8x8_r1_3_PARAMS := MESH_X=8 MESH_Y=8
barrier_8x8_r1_3_ARGS   := +mesh_period=$(NI_MESH_PERIOD) +core_period=5.0 +figure=barrier_latency_8x8_r1_3
barrier_8x8_r1_3_SEED   := 4

# Termination-model counterexample: a core disabled at a step boundary, by an enable write and
# by a reset, at core:mesh 1:4 with a leaf slow to take releases
TESTS += barrier_disable_boundary_r1_4
barrier_disable_boundary_r1_4_FILES := dv/mesh/barrier/tb_barrier.f
barrier_disable_boundary_r1_4_TOP   := tb_barrier
barrier_disable_boundary_r1_4_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=6.664 +mode=disable_boundary
barrier_disable_boundary_r1_4_SEED  := 5

# Core enable cleared while the core is still in its step
TESTS += barrier_disable_mid_step_r1_4
barrier_disable_mid_step_r1_4_FILES := dv/mesh/barrier/tb_barrier.f
barrier_disable_mid_step_r1_4_TOP   := tb_barrier
barrier_disable_mid_step_r1_4_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=6.664 +mode=disable_mid_step
barrier_disable_mid_step_r1_4_SEED  := 6

# Delivered counts after a core reset with the array stopped and after a host reset in mid-step
TESTS += ni_reset_delivered
ni_reset_delivered_FILES := dv/mesh/ni/tb_ni.f
ni_reset_delivered_TOP   := tb_ni
ni_reset_delivered_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=6.664 +mode=reset_delivered
ni_reset_delivered_SEED  := 11

# Core enable written while a step runs comes into force at the next release
TESTS += ni_disable_mid_step
ni_disable_mid_step_FILES := dv/mesh/ni/tb_ni.f
ni_disable_mid_step_TOP   := tb_ni
ni_disable_mid_step_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=5.0 +mode=disable_mid_step
ni_disable_mid_step_SEED  := 12

# Old management response after two host resets, and requests flushed by a mesh reset
TESTS += ni_host_reset_twice
ni_host_reset_twice_FILES := dv/mesh/ni/tb_ni.f
ni_host_reset_twice_TOP   := tb_ni
ni_host_reset_twice_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=2.5 +mode=host_reset_twice
ni_host_reset_twice_SEED  := 13

# Directed: spikes, core responses and agent responses contending for VC 2 and the link, at 1:1
TESTS += ni_contention
ni_contention_FILES := dv/mesh/ni/tb_ni.f
ni_contention_TOP   := tb_ni
ni_contention_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=1.671 +mode=contention
ni_contention_SEED  := 7

# Directed: requests to the core just after its reset wait while its crossing reopens
TESTS += ni_reopen_hold
ni_reopen_hold_FILES := dv/mesh/ni/tb_ni.f
ni_reopen_hold_TOP   := tb_ni
ni_reopen_hold_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=6.664 +mode=reopen_hold
ni_reopen_hold_SEED  := 9

# Directed: reserved management operations at the tile agent's own words
TESTS += ni_agent_reserved_op
ni_agent_reserved_op_FILES := dv/mesh/ni/tb_ni.f
ni_agent_reserved_op_TOP   := tb_ni
ni_agent_reserved_op_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=2.5 +mode=reserved_op
ni_agent_reserved_op_SEED  := 1

# Rate of the core's interface at 1:1, both ways, with the host side at the mesh rate
TESTS += ni_rate_1_1
ni_rate_1_1_FILES := dv/mesh/ni/tb_ni.f
ni_rate_1_1_TOP   := tb_ni
ni_rate_1_1_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=1.671 +host_period=1.666 +mode=rate +ratio=1_1
ni_rate_1_1_SEED  := 8

# Learning build: epoch length and reward commanded at random points of the runs reach every
# participant with the release or stop they were sent with
TESTS += barrier_learning_r1_3
barrier_learning_r1_3_FILES  := dv/mesh/barrier/tb_barrier.f
barrier_learning_r1_3_TOP    := tb_barrier
barrier_learning_r1_3_ARGS   := +mesh_period=$(NI_MESH_PERIOD) +core_period=5.0 +figure=barrier_latency_4x4_learning_r1_3
barrier_learning_r1_3_PARAMS := LEARNING=1
barrier_learning_r1_3_SEED   := 7

# Release held by a core's leaf across a mesh reset, with the reset, the core's flag and the end of
# its busy phase in every order, cycle by cycle, and the next run's release after it
TESTS += leaf_release_reset_r1_4
leaf_release_reset_r1_4_FILES := dv/mesh/barrier/tb_leaf_release.f
leaf_release_reset_r1_4_TOP   := tb_leaf_release
leaf_release_reset_r1_4_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=6.664
leaf_release_reset_r1_4_SEED  := 1

TESTS += leaf_release_reset_r2_3
leaf_release_reset_r2_3_FILES := dv/mesh/barrier/tb_leaf_release.f
leaf_release_reset_r2_3_TOP   := tb_leaf_release
leaf_release_reset_r2_3_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=2.5
leaf_release_reset_r2_3_SEED  := 2

TESTS += leaf_release_reset_r1_1
leaf_release_reset_r1_1_FILES := dv/mesh/barrier/tb_leaf_release.f
leaf_release_reset_r1_1_TOP   := tb_leaf_release
leaf_release_reset_r1_1_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=1.671
leaf_release_reset_r1_1_SEED  := 3

# Disabled participants slower than the mesh, each walking after every release and stop, in
# quickly closing runs written back to back, with an enable written in mid-run
TESTS += barrier_disabled_lag_r1_4
barrier_disabled_lag_r1_4_FILES := dv/mesh/barrier/tb_barrier.f
barrier_disabled_lag_r1_4_TOP   := tb_barrier
barrier_disabled_lag_r1_4_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=6.664 +mode=disabled_lag
barrier_disabled_lag_r1_4_SEED  := 8

TESTS += barrier_disabled_lag_r1_3
barrier_disabled_lag_r1_3_FILES := dv/mesh/barrier/tb_barrier.f
barrier_disabled_lag_r1_3_TOP   := tb_barrier
barrier_disabled_lag_r1_3_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=5.0 +mode=disabled_lag
barrier_disabled_lag_r1_3_SEED  := 9

TESTS += barrier_disabled_lag_r1_1
barrier_disabled_lag_r1_1_FILES := dv/mesh/barrier/tb_barrier.f
barrier_disabled_lag_r1_1_TOP   := tb_barrier
barrier_disabled_lag_r1_1_ARGS  := +mesh_period=$(NI_MESH_PERIOD) +core_period=1.671 +mode=disabled_lag
barrier_disabled_lag_r1_1_SEED  := 10
