rtl/core/chw_acc_bank.sv
rtl/core/chw_dendrite_acc.sv
rtl/core/chw_lif_lane.sv
rtl/core/chw_post_traces.sv
rtl/core/chw_neuron_lanes.sv
rtl/core/chw_spike_emitter.sv
