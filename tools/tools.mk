# Command lines of the team's simulator and synthesis tools

# Simulator
SIM_TAG     := sim
SIM         ?= poppy
SIM_THREADS ?= 1
# One compile thread a run, because make test already fills the cores. On the 2x2 array the
# default threads took 25% to 57% more processor time for the same logs.
SIM_BUILD_THREADS ?= 1

# $(call SIM_RUN,file list,top,seed,parameters,plusargs,cache folder)
# The runs of one build key share a cache folder. The simulator names a compile there by every
# option but the seed and the plusargs, and compiles again when a source has changed.
SIM_RUN = $(SIM) sim --timescale 1ns/1ps --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) \
	--stop-after-errors 10 --cache $(6) \
	$(addprefix -f ,$(1)) --top $(2) --seed $(3) $(addprefix -G ,$(4)) $(5)

# Report lines of the simulator that fail a test (extended regular expression)
SIM_ERROR_RE := ^(ERROR|FATAL):

# Synthesis lint (make elab)
SYN            ?= gatesyn
SYN_CLOCK_GATE ?= chw_clock_gate

# $(call SYN_LINT,file list,top,parameters,macro folder,work folder)
SYN_LINT = SYN="$(SYN)" tools/elab.sh --top $(2) --files "$(1)" --params "$(3)" \
	--macros $(4) --clock-gate $(SYN_CLOCK_GATE) --out $(5)
