# Place and route with the equivalence check of each routed netlist (make pnr), included by the top Makefile

PNR       ?= laypnr
EQ        ?= eqcheck
PNR_DIR   ?= $(BUILD)/pnr
PNR_CORES ?= 2

# $(call PNR_RUN,block): the block's unit of make synth, placed, routed and checked against its RTL
PNR_RUN = PNR="$(PNR)" SYN="$(SYN)" EQ="$(EQ)" tools/pnr.sh --block $(1) --top $(synth_$(1)_TOP) \
	--synth $(SYNTH_DIR)/$(1) --params "$(synth_$(1)_PARAMS)" --config $(PNR_CONFIG) --sdc $(PNR_SDC) \
	--clocks "$(pnr_$(1)_CLOCKS)" --cell-limit $(PNR_CELL_LIMIT) \
	--boxes "$(synth_$(1)_BOXES)" --cores $(PNR_CORES) --out $(PNR_DIR)/$(1)

# $(call PNR_SYNTH,block): the block's unit of make synth. synth.sh keeps every module named in
# SYN_CLOCK_GATE as a black box, so a parent's child units are added to it.
PNR_SYNTH = $(let SYN_CLOCK_GATE,$(SYN_CLOCK_GATE) $(synth_$(1)_BOXES),$(call SYN_SYNTH,$(1)))

.PHONY: pnr

# Each block is synthesized again first, so the layout is always of the current RTL. Every block runs
# even after a failure. The summary prints one line a block, then one line for each block taken unit
# by unit, which fails while a unit fails or a part of it lies outside the units.
pnr: FORCE
	@status=0; \
	$(foreach block,$(PNR_BLOCKS),echo "pnr: $(block) ($(synth_$(block)_TOP) $(synth_$(block)_PARAMS))"; \
	  if $(call PNR_SYNTH,$(block)) > /dev/null; then $(call PNR_RUN,$(block)) > /dev/null || status=1; \
	  else mkdir -p $(PNR_DIR)/$(block); echo "pnr: $(block) FAIL: synthesis failed" > $(PNR_DIR)/$(block)/line.txt; fi;) \
	tools/pnr.sh summary $(PNR_DIR) $(PNR_BLOCKS) || status=1; \
	$(foreach block,$(PNR_BY_UNITS),tools/pnr.sh units $(PNR_DIR) $(block) "$(pnr_$(block)_UNITS)" \
	  "$(strip $(pnr_$(block)_OUTSIDE))" || status=1;) \
	if [ $$status -ne 0 ]; then echo "pnr: FAIL"; exit 1; fi; \
	echo "pnr: PASS"
