rtl/core/chw_inbox.sv
rtl/core/chw_syn_fetch.sv
rtl/core/chw_syn_rows.sv
rtl/core/chw_syn_extract.sv
rtl/core/chw_syn_unpack.sv
rtl/core/chw_syn_weight.sv
rtl/core/chw_synapse_engine.sv
