+define+CHW_GATE_NETLIST
rtl/common/chw_pkg.sv
-f rtl/macros.f
dv/bind/chw_top_port_checker.sv
dv/bind/chw_top_known_checker.sv
dv/refmodel/chw_model.c
dv/refmodel/chw_gen.c
dv/host/chw_regs_dpi.c
dv/top/chw_header_net.c
+incdir+dv/top
dv/top/tb_top.sv
