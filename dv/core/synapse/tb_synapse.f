-f rtl/common.f
-f rtl/macros.f
-f rtl/core/synapse.f
dv/bind/chw_synapse_checker.sv
dv/bind/chw_synapse_unit_bind.sv
dv/bind/chw_inbox_checker.sv
dv/bind/chw_syn_fetch_checker.sv
dv/bind/chw_syn_rows_checker.sv
dv/bind/chw_syn_unpack_checker.sv
dv/core/synapse/chw_syn_tb_pkg.sv
dv/core/synapse/tb_synapse.sv
