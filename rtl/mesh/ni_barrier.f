rtl/mesh/chw_ni_input_buffer.sv
rtl/mesh/chw_tile_mgmt.sv
rtl/mesh/chw_ni.sv
rtl/mesh/chw_barrier_node.sv
rtl/mesh/chw_barrier_root.sv
rtl/mesh/chw_barrier_leaf.sv
