-f rtl/common.f
-f rtl/macros.f
-f rtl/core/neuron.f
dv/bind/chw_lif_lane_checker.sv
dv/bind/chw_neuron_lanes_checker.sv
dv/bind/chw_post_traces_checker.sv
dv/refmodel/chw_model.c
dv/refmodel/chw_gen.c
dv/core/lanes/tb_lane_trees.sv
