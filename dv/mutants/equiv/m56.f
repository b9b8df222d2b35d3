-f rtl/common.f
-f rtl/macros.f
rtl/core/chw_spike_emitter.sv
rtl/core/chw_mgmt_engine.sv
dv/mutants/equiv/chw_mgmt_emitter_equiv.sv
