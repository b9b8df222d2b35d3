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
