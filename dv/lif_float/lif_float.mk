# Fixed-point LIF update against the floating-point model (make lif-float)
PYTHON ?= python3
BUILD  ?= build

LIF_FLOAT_LIB := $(BUILD)/lif_float/libchw_model.so

$(LIF_FLOAT_LIB): dv/refmodel/chw_model.c dv/refmodel/chw_model.h
	@mkdir -p $(@D)
	$(CC) -O1 -shared -fPIC -o $@ $<

.PHONY: lif-float
lif-float: $(LIF_FLOAT_LIB)
	$(PYTHON) dv/lif_float/check_lif_float.py --lib $(LIF_FLOAT_LIB) --seed 1
