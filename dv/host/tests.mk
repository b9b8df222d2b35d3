# Host interface tests: the interface alone against models of its network interface, root and leaf

TESTS += host_if
host_if_FILES := dv/host/tb_host_if.f
host_if_TOP   := tb_host_if
host_if_ARGS  := +host_period=2.5 +mesh_period=1.667
host_if_SEED  := 1

TESTS += host_if_slow_mesh
host_if_slow_mesh_FILES := dv/host/tb_host_if.f
host_if_slow_mesh_TOP   := tb_host_if
host_if_slow_mesh_ARGS  := +host_period=2.5 +mesh_period=6.667
host_if_slow_mesh_SEED  := 2

# Learning build: the learning registers and their commands to the root
TESTS += host_if_learning
host_if_learning_FILES  := dv/host/tb_host_if.f
host_if_learning_TOP    := tb_host_if
host_if_learning_ARGS   := +host_period=2.5 +mesh_period=1.667
host_if_learning_PARAMS := LEARNING=1
host_if_learning_SEED   := 3
