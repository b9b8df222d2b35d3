/* Cahow-SNN register map for software, written by hand from chw_pkg and the interface document. */

#ifndef CHW_REGS_H
#define CHW_REGS_H

#include <stdint.h>

/* Address map (byte addresses on the AXI4 slave) */
#define CHW_GLOBAL_BASE      0x00000000u
#define CHW_GLOBAL_SIZE      0x00001000u
#define CHW_TILE_BASE        0x10000000u
#define CHW_TILE_WINDOW_SIZE 0x00100000u
#define CHW_TILE_WINDOW(x, y) \
  (CHW_TILE_BASE + ((((uint32_t)(y)) * 16u + (uint32_t)(x)) * CHW_TILE_WINDOW_SIZE))
/* Word w of a tile window, w being the word offsets below plus the index inside the block */
#define CHW_TILE_WORD(x, y, w) (CHW_TILE_WINDOW(x, y) + ((uint32_t)(w)) * 8u)

/* Global registers, byte offsets, 64 bits each */
#define CHW_REG_ID           0x000u
#define CHW_REG_RUN          0x008u
#define CHW_REG_STOP         0x010u
#define CHW_REG_STATUS       0x018u
#define CHW_REG_STEP         0x020u
#define CHW_REG_INPUT_GATING 0x028u
#define CHW_REG_WATCHDOG     0x030u
#define CHW_REG_ARRAY_RESET  0x038u
#define CHW_REG_IRQ_STATUS   0x040u
#define CHW_REG_IRQ_ENABLE   0x048u
#define CHW_REG_ERROR_COUNT  0x050u
#define CHW_REG_LEARN_EPOCH  0x058u /* learning build only */
#define CHW_REG_LEARN_REWARD 0x060u /* learning build only */
#define CHW_REG_STEPS_LEFT   0x068u

/* REG_ID */
#define CHW_ID_MESH_X_SHIFT   0
#define CHW_ID_MESH_X_MASK    0xFFull
#define CHW_ID_MESH_Y_SHIFT   8
#define CHW_ID_MESH_Y_MASK    0xFFull
#define CHW_ID_LEARNING_SHIFT 16

/* REG_RUN, REG_STEP, REG_WATCHDOG, REG_ERROR_COUNT and REG_STEPS_LEFT hold 32 bits */
#define CHW_COUNT_MASK 0xFFFFFFFFull

/* REG_STOP, REG_INPUT_GATING and REG_ARRAY_RESET use bit 0 */
#define CHW_STOP_BIT         (1ull << 0)
#define CHW_INPUT_GATING_BIT (1ull << 0)
#define CHW_ARRAY_RESET_BIT  (1ull << 0)

/* REG_STATUS */
#define CHW_STATUS_RUNNING      (1ull << 0)
#define CHW_STATUS_STOP_PENDING (1ull << 1)
#define CHW_STATUS_ABORTED      (1ull << 2)
#define CHW_STATUS_TIMEOUT      (1ull << 3)
#define CHW_STATUS_MESH_RESET   (1ull << 4)
#define CHW_STATUS_ARRAY_RESET  (1ull << 5)
#define CHW_STATUS_DRAINING     (1ull << 6)
#define CHW_STATUS_GATING       (1ull << 7)
#define CHW_STATUS_INVALID      (1ull << 8) /* set until the root has answered after a host reset */

/* REG_IRQ_STATUS (write 1 to clear) and REG_IRQ_ENABLE */
#define CHW_IRQ_RUN_DONE (1ull << 0)
#define CHW_IRQ_ERROR    (1ull << 1)
#define CHW_IRQ_TIMEOUT  (1ull << 2)
#define CHW_IRQ_ABORT    (1ull << 3)

/* REG_LEARN_EPOCH bits 3:0 (0 off, 1 to 8 steps), REG_LEARN_REWARD bits 7:0 signed */
#define CHW_LEARN_EPOCH_MASK  0xFull
#define CHW_LEARN_EPOCH_MAX   8u
#define CHW_LEARN_REWARD_MASK 0xFFull

