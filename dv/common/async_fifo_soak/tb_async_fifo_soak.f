-f rtl/common.f
dv/bind/chw_async_fifo_port_checker.sv
dv/common/async_fifo_soak/tb_async_fifo_soak.sv
