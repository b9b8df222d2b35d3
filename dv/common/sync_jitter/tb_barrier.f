// dv/mesh/barrier/tb_barrier.f with the synchronizer model (common.f swapped)
-f dv/common/sync_jitter/common.f
-f rtl/mesh/ni_barrier.f
dv/bind/chw_barrier_checker.sv
dv/bind/chw_barrier_root_checker.sv
dv/mesh/barrier/tb_barrier.sv
