# Cahow-SNN build, lint and test targets (tool command lines: tools/tools.mk)

include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS  ?= $(shell nproc)
# Half the jobs, at least one
HALF_JOBS := $(shell echo $$(( ($(JOBS) + 1) / 2 )))
space := $(subst x, ,x)

# Shipped builds
# A build is one or more file lists, its tops and their parameters. The unit
# builds below them lint and elaborate a unit on its own top, by name.
inference_FILES  := rtl/chw_inference.f
inference_TOPS   := chw_top
inference_PARAMS := LEARNING=0

# The inference build at the largest mesh, where the destination count is widest. Verilator's
# lint of the 256-core array takes over 20 minutes, so slang alone lints it, which elaborates
# the whole array, with the destination-count check, in seconds.
inference_16x16_FILES   := rtl/chw_inference.f
inference_16x16_TOPS    := chw_top
inference_16x16_PARAMS  := LEARNING=0 MESH_X=16 MESH_Y=16
inference_16x16_LINTERS := slang

learning_FILES  := rtl/chw_inference.f
learning_TOPS   := chw_top
learning_PARAMS := LEARNING=1

# The clock gate wrapper has its own list, because no unit uses it yet.
common_FILES  := rtl/common.f rtl/clock_gate.f rtl/macros.f
common_TOPS   := chw_sync2 chw_reset_sync chw_reset_flag chw_mgmt_wait chw_sweep_count chw_clock_gate \
	chw_ram_sp chw_ram_1r1w chw_async_fifo chw_hs_cross chw_skid_buffer chw_rr_arbiter
common_PARAMS :=

neuron_FILES  := rtl/common.f rtl/macros.f rtl/core/neuron.f
neuron_TOPS   := chw_dendrite_acc chw_neuron_lanes chw_spike_emitter
neuron_PARAMS :=

mesh_FILES  := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f
mesh_TOPS   := chw_router chw_ni chw_tile_mgmt chw_barrier_node chw_barrier_root chw_barrier_leaf
mesh_PARAMS :=

core_all_FILES  := rtl/common.f rtl/macros.f rtl/core/core.f
core_all_TOPS   := chw_core
core_all_PARAMS :=

host_FILES  := rtl/common.f rtl/host/host.f
host_TOPS   := chw_host_if
host_PARAMS :=

host_learning_FILES  := $(host_FILES)
host_learning_TOPS   := chw_host_if
host_learning_PARAMS := LEARNING=1

# A unit build reads the shared file lists, whose other modules it leaves unused.
UNIT_SLANG_FLAGS := -Wno-unused-def
common_SLANG_FLAGS := $(UNIT_SLANG_FLAGS)
neuron_SLANG_FLAGS := $(UNIT_SLANG_FLAGS)
mesh_SLANG_FLAGS := $(UNIT_SLANG_FLAGS)
core_all_SLANG_FLAGS := $(UNIT_SLANG_FLAGS)
host_SLANG_FLAGS := $(UNIT_SLANG_FLAGS)
host_learning_SLANG_FLAGS := $(UNIT_SLANG_FLAGS)

LINT_BUILDS ?= common inference inference_16x16 learning
ELAB_BUILDS ?= $(LINT_BUILDS)
MACRO_DIR   := rtl/macros

# Lint
VERILATOR      ?= verilator
SLANG          ?= slang
VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --quiet --timescale 1ns/1ps lint/verilator.vlt
SLANG_LINT     := $(SLANG) -f lint/slang.f

# Tests
# Every dv/<area>/tests.mk and dv/<area>/<unit>.tests.mk appends its tests to TESTS,
# and TESTS=name runs one. A fragment also names in REGRESS_TESTS the soaks, extra seeds
# and long runs that make regress takes instead of make test (TEST_SET=regress).
TEST_FRAGMENTS  ?= $(wildcard dv/*/tests.mk dv/*/*.tests.mk)
KNOWN_FAILURES  ?= dv/known_failures.txt
TEST_TIMEOUT    ?= 600
BUILD_TIMEOUT   ?= 1800
TEST_SIMULATORS := verilator $(SIM_TAG)
TEST_SET        ?= test

include $(TEST_FRAGMENTS)

