// dv/common/async_fifo/tb_async_fifo.f with the synchronizer model (common.f swapped)
-f dv/common/sync_jitter/common.f
dv/bind/chw_async_fifo_checker.sv
dv/bind/chw_async_fifo_port_checker.sv
dv/common/async_fifo/tb_async_fifo.sv
