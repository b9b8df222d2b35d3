# Layout settings that every hard block shares (make pnr)
# pnr/pnr.mk gives the block's netlist, constraints and macros.

pnr_config_dir := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# SRAM macros, by module name. The platform gives each one LEF and one Liberty file, which serves
# both corners, and no layout.
export ADDITIONAL_LEFS += $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS += $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# A tile's ports toward its neighbours are timed from the clock pins of their own registers
# (syn/chw_top.sdc), which only a layout with its clock trees can do.
export CHW_PORT_REFERENCE_PINS = 1

# Slow and fast corners, as the requirements time them
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(PNR_BC_LIBS)

# Repair aims a little past zero, so the extracted figures after routing keep their sign
export SETUP_SLACK_MARGIN = 5
export HOLD_SLACK_MARGIN  = 5
export POST_CTS_TCL       = $(pnr_config_dir)post_cts.tcl

# Slew and load repair keeps a fifth of each limit in hand, because the extracted wires after
# routing load a net more than the estimates that the repair works on. The timing repair after the
# global route adds buffers after the flow's last slew repair, so the hook repairs the limits again.
export SLEW_MARGIN           = 20
export CAP_MARGIN            = 20
export POST_GLOBAL_ROUTE_TCL = $(pnr_config_dir)post_grt.tcl

# Register files on the pin-access grid after macro placement
export POST_MACRO_PLACE_TCL = $(pnr_config_dir)macro_pins.tcl

# The detailed router stops after 20 passes, and a block with any violation left fails make pnr
export DETAILED_ROUTE_END_ITERATION = 20