ALL_TESTS := $(TESTS)
ifeq ($(TEST_SET),regress)
TESTS := $(filter $(REGRESS_TESTS),$(ALL_TESTS))
else ifeq ($(TEST_SET),test)
TESTS := $(filter-out $(REGRESS_TESTS),$(ALL_TESTS))
else
$(error TEST_SET is test or regress, not '$(TEST_SET)')
endif
ifneq ($(origin TESTS),command line)
ifneq ($(filter-out $(ALL_TESTS),$(REGRESS_TESTS)),)
$(error REGRESS_TESTS names tests that no fragment registers: $(filter-out $(ALL_TESTS),$(REGRESS_TESTS)))
endif
endif

# Bounded searches for make regress, with a time limit of their own
REGRESS_PROOFS            ?= async_fifo/bmc_any
REGRESS_FORMAL_TIME_LIMIT ?= 3600

# Verilator test builds
# We keep -march=native out and the C++ at -O1, because at -O2 the array
# testbench takes twice as long to build and runs no faster. Code that runs once
# (constructors and the registration of coverage points) is compiled at -O0,
# because at -O1 gcc takes over twenty minutes on the coverage registration of
# the 8x8 barrier testbench alone. Each build compiles on half the make jobs,
# because the two top-level builds start together and hold up their tests.
#
# Verilator drops its own -j when it finds make's jobserver in MAKEFLAGS, and
# its make then takes only the job slots that are free. make test fills every
# slot from the start, so a build would compile its files one at a time. The
# build command clears MAKEFLAGS, so that --build-jobs holds.
#
# Verilator inlines every task that a testbench's initial block calls into one
# function, 57,000 lines in the learning core testbench, and gcc's points-to
# analysis takes about two thirds of that file's compile time at -O1. The builds
# leave it out (-fno-tree-pta), which cuts that time to about a third, and the
# tests run as fast.
#
# Verilator would join its C++ files into as many groups as there are compile
# jobs. The top-level testbench's first group would then hold every initial block
# of the tests, about 390 s of compiling in one job, so the builds keep the files
# apart (--output-groups 0).
VERILATOR_BUILD_JOBS ?= $(HALF_JOBS)
VERILATOR_TEST = $(VERILATOR) --binary --timing --assert -Wno-fatal --threads 1 \
	--timescale 1ns/1ps --x-assign unique --x-initial unique --build-jobs $(VERILATOR_BUILD_JOBS) \
	--output-groups 0 -CFLAGS -fno-tree-pta -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

# The test builds count coverage, so that make coverage reads what the tests of
# make test wrote instead of running them again. Line coverage brings the
# branch points with it. Cover properties and covergroups are the user points.
# The exclusions keep line and branch points to the design, which also keeps
# them out of the testbench code that gcc compiles.
VERILATOR_COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/exclusions.vlt

# Test runs are niced below the Verilator builds, which hold up every test of their own.
export TEST_RUN_NICE ?= 5
export TEST_ERROR_RE := $(SIM_ERROR_RE)|%(Error|Fatal)|(^|[^[:alnum:]_])FAIL([^[:alnum:]_]|$$)|[Aa]ssertion failed

test_seed     = $(or $($(1)_SEED),1)
test_plusargs = +seed=$(call test_seed,$(1)) +test=$(1) $($(1)_ARGS)
test_timeout  = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))

# A test runs in both simulators unless it names its own (native: a program run as it is)
test_sims    = $(or $($(1)_SIMS),$(TEST_SIMULATORS))
TEST_PAIRS   := $(foreach test,$(TESTS),$(foreach sim,$(call test_sims,$(test)),$(sim)/$(test)))
VERILATOR_TESTS := $(foreach test,$(TESTS),$(if $(filter verilator,$(call test_sims,$(test))),$(test)))

# A fragment may name in REGRESS_PAIRS a simulator run (sim/test) of a test whose Verilator run stays
# in make test, so that make regress takes that run instead. Only runs of the simulator go there,
# because a Verilator run needs the build that make test makes for its own tests.
ifneq ($(filter-out $(SIM_TAG)/%,$(REGRESS_PAIRS)),)
$(error REGRESS_PAIRS names runs of another simulator: $(filter-out $(SIM_TAG)/%,$(REGRESS_PAIRS)))
endif
ifeq ($(TEST_SET),regress)
TEST_PAIRS += $(filter-out $(TEST_PAIRS),$(REGRESS_PAIRS))
else
TEST_PAIRS := $(filter-out $(REGRESS_PAIRS),$(TEST_PAIRS))
endif
SUMMARY_TESTS := $(TESTS) $(filter-out $(TESTS),$(notdir $(filter $(SIM_TAG)/%,$(TEST_PAIRS))))