/* Tile window blocks, word offsets */
#define CHW_WIN_SYNAPSE       0x00000u /* 16,384 words */
#define CHW_WIN_AXON_IN       0x04000u /* 4,096 words */
#define CHW_WIN_AXON_OUT      0x05000u /* 2,048 words */
#define CHW_WIN_STATE         0x06000u /* 1,024 words */
#define CHW_WIN_PROFILE       0x06400u /* 32 words */
#define CHW_WIN_CORE_REG      0x06600u /* 32 words */
#define CHW_WIN_FIRED         0x06800u /* 16 words */
#define CHW_WIN_FIRED_PAYLOAD 0x06880u /* 1,024 words */
#define CHW_WIN_ACC           0x08000u /* 4,096 words */
#define CHW_WIN_INBOX         0x0C000u /* 8,192 words */
#define CHW_WIN_PRE_TRACE     0x0E000u /* 4,096 words, learning build only */
#define CHW_WIN_POST_TRACE    0x0F000u /* 1,024 words, learning build only */
#define CHW_WIN_ROUTER        0x1E000u /* served by the tile agent from here up */
#define CHW_WIN_MCAST         0x1E000u /* 128 words */
#define CHW_WIN_ROUTER_COUNT  0x1E200u /* 16 words */
#define CHW_WIN_TILE_CTRL     0x1E400u /* 8 words */

/* Word addresses inside the blocks */
#define CHW_AXON_OUT_WORD(neuron, target) (CHW_WIN_AXON_OUT + 2u * (neuron) + ((target) >> 1))
#define CHW_PROFILE_LO_WORD(profile)      (CHW_WIN_PROFILE + 2u * (profile))
#define CHW_PROFILE_HI_WORD(profile)      (CHW_WIN_PROFILE + 2u * (profile) + 1u)
#define CHW_ACC_WORD(neuron, slot)        (CHW_WIN_ACC + 4u * (neuron) + ((slot) >> 2))
#define CHW_INBOX_WORD(parity, axon)      (CHW_WIN_INBOX + 4096u * (parity) + (axon))
#define CHW_FIRED_WORD(neuron)            (CHW_WIN_FIRED + ((neuron) >> 6))

/* Fields of the words inside the blocks */
#define CHW_FIRED_BIT(neuron)      (1ull << ((neuron) & 63u))
#define CHW_FIRED_PAYLOAD_MASK     0x1FFull
#define CHW_ACC_SLOT_SHIFT(slot)   (16u * ((slot) & 3u))
#define CHW_ACC_SLOT_MASK          0xFFFFull
#define CHW_INBOX_VALID            (1ull << 9)
#define CHW_INBOX_PAYLOAD_MASK     0x1FFull

/* Core registers, word index inside CHW_WIN_CORE_REG */
#define CHW_CREG_COMMAND      0u
#define CHW_CREG_STATUS       1u
#define CHW_CREG_LEARN_CONFIG 2u /* learning build only */
#define CHW_CREG_STEP_COUNT   8u
#define CHW_CREG_TOTAL_COUNT  16u
#define CHW_CREG_STEP_COMP_ERRORS  24u
#define CHW_CREG_TOTAL_COMP_ERRORS 25u

#define CHW_CREG_COMMAND_INIT (1ull << 0)

#define CHW_CSTATUS_STEP_MASK     0xFFFFFFFFull
#define CHW_CSTATUS_ENABLED       (1ull << 32)
#define CHW_CSTATUS_PHASE_SHIFT   33
#define CHW_CSTATUS_PHASE_MASK    0x3ull
#define CHW_CSTATUS_DONE          (1ull << 35)
#define CHW_PHASE_WAIT            0u
#define CHW_PHASE_INTEGRATE       1u
#define CHW_PHASE_UPDATE          2u
#define CHW_PHASE_SWEEP           3u

#define CHW_LEARN_DECAY_PRE_SHIFT  0
#define CHW_LEARN_DECAY_POST_SHIFT 8
#define CHW_LEARN_BUMP_SHIFT       16
#define CHW_LEARN_SHIFT_SHIFT      24
#define CHW_LEARN_FIELD_MASK       0xFFull /* decay_pre, decay_post and bump */
#define CHW_LEARN_SHIFT_MASK       0xFull

/* Pre and post trace words: trace at the epoch start and the spike history of the epoch */
#define CHW_TRACE_START_SHIFT   0
#define CHW_TRACE_HISTORY_SHIFT 8
#define CHW_TRACE_FIELD_MASK    0xFFull

