// dv/common/hs_cross/tb_hs_cross.f with the synchronizer model (common.f swapped)
-f dv/common/sync_jitter/common.f
dv/bind/chw_hs_cross_checker.sv
dv/bind/chw_hs_cross_port_checker.sv
dv/common/hs_cross/tb_hs_cross.sv
