# Hard blocks of make pnr: the core, and the 2x2 array with the hardened core placed four times

PNR_SDC ?= syn/chw_top.sdc

# PNR_BUILD=learning takes the learning build's core instead, on its own. The array is the
# inference build's.
PNR_BUILD ?= inference
pnr_inference_BLOCKS := core top_2x2
pnr_learning_BLOCKS  := core_learning
PNR_BLOCKS ?= $(pnr_$(PNR_BUILD)_BLOCKS)

# Each block is a unit of make synth (_UNIT), with its layout settings (_CONFIG), the clock ports
# for the equivalence check (_CLOCKS), the blocks hardened before it that it places (_HARD) and the
# modules that those stand for (_BOXES), which the equivalence check compares at their pins.
pnr_core_UNIT   := core
pnr_core_CONFIG := pnr/core/config.mk
pnr_core_CLOCKS := clk

pnr_core_learning_UNIT   := core_learning
pnr_core_learning_CONFIG := pnr/core/config.mk
pnr_core_learning_CLOCKS := clk

pnr_top_2x2_UNIT   := top_2x2_hard
pnr_top_2x2_CONFIG := pnr/top/config.mk
pnr_top_2x2_CLOCKS := clk_mesh clk_core[0] clk_core[1] clk_core[2] clk_core[3] clk_host
pnr_top_2x2_HARD   := core
pnr_top_2x2_BOXES  := chw_core

# The 2x2 array with the core as a cell of its routed abstract at the slow corner, and everything
# else in gates
synth_top_2x2_hard_TOP          := chw_top
synth_top_2x2_hard_FILES        := rtl/common.f rtl/macros.f rtl/mesh.f rtl/mesh/ni_barrier.f rtl/host/host.f \
	rtl/top.f rtl/core/chw_core.sv
synth_top_2x2_hard_PARAMS       := MESH_X=2 MESH_Y=2 LEARNING=0
synth_top_2x2_hard_ABSTRACT_LIBS = $(PNR_DIR)/core/results/asap7/core/base/chw_core_WC.lib