/* Core counters, added to CHW_CREG_STEP_COUNT or CHW_CREG_TOTAL_COUNT */
#define CHW_CCNT_SPIKES_IN   0u
#define CHW_CCNT_SYN_EVENTS  1u
#define CHW_CCNT_FIRED       2u
#define CHW_CCNT_FLITS_OUT   3u
#define CHW_CCNT_STALLS      4u
#define CHW_CCNT_COLLISIONS  5u
/* Phase lengths in core cycles. They depend on timing, and the reference model cannot predict them. */
#define CHW_CCNT_INTEGRATE_CYCLES 6u
#define CHW_CCNT_UPDATE_CYCLES    7u
#define CHW_CORE_COUNTERS         8u

/* Router counters, word index inside CHW_WIN_ROUTER_COUNT */
#define CHW_RCNT_ILLEGAL_MASK 0u
#define CHW_RCNT_UNPROGRAMMED 1u
#define CHW_RCNT_OFF_MESH     2u
#define CHW_RCNT_FLITS_IN     3u
#define CHW_RCNT_FLITS_OUT    4u

/* Tile control, word index inside CHW_WIN_TILE_CTRL */
#define CHW_TCTL_CORE_ENABLE   0u
#define CHW_TCTL_DROP_SPIKES   1u
#define CHW_TCTL_DROP_REQUESTS 2u
#define CHW_TCTL_STATUS        3u

#define CHW_CORE_ENABLE_WRITTEN   (1ull << 0)
#define CHW_CORE_ENABLE_IN_FORCE  (1ull << 1)
#define CHW_TSTATUS_STEP_MASK     0xFFFFFFFFull
#define CHW_TSTATUS_CORE_IN_RESET (1ull << 32)
#define CHW_TSTATUS_RUN_ACTIVE    (1ull << 33)

/* Multicast table: group g is entry g % 8 of row g / 8, 6 bits each */
#define CHW_MCAST_ROW(group)           ((group) >> 3)
#define CHW_MCAST_ENTRY_SHIFT(group)   (6u * ((group) & 7u))
#define CHW_MCAST_VALID                (1u << 5)
#define CHW_PORT_L                     0u
#define CHW_PORT_N                     1u
#define CHW_PORT_E                     2u
#define CHW_PORT_S                     3u
#define CHW_PORT_W                     4u

/* Route and unicast destination */
#define CHW_DEST(x, y, host) \
  ((((uint32_t)(host) & 1u) << 8) | (((uint32_t)(y) & 0xFu) << 4) | ((uint32_t)(x) & 0xFu))
#define CHW_ROUTE_UNICAST(dest) ((uint32_t)(dest) & 0x3FFu)
#define CHW_ROUTE_MCAST(group)  ((1u << 10) | ((uint32_t)(group) & 0x3FFu))

#define CHW_PAYLOAD_BINARY 256u

/* Input axon entry */
#define CHW_AXON_VALID        (1ull << 53)
#define CHW_AXON_GROUPS_SHIFT 45
#define CHW_AXON_GROUPS_MASK  0xFFull
#define CHW_AXON_START_SHIFT  25
#define CHW_AXON_START_MASK   0xFFFFFull
#define CHW_AXON_DESC_MASK    0x1FFFFFFull

/* Group descriptor, 25 bits, the first field in the stream at the LSB */
#define CHW_DESC_COUNT_SHIFT      14
#define CHW_DESC_COUNT_MASK       0x7FFu
#define CHW_DESC_WEIGHT_W_M1_SHIFT 11
#define CHW_DESC_DELAY_W_SHIFT    8
#define CHW_DESC_WIDTH_MASK       0x7u /* weight_w_m1 and delay_w */
#define CHW_DESC_SIGNED           (1u << 7)
#define CHW_DESC_EXPONENT_SHIFT   4
#define CHW_DESC_EXPONENT_MASK    0x7u
#define CHW_DESC_BASE_DELAY_SHIFT 0
#define CHW_DESC_BASE_DELAY_MASK  0xFu
#define CHW_DESC_BITS             25u

/* Output axon target, two per word (target k at bits 32 * (k % 2)) */
#define CHW_TARGET_DCOUNT_SHIFT 23
#define CHW_TARGET_DCOUNT_MASK  0x1FFu
#define CHW_TARGET_UNICAST      (1u << 22)
#define CHW_TARGET_DEST_SHIFT   12
#define CHW_TARGET_DEST_MASK    0x3FFu
#define CHW_TARGET_AXON_MASK    0xFFFu

