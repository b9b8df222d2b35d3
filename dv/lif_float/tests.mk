# Fixed-point LIF update against the floating-point model, run as a program
TESTS += lif_float_bound
lif_float_bound_SIMS    := native
lif_float_bound_FILES   := dv/lif_float/check_lif_float.py dv/refmodel/chw_model.c
lif_float_bound_COMMAND := $(MAKE) --no-print-directory -f dv/lif_float/lif_float.mk lif-float BUILD=$(BUILD)
