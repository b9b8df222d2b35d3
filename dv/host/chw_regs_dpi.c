/* Register header values by name, for the host testbench to check against chw_pkg and use. */

#include <stdint.h>
#include <string.h>

#include "../../sw/chw_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

struct header_value {
  const char *name;
  uint64_t value;
};

#define VALUE(name) {#name, (uint64_t)(name)}

static const struct header_value values[] = {
    VALUE(CHW_GLOBAL_BASE),
    VALUE(CHW_GLOBAL_SIZE),
    VALUE(CHW_TILE_BASE),
    VALUE(CHW_TILE_WINDOW_SIZE),
    VALUE(CHW_REG_ID),
    VALUE(CHW_REG_RUN),
    VALUE(CHW_REG_STOP),
    VALUE(CHW_REG_STATUS),
    VALUE(CHW_REG_STEP),
    VALUE(CHW_REG_INPUT_GATING),
    VALUE(CHW_REG_WATCHDOG),
    VALUE(CHW_REG_ARRAY_RESET),
    VALUE(CHW_REG_IRQ_STATUS),
    VALUE(CHW_REG_IRQ_ENABLE),
    VALUE(CHW_REG_ERROR_COUNT),
    VALUE(CHW_REG_LEARN_EPOCH),
    VALUE(CHW_REG_LEARN_REWARD),
    VALUE(CHW_REG_STEPS_LEFT),
    VALUE(CHW_ID_MESH_X_SHIFT),
    VALUE(CHW_ID_MESH_X_MASK),
    VALUE(CHW_ID_MESH_Y_SHIFT),
    VALUE(CHW_ID_MESH_Y_MASK),
    VALUE(CHW_ID_LEARNING_SHIFT),
    VALUE(CHW_COUNT_MASK),
    VALUE(CHW_STOP_BIT),
    VALUE(CHW_INPUT_GATING_BIT),
    VALUE(CHW_ARRAY_RESET_BIT),
    VALUE(CHW_STATUS_RUNNING),
    VALUE(CHW_STATUS_STOP_PENDING),
    VALUE(CHW_STATUS_ABORTED),
    VALUE(CHW_STATUS_TIMEOUT),
    VALUE(CHW_STATUS_MESH_RESET),
    VALUE(CHW_STATUS_ARRAY_RESET),
    VALUE(CHW_STATUS_DRAINING),
    VALUE(CHW_STATUS_GATING),
    VALUE(CHW_IRQ_RUN_DONE),
    VALUE(CHW_IRQ_ERROR),
    VALUE(CHW_IRQ_TIMEOUT),
    VALUE(CHW_IRQ_ABORT),
    VALUE(CHW_LEARN_EPOCH_MASK),
    VALUE(CHW_LEARN_EPOCH_MAX),
    VALUE(CHW_LEARN_REWARD_MASK),
    VALUE(CHW_WIN_SYNAPSE),
    VALUE(CHW_WIN_AXON_IN),
    VALUE(CHW_WIN_AXON_OUT),
    VALUE(CHW_WIN_STATE),
    VALUE(CHW_WIN_PROFILE),
    VALUE(CHW_WIN_CORE_REG),
    VALUE(CHW_WIN_FIRED),
    VALUE(CHW_WIN_FIRED_PAYLOAD),
    VALUE(CHW_WIN_ACC),
    VALUE(CHW_WIN_INBOX),
    VALUE(CHW_WIN_PRE_TRACE),
    VALUE(CHW_WIN_POST_TRACE),
    VALUE(CHW_WIN_ROUTER),
    VALUE(CHW_WIN_MCAST),
    VALUE(CHW_WIN_ROUTER_COUNT),
    VALUE(CHW_WIN_TILE_CTRL),
    VALUE(CHW_CREG_COMMAND),
    VALUE(CHW_CREG_STATUS),
    VALUE(CHW_CREG_LEARN_CONFIG),
    VALUE(CHW_CREG_STEP_COUNT),
    VALUE(CHW_CREG_TOTAL_COUNT),
    VALUE(CHW_CCNT_SPIKES_IN),
    VALUE(CHW_CCNT_SYN_EVENTS),
    VALUE(CHW_CCNT_FIRED),
    VALUE(CHW_CCNT_FLITS_OUT),
    VALUE(CHW_CCNT_STALLS),
    VALUE(CHW_CCNT_COLLISIONS),
    VALUE(CHW_CCNT_INTEGRATE_CYCLES),
    VALUE(CHW_CCNT_UPDATE_CYCLES),
    VALUE(CHW_CORE_COUNTERS),
    VALUE(CHW_RCNT_ILLEGAL_MASK),
    VALUE(CHW_RCNT_UNPROGRAMMED),
    VALUE(CHW_RCNT_OFF_MESH),
    VALUE(CHW_RCNT_FLITS_IN),
    VALUE(CHW_RCNT_FLITS_OUT),
    VALUE(CHW_TCTL_CORE_ENABLE),
    VALUE(CHW_TCTL_DROP_SPIKES),
    VALUE(CHW_TCTL_DROP_REQUESTS),
    VALUE(CHW_TCTL_STATUS),
};

/* Value of a header constant, and 1 in found when the name is in the table */
uint64_t chw_header_value(const char *name, int *found) {
  for (size_t i = 0; i < sizeof(values) / sizeof(values[0]); i++) {
    if (strcmp(values[i].name, name) == 0) {
      *found = 1;
      return values[i].value;
    }
  }
  *found = 0;
  return 0;
}

/* Byte address of word w of the window of tile (x, y) */
uint32_t chw_header_tile_word(int x, int y, int word) {
  return CHW_TILE_WORD(x, y, word);
}

#ifdef __cplusplus
}
#endif
