// dv/host/tb_host_if.f with the synchronizer model (common.f swapped)
-f dv/common/sync_jitter/common.f
-f rtl/host/host.f
dv/bind/chw_skid_buffer_checker.sv
dv/bind/chw_host_if_checker.sv
dv/bind/chw_host_stream_out_checker.sv
dv/host/tb_host_if.sv
dv/host/chw_regs_dpi.c
