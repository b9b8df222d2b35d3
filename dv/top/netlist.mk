# Gate-level test of the 2x2 array (make netlist-smoke), outside CI
# The netlist is the routed array of make pnr, or the one make synth writes for the 2x2 array. The
# SRAM macros run as their behavioural models. The test runs from X in four states, the same model
# comparison as on RTL decides, and the bound port checkers require every control output to be known
# once the resets are done. The netlist has no router monitor, so the per-router delivery check is
# off.
# The array in gates runs 60 to 140 mesh cycles a second on a loaded machine. A random network of
# two steps needs about 770,000 cycles, its configuration alone 190,000, which is one and a half to
# three hours, so the test is the directed multicast case (about 100,000 cycles, under a quarter
# of an hour with its build), which runs all four cores, multicast trees and the host port. It
# writes and reads the memories through the window (+backdoor=0), because synthesis flattens the
# RAM wrappers that the backdoor binds to and turns the small arrays (profiles, fired bitmap, the
# inbox's valid bits) into gates.
NETLIST_SMOKE_UNITS   := core host_if_2x2 tile_2x2 top_2x2
NETLIST_SMOKE_TEST    := top_netlist_smoke
NETLIST_SMOKE_DIR     := $(BUILD)/netlist
NETLIST_SMOKE_FILES   := dv/top/tb_top_netlist.f
NETLIST_SMOKE_TOP     := tb_top
NETLIST_SMOKE_SEED    := 1
NETLIST_SMOKE_ARGS    := +test=$(NETLIST_SMOKE_TEST) +seed=$(NETLIST_SMOKE_SEED) +scenario=multicast +ratio=2_3 +router_monitor=0 +backdoor=0
NETLIST_SMOKE_TIMEOUT ?= 14400

# The routed array of make pnr is the default (NETLIST_SMOKE_FROM=routed): the array's routed
# netlist, with the routed tile for its four tile cells and the routed core for the core cell of the
# tile. NETLIST_SMOKE_FROM=synth takes the unit netlists of make synth instead.
NETLIST_SMOKE_FROM ?= routed

ifeq ($(NETLIST_SMOKE_FROM),routed)
netlist_smoke_netlists  = $(PNR_DIR)/top_2x2/results/asap7/top_2x2/base/6_final.v \
	$(PNR_DIR)/tile/results/asap7/tile/base/6_final.v $(PNR_DIR)/core/results/asap7/core/base/6_final.v
netlist_smoke_stamp    := $(NETLIST_SMOKE_DIR)/routed.done

# The layout takes long and is make pnr's, so a missing netlist stops the test.
$(netlist_smoke_stamp): FORCE
	@mkdir -p $(@D)
	@for netlist in $(netlist_smoke_netlists); do \
	  if [ ! -s $$netlist ]; then echo "netlist-smoke: $$netlist is missing; run make pnr first" >&2; exit 1; fi; \
	done
	@touch $@
else
netlist_smoke_netlists := $(foreach unit,$(NETLIST_SMOKE_UNITS),$(SYNTH_DIR)/$(unit)/netlist.v)
netlist_smoke_stamp    := $(NETLIST_SMOKE_DIR)/synth.done
netlist_smoke_sources  := $(shell find rtl -name '*.sv' -o -name '*.f') $(SYNTH_SDC) $(wildcard tools/synth.* tools/abstract.tcl)

# The units in make synth's order, each after the units it takes as cells. Timing is make synth's
# concern, so only a failed run stops this one.
$(netlist_smoke_stamp): $(netlist_smoke_sources)
	@mkdir -p $(@D)
	@rm -f $@
	@$(foreach unit,$(NETLIST_SMOKE_UNITS),echo "netlist-smoke: synthesizing $(unit) ($(synth_$(unit)_TOP) $(synth_$(unit)_PARAMS))"; \
	  $(call SYN_SYNTH,$(unit)) &&) touch $@
endif

.PHONY: netlist-smoke

netlist-smoke: $(netlist_smoke_stamp)
	@dv/run_tests.sh run --name $(NETLIST_SMOKE_TEST) --sim $(SIM_TAG) --dir $(NETLIST_SMOKE_DIR)/$(SIM_TAG)/$(NETLIST_SMOKE_TEST) \
	  --files "$(NETLIST_SMOKE_FILES)" --top $(NETLIST_SMOKE_TOP) --timeout $(NETLIST_SMOKE_TIMEOUT) \
	  --command "$(call GATE_SIM_RUN,$(NETLIST_SMOKE_FILES),$(netlist_smoke_netlists),$(NETLIST_SMOKE_TOP),$(NETLIST_SMOKE_SEED),$(NETLIST_SMOKE_ARGS),$(NETLIST_SMOKE_DIR)/$(SIM_TAG)/$(NETLIST_SMOKE_TEST))"
	@dv/run_tests.sh summary --dir $(NETLIST_SMOKE_DIR) --pairs "$(SIM_TAG)/$(NETLIST_SMOKE_TEST)" \
	  --tests $(NETLIST_SMOKE_TEST) --known $(KNOWN_FAILURES)
