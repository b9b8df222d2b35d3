-f rtl/common.f
rtl/mesh/chw_barrier_leaf.sv
rtl/core/chw_core_seq.sv
dv/bind/chw_hs_cross_checker.sv
dv/bind/chw_hs_cross_port_checker.sv
dv/bind/chw_core_seq_checker.sv
dv/mesh/barrier/tb_leaf_release.sv
