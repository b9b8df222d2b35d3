// dv/top/tb_top.f with the synchronizer model (chw_inference.f swapped), and its tests
-f dv/common/sync_jitter/inference.f
-f dv/top/top_checkers.f
dv/bind/chw_backdoor_pkg.sv
dv/bind/chw_ram_sp_backdoor.sv
dv/bind/chw_ram_1r1w_backdoor.sv
dv/bind/chw_core_backdoor.sv
dv/refmodel/chw_model.c
dv/refmodel/chw_gen.c
dv/host/chw_regs_dpi.c
dv/top/chw_header_net.c
dv/top/chw_router_monitor.sv
+incdir+dv/top
+define+CHW_PORT_CHECKS_FROM_POWER_ON
+define+CHW_SYNC_JITTER
dv/top/tb_top.sv
