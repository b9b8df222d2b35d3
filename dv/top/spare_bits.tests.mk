# Spare bits read after power-on, before any write, against the fields the interface lists
# A test names its scenario in tests_spare_bits.svh with +scenario=NAME in its ARGS. Verilator starts
# the flops from random values and the simulator from X, and an unknown bit fails as a set one.
SPARE_BITS_TOP_TESTS :=

# The high word of every profile of every core, read right after the core enable
SPARE_BITS_TOP_TESTS += top_profile_spare_bits
top_profile_spare_bits_ARGS := +scenario=profile_spare_bits +ratio=1_1 +backdoor=0
top_profile_spare_bits_SEED := 61

# Every word of the global page, the router side, the profiles, the core registers and the fired
# payloads of every tile, in both builds, with the traces in the learning build. The inbox of every
# tile, 32,768 words, is a test of its own.
SPARE_BITS_TOP_TESTS += top_spare_bits top_spare_bits_learning top_spare_bits_inbox
top_spare_bits_ARGS := +scenario=spare_bits +ratio=1_1 +backdoor=0
top_spare_bits_SEED := 63
top_spare_bits_learning_ARGS   := $(top_spare_bits_ARGS)
top_spare_bits_learning_PARAMS := LEARNING=1
top_spare_bits_learning_SEED   := 63
top_spare_bits_inbox_ARGS := $(top_spare_bits_ARGS) +spare_inbox=1
top_spare_bits_inbox_SEED := 64

# Registration on the top-level testbench, deferred because top.tests.mk may be read later
TESTS += $(SPARE_BITS_TOP_TESTS)
$(foreach test,$(SPARE_BITS_TOP_TESTS),$(eval $(test)_FILES = $$(TOP_TB_FILES))$(eval $(test)_TOP = $$(TOP_TB_TOP)))
$(foreach test,$(SPARE_BITS_TOP_TESTS),$(eval $(test)_TIMEOUT ?= $$(TOP_TIMEOUT)))
