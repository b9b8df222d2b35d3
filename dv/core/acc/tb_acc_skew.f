-f rtl/common.f
-f rtl/macros.f
-f rtl/core/neuron.f
dv/bind/chw_dendrite_acc_checker.sv
dv/bind/chw_dendrite_acc_unit_bind.sv
dv/core/acc/tb_acc_skew.sv
