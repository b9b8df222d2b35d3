-f rtl/common.f
rtl/mesh/chw_barrier_root.sv
