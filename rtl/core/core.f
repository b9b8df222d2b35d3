-f rtl/core/synapse.f
-f rtl/core/neuron.f
rtl/core/chw_learn_pre.sv
rtl/core/chw_learn_sweep.sv
rtl/core/chw_learn_cache.sv
rtl/core/chw_learning_engine.sv
rtl/core/chw_core_seq.sv
rtl/core/chw_mgmt_engine.sv
rtl/core/chw_core.sv
