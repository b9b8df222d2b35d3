# AXI write rates, write data ahead of its address, resets with the write data buffer full, the output
# stream held across a mesh reset and the interrupt causes across a host reset, at the top level
# A test names its scenario in tests_host_port.svh with +scenario=NAME in its ARGS.
HOST_PORT_TOP_TESTS := top_axi_write_rate top_axi_data_before_address top_write_buffer_mesh_reset \
	top_write_buffer_host_reset top_out_stream_mesh_reset top_irq_host_reset

top_axi_write_rate_ARGS          := +scenario=axi_write_rate +ratio=2_3
top_axi_write_rate_SEED          := 51
top_axi_data_before_address_ARGS := +scenario=axi_data_before_address +ratio=2_3
top_axi_data_before_address_SEED := 52

# At 1:4 the core serves its requests more slowly than the port takes beats, so the tags run out
top_write_buffer_mesh_reset_ARGS := +scenario=write_buffer_mesh_reset +ratio=1_4
top_write_buffer_mesh_reset_SEED := 53
top_write_buffer_host_reset_ARGS := +scenario=write_buffer_host_reset +ratio=1_4
top_write_buffer_host_reset_SEED := 54

top_out_stream_mesh_reset_ARGS := +scenario=out_stream_mesh_reset +ratio=2_3
top_out_stream_mesh_reset_SEED := 55
top_irq_host_reset_ARGS        := +scenario=irq_host_reset +ratio=2_3
top_irq_host_reset_SEED        := 56

# The status polled across a second host reset before the answer, and across the mesh in reset
HOST_PORT_TOP_TESTS += top_irq_host_reset_double top_irq_host_reset_mesh_down
top_irq_host_reset_double_ARGS    := +scenario=irq_host_reset +status_case=double +ratio=2_3
top_irq_host_reset_double_SEED    := 56
top_irq_host_reset_mesh_down_ARGS := +scenario=irq_host_reset +status_case=mesh_down +ratio=2_3
top_irq_host_reset_mesh_down_SEED := 56

# A small network whose every address and field comes from the register header
HOST_PORT_TOP_TESTS += top_header_network
top_header_network_ARGS := +scenario=header_network +ratio=2_3
top_header_network_SEED := 57

# The first run after a host reset and an array reset, and a run's end and a watchdog swept across
# the last cycles before a host reset
HOST_PORT_TOP_TESTS += top_host_reset_array_reset top_host_reset_window
top_host_reset_array_reset_ARGS := +scenario=host_reset_array_reset +ratio=2_3
top_host_reset_array_reset_SEED := 58
top_host_reset_window_ARGS      := +scenario=host_reset_window +ratio=2_3 +stall_percent=0
top_host_reset_window_SEED      := 59

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(HOST_PORT_TOP_TESTS)
$(foreach test,$(HOST_PORT_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(HOST_PORT_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
