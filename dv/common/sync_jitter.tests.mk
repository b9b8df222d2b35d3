# Synchronizer model and the crossing tests under it
# A jitter test is a copy of a test of the suite, built from a list under dv/common/sync_jitter that
# puts the synchronizer model in place of chw_sync2, with the model's seed as the last part of its
# name. The copies are made with deferred assignments, because the fragments of the originals may
# be read after this one.
SYNC_JITTER_DIR   := dv/common/sync_jitter
SYNC_JITTER_SEEDS := 1 2

# The model against its own rule, with one instance forced each way
TESTS += sync_jitter_model
sync_jitter_model_FILES := $(SYNC_JITTER_DIR)/tb_sync_jitter.f
sync_jitter_model_TOP   := tb_sync_jitter
sync_jitter_model_ARGS  := +sync_jitter_force=u_forced_fast:0,u_forced_slow:1
sync_jitter_model_SEED  := 1

# The same with one delay for the bits that change together
TESTS += sync_jitter_model_words
sync_jitter_model_words_FILES := $(SYNC_JITTER_DIR)/tb_sync_jitter.f
sync_jitter_model_words_TOP   := tb_sync_jitter
sync_jitter_model_words_ARGS  := $(sync_jitter_model_ARGS) +sync_jitter_words
sync_jitter_model_words_SEED  := 2

# $(call sync_jitter_copy,test,jitter seed,file list,further plusargs)
define sync_jitter_copy
TESTS += jitter_$(1)_s$(2)
jitter_$(1)_s$(2)_FILES = $(3)
jitter_$(1)_s$(2)_TOP = $$($(1)_TOP)
jitter_$(1)_s$(2)_PARAMS = $$($(1)_PARAMS)
jitter_$(1)_s$(2)_SEED = $$($(1)_SEED)
jitter_$(1)_s$(2)_ARGS = $$($(1)_ARGS) +sync_jitter_seed=$(2) $(4)
jitter_$(1)_s$(2)_TIMEOUT = $$($(1)_TIMEOUT)
endef

# $(call sync_jitter_copies,tests,file list,further plusargs)
sync_jitter_copies = $(foreach test,$(1),$(foreach seed,$(SYNC_JITTER_SEEDS),\
	$(eval $(call sync_jitter_copy,$(test),$(seed),$(2),$(3)))))

# Four-phase crossing and asynchronous FIFO, every ratio and the reset cases
SYNC_JITTER_HS_TESTS := hs_cross_ratio_1_4 hs_cross_ratio_1_3 hs_cross_ratio_2_3 hs_cross_ratio_1_1 \
	hs_cross_dst_reset_ratio_1_4
SYNC_JITTER_FIFO_TESTS := fifo_out_ratio_1_4 fifo_out_ratio_1_3 fifo_out_ratio_2_3 fifo_out_ratio_1_1 \
	fifo_in_ratio_1_4 fifo_in_ratio_1_3 fifo_in_ratio_2_3 fifo_in_ratio_1_1 \
	fifo_double_wr_reset_ratio_1_4 fifo_double_wr_reset_ratio_1_1 \
	fifo_double_rd_reset_ratio_1_4 fifo_double_rd_reset_ratio_1_1
$(call sync_jitter_copies,$(SYNC_JITTER_HS_TESTS),$(SYNC_JITTER_DIR)/tb_hs_cross.f)
$(call sync_jitter_copies,$(SYNC_JITTER_FIFO_TESTS),$(SYNC_JITTER_DIR)/tb_async_fifo.f)

# Network interface, at every ratio and through its resets
SYNC_JITTER_NI_TESTS := ni_ratio_1_4 ni_ratio_1_3 ni_ratio_2_3 ni_ratio_1_1 ni_reset_delivered \
	ni_disable_mid_step ni_host_reset_twice ni_contention ni_reopen_hold
$(call sync_jitter_copies,$(SYNC_JITTER_NI_TESTS),$(SYNC_JITTER_DIR)/tb_ni.f)

# Barrier leaves and nodes on the 4x4 tree, with the disable cases
SYNC_JITTER_BARRIER_TESTS := barrier_4x4_r2_3 barrier_4x4_r1_3 barrier_disable_boundary_r1_4 \
	barrier_disable_mid_step_r1_4 barrier_disabled_lag_r1_4
$(call sync_jitter_copies,$(SYNC_JITTER_BARRIER_TESTS),$(SYNC_JITTER_DIR)/tb_barrier.f)

# Host interface, whose status registers cross from the mesh
SYNC_JITTER_HOST_TESTS := host_if host_if_slow_mesh host_run_restart host_errors_across_reset \
	host_irq_across_reset host_irq_across_reset_slow_mesh
$(call sync_jitter_copies,$(SYNC_JITTER_HOST_TESTS),$(SYNC_JITTER_DIR)/tb_host_if.f)
