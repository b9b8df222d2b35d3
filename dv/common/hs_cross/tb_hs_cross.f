-f rtl/common.f
dv/bind/chw_hs_cross_checker.sv
dv/bind/chw_hs_cross_port_checker.sv
dv/common/hs_cross/tb_hs_cross.sv
