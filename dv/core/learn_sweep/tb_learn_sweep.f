-f rtl/common.f
-f rtl/macros.f
-f rtl/core/synapse.f
rtl/core/chw_learn_pre.sv
rtl/core/chw_learn_sweep.sv
rtl/core/chw_learn_cache.sv
rtl/core/chw_learning_engine.sv
dv/bind/chw_synapse_checker.sv
dv/bind/chw_synapse_unit_bind.sv
dv/bind/chw_inbox_checker.sv
dv/bind/chw_syn_fetch_checker.sv
dv/bind/chw_syn_rows_checker.sv
dv/bind/chw_syn_unpack_checker.sv
dv/core/synapse/chw_syn_tb_pkg.sv
dv/bind/chw_learn_rows_checker.sv
dv/bind/chw_learn_pre_checker.sv
dv/bind/chw_learn_sweep_checker.sv
dv/bind/chw_learn_hazard_checker.sv
dv/bind/chw_learn_cache_checker.sv
dv/core/learn_sweep/tb_learn_sweep.sv
