rtl/mesh/chw_router_vc_fifo.sv
rtl/mesh/chw_router_input.sv
rtl/mesh/chw_router_alloc.sv
rtl/mesh/chw_router.sv
