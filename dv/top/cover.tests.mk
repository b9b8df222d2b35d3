# Resets in a chosen phase and AXI bursts, for the reset and AXI cover points
# A reset test names the domain and the phases of core (1,0) it resets in, and tests_cover.svh holds
# the scenarios. Verilator's runs give the coverage, and the simulator runs them too. They run at
# 1:2, and one core reset also runs at 1:4.
COVER_TOP_TESTS := top_reset_core_wait top_reset_mesh_phases top_reset_array_phases top_host_reset_update \
	top_axi_bursts top_reset_core_wait_1_4

COVER_RESET_KNOBS := +scenario=reset_in_phase +ratio=1_2 +gen_axons=128 +gen_beats_per_step=8

top_reset_core_wait_ARGS    := $(COVER_RESET_KNOBS) +reset_domain=core +reset_phases=0 +steps=10
top_reset_core_wait_SEED    := 51

# The same at 1:4, where the reload after the array reset meets the core's crossing while it
# reopens, so the reload's accesses must wait for the core and not be refused
top_reset_core_wait_1_4_ARGS := $(subst +ratio=1_2,+ratio=1_4,$(COVER_RESET_KNOBS)) +reset_domain=core +reset_phases=0 \
	+steps=10
top_reset_core_wait_1_4_SEED := 51
top_reset_mesh_phases_ARGS  := $(COVER_RESET_KNOBS) +reset_domain=mesh +reset_phases=012 +steps=27
top_reset_mesh_phases_SEED  := 52
top_reset_array_phases_ARGS := $(COVER_RESET_KNOBS) +reset_domain=array +reset_phases=12 +steps=18
top_reset_array_phases_SEED := 53

# Each reset round reloads the state twice and runs three clean steps, which makes these the
# longest tests of the group.
top_reset_mesh_phases_TIMEOUT  := 1500
top_reset_array_phases_TIMEOUT := 1500
top_host_reset_update_TIMEOUT  := 1500

# The host reset with core (0,0) in update and emit
top_host_reset_update_ARGS := +scenario=host_reset_mid_step +ratio=1_2 +steps=9 +reset_phase=2 +gen_axons=128 \
	+gen_beats_per_step=8
top_host_reset_update_SEED := 54

# The burst checks of top_mgmt_all_memories alone, for the AXI cover points
top_axi_bursts_ARGS := +scenario=axi_bursts +ratio=1_1 +backdoor=0
top_axi_bursts_SEED := 55

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(COVER_TOP_TESTS)
$(foreach test,$(COVER_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(COVER_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
