# Mutants: deliberate one-line faults, each run on its own copy of the work tree

MUTANT_TABLE   ?= dv/mutants/mutants.tsv
MUTANT_WAIVERS ?= dv/mutants/waivers.tsv
MUTANT_DIR     ?= $(BUILD)/mutants
MUTANT_SIM     ?= $(SIM_TAG)
MUTANT_TIMEOUT ?= 900
# The unmutated copy runs the tests of every row at once, so it gets an hour
MUTANT_BASE_TIMEOUT ?= 3600
# Units whose own tests pass, and whose rows therefore run
MUTANT_UNITS   ?=
# Row ids to run alone, from those units (all of their rows when empty)
MUTANT_ROWS    ?=

# A fault that breaks elaboration is caught here, so that it is never taken for a kill.
MUTANT_BUILD_CHECK := $(VERILATOR) --lint-only --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps

MUTANT_RUN = dv/mutants/run.sh mutant --table $(MUTANT_TABLE) --sim $(MUTANT_SIM) --seconds $(TEST_SECONDS) \
	--timeout $(MUTANT_TIMEOUT) --build-check "$(MUTANT_BUILD_CHECK)"
MUTANT_LIST  = dv/mutants/run.sh list --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" --rows "$(MUTANT_ROWS)"
MUTANT_IDS   = $(shell $(MUTANT_LIST) 2> /dev/null)

.PHONY: mutants mutant-outcomes

# The summary fails on a missing table, a survivor that is not waived, or a row that was not decided
mutants:
	+@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(TEST_MAKE_JOBS) mutant-outcomes || echo "mutants: some outcomes could not be made"
	@dv/mutants/run.sh summary --table $(MUTANT_TABLE) --waivers $(MUTANT_WAIVERS) --units "$(MUTANT_UNITS)" \
	  --rows "$(MUTANT_ROWS)" --dir $(MUTANT_DIR)

# A row with an eqy config in dv/mutants/equiv/ also has its proof of equivalence run
MUTANT_EQUIV_IDS = $(filter $(basename $(notdir $(wildcard dv/mutants/equiv/*.eqy))),$(MUTANT_IDS))

mutant-outcomes: $(MUTANT_DIR)/base/outcome $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id)/outcome) \
	$(foreach id,$(MUTANT_EQUIV_IDS),$(MUTANT_DIR)/equiv/$(id)/outcome)

# After the rows, the unmutated copy runs every test that caught one and must pass them all, so that
# each kill is the fault's. A test that caught nothing decides no verdict, so the copy leaves it out.
MUTANT_KILLERS = dv/mutants/run.sh killers --table $(MUTANT_TABLE) --units "$(MUTANT_UNITS)" \
	--rows "$(MUTANT_ROWS)" --dir $(MUTANT_DIR)

$(MUTANT_DIR)/base/outcome: $(foreach id,$(MUTANT_IDS),$(MUTANT_DIR)/$(id)/outcome) FORCE
	+@$(MUTANT_RUN) --id base --dir $(@D) --tests "$$($(MUTANT_KILLERS))" --timeout $(MUTANT_BASE_TIMEOUT)

$(MUTANT_DIR)/%/outcome: FORCE
	+@$(MUTANT_RUN) --id $* --dir $(@D)

# One row by hand, keeping its copy for a closer look (make mutant-m07)
mutant-%: FORCE
	+@$(MUTANT_RUN) --id $* --dir $(MUTANT_DIR)/$* --keep 1

# A survivor's equivalence with the RTL by eqy, from dv/mutants/equiv/<id>.eqy and the sources in
# <id>.f beside it (make mutant-equiv-m100). The target passes only when eqy proves every partition.
MUTANT_EQUIV_TIMEOUT ?= 1800

MUTANT_EQUIV = dv/mutants/equiv.sh --table $(MUTANT_TABLE) --timeout $(MUTANT_EQUIV_TIMEOUT)

$(MUTANT_DIR)/equiv/%/outcome: FORCE
	+@$(MUTANT_EQUIV) --id $* --config dv/mutants/equiv/$*.eqy --list dv/mutants/equiv/$*.f --dir $(@D)

mutant-equiv-%: FORCE
	@$(MUTANT_EQUIV) --id $* --config dv/mutants/equiv/$*.eqy --list dv/mutants/equiv/$*.f \
	  --dir $(MUTANT_DIR)/equiv/$* --jobs $(JOBS)
