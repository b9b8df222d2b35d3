-f rtl/common.f
-f rtl/macros.f
-f rtl/mesh.f
dv/bind/chw_router_checker.sv
dv/bind/chw_router_fifo_checker.sv
dv/bind/chw_rr_arbiter_checker.sv
dv/mesh/router/chw_router_model_pkg.sv
dv/mesh/router/tb_router.sv
