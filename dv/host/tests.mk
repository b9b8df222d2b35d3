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

# Directed: WRAP bursts of every length and size, and an interrupt cause meeting its clear
TESTS += host_wrap_lengths
host_wrap_lengths_FILES := dv/host/tb_host_if.f
host_wrap_lengths_TOP   := tb_host_if
host_wrap_lengths_ARGS  := +host_period=2.5 +mesh_period=1.667
host_wrap_lengths_SEED  := 1

TESTS += host_irq_clear_race
host_irq_clear_race_FILES := dv/host/tb_host_if.f
host_irq_clear_race_TOP   := tb_host_if
host_irq_clear_race_ARGS  := +host_period=2.5 +mesh_period=1.667
host_irq_clear_race_SEED  := 1

# Learning build: the learning registers and their commands to the root
TESTS += host_if_learning
host_if_learning_FILES  := dv/host/tb_host_if.f
host_if_learning_TOP    := tb_host_if
host_if_learning_ARGS   := +host_period=2.5 +mesh_period=1.667
host_if_learning_PARAMS := LEARNING=1
host_if_learning_SEED   := 3

# Directed: drops across host resets, counted from the fourth mesh edge after each reset
TESTS += host_errors_across_reset
host_errors_across_reset_FILES := dv/host/tb_host_if.f
host_errors_across_reset_TOP   := tb_host_if
host_errors_across_reset_ARGS  := +host_period=2.5 +mesh_period=1.667
host_errors_across_reset_SEED  := 1

# Directed: drops of 0x7000_0000 a report through a 31-bit drop input, until the count saturates
TESTS += host_error_saturation
host_error_saturation_FILES  := dv/host/tb_host_if.f
host_error_saturation_TOP    := tb_host_if
host_error_saturation_ARGS   := +host_period=2.5 +mesh_period=1.667
host_error_saturation_PARAMS := ERROR_INC_W=31
host_error_saturation_SEED   := 1

# Directed: REG_RUN written while the mesh restarts after its pin and after an array reset
TESTS += host_run_restart
host_run_restart_FILES := dv/host/tb_host_if.f
host_run_restart_TOP   := tb_host_if
host_run_restart_ARGS  := +host_period=2.5 +mesh_period=1.667
host_run_restart_SEED  := 1

# Directed: run-done and timeout events swept across host resets, from before the reset to after
# the first status report
TESTS += host_irq_across_reset
host_irq_across_reset_FILES := dv/host/tb_host_if.f
host_irq_across_reset_TOP   := tb_host_if
host_irq_across_reset_ARGS  := +host_period=2.5 +mesh_period=1.667
host_irq_across_reset_SEED  := 1

TESTS += host_irq_across_reset_slow_mesh
host_irq_across_reset_slow_mesh_FILES := dv/host/tb_host_if.f
host_irq_across_reset_slow_mesh_TOP   := tb_host_if
host_irq_across_reset_slow_mesh_ARGS  := +host_period=2.5 +mesh_period=6.667
host_irq_across_reset_slow_mesh_SEED  := 2

# Directed: the register header against chw_pkg, and every global register's reset value, width,
# access type and hole, through the header's offsets
TESTS += host_reg_map
host_reg_map_FILES := dv/host/tb_host_if.f
host_reg_map_TOP   := tb_host_if
host_reg_map_ARGS  := +host_period=2.5 +mesh_period=1.667
host_reg_map_SEED  := 1

TESTS += host_reg_map_learning
host_reg_map_learning_FILES  := dv/host/tb_host_if.f
host_reg_map_learning_TOP    := tb_host_if
host_reg_map_learning_ARGS   := +host_period=2.5 +mesh_period=1.667
host_reg_map_learning_PARAMS := LEARNING=1
host_reg_map_learning_SEED   := 1

# Directed: status registers read from the first cycles after host resets, with records from before
# the reset, an answer held back, a second reset before the answer and the mesh held in reset
TESTS += host_status_after_reset
host_status_after_reset_FILES := dv/host/tb_host_if.f
host_status_after_reset_TOP   := tb_host_if
host_status_after_reset_ARGS  := +host_period=2.5 +mesh_period=1.667
host_status_after_reset_SEED  := 1

TESTS += host_status_after_reset_slow_mesh
host_status_after_reset_slow_mesh_FILES := dv/host/tb_host_if.f
host_status_after_reset_slow_mesh_TOP   := tb_host_if
host_status_after_reset_slow_mesh_ARGS  := +host_period=2.5 +mesh_period=6.667
host_status_after_reset_slow_mesh_SEED  := 2
