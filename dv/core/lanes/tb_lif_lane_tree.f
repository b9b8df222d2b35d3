-f rtl/common.f
-f rtl/macros.f
-f rtl/core/neuron.f
dv/bind/chw_lif_lane_checker.sv
dv/core/lanes/tb_lif_lane_tree.sv
