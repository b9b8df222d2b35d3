# Place and route with the equivalence check of each routed netlist (make pnr), included by the top Makefile

PNR       ?= laypnr
EQ        ?= eqcheck
PNR_DIR   ?= $(BUILD)/pnr
PNR_CORES ?= $(JOBS)
PNR_EQ_BUDGET ?= 1800
# Clock ticks for which the resets of a block that names them are held, past its synchronizers
PNR_EQ_RESET_CYCLES ?= 8
# PNR_FLOW=0 keeps each block's layout from an earlier run and only checks it again.
PNR_FLOW ?= 1

# Slow corner cells for the equivalence check, with the block's SRAM macros
pnr_nldm      = $(FLOW_HOME)/platforms/asap7/lib/NLDM
pnr_cell_libs = $(addprefix $(pnr_nldm)/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib)

# Folders and names of a block
pnr_out     = $(abspath $(PNR_DIR)/$(1))
pnr_synth   = $(abspath $(PNR_DIR)/synth/$(pnr_$(1)_UNIT))
pnr_results = $(call pnr_out,$(1))/results/asap7/$(1)/base
pnr_top     = $(synth_$(pnr_$(1)_UNIT)_TOP)
pnr_macros  = $$(grep -oE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(call pnr_synth,$(1))/netlist.v | tr -d ' ' | sort -u | tr '\n' ' ')

# $(call pnr_hard,block,views): views of each block hardened before it (TOP stands for its top), by
# absolute path, because the flow runs in the block's own folder
pnr_hard = $(foreach hard,$(pnr_$(1)_HARD),$(foreach view,$(2),$(call pnr_results,$(hard))/$(subst TOP,$(call pnr_top,$(hard)),$(view))))

# $(call PNR_SYNTH,block): the block's unit of make synth, into the block's folder, without the
# timing abstract that make synth writes for its arrays
PNR_SYNTH = $(let SYNTH_DIR SYNTH_MODELS,$(PNR_DIR)/synth 0,$(call SYN_SYNTH,$(pnr_$(1)_UNIT)))

# $(call PNR_FLOW_ARGS,block): the stock flow with the synthesized netlist in place of its own
# synthesis, the figures hook after its final report, and the hard blocks' views
PNR_FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(pnr_$(1)_CONFIG)) WORK_HOME=$(call pnr_out,$(1)) \
	PNR_BLOCK=$(1) PNR_NETLIST=$(call pnr_synth,$(1))/netlist.v PNR_SDC=$(abspath $(PNR_SDC)) \
	PNR_MACROS="$(call pnr_macros,$(1))" PNR_HARD_LEFS="$(call pnr_hard,$(1),TOP.lef)" \
	PNR_WC_LIBS="$(call pnr_hard,$(1),TOP_WC.lib)" PNR_BC_LIBS="$(call pnr_hard,$(1),TOP_BC.lib)" \
	PNR_HARD_GDS="$(call pnr_hard,$(1),6_final.gds)" OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(PNR_CORES) \
	POST_FINAL_REPORT_TCL=$(abspath tools/pnr_figures.tcl) PNR_FIGURES=$(call pnr_out,$(1))/figures.tsv

# $(call PNR_RUN,block): the flow to GDS, then its abstract step, which is given the synthesis results
# as made, or the flow would redo every stage. A failed flow is recorded in block.tsv for the report.
PNR_RUN = for view in $(call pnr_hard,$(1),TOP.lef TOP_WC.lib TOP_BC.lib 6_final.gds); do \
	  if [ ! -s $$view ]; then echo "pnr: $(1): the hard block's $$view is missing" >&2; exit 1; fi; \
	done; \
	rm -rf $(call pnr_out,$(1)) && mkdir -p $(call pnr_out,$(1)); \
	printf 'block\t%s\ntop\t%s\nparams\t%s\n' $(1) $(call pnr_top,$(1)) "$(synth_$(pnr_$(1)_UNIT)_PARAMS)" \
	  > $(call pnr_out,$(1))/block.tsv; \
	start=$$(date +%s); status=0; \
	(cd $(call pnr_out,$(1)) && $(MAKE) $(call PNR_FLOW_ARGS,$(1)) && \
	  $(MAKE) $(call PNR_FLOW_ARGS,$(1)) -o $(call pnr_results,$(1))/1_2_yosys.v \
	  -o $(call pnr_results,$(1))/1_2_yosys.sdc generate_abstract) > $(call pnr_out,$(1))/flow.log 2>&1 || status=$$?; \
	printf 'flow_seconds\t%s\nflow_status\t%s\n' $$(($$(date +%s) - start)) $$status >> $(call pnr_out,$(1))/block.tsv

