rtl/host/chw_host_axi_channel.sv
rtl/host/chw_host_axi.sv
rtl/host/chw_host_regs.sv
rtl/host/chw_host_stream_in.sv
rtl/host/chw_host_stream_out.sv
rtl/host/chw_host_if.sv
