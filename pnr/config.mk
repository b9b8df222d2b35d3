# Layout settings of every block that is placed and routed whole (make pnr)
# The block's top, its netlist and the constraints come from pnr/pnr.mk.

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_BLOCK)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_SDC)

# SRAM macros of the block, by module name. The platform gives each one LEF and one Liberty file,
# which serves both corners, and no layout.
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake(ram|regfile).*

# Slow and fast corners, as the requirements time them
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# Units with many pins and few cells get a die set by their pins rather than their cells. The
# management engine has 1,580 pins on 1,589 cells, and the shells of the parents are mostly the
# buffers of their ports to the children (the core's has about 5,500 pins and 21 other cells).
pnr_utilization_core_mgmt                  = 10
pnr_utilization_core_lif_lane              = 12
pnr_utilization_core_syn_unpack            = 20
pnr_utilization_core_shell                 = 1.5
pnr_utilization_core_lanes_shell           = 20
pnr_utilization_core_synapse_shell         = 2
pnr_utilization_core_learning_engine_shell = 1.2

# The blocks are small and wide at their ports (the router has over 1,000 pins), so a low
# utilization leaves the edges long enough for the pins and the core room to route.
export CORE_UTILIZATION  = $(or $(pnr_utilization_$(DESIGN_NICKNAME)),40)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.55

# Macro halos by block. The neuron lanes' shell leaves spacing faults on M4 at the pin edges of
# some of its register files, with the platform's halo and with this wider one alike.
pnr_macro_halo_core_lanes_shell = 15 15
ifneq ($(pnr_macro_halo_$(DESIGN_NICKNAME)),)
export MACRO_PLACE_HALO = $(pnr_macro_halo_$(DESIGN_NICKNAME))
endif

# Repair aims a little past zero, so the extracted figures after routing keep their sign
export SETUP_SLACK_MARGIN = 5
export HOLD_SLACK_MARGIN  = 5
export POST_CTS_TCL       = $(dir $(DESIGN_CONFIG))post_cts.tcl
