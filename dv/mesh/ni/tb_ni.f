-f rtl/common.f
-f rtl/mesh/ni_barrier.f
dv/bind/chw_ni_checker.sv
dv/bind/chw_ni_input_buffer_checker.sv
dv/bind/chw_tile_mgmt_checker.sv
dv/bind/chw_barrier_checker.sv
dv/bind/chw_barrier_root_checker.sv
dv/mesh/ni/tb_ni.sv
