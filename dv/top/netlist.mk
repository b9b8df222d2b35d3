# Gate-level test of the 2x2 array (make netlist-smoke), outside CI
# The array is synthesized flat, with the SRAM macros as their behavioural models, and runs one short
# random network from X in four states. The same model comparison as on RTL decides, and the bound
# port checkers require every control output to be known once the resets are done. The netlist has
# no router monitor, so the per-router delivery check is off.
NETLIST_SMOKE_UNIT    := top_2x2_flat
NETLIST_SMOKE_TEST    := top_netlist_smoke
NETLIST_SMOKE_DIR     := $(BUILD)/netlist
NETLIST_SMOKE_FILES   := dv/top/tb_top_netlist.f
NETLIST_SMOKE_TOP     := tb_top
NETLIST_SMOKE_SEED    := 1
NETLIST_SMOKE_ARGS    := +test=$(NETLIST_SMOKE_TEST) +seed=$(NETLIST_SMOKE_SEED) +ratio=2_3 +steps=2 +router_monitor=0
NETLIST_SMOKE_TIMEOUT ?= 14400

netlist_smoke_netlist := $(SYNTH_DIR)/$(NETLIST_SMOKE_UNIT)/netlist.v
netlist_smoke_sources := $(shell find rtl -name '*.sv' -o -name '*.f') $(SYNTH_SDC) $(wildcard tools/synth.*)

$(netlist_smoke_netlist): $(netlist_smoke_sources)
	@echo "netlist-smoke: synthesizing $(synth_$(NETLIST_SMOKE_UNIT)_TOP) $(synth_$(NETLIST_SMOKE_UNIT)_PARAMS) flat"
	@$(call SYN_SYNTH,$(NETLIST_SMOKE_UNIT))

.PHONY: netlist-smoke

netlist-smoke: $(netlist_smoke_netlist)
	@dv/run_tests.sh run --name $(NETLIST_SMOKE_TEST) --sim $(SIM_TAG) --dir $(NETLIST_SMOKE_DIR)/$(SIM_TAG)/$(NETLIST_SMOKE_TEST) \
	  --files "$(NETLIST_SMOKE_FILES)" --top $(NETLIST_SMOKE_TOP) --timeout $(NETLIST_SMOKE_TIMEOUT) \
	  --command "$(call GATE_SIM_RUN,$(NETLIST_SMOKE_FILES),$(netlist_smoke_netlist),$(NETLIST_SMOKE_TOP),$(NETLIST_SMOKE_SEED),$(NETLIST_SMOKE_ARGS),$(NETLIST_SMOKE_DIR)/$(SIM_TAG)/$(NETLIST_SMOKE_TEST))"
	@dv/run_tests.sh summary --dir $(NETLIST_SMOKE_DIR) --pairs "$(SIM_TAG)/$(NETLIST_SMOKE_TEST)" \
	  --tests $(NETLIST_SMOKE_TEST) --known $(KNOWN_FAILURES)
