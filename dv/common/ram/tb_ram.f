-f rtl/common.f
-f rtl/macros.f
dv/common/ram/ram_sp_harness.sv
dv/common/ram/ram_1r1w_harness.sv
dv/common/ram/tb_ram.sv