/* Neuron state word */
#define CHW_STATE_POP_SHIFT        61
#define CHW_STATE_POP_MASK         0x3ull
#define CHW_STATE_PUSH             (1ull << 60)
#define CHW_STATE_PROFILE_SHIFT    56
#define CHW_STATE_PROFILE_MASK     0xFull
#define CHW_STATE_REFRACTORY_SHIFT 48
#define CHW_STATE_REFRACTORY_MASK  0xFFull
#define CHW_STATE_VOLTAGE_SHIFT    24
#define CHW_STATE_CURRENT_SHIFT    0
#define CHW_STATE_VALUE_MASK       0xFFFFFFull

/* Profile words */
#define CHW_PROFILE_DECAY_CURRENT_SHIFT 52
#define CHW_PROFILE_DECAY_VOLTAGE_SHIFT 40
#define CHW_PROFILE_DECAY_MASK          0xFFFull
#define CHW_PROFILE_BIAS_SHIFT          16
#define CHW_PROFILE_BIAS_MASK           0xFFFFFFull
#define CHW_PROFILE_REFRACTORY_SHIFT    8
#define CHW_PROFILE_REFRACTORY_MASK     0xFFull
#define CHW_PROFILE_RESET_MODE_SHIFT    6
#define CHW_PROFILE_RESET_MODE_MASK     0x3ull
#define CHW_PROFILE_GRADED              (1ull << 5)
#define CHW_PROFILE_PAYLOAD_SHIFT_MASK  0x1Full
#define CHW_PROFILE_THRESHOLD_MASK      0xFFFFFFull /* in the high word */
/* Tree fields, in the high word */
#define CHW_PROFILE_JOIN_SHIFT_SHIFT    24
#define CHW_PROFILE_JOIN_SHIFT_MASK     0x7ull
#define CHW_PROFILE_VOLTAGE_JOIN        (1ull << 27)
#define CHW_PROFILE_FIRE_JOIN_SHIFT     28
#define CHW_PROFILE_FIRE_JOIN_MASK      0x3ull
#define CHW_PROFILE_LEARN_FROM_ROOT     (1ull << 30) /* learning build */
#define CHW_FIRE_JOIN_NONE              0u
#define CHW_FIRE_JOIN_AND               1u
#define CHW_FIRE_JOIN_OR                2u
#define CHW_RESET_ZERO                  0u
#define CHW_RESET_SUBTRACT              1u
#define CHW_RESET_NONE                  2u

/* Input stream beat */
#define CHW_BEAT_KIND_SHIFT    62
#define CHW_BEAT_SPIKE         0ull
#define CHW_BEAT_END_OF_STEP   1ull
#define CHW_IN_DCOUNT_SHIFT    32
#define CHW_IN_ROUTE_SHIFT     21
#define CHW_IN_AXON_SHIFT      9
#define CHW_IN_PAYLOAD_MASK    0x1FFull

static inline uint64_t chw_in_spike_beat(uint32_t dcount, uint32_t route, uint32_t axon,
                                         uint32_t payload) {
  return (CHW_BEAT_SPIKE << CHW_BEAT_KIND_SHIFT) | (((uint64_t)dcount & 0x1FFu) << CHW_IN_DCOUNT_SHIFT) |
         (((uint64_t)route & 0x7FFu) << CHW_IN_ROUTE_SHIFT) |
         (((uint64_t)axon & 0xFFFu) << CHW_IN_AXON_SHIFT) | ((uint64_t)payload & CHW_IN_PAYLOAD_MASK);
}

static inline uint64_t chw_in_end_of_step_beat(void) {
  return CHW_BEAT_END_OF_STEP << CHW_BEAT_KIND_SHIFT;
}

/* Output stream beats: a spike beat, or the end-of-step word with TLAST set */
#define CHW_OUT_AXON_SHIFT   9
#define CHW_OUT_AXON_MASK    0xFFFull
#define CHW_OUT_PAYLOAD_MASK 0x1FFull
#define CHW_EOS_COUNT_SHIFT  32
#define CHW_EOS_COUNT_MASK   0x3FFFFFFFull
#define CHW_EOS_STEP_MASK    0xFFFFFFFFull

#endif
