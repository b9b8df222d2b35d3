# Crossing and RAM wrapper tests
# Ratios are core clock period to mesh clock period, with the mesh at 1.667 ns. The core clock starts
# 0.37 ns late and both clocks jitter by up to 20 ps, so the sampling phase wanders.

COMMON_MESH := +mesh_period=1.667
COMMON_CORE_1_4 := +core_period=6.667
COMMON_CORE_1_3 := +core_period=5.0
COMMON_CORE_2_3 := +core_period=2.5
COMMON_CORE_1_1 := +core_period=1.667

# Async FIFO, core writing (outbound) and core reading (inbound)
define common_fifo_test
TESTS += fifo_$(1)_ratio_$(2)
fifo_$(1)_ratio_$(2)_FILES := dv/common/async_fifo/tb_async_fifo.f
fifo_$(1)_ratio_$(2)_TOP   := tb_async_fifo
fifo_$(1)_ratio_$(2)_ARGS  := $$(COMMON_CORE_$(2)) $$(COMMON_MESH) +core_writes=$(3)
fifo_$(1)_ratio_$(2)_SEED  := 1
endef

$(foreach ratio,1_4 1_3 2_3 1_1,$(eval $(call common_fifo_test,out,$(ratio),1)))
$(foreach ratio,1_4 1_3 2_3 1_1,$(eval $(call common_fifo_test,in,$(ratio),0)))

# Two resets of one side a few of its cycles apart, so the second lands in its own flush handshake
define common_fifo_reset_test
TESTS += fifo_double_$(1)_reset_ratio_$(2)
fifo_double_$(1)_reset_ratio_$(2)_FILES := dv/common/async_fifo/tb_async_fifo.f
fifo_double_$(1)_reset_ratio_$(2)_TOP   := tb_async_fifo
fifo_double_$(1)_reset_ratio_$(2)_ARGS  := $$(COMMON_CORE_$(2)) $$(COMMON_MESH) +core_writes=0 +scenario=double_$(3)_reset
fifo_double_$(1)_reset_ratio_$(2)_SEED  := 1
endef

$(foreach ratio,1_4 1_1,$(eval $(call common_fifo_reset_test,wr,$(ratio),write)))
$(foreach ratio,1_4 1_1,$(eval $(call common_fifo_reset_test,rd,$(ratio),read)))

# Four-phase crossing, the core sending at two ratios and receiving at the other two
define common_hs_test
TESTS += hs_cross_ratio_$(1)
hs_cross_ratio_$(1)_FILES := dv/common/hs_cross/tb_hs_cross.f
hs_cross_ratio_$(1)_TOP   := tb_hs_cross
hs_cross_ratio_$(1)_ARGS  := $$(COMMON_CORE_$(1)) $$(COMMON_MESH) +core_sends=$(2)
hs_cross_ratio_$(1)_SEED  := 1
endef

$(eval $(call common_hs_test,1_4,1))
$(eval $(call common_hs_test,1_3,0))
$(eval $(call common_hs_test,2_3,1))
$(eval $(call common_hs_test,1_1,0))

# Destination reset just after a delivery, with the slow core sending so the request is still up
TESTS += hs_cross_dst_reset_ratio_1_4
hs_cross_dst_reset_ratio_1_4_FILES := dv/common/hs_cross/tb_hs_cross.f
hs_cross_dst_reset_ratio_1_4_TOP   := tb_hs_cross
hs_cross_dst_reset_ratio_1_4_ARGS  := $(COMMON_CORE_1_4) $(COMMON_MESH) +core_sends=1 +scenario=dst_reset_after_delivery
hs_cross_dst_reset_ratio_1_4_SEED  := 1

# The release crossing's flush: a record held at the destination is dropped at a source reset,
# with the mesh sending to the core as the barrier leaf's releases do
TESTS += hs_cross_flush_ratio_1_4
hs_cross_flush_ratio_1_4_FILES  := dv/common/hs_cross/tb_hs_cross.f
hs_cross_flush_ratio_1_4_TOP    := tb_hs_cross
hs_cross_flush_ratio_1_4_PARAMS := FLUSH_ON_SOURCE_RESET=1
hs_cross_flush_ratio_1_4_ARGS   := $(COMMON_CORE_1_4) $(COMMON_MESH) +core_sends=0
hs_cross_flush_ratio_1_4_SEED   := 2

TESTS += hs_cross_flush_ratio_1_1
hs_cross_flush_ratio_1_1_FILES  := dv/common/hs_cross/tb_hs_cross.f
hs_cross_flush_ratio_1_1_TOP    := tb_hs_cross
hs_cross_flush_ratio_1_1_PARAMS := FLUSH_ON_SOURCE_RESET=1
hs_cross_flush_ratio_1_1_ARGS   := $(COMMON_CORE_1_1) $(COMMON_MESH) +core_sends=0
hs_cross_flush_ratio_1_1_SEED   := 3

# RAM wrappers, every macro mapping in one run
TESTS += ram_wrappers
ram_wrappers_FILES := dv/common/ram/tb_ram.f
ram_wrappers_TOP   := tb_ram
ram_wrappers_SEED  := 1

# Async FIFO reset soak: random resets of either side, of both, back to back and in the middle of a
# restart, at fixed write and read clock periods in ps, three seeds each. The names give the write to
# read clock ratio, and "odd" pairs the mesh clock with 2,517 ps. make test runs the first seed of
# each, and make regress the others.
define common_fifo_soak_test
TESTS += fifo_soak_$(1)_seed_$(5)
REGRESS_TESTS += $(if $(filter-out $(firstword $(COMMON_FIFO_SOAK_SEEDS)),$(5)),fifo_soak_$(1)_seed_$(5))
fifo_soak_$(1)_seed_$(5)_FILES  := dv/common/async_fifo_soak/tb_async_fifo_soak.f
fifo_soak_$(1)_seed_$(5)_TOP    := tb_async_fifo_soak
fifo_soak_$(1)_seed_$(5)_ARGS   := +wr_period=$(2) +rd_period=$(3) +resets=1500
fifo_soak_$(1)_seed_$(5)_PARAMS := $(4)
fifo_soak_$(1)_seed_$(5)_SEED   := $(5)
endef

COMMON_FIFO_SOAK_SEEDS := 1 2 3
$(foreach seed,$(COMMON_FIFO_SOAK_SEEDS),$(eval $(call common_fifo_soak_test,1_4,6664,1666,,$(seed))))
$(foreach seed,$(COMMON_FIFO_SOAK_SEEDS),$(eval $(call common_fifo_soak_test,3_1,1666,4998,,$(seed))))
$(foreach seed,$(COMMON_FIFO_SOAK_SEEDS),$(eval $(call common_fifo_soak_test,2_3,2499,1666,,$(seed))))
$(foreach seed,$(COMMON_FIFO_SOAK_SEEDS),$(eval $(call common_fifo_soak_test,1_1,1666,1666,,$(seed))))
$(foreach seed,$(COMMON_FIFO_SOAK_SEEDS),$(eval $(call common_fifo_soak_test,odd,1666,2517,,$(seed))))
$(foreach seed,$(COMMON_FIFO_SOAK_SEEDS),$(eval $(call common_fifo_soak_test,odd_slow_write,2517,1666,,$(seed))))
$(foreach seed,$(COMMON_FIFO_SOAK_SEEDS),$(eval $(call common_fifo_soak_test,depth_4_odd,1666,2517,DEPTH=4,$(seed))))
