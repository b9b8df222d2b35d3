// rtl/common.f with the synchronizer model in place of rtl/common/chw_sync2.sv
rtl/common/chw_pkg.sv
dv/common/sync_jitter/chw_sync_jitter_pkg.sv
dv/common/sync_jitter/chw_sync2.sv
rtl/common/chw_reset_sync.sv
rtl/common/chw_reset_flag.sv
rtl/common/chw_reset_stage.sv
rtl/common/chw_mgmt_wait.sv
rtl/common/chw_sweep_count.sv
rtl/common/chw_ram_sp.sv
rtl/common/chw_ram_1r1w.sv
rtl/common/chw_async_fifo.sv
rtl/common/chw_hs_cross.sv
rtl/common/chw_skid_buffer.sv
rtl/common/chw_rr_arbiter.sv
