-f rtl/chw_inference.f
-f dv/top/top_checkers.f
dv/refmodel/chw_model.c
dv/refmodel/chw_gen.c
dv/top/chw_router_monitor.sv
+incdir+dv/top
dv/top/tb_top.sv
