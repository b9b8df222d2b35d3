dv/refmodel/chw_model.c
dv/refmodel/chw_gen.c
dv/refmodel/chw_model_selftest.c
dv/refmodel/tb_refmodel.sv
