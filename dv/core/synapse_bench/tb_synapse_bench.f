-f rtl/common.f
-f rtl/macros.f
-f rtl/core/synapse.f
-f rtl/core/neuron.f
dv/bind/chw_synapse_checker.sv
dv/bind/chw_synapse_unit_bind.sv
dv/bind/chw_inbox_checker.sv
dv/bind/chw_syn_fetch_checker.sv
dv/bind/chw_syn_rows_checker.sv
dv/bind/chw_syn_unpack_checker.sv
dv/bind/chw_dendrite_acc_checker.sv
dv/bind/chw_dendrite_acc_unit_bind.sv
dv/core/synapse/chw_syn_tb_pkg.sv
dv/core/synapse_bench/tb_synapse_bench.sv