# $(call PNR_EQ,block): the routed netlist against the RTL of the block, with the SRAM macros and the
# hard blocks compared at their pins. The checker refuses inputs in its working folder and paths
# through links, so the inputs sit one folder below the real run folder. The synthesis stages are
# given as hints, which the checker leaves out where they name a module they do not define. An x,
# an undriven net or a case without a full match in the
# reference lets the netlist take any value there, which the check must know. With several clocks
# the pulse guard cannot judge the crossings, so it is off and they are unchecked.
pnr_eq = $(call pnr_out,$(1))/eq
PNR_EQ = rm -rf $(pnr_eq) && mkdir -p $(pnr_eq)/in; \
	if ! grep -q '^flow_status.0$$' $(call pnr_out,$(1))/block.tsv || [ ! -s $(call pnr_results,$(1))/6_final.v ]; then \
	  echo "eqcheck not run: the flow left no routed netlist" > $(pnr_eq)/result.txt; exit 0; fi; \
	libs="$(pnr_cell_libs) $$(for macro in $(call pnr_macros,$(1)); do echo $(pnr_nldm)/$$macro.lib; done)"; \
	if ! $(SYN) ref --top $(call pnr_top,$(1)) $$(printf -- '--lib %s ' $$libs) \
	  $(addprefix -G ,$(synth_$(pnr_$(1)_UNIT)_PARAMS)) $(addprefix --blackbox ,$(pnr_$(1)_BOXES)) \
	  --findings $(pnr_eq)/in/reference.findings -o $(pnr_eq)/in/reference.v -f $(call pnr_synth,$(1))/sources.f \
	  > $(pnr_eq)/reference.log 2>&1; then \
	  echo "eqcheck not run: the reference failed (eq/reference.log)" > $(pnr_eq)/result.txt; exit 0; fi; \
	cp $(call pnr_results,$(1))/6_final.v $(pnr_eq)/in/routed.v; \
	touch $(pnr_eq)/in/reference.v.boxes; \
	golden_x=free; \
	if grep -q -E '^(x|undriven|full_case|parallel_case) ' $(pnr_eq)/in/reference.findings; then golden_x=dont_care; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/reference.v', 'in/reference.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/reference.v.boxes']"; \
	  echo "verilog_design1_top: '$(call pnr_top,$(1))'"; \
	  echo "verilog_design2_top: '$(call pnr_top,$(1))'"; \
	  printf "liberty_files: [%s]\n" "$$(printf "'%s', " $$libs | sed 's/, $$//')"; \
	  echo "mode: replace"; \
	  echo "golden_x: $$golden_x"; \
	  $(if $(pnr_$(1)_RESETS),echo "reset: {$(subst $(space),$(comma)$(space),$(addsuffix :0,$(pnr_$(1)_RESETS)))}" | sed 's/:0/: 0/g'; \
	    echo "reset_cycles: $(PNR_EQ_RESET_CYCLES)";) \
	  echo "coarse_cells: true"; \
	  echo "clock: [$(subst $(space),$(comma) ,$(foreach clock,$(pnr_$(1)_CLOCKS),'$(clock)'))]"; \
	  $(if $(word 2,$(pnr_$(1)_CLOCKS)),echo "control_rule: off";) \
	  echo "hints: ['$(call pnr_synth,$(1))/stages']"; \
	  echo "budget_wall_s: $(PNR_EQ_BUDGET)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; \
	} > $(pnr_eq)/job.yaml; \
	status=0; \
	(cd $(pnr_eq) && /usr/bin/time -f '%e %M' -o eq_time.txt $(EQ) --config job.yaml > run.log 2>&1) || status=$$?; \
	case $$status in \
	  0) echo "equivalent" ;; \
	  1) echo "not equivalent" ;; \
	  2) echo "no answer" ;; \
	  *) echo "refused or failed (exit $$status)" ;; \
	esac > $(pnr_eq)/result.txt

# $(call PNR_FLAT,block): link hold and the reset bound of a block that pnr_<block>_FLAT marks, timed
# with its hard blocks flat from their routed netlists and parasitics, by the flow's run target with
# the block's settings. A failed run leaves no flat.tsv, which fails the block in the report.
PNR_FLAT = rm -f $(call pnr_out,$(1))/flat.tsv; \
	(cd $(call pnr_out,$(1)) && $(MAKE) $(call PNR_FLOW_ARGS,$(1)) RUN_SCRIPT=$(abspath tools/pnr_flat.tcl) \
	  RUN_LOG_NAME_STEM=flat PNR_FLAT_FIGURES=$(call pnr_out,$(1))/flat.tsv \
	  PNR_FLAT_RESULTS="$(foreach hard,$(pnr_$(1)_HARD),$(call pnr_results,$(hard)))" \
	  PNR_FLAT_TOPS="$(foreach hard,$(pnr_$(1)_HARD),$(call pnr_top,$(hard)))" \
	  PNR_FLAT_LIBS_WC="$(foreach hard,$(pnr_$(1)_HARD),$(call pnr_hard,$(hard),TOP_WC.lib))" \
	  PNR_FLAT_LIBS_BC="$(foreach hard,$(pnr_$(1)_HARD),$(call pnr_hard,$(hard),TOP_BC.lib))" \
	  PNR_FLAT_MACROS="$$(grep -ohE '^ *fake(ram|regfile)[0-9a-z_]+ ' $(call pnr_hard,$(1),6_final.v) | tr -d ' ' | sort -u | tr '\n' ' ')" run) \
	  > $(call pnr_out,$(1))/flat.log 2>&1 || true

comma := ,

.PHONY: pnr

# Blocks run in order, each synthesized again first so the layout is of the current RTL, and the
# first block that fails to build stops the run. The report prints one line a block and fails on any
# miss, and the last line gives the wall-clock time of the whole call.
pnr: FORCE
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set, so the flow cannot be found" >&2; exit 1; }
	@start=$$(date +%s); built=1; status=0; \
	$(foreach block,$(PNR_BLOCKS),if [ $$built = 1 ]; then \
	  echo "pnr: $(block) ($(call pnr_top,$(block)) $(synth_$(pnr_$(block)_UNIT)_PARAMS))"; \
	  $(if $(filter 1,$(PNR_FLOW)),$(call PNR_SYNTH,$(block)) > /dev/null && ($(call PNR_RUN,$(block))) &&) \
	  ($(call PNR_EQ,$(block))) $(if $(pnr_$(block)_FLAT),&& ($(call PNR_FLAT,$(block)))) || built=0; \
	fi;) \
	tools/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_BLOCKS)) || status=1; \
	echo "pnr: wall-clock time $$(($$(date +%s) - start)) s"; \
	exit $$status
