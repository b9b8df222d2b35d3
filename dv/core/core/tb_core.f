-f rtl/common.f
-f rtl/macros.f
-f rtl/core/core.f
dv/bind/chw_skid_buffer_checker.sv
dv/bind/chw_rr_arbiter_checker.sv
dv/bind/chw_synapse_checker.sv
dv/bind/chw_inbox_checker.sv
dv/bind/chw_syn_fetch_checker.sv
dv/bind/chw_syn_rows_checker.sv
dv/bind/chw_dendrite_acc_checker.sv
dv/bind/chw_core_engine_bind.sv
dv/bind/chw_lif_lane_checker.sv
dv/bind/chw_neuron_lanes_checker.sv
dv/bind/chw_post_traces_checker.sv
dv/bind/chw_reverse_pass_checker.sv
dv/bind/chw_spike_emitter_checker.sv
dv/bind/chw_core_seq_checker.sv
dv/bind/chw_mgmt_engine_checker.sv
dv/bind/chw_syn_unpack_checker.sv
dv/bind/chw_learn_rows_checker.sv
dv/bind/chw_learn_pre_checker.sv
dv/bind/chw_learn_sweep_checker.sv
dv/bind/chw_learn_hazard_checker.sv
dv/bind/chw_learn_cache_checker.sv
dv/core/core/tb_core.sv
