// The synchronizer model and its own testbench
dv/common/sync_jitter/chw_sync_jitter_pkg.sv
dv/common/sync_jitter/chw_sync2.sv
dv/common/sync_jitter/tb_sync_jitter.sv