# One Verilator build serves every test of the same file list, top and parameters
verilator_key = $(subst $(space),+,$(subst /,_,$(basename $($(1)_FILES))))-$($(1)_TOP)$(subst $(space),,$(subst =,_,$(addprefix -,$($(1)_PARAMS))))
verilator_dir = $(BUILD)/test/verilator/_build/$(call verilator_key,$(1))

# Test order
# make starts the jobs of a list in its order and passes over a test whose
# build is still running, so the list goes longest first by the seconds that
# dv/test_seconds.txt gives each run and build. The top-level builds and their
# longest tests then start at once, and short tests fill the cores at the end.
# A run that the table does not know goes by its own time-out. After a change
# of run times, make test-seconds writes the table again from the results.
TEST_SECONDS := dv/test_seconds.txt
TEST_ORDER_ITEMS := $(shell dv/run_tests.sh order --table $(TEST_SECONDS) --pairs "$(TEST_PAIRS)" \
	--builds "$(foreach test,$(VERILATOR_TESTS),$(test)=$(call verilator_key,$(test)))" \
	--timeouts "$(foreach test,$(TESTS),$(if $($(test)_TIMEOUT),$(test)=$($(test)_TIMEOUT)))")
TEST_ORDER    := $(filter-out build:%,$(TEST_ORDER_ITEMS))
TEST_RESULTS  := $(foreach item,$(TEST_ORDER_ITEMS),$(if $(filter build:%,$(item)),\
	$(BUILD)/test/verilator/_build/$(item:build:%=%)/status,$(BUILD)/test/$(item)/result))
TEST_MAKE_JOBS := $(if $(findstring -j,$(MAKEFLAGS)),,-j$(JOBS))

# $(call check_build,build,target): every file list is there and a top is named
check_build = test -n "$($(1)_FILES)" -a -n "$($(1)_TOPS)" || { echo "$(2): FAIL $(1): unknown build"; exit 1; }; \
	for list in $($(1)_FILES); do \
	  test -f $$list || { echo "$(2): FAIL $(1): file list $$list is missing"; exit 1; }; \
	done

.PHONY: all check-tools lint elab test regress test-results test-seconds model clean FORCE

all: lint test coverage elab formal

check-tools:
	@for tool in $(firstword $(SIM)) $(firstword $(SYN)) $(VERILATOR) $(SLANG) $(VERILATOR_COVERAGE) $(LCOV) python3 \
	  $(SBY) yosys yosys-abc bitwuzla eqy; do \
	  command -v $$tool > /dev/null || { echo "check-tools: $$tool is not installed"; exit 1; }; \
	  echo "$$tool: $$(command -v $$tool)"; \
	done

# Lint
# A build is linted by Verilator and slang unless it names its own linters
linters = $(or $($(1)_LINTERS),verilator slang)

lint: $(addprefix lint-,$(LINT_BUILDS))

lint-%: FORCE
	@$(call check_build,$*,lint)
	@status=0; \
	for top in $(if $(filter verilator,$(call linters,$*)),$($*_TOPS)); do \
	  echo "$(VERILATOR_LINT) $(addprefix -f ,$($*_FILES)) --top-module $$top $(addprefix -G,$($*_PARAMS))"; \
	  $(VERILATOR_LINT) $(addprefix -f ,$($*_FILES)) --top-module $$top $(addprefix -G,$($*_PARAMS)) || status=1; \
	done; \
	echo "$(SLANG_LINT) $($*_SLANG_FLAGS) $(addprefix -f ,$($*_FILES)) $(addprefix --top ,$($*_TOPS)) $(addprefix -G ,$($*_PARAMS))"; \
	$(SLANG_LINT) $($*_SLANG_FLAGS) $(addprefix -f ,$($*_FILES)) $(addprefix --top ,$($*_TOPS)) $(addprefix -G ,$($*_PARAMS)) || status=1; \
	if [ $$status -ne 0 ]; then echo "lint: FAIL $*"; exit 1; fi; \
	echo "lint: PASS $*"

