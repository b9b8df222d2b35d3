# Place and route with the equivalence check of each routed netlist (make pnr), included by the top Makefile

PNR       ?= laypnr
EQ        ?= eqcheck
PNR_DIR   ?= $(BUILD)/pnr
PNR_CORES ?= $(JOBS)

# $(call PNR_SYNTH,block): the block's unit of make synth, into the block's folder, without the
# timing abstract that make synth writes for its arrays
PNR_SYNTH = $(let SYNTH_DIR SYNTH_MODELS,$(PNR_DIR)/synth 0,$(call SYN_SYNTH,$(pnr_$(1)_UNIT)))

# $(call PNR_RUN,block): the synthesized block through the flow to GDS and its abstract, and the
# routed netlist against the RTL
PNR_RUN = PNR="$(PNR)" SYN="$(SYN)" EQ="$(EQ)" tools/pnr.sh --block $(1) --top $(synth_$(pnr_$(1)_UNIT)_TOP) \
	--synth $(PNR_DIR)/synth/$(pnr_$(1)_UNIT) --params "$(synth_$(pnr_$(1)_UNIT)_PARAMS)" \
	--config $(pnr_$(1)_CONFIG) --sdc $(PNR_SDC) --clocks "$(pnr_$(1)_CLOCKS)" --boxes "$(pnr_$(1)_BOXES)" \
	--hard "$(addprefix $(PNR_DIR)/,$(pnr_$(1)_HARD))" --cores $(PNR_CORES) --out $(PNR_DIR)/$(1)

.PHONY: pnr

# Blocks run in order, each synthesized again first so the layout is of the current RTL, and a
# block stops at the first failed run. The report prints one line a block and fails on any miss.
pnr: FORCE
	@$(foreach block,$(PNR_BLOCKS),echo "pnr: $(block) ($(synth_$(pnr_$(block)_UNIT)_TOP) $(synth_$(pnr_$(block)_UNIT)_PARAMS))"; \
	  $(call PNR_SYNTH,$(block)) > /dev/null && $(call PNR_RUN,$(block)) &&) true; \
	tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_BLOCKS))
