# Native builds of the reference model: its self-test, the shared library and the generator's command line
CC    ?= cc
BUILD ?= build

REFMODEL_DIR     := $(BUILD)/refmodel
REFMODEL_SOURCES := dv/refmodel/chw_model.c dv/refmodel/chw_model.h
REFMODEL_CFLAGS  := -std=c99 -O1 -Wall -Wextra

$(REFMODEL_DIR)/selftest: $(REFMODEL_SOURCES) dv/refmodel/chw_model_selftest.c dv/refmodel/chw_gen.c dv/refmodel/chw_gen.h
	@mkdir -p $(@D)
	$(CC) $(REFMODEL_CFLAGS) -DCHW_MODEL_SELFTEST_MAIN -o $@ dv/refmodel/chw_model.c dv/refmodel/chw_model_selftest.c \
	  dv/refmodel/chw_gen.c

$(REFMODEL_DIR)/chw_gen: dv/refmodel/chw_gen.c dv/refmodel/chw_gen.h
	@mkdir -p $(@D)
	$(CC) $(REFMODEL_CFLAGS) -DCHW_GEN_MAIN -o $@ dv/refmodel/chw_gen.c

.PHONY: refmodel-selftest refmodel-gen
refmodel-selftest: $(REFMODEL_DIR)/selftest
	$(REFMODEL_DIR)/selftest

refmodel-gen: $(REFMODEL_DIR)/chw_gen
