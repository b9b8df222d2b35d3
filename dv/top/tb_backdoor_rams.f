rtl/common/chw_pkg.sv
rtl/common/chw_ram_sp.sv
rtl/common/chw_ram_1r1w.sv
-f rtl/macros.f
dv/bind/chw_backdoor_pkg.sv
dv/bind/chw_ram_sp_backdoor.sv
dv/bind/chw_ram_1r1w_backdoor.sv
dv/top/tb_backdoor_rams.sv