# Synthesis lint
elab: $(addprefix elab-,$(ELAB_BUILDS))

# The clock gate is the one intended latch, and synthesis keeps it as a black box.
elab-%: FORCE
	@$(call check_build,$*,elab)
	@status=0; \
	for top in $(filter-out $(SYN_CLOCK_GATE),$($*_TOPS)); do \
	  echo "elab: $* $$top $($*_PARAMS)"; \
	  $(call SYN_LINT,$($*_FILES),$$top,$($*_PARAMS),$(MACRO_DIR),$(BUILD)/elab/$*/$$top) || status=1; \
	done; \
	if [ $$status -ne 0 ]; then echo "elab: FAIL $*"; exit 1; fi; \
	echo "elab: PASS $*"

# Tests
# A result that could not be made is counted as a failure by the summary.
test:
	@$(MAKE) --no-print-directory -k $(TEST_MAKE_JOBS) test-results || echo "test: some results could not be made"
	@dv/run_tests.sh summary --dir $(BUILD)/test --pairs "$(TEST_PAIRS)" --tests "$(SUMMARY_TESTS)" \
	  --known $(KNOWN_FAILURES)

test-results: $(TEST_RESULTS)

# The regression tests, with the bounded searches beside them on a job of their own
regress:
	@mkdir -p $(BUILD)/regress; \
	$(MAKE) --no-print-directory formal FORMAL_PROOFS="$(REGRESS_PROOFS)" FORMAL_DIR=$(BUILD)/regress/formal \
	  FORMAL_TIME_LIMIT=$(REGRESS_FORMAL_TIME_LIMIT) > $(BUILD)/regress/formal.log 2>&1 < /dev/null & formal=$$!; \
	status=0; \
	$(MAKE) --no-print-directory TEST_SET=regress test || status=1; \
	wait $$formal || status=1; \
	cat $(BUILD)/regress/formal.log; \
	if [ $$status -ne 0 ]; then echo "regress: FAIL"; exit 1; fi; \
	echo "regress: PASS"

# The time table of the test order, from the results of the last make test
test-seconds:
	@dv/run_tests.sh seconds --table $(TEST_SECONDS) --dir $(BUILD)/test > $(TEST_SECONDS).new
	@{ echo "# Seconds of each test run and Verilator build, for the test order. Written by make test-seconds"; \
	  echo "# (dv/run_tests.sh seconds) from the results of make test; edit only to add a run by hand."; \
	  cat $(TEST_SECONDS).new; } > $(TEST_SECONDS)
	@rm -f $(TEST_SECONDS).new
	@echo "test-seconds: $(TEST_SECONDS) written from $(BUILD)/test"

# Once a build has linked its simulation, its precompiled headers (about 235 MB for the
# top-level testbench, 6.0 of the 7.3 GB that the builds of make test left) are of no further use.
define verilator_build
$(call verilator_dir,$(1))/status: FORCE
	@dv/run_tests.sh build --dir $$(@D) --files "$($(1)_FILES)" --top "$($(1)_TOP)" --timeout $(BUILD_TIMEOUT) \
	  --command "MAKEFLAGS= $(VERILATOR_TEST) $(VERILATOR_COVERAGE_FLAGS) -Mdir $$(@D)/obj -o sim \
	  --top-module $($(1)_TOP) \
	  $(addprefix -f ,$($(1)_FILES)) $(addprefix -G,$($(1)_PARAMS)) && rm -f $$(@D)/obj/*.gch"

endef

define verilator_test
$(BUILD)/test/verilator/$(1)/result: $(call verilator_dir,$(1))/status

endef

VERILATOR_BUILDS := $(sort $(foreach test,$(VERILATOR_TESTS),$(call verilator_key,$(test))))
$(foreach key,$(VERILATOR_BUILDS),$(eval $(call verilator_build,$(firstword $(foreach test,$(VERILATOR_TESTS),$(if $(filter $(key),$(call verilator_key,$(test))),$(test)))))))
$(foreach test,$(VERILATOR_TESTS),$(eval $(call verilator_test,$(test))))

$(BUILD)/test/verilator/%/result: FORCE
	@dv/run_tests.sh run --name $* --sim verilator --dir $(@D) --files "$($*_FILES)" --top "$($*_TOP)" \
	  --timeout $(call test_timeout,$*) --built $(call verilator_dir,$*) \
	  --command "$(call verilator_dir,$*)/obj/sim +verilator+seed+$(call test_seed,$*) +verilator+rand+reset+2 \
	  +verilator+coverage+file+$(@D)/coverage.dat $(call test_plusargs,$*)"

# Simulator runs
# The runs of one build key (as for Verilator) share the simulator's cache of the compiled design.
# Runs that start together on an empty cache each compile it, so under make test the other runs of
# a key wait for its shortest run, the last of the key in the test order. A result target made on
# its own runs alone.
sim_cache_dir = $(BUILD)/test/$(SIM_TAG)/_cache/$(call verilator_key,$(1))

SIM_ORDER := $(patsubst $(SIM_TAG)/%,%,$(filter $(SIM_TAG)/%,$(TEST_ORDER)))
$(foreach test,$(SIM_ORDER),$(eval sim_key_$(test) := $(call verilator_key,$(test))))
SIM_KEYS  := $(sort $(foreach test,$(SIM_ORDER),$(sim_key_$(test))))
sim_key_tests = $(foreach test,$(SIM_ORDER),$(if $(filter $(1),$(sim_key_$(test))),$(test)))

define sim_first_run
$(foreach test,$(filter-out $(lastword $(1)),$(1)),$(BUILD)/test/$(SIM_TAG)/$(test)/result): \
	$(BUILD)/test/$(SIM_TAG)/$(lastword $(1))/result

endef

ifneq ($(filter test-results,$(MAKECMDGOALS)),)
$(foreach key,$(SIM_KEYS),$(if $(word 2,$(call sim_key_tests,$(key))),$(eval $(call sim_first_run,$(call sim_key_tests,$(key))))))
endif

# The simulator makes only the last folder of the cache's path, and runs on without a cache when
# it cannot.
$(BUILD)/test/$(SIM_TAG)/%/result: FORCE
	@mkdir -p $(call sim_cache_dir,$*)
	@dv/run_tests.sh run --name $* --sim $(SIM_TAG) --dir $(@D) --files "$($*_FILES)" --top "$($*_TOP)" \
	  --timeout $(call test_timeout,$*) \
	  --command "$(call SIM_RUN,$($*_FILES),$($*_TOP),$(call test_seed,$*),$($*_PARAMS),$(call test_plusargs,$*),$(call sim_cache_dir,$*))"

$(BUILD)/test/native/%/result: FORCE
	@dv/run_tests.sh run --name $* --sim native --dir $(@D) --files "$($*_FILES)" --top native \
	  --timeout $(call test_timeout,$*) --command "$($*_COMMAND)"

# Protocol model, outside CI
ifneq ($(wildcard dv/protocol/model.mk),)
include dv/protocol/model.mk
else
model:
	@echo "model: FAIL: dv/protocol/model.mk is missing"; exit 1
endif

clean:
	rm -rf $(BUILD)/elab $(BUILD)/test $(BUILD)/model $(BUILD)/synth $(BUILD)/pnr $(BUILD)/netlist

FORCE:

# Line and branch coverage from the Verilator runs of make test
include dv/coverage/coverage.mk

# Proofs (formal/README.rst)
include formal/formal.mk

# Synthesis and timing, outside CI (tools/README.rst)
include tools/synth.mk

# Gate-level test of the 2x2 array, and place and route with the equivalence checks, outside CI
include tools/netlist.mk
include dv/top/netlist.mk
include tools/pnr.mk
include pnr/pnr.mk

# Mutants: deliberate test bugs, applied to copies (dv/mutants/README.rst)
# A unit joins once its own tests pass and its rows are caught, and a unit with a
# survivor waits (doc/known_issues.rst). A later row that survives in a unit
# already listed fails the target.
MUTANT_UNITS ?= spike_emitter synapse dendrite_acc core neuron_lanes router host ni barrier hs_cross async_fifo top learning \
	reset_flag mgmt_wait sweep_count skid_buffer rr_arbiter package
include dv/mutants/mutants.mk
