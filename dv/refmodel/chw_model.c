/* Cahow-SNN reference model: timestep-exact, one call per management request, input beat or step */

#include "chw_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Core dimensions */
#define NEURONS 1024
#define AXONS 4096
#define SLOTS 16
#define TARGETS 4
#define PROFILES 16
#define SYN_WORDS 16384
#define SYN_BITS (SYN_WORDS * 64)
#define MCAST_ROWS 128
#define PAYLOAD_BINARY 256
#define LANES 8
#define LANE_NEURONS (NEURONS / LANES)
#define TREE_STACK_DEPTH 9

/* Ports */
#define PORT_L 0
#define PORT_N 1
#define PORT_E 2
#define PORT_S 3
#define PORT_W 4
#define PORTS 5

/* Tile window, word offsets */
#define WIN_SYNAPSE 0x00000
#define WIN_AXON_IN 0x04000
#define WIN_AXON_OUT 0x05000
#define WIN_STATE 0x06000
#define WIN_PROFILE 0x06400
#define WIN_CORE_REG 0x06600
#define WIN_FIRED 0x06800
#define WIN_FIRED_PAYLOAD 0x06880
#define WIN_ACC 0x08000
#define WIN_INBOX 0x0C000
#define WIN_PRE_TRACE 0x0E000
#define WIN_POST_TRACE 0x0F000
#define WIN_ROUTER 0x1E000
#define WIN_MCAST 0x1E000
#define WIN_ROUTER_COUNT 0x1E200
#define WIN_TILE_CTRL 0x1E400

/* Core registers and counters */
#define CREG_COMMAND 0
#define CREG_STATUS 1
#define CREG_LEARN_CONFIG 2
#define CREG_STEP_COUNT 8
#define CREG_TOTAL_COUNT 16
#define CORE_COUNTERS 8
#define CCNT_SPIKES_IN 0
#define CCNT_SYN_EVENTS 1
#define CCNT_FIRED 2
#define CCNT_FLITS_OUT 3
#define CCNT_STALLS 4
#define CCNT_COLLISIONS 5
#define CCNT_INTEGRATE_CYCLES 6
#define CCNT_UPDATE_CYCLES 7
#define CREG_STEP_COMP_ERRORS 24
#define CREG_TOTAL_COMP_ERRORS 25

/* Router counters and tile control */
#define RCNT_ILLEGAL_MASK 0
#define RCNT_UNPROGRAMMED 1
#define RCNT_OFF_MESH 2
#define RCNT_FLITS_IN 3
#define RCNT_FLITS_OUT 4
#define ROUTER_COUNTERS 5
#define TCTL_CORE_ENABLE 0
#define TCTL_DROP_SPIKES 1
#define TCTL_DROP_REQUESTS 2
#define TCTL_STATUS 3

/* Global registers, byte offsets */
#define REG_ID 0x000
#define REG_STATUS 0x018
#define REG_STEP 0x020
#define REG_ERROR_COUNT 0x050
#define REG_LEARN_EPOCH 0x058
#define REG_LEARN_REWARD 0x060
#define REG_STEPS_LEFT 0x068

/* Learning build */
#define EPOCH_MAX 8
#define TRACE_MAX 255

typedef struct {
  uint64_t *items;
  int count;
  int capacity;
} key_list_t;

typedef struct {
  int x;
  int y;

  /* Configuration memories, with a flag per word once written whole */
  uint64_t syn[SYN_WORDS];
  uint8_t syn_known[SYN_WORDS];
  uint64_t axon_in[AXONS];
  uint8_t axon_in_known[AXONS];
  uint64_t axon_out[2 * NEURONS];
  uint8_t axon_out_known[2 * NEURONS];
  uint64_t state[NEURONS];
  uint8_t state_known[NEURONS];
  uint64_t profile[2 * PROFILES];
  uint8_t profile_known[2 * PROFILES];

  /* Run-time memories, unknown after a core reset until an init command */
  int16_t acc[NEURONS][SLOTS];
  uint8_t fired[NEURONS];
  uint16_t fired_payload[NEURONS];
  uint8_t inbox_valid[2][AXONS];
  uint16_t inbox_payload[2][AXONS];
  int scratch_unknown;

  /* Learning build: trace words {history, start}, the epoch position and what the epoch latched */
  uint16_t pre_trace[AXONS];
  uint16_t post_trace[NEURONS];
  uint8_t pre_known[AXONS];
  uint8_t post_known[NEURONS];
  uint64_t learn_config;
  int epoch_pos;
  int epoch_len;
  int epoch_reward;
  uint32_t sweeps;

  /* Sequencer */
  uint32_t step_count[CORE_COUNTERS];
  uint32_t total_count[CORE_COUNTERS];
  uint32_t step_comp_errors;
  uint32_t total_comp_errors;
  /* Flits and collisions of each inbox buffer since its last walk; they count when it is walked */
  uint32_t buffer_flits[2];
  uint32_t buffer_collisions[2];
  uint32_t core_step;
  int core_released;
  int core_enabled;
  int fired_in_step;

  /* Mesh side */
  int enable_written;
  int enable_force;
  uint64_t mcast[MCAST_ROWS];
  uint8_t mcast_known[MCAST_ROWS];
  uint32_t rcnt[ROUTER_COUNTERS];
  uint32_t drop_spikes;
  uint32_t drop_requests;
  uint32_t node_step;
  int node_active;

  /* Delivery sets of the active checking window, by parity */
  key_list_t expected[2];
  key_list_t observed[2];
  int monitored;

  /* Core reset input held low (TCTL_STATUS bit 32) */
  int core_in_reset;

  /* Coverage: delays 0 and 15 seen in each slot since update last cleared it */
  uint8_t slot_delays[NEURONS][SLOTS];
} tile_t;

typedef struct {
  key_list_t beats;
  int closed;
} step_output_t;

static struct {
  int mesh_x;
  int mesh_y;
  int learning;
  tile_t *tiles;
  int verbose;

  uint32_t step;
  int run_active;
  uint32_t steps_left;
  uint32_t run_length;
  int gating;

  uint64_t *input;
  int input_head;
  int input_count;
  int input_capacity;

  uint32_t error_count;
  int learn_epoch;
  int learn_reward;
  int step_status;
  int reached;

  step_output_t *outputs;
  uint32_t output_capacity;
  key_list_t observed_output;
  uint32_t next_eos_step;
  int eos_started;
  int output_unchecked;
  int host_reset_pending;
} model;

/* Coverage tallies, kept apart from the model state */
static void cover_count(int kind, int value);
static void cover_slot(tile_t *tile, int neuron, int slot, int delay, uint32_t step);
static void cover_update(uint64_t state, uint64_t new_state, uint64_t profile_lo, uint64_t profile_hi, int fired);
static void cover_compartment(uint64_t state, uint64_t profile_hi, int empty_pops, int dropped_push, int forced,
                              int withheld);
static int cover_source_x = -1;
static int cover_source_y = -1;
static int cover_self_local;
static int cover_host_reached;

/* Lists and helpers */
static void list_push(key_list_t *list, uint64_t key) {
  if (list->count == list->capacity) {
    list->capacity = list->capacity ? 2 * list->capacity : 64;
    list->items = (uint64_t *)realloc(list->items, sizeof(uint64_t) * (size_t)list->capacity);
    if (!list->items) {
      fprintf(stderr, "model: out of memory\n");
      exit(1);
    }
  }
  list->items[list->count++] = key;
}

static void list_free(key_list_t *list) {
  free(list->items);
  list->items = NULL;
  list->count = 0;
  list->capacity = 0;
}

static int compare_keys(const void *a, const void *b) {
  uint64_t ka = *(const uint64_t *)a;
  uint64_t kb = *(const uint64_t *)b;
  return ka < kb ? -1 : ka > kb ? 1 : 0;
}

/* Compare two multisets, print up to a few differences under a label; returns the mismatches */
static int compare_multisets(key_list_t *expected, key_list_t *observed, const char *label) {
  int i = 0;
  int j = 0;
  int mismatches = 0;
  qsort(expected->items, (size_t)expected->count, sizeof(uint64_t), compare_keys);
  qsort(observed->items, (size_t)observed->count, sizeof(uint64_t), compare_keys);
  while (i < expected->count || j < observed->count) {
    if (j >= observed->count || (i < expected->count && expected->items[i] < observed->items[j])) {
      if (mismatches < 8) printf("model: %s: missing %#llx\n", label, (unsigned long long)expected->items[i]);
      mismatches++;
      i++;
    } else if (i >= expected->count || observed->items[j] < expected->items[i]) {
      if (mismatches < 8) printf("model: %s: unexpected %#llx\n", label, (unsigned long long)observed->items[j]);
      mismatches++;
      j++;
    } else {
      i++;
      j++;
    }
  }
  return mismatches;
}

static int64_t sext(uint64_t value, int width) {
  uint64_t sign = 1ULL << (width - 1);
  value &= (sign << 1) - 1;
  return (int64_t)(value ^ sign) - (int64_t)sign;
}

static int64_t saturate(int64_t value, int width) {
  int64_t high = (1LL << (width - 1)) - 1;
  int64_t low = -(1LL << (width - 1));
  return value > high ? high : value < low ? low : value;
}

static uint64_t merge_strobe(uint64_t old_value, uint64_t new_value, int strobe) {
  uint64_t mask = 0;
  int k;
  for (k = 0; k < 8; k++) {
    if (strobe & (1 << k)) mask |= 0xFFULL << (8 * k);
  }
  return (old_value & ~mask) | (new_value & mask);
}

static tile_t *tile_at(int x, int y) {
  if (!model.tiles || x < 0 || y < 0 || x >= model.mesh_x || y >= model.mesh_y) return NULL;
  return &model.tiles[y * model.mesh_x + x];
}

static int tile_count(void) { return model.mesh_x * model.mesh_y; }

/* Arithmetic */
int model_contribution(int weight_value, int payload) {
  /* C division truncates toward zero, which is the rule for the product */
  int64_t product = (int64_t)weight_value * (int64_t)payload;
  return (int)saturate(product / 256, 16);
}

static int64_t decay(int64_t value, int factor_sub) {
  int64_t product = value * (int64_t)(4096 - factor_sub);
  return product / 4096;
}

/* Arithmetic shift right, rounding toward minus infinity whatever the compiler does with a negative operand */
static int64_t shift_floor(int64_t value, int shift) {
  return value >= 0 ? value >> shift : -((-value - 1) >> shift) - 1;
}

typedef struct {
  int32_t voltage[TREE_STACK_DEPTH];
  uint8_t fired[TREE_STACK_DEPTH];
  int depth;
} tree_stack_t;

/* What one compartment update did, for the error counters and the coverage tallies */
typedef struct {
  int fired;
  int payload;
  int empty_pops;
  int dropped_push;
  int forced;
  int withheld;
} compartment_result_t;

static uint64_t compartment_update(uint64_t state, uint64_t profile_lo, uint64_t profile_hi, int slot_value,
                                   tree_stack_t *stack, compartment_result_t *result) {
  int64_t u = sext(state, 24);
  int64_t v = sext(state >> 24, 24);
  int refractory = (int)((state >> 48) & 0xFF);
  int pop = (int)((state >> 61) & 3);
  int push = (int)((state >> 60) & 1);
  int decay_current = (int)((profile_lo >> 52) & 0xFFF);
  int decay_voltage = (int)((profile_lo >> 40) & 0xFFF);
  int64_t bias = sext(profile_lo >> 16, 24);
  int refractory_period = (int)((profile_lo >> 8) & 0xFF);
  int reset_mode = (int)((profile_lo >> 6) & 3);
  int graded = (int)((profile_lo >> 5) & 1);
  int payload_shift = (int)(profile_lo & 31);
  int64_t threshold = sext(profile_hi, 24);
  int join_shift = (int)((profile_hi >> 24) & 7);
  int voltage_join = (int)((profile_hi >> 27) & 1);
  int fire_join = (int)((profile_hi >> 28) & 3);
  int r_next = refractory ? refractory - 1 : 0;
  int all_fired = 1;
  int any_fired = 0;
  int64_t join = 0;
  int r_new;
  int64_t u_new;
  int64_t v_new;
  int64_t v_pushed;
  int fire = 0;
  int k;

  memset(result, 0, sizeof(*result));
  u_new = saturate(decay(u, decay_current) + (int64_t)slot_value, 24);

  /* Pop, top of the stack first */
  for (k = 0; k < pop; k++) {
    int64_t voltage = 0;
    int fired = 0;
    if (stack->depth > 0) {
      stack->depth--;
      voltage = stack->voltage[stack->depth];
      fired = stack->fired[stack->depth];
    } else {
      result->empty_pops++;
    }
    if (voltage_join) join += shift_floor(voltage, join_shift);
    all_fired &= fired;
    any_fired |= fired;
  }

  if (refractory) {
    v_new = v;
    v_pushed = v;
    r_new = r_next;
  } else {
    int cross;
    v_new = saturate(decay(v, decay_voltage) + u_new + bias + join, 24);
    v_pushed = v_new;
    cross = v_new >= threshold;
    fire = fire_join == 1 ? cross && all_fired : fire_join == 2 ? cross || any_fired : cross;
    result->withheld = cross && !fire;
    if (fire && cross) {
      uint64_t excess = (uint64_t)(v_new - threshold) & 0x1FFFFFFULL;
      if (graded) {
        excess >>= payload_shift;
        result->payload = excess > 255 ? 255 : (int)excess;
      } else {
        result->payload = PAYLOAD_BINARY;
      }
      if (reset_mode == 0 || reset_mode == 3) {
        v_new = 0;
      } else if (reset_mode == 1) {
        v_new = saturate(v_new - threshold, 24);
      }
    } else if (fire) {
      /* Fired by OR below threshold: the reset never raises v, and the graded payload is 0 */
      result->forced = 1;
      result->payload = graded ? 0 : PAYLOAD_BINARY;
      if ((reset_mode == 0 || reset_mode == 3) && v_new > 0) v_new = 0;
    }
    r_new = fire ? refractory_period : r_next;
  }
  result->fired = fire;

  /* Push the voltage before its reset */
  if (push) {
    if (stack->depth < TREE_STACK_DEPTH) {
      stack->voltage[stack->depth] = (int32_t)v_pushed;
      stack->fired[stack->depth] = (uint8_t)fire;
      stack->depth++;
    } else {
      result->dropped_push = 1;
    }
  }

  return (state & 0x7F00000000000000ULL) | ((uint64_t)(r_new & 0xFF) << 48) | (((uint64_t)v_new & 0xFFFFFF) << 24) |
         ((uint64_t)u_new & 0xFFFFFF);
}

/* A point neuron: pop and push are ignored, bits 62:56 are kept */
uint64_t model_lif_update(uint64_t state, uint64_t profile_lo, uint64_t profile_hi, int slot_value, int *fired,
                          int *payload) {
  tree_stack_t stack;
  compartment_result_t result;
  uint64_t next;
  stack.depth = 0;
  next = compartment_update(state & 0x9FFFFFFFFFFFFFFFULL & ~(1ULL << 60), profile_lo, profile_hi, slot_value,
                            &stack, &result);
  *fired = result.fired;
  *payload = result.fired ? result.payload : 0;
  return next | (state & 0x7000000000000000ULL);
}

/* One lane's update: its 128 neurons in lane order (neuron 8j + lane is entry j), profiles as lo, hi pairs */
static int lane_errors[LANE_NEURONS];

int model_lane_update(const long long *states, const long long *profiles, const int *slot_values,
                      long long *next_states, int *fired, int *payloads) {
  tree_stack_t stack;
  int errors = 0;
  int j;
  stack.depth = 0;
  for (j = 0; j < LANE_NEURONS; j++) {
    compartment_result_t result;
    uint64_t state = (uint64_t)states[j];
    int profile = (int)((state >> 56) & 0xF);
    next_states[j] = (long long)compartment_update(state, (uint64_t)profiles[2 * profile],
                                                   (uint64_t)profiles[2 * profile + 1], slot_values[j], &stack,
                                                   &result);
    fired[j] = result.fired;
    payloads[j] = result.fired ? result.payload : 0;
    lane_errors[j] = result.empty_pops + result.dropped_push;
    errors += lane_errors[j];
  }
  lane_errors[LANE_NEURONS - 1] += stack.depth;
  return errors + stack.depth;
}

void model_lane_last_errors(int *errors) {
  int j;
  for (j = 0; j < LANE_NEURONS; j++) errors[j] = lane_errors[j];
}

/* The learning build's reverse pass over one lane: every flagged compartment takes its root's post word */
static int reverse_pass(const uint64_t *states, int stride, const uint64_t *profiles, uint16_t *post_words,
                        uint8_t *post_known) {
  uint16_t stack[TREE_STACK_DEPTH];
  uint8_t stack_known[TREE_STACK_DEPTH];
  int depth = 0;
  int written = 0;
  int j;
  for (j = LANE_NEURONS - 1; j >= 0; j--) {
    uint64_t state = states[j * stride];
    int pop = (int)((state >> 61) & 3);
    int push = (int)((state >> 60) & 1);
    int profile = (int)((state >> 56) & 0xF);
    int flagged = (int)((profiles[2 * profile + 1] >> 30) & 1);
    uint16_t word = post_words[j * stride];
    uint8_t known = post_known ? post_known[j * stride] : 1;
    int k;
    if (push && depth > 0) {
      depth--;
      word = stack[depth];
      known = stack_known[depth];
      if (flagged) cover_count(MODEL_COVER_REVERSE_PASS, 1);
    } else if (push && flagged) {
      cover_count(MODEL_COVER_REVERSE_PASS, 2);
    }
    if (push && flagged) {
      post_words[j * stride] = word;
      if (post_known) post_known[j * stride] = known;
      written++;
    }
    for (k = 0; k < pop; k++) {
      if (depth < TREE_STACK_DEPTH) {
        stack[depth] = word;
        stack_known[depth] = known;
        depth++;
      }
    }
  }
  return written;
}

void model_reverse_pass(const long long *states, const long long *profiles, int *post_words) {
  uint64_t lane_states[LANE_NEURONS];
  uint64_t lane_profiles[2 * PROFILES];
  uint16_t words[LANE_NEURONS];
  int j;
  for (j = 0; j < LANE_NEURONS; j++) {
    lane_states[j] = (uint64_t)states[j];
    words[j] = (uint16_t)post_words[j];
  }
  for (j = 0; j < 2 * PROFILES; j++) lane_profiles[j] = (uint64_t)profiles[j];
  reverse_pass(lane_states, 1, lane_profiles, words, NULL);
  for (j = 0; j < LANE_NEURONS; j++) post_words[j] = words[j];
}

/* Synapse bitstream */
static uint64_t syn_bits(tile_t *tile, uint32_t bit_addr, int width) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < width; i++) {
    uint32_t b = (bit_addr + (uint32_t)i) & (SYN_BITS - 1);
    if (!tile->syn_known[b >> 6]) model.step_status |= MODEL_STEP_UNINIT;
    value |= ((tile->syn[b >> 6] >> (b & 63)) & 1ULL) << i;
  }
  return value;
}

static void integrate_axon(tile_t *tile, int axon, int payload, uint32_t step) {
  uint64_t entry = tile->axon_in[axon];
  uint32_t position;
  uint32_t desc;
  int groups;
  int g;
  int previous_weight_w = 0;
  uint32_t previous_end = 0;

  if (!tile->axon_in_known[axon]) model.step_status |= MODEL_STEP_UNINIT;
  cover_count(MODEL_COVER_PAYLOAD, payload == 0 ? 0 : payload == 1 ? 1 : payload < 255 ? 2 : payload == 255 ? 3 : payload == 256 ? 4 : 5);
  if (!((entry >> 53) & 1)) {
    cover_count(MODEL_COVER_LIST, MODEL_LIST_INVALID);
    return;
  }
  groups = (int)((entry >> 45) & 0xFF);
  position = (uint32_t)((entry >> 25) & 0xFFFFF);
  desc = (uint32_t)(entry & 0x1FFFFFF);
  if (groups == 0) cover_count(MODEL_COVER_LIST, MODEL_LIST_NO_GROUPS);

  for (g = 0; g < groups; g++) {
    int count;
    int weight_w;
    int delay_w;
    int is_signed;
    int exponent;
    int base_delay;
    int i;
    if (g > 0) {
      if ((position >> 6) == ((position + 24) >> 6)) cover_count(MODEL_COVER_LIST, MODEL_LIST_DESC_IN_WORD);
      desc = (uint32_t)syn_bits(tile, position, 25);
      if (position + 25 > SYN_BITS) cover_count(MODEL_COVER_LIST, MODEL_LIST_WRAPS);
      position = (position + 25) & (SYN_BITS - 1);
    }
    count = (int)((desc >> 14) & 0x7FF);
    weight_w = (int)((desc >> 11) & 7) + 1;
    delay_w = (int)((desc >> 8) & 7);
    if (count == 0) cover_count(MODEL_COVER_LIST, MODEL_LIST_EMPTY_GROUP);
    if (g > 0 && count > 0 && previous_weight_w != weight_w && (previous_end >> 6) == (position >> 6)) {
      cover_count(MODEL_COVER_LIST, MODEL_LIST_WIDTH_CHANGE);
    }
    if (count > 0) cover_count(MODEL_COVER_DELAY_CODE, delay_w);
    if (count > 0 && (desc & 15) == 0) cover_count(MODEL_COVER_DELAY_CODE, 8);
    if (count > 0 && (desc & 15) == 15) cover_count(MODEL_COVER_DELAY_CODE, 9);
    if (delay_w > 4) delay_w = 4;
    is_signed = (int)((desc >> 7) & 1);
    exponent = (int)((desc >> 4) & 7);
    base_delay = (int)(desc & 15);

    for (i = 0; i < count; i++) {
      int entry_w = 10 + delay_w + weight_w;
      uint64_t bits = syn_bits(tile, position, entry_w);
      int target = (int)(bits & 0x3FF);
      int delay_field = (int)((bits >> 10) & ((1u << delay_w) - 1));
      uint64_t weight_field = (bits >> (10 + delay_w)) & ((1u << weight_w) - 1);
      int value = is_signed ? (int)sext(weight_field, weight_w) : (int)weight_field;
      int delay = base_delay + delay_field;
      int slot;
      if (position + (uint32_t)entry_w > SYN_BITS) cover_count(MODEL_COVER_LIST, MODEL_LIST_WRAPS);
      position = (position + (uint32_t)entry_w) & (SYN_BITS - 1);
      value *= 1 << exponent;
      cover_count(MODEL_COVER_WEIGHT, is_signed * 8 + weight_w - 1);
      cover_count(MODEL_COVER_EXPONENT, exponent);
      cover_count(MODEL_COVER_DELAY, delay > 15 ? 16 : delay);
      if (delay > 15) delay = 15;
      slot = (int)((step + (uint32_t)delay) & 15);
      cover_slot(tile, target, slot, delay, step);
      {
        int64_t sum = (int64_t)tile->acc[target][slot] + model_contribution(value, payload);
        if (sum > 32767) cover_count(MODEL_COVER_SATURATION, MODEL_SAT_ACC_HIGH);
        if (sum < -32768) cover_count(MODEL_COVER_SATURATION, MODEL_SAT_ACC_LOW);
        tile->acc[target][slot] = (int16_t)saturate(sum, 16);
      }
      tile->step_count[CCNT_SYN_EVENTS]++;
      tile->total_count[CCNT_SYN_EVENTS]++;
    }
    if (count > 0) {
      previous_weight_w = weight_w;
      previous_end = (position - 1) & (SYN_BITS - 1);
    }
  }
}

static void integrate(tile_t *tile, uint32_t step) {
  int buffer = (int)((step - 1) & 1);
  int axon;
  tile->step_count[CCNT_SPIKES_IN] = tile->buffer_flits[buffer];
  tile->step_count[CCNT_COLLISIONS] = tile->buffer_collisions[buffer];
  tile->total_count[CCNT_SPIKES_IN] += tile->buffer_flits[buffer];
  tile->total_count[CCNT_COLLISIONS] += tile->buffer_collisions[buffer];
  tile->buffer_flits[buffer] = 0;
  tile->buffer_collisions[buffer] = 0;
  for (axon = 0; axon < AXONS; axon++) {
    if (tile->inbox_valid[buffer][axon]) {
      int payload = tile->inbox_payload[buffer][axon];
      if (tile->epoch_len) tile->pre_trace[axon] |= (uint16_t)(1u << (8 + tile->epoch_pos));
      tile->inbox_valid[buffer][axon] = 0;
      tile->inbox_payload[buffer][axon] = 0;
      integrate_axon(tile, axon, payload, step);
    }
  }
}

static void comp_errors(tile_t *tile, int count) {
  tile->step_comp_errors += (uint32_t)count;
  tile->total_comp_errors += (uint32_t)count;
}

static void update(tile_t *tile, uint32_t step) {
  int slot = (int)(step & 15);
  int lane;
  tile->fired_in_step = 0;
  for (lane = 0; lane < LANES; lane++) {
    tree_stack_t stack;
    int j;
    stack.depth = 0;
    for (j = 0; j < LANE_NEURONS; j++) {
      int n = LANES * j + lane;
      uint64_t state = tile->state[n];
      int profile = (int)((state >> 56) & 0xF);
      uint64_t profile_lo = tile->profile[2 * profile];
      uint64_t profile_hi = tile->profile[2 * profile + 1];
      compartment_result_t result;
      if (!tile->state_known[n] || !tile->profile_known[2 * profile] || !tile->profile_known[2 * profile + 1]) {
        model.step_status |= MODEL_STEP_UNINIT;
      }
      tile->state[n] = compartment_update(state, profile_lo, profile_hi, tile->acc[n][slot], &stack, &result);
      cover_update(state, tile->state[n], profile_lo, profile_hi, result.fired);
      cover_compartment(state, profile_hi, result.empty_pops, result.dropped_push, result.forced, result.withheld);
      comp_errors(tile, result.empty_pops + result.dropped_push);
      tile->acc[n][slot] = 0;
      tile->slot_delays[n][slot] = 0;
      tile->fired[n] = (uint8_t)result.fired;
      tile->fired_payload[n] = (uint16_t)(result.fired ? result.payload : 0);
      if (result.fired && tile->epoch_len) tile->post_trace[n] |= (uint16_t)(1u << (8 + tile->epoch_pos));
      if (result.fired) {
        tile->fired_in_step++;
        tile->step_count[CCNT_FIRED]++;
        tile->total_count[CCNT_FIRED]++;
      }
    }
    for (j = 0; j < stack.depth; j++) cover_count(MODEL_COVER_COMP_ERROR, MODEL_COMP_LEFTOVER);
    comp_errors(tile, stack.depth);
  }
}


/* Learning: the trace rebuild, the end-of-epoch sweep and the epoch position */
static int trace_decay(int trace, int decay) { return (trace * (256 - decay)) >> 8; }

static int trace_step(int trace, int decay, int bump, int spiked) {
  int next = trace_decay(trace, decay) + (spiked ? bump : 0);
  return next > TRACE_MAX ? TRACE_MAX : next;
}

/* T(k) for k = 0 to length-1 from a trace word */
static void trace_rebuild(uint16_t word, int length, int decay, int bump, int *trace) {
  int previous = word & 0xFF;
  int k;
  for (k = 0; k < length; k++) {
    previous = trace_step(previous, decay, bump, (word >> (8 + k)) & 1);
    trace[k] = previous;
  }
}

static void syn_put_bits(tile_t *tile, uint32_t bit_addr, int width, uint64_t value) {
  int i;
  for (i = 0; i < width; i++) {
    uint32_t b = (bit_addr + (uint32_t)i) & (SYN_BITS - 1);
    uint64_t mask = 1ULL << (b & 63);
    tile->syn[b >> 6] = ((value >> i) & 1) ? tile->syn[b >> 6] | mask : tile->syn[b >> 6] & ~mask;
  }
}

/* New weight field of one synapse; exported for the self-test of the clamps */
int model_learn_weight(int field, int width, int is_signed, int reward, int ltp, int ltd, int shift) {
  int64_t low = is_signed ? -(1LL << (width - 1)) : 0;
  int64_t high = is_signed ? (1LL << (width - 1)) - 1 : (1LL << width) - 1;
  int64_t value = is_signed ? sext((uint64_t)field, width) : (int64_t)(field & ((1 << width) - 1));
  /* C division truncates toward zero, which is the rule for the scaled product */
  value += ((int64_t)reward * (int64_t)(ltp - ltd)) / (1LL << shift);
  if (value < low) value = low;
  if (value > high) value = high;
  return (int)((uint64_t)value & ((1ULL << width) - 1));
}

/* Every list in ascending axon order, each entry rewritten in place before the next one is read, so a list
 * that overlaps an earlier one is parsed from the rows as that one left them */
static void learn_sweep(tile_t *tile) {
  static int pre[AXONS][EPOCH_MAX];
  static int post[NEURONS][EPOCH_MAX];
  static int post_before[NEURONS][EPOCH_MAX];
  int length = tile->epoch_len;
  int decay_pre = (int)(tile->learn_config & 0xFF);
  int decay_post = (int)((tile->learn_config >> 8) & 0xFF);
  int bump = (int)((tile->learn_config >> 16) & 0xFF);
  int shift = (int)((tile->learn_config >> 24) & 0xF);
  int reward = tile->epoch_reward;
  int axon;
  int n;
  int k;

  tile->sweeps++;
  for (axon = 0; axon < AXONS; axon++) {
    if (!tile->pre_known[axon]) model.step_status |= MODEL_STEP_UNINIT;
  }
  for (n = 0; n < NEURONS; n++) {
    if (!tile->post_known[n]) model.step_status |= MODEL_STEP_UNINIT;
  }
  for (axon = 0; axon < AXONS; axon++) trace_rebuild(tile->pre_trace[axon], length, decay_pre, bump, pre[axon]);
  for (n = 0; n < NEURONS; n++) {
    trace_rebuild(tile->post_trace[n], length, decay_post, bump, post[n]);
    /* Q(k-1) decayed to step k, with Q(-1) the start value */
    for (k = 0; k < length; k++) {
      post_before[n][k] = trace_decay(k == 0 ? tile->post_trace[n] & 0xFF : post[n][k - 1], decay_post);
    }
  }

  for (axon = 0; axon < AXONS; axon++) {
    uint64_t entry = tile->axon_in[axon];
    uint32_t position;
    uint32_t desc;
    int groups;
    int g;
    if (!tile->axon_in_known[axon]) model.step_status |= MODEL_STEP_UNINIT;
    if (!((entry >> 53) & 1)) continue;
    groups = (int)((entry >> 45) & 0xFF);
    position = (uint32_t)((entry >> 25) & 0xFFFFF);
    desc = (uint32_t)(entry & 0x1FFFFFF);
    for (g = 0; g < groups; g++) {
      int count;
      int weight_w;
      int delay_w;
      int is_signed;
      int i;
      if (g > 0) {
        desc = (uint32_t)syn_bits(tile, position, 25);
        position = (position + 25) & (SYN_BITS - 1);
      }
      count = (int)((desc >> 14) & 0x7FF);
      weight_w = (int)((desc >> 11) & 7) + 1;
      delay_w = (int)((desc >> 8) & 7);
      if (delay_w > 4) delay_w = 4;
      is_signed = (int)((desc >> 7) & 1);
      for (i = 0; i < count; i++) {
        int entry_w = 10 + delay_w + weight_w;
        uint32_t field_addr = (position + 10u + (uint32_t)delay_w) & (SYN_BITS - 1);
        int target = (int)(syn_bits(tile, position, 10) & 0x3FF);
        int field = (int)syn_bits(tile, field_addr, weight_w);
        int ltp = 0;
        int ltd = 0;
        for (k = 0; k < length; k++) {
          if ((tile->post_trace[target] >> (8 + k)) & 1) ltp += pre[axon][k];
          if ((tile->pre_trace[axon] >> (8 + k)) & 1) ltd += post_before[target][k];
        }
        syn_put_bits(tile, field_addr, weight_w,
                     (uint64_t)model_learn_weight(field, weight_w, is_signed, reward, ltp, ltd, shift));
        position = (position + (uint32_t)entry_w) & (SYN_BITS - 1);
      }
    }
  }

  for (axon = 0; axon < AXONS; axon++) tile->pre_trace[axon] = (uint16_t)pre[axon][length - 1];
  for (n = 0; n < NEURONS; n++) tile->post_trace[n] = (uint16_t)post[n][length - 1];
}

/* Before the sweep, when any profile is flagged, every flagged compartment of a tree takes its root's post word */
static void learn_reverse_pass(tile_t *tile) {
  int flagged = 0;
  int lane;
  int p;
  for (p = 0; p < PROFILES; p++) flagged |= (int)((tile->profile[2 * p + 1] >> 30) & 1);
  if (!flagged) return;
  cover_count(MODEL_COVER_REVERSE_PASS, 0);
  for (lane = 0; lane < LANES; lane++) {
    reverse_pass(&tile->state[lane], LANES, tile->profile, &tile->post_trace[lane], &tile->post_known[lane]);
  }
}

/* A release taken at epoch position 0 starts an epoch with the length and reward it carries */
static void learn_release(tile_t *tile, int epoch, int reward) {
  if (!model.learning || tile->epoch_pos != 0) return;
  tile->epoch_len = (epoch & 0xF) > EPOCH_MAX ? EPOCH_MAX : (epoch & 0xF);
  tile->epoch_reward = (int)(int8_t)(uint8_t)reward;
}

/* After update: the position counts updates, and the update of position E-1 ends the epoch */
static void learn_after_update(tile_t *tile) {
  if (!tile->epoch_len) return;
  tile->epoch_pos++;
  if (tile->epoch_pos == tile->epoch_len) {
    learn_reverse_pass(tile);
    learn_sweep(tile);
    tile->epoch_pos = 0;
  }
}

/* Network */
static int mask_legal(int x, int y, int in_port, int mask) {
  int vertical = in_port == PORT_N || in_port == PORT_S;
  int origin = x == 0 && y == 0;
  if (mask == 0) return 0;
  if (in_port != PORT_L && (mask & (1 << in_port))) return 0;
  if (vertical && (mask & (1 << PORT_E))) return 0;
  if (vertical && (mask & (1 << PORT_W)) && !origin) return 0;
  if ((mask & (1 << PORT_W)) && x == 0 && !origin) return 0;
  if ((mask & (1 << PORT_E)) && x == model.mesh_x - 1) return 0;
  if ((mask & (1 << PORT_S)) && y == 0) return 0;
  if ((mask & (1 << PORT_N)) && y == model.mesh_y - 1) return 0;
  return 1;
}

static uint64_t delivery_key(int port, int route, int spike) {
  return ((uint64_t)port << 40) | ((uint64_t)(route & 0x7FF) << 22) | (uint64_t)(spike & 0x3FFFFF);
}

static void deliver_core(tile_t *tile, int spike) {
  int parity = (spike >> 21) & 1;
  int axon = (spike >> 9) & 0xFFF;
  int payload = spike & 0x1FF;
  if (!tile->enable_force) {
    tile->drop_spikes++;
    return;
  }
  if (tile->inbox_valid[parity][axon]) {
    cover_count(MODEL_COVER_COLLISION, payload > tile->inbox_payload[parity][axon]   ? 0
                                       : payload < tile->inbox_payload[parity][axon] ? 1
                                                                                      : 2);
    tile->buffer_collisions[parity]++;
    if (payload > tile->inbox_payload[parity][axon]) tile->inbox_payload[parity][axon] = (uint16_t)payload;
  } else {
    tile->inbox_valid[parity][axon] = 1;
    tile->inbox_payload[parity][axon] = (uint16_t)payload;
  }
  tile->buffer_flits[parity]++;
}

static void deliver_host(int spike) {
  step_output_t *out = &model.outputs[model.step];
  cover_host_reached = 1;
  list_push(&out->beats, (uint64_t)(spike & 0x1FFFFF));
}

static void route_flit(int x, int y, int in_port, int route, int spike);
static void cover_tree(int from_host, int mcast, int reached, int dropped);

static void send_flit(int x, int y, int port, int route, int spike) {
  tile_t *tile = tile_at(x, y);
  tile->rcnt[RCNT_FLITS_OUT]++;
  list_push(&tile->expected[(spike >> 21) & 1], delivery_key(port, route, spike));
  if (model.verbose > 1) printf("model: flit %#x %#x leaves (%d,%d) on port %d\n", route, spike, x, y, port);
  switch (port) {
    case PORT_L:
      if (x == cover_source_x && y == cover_source_y) cover_self_local = 1;
      model.reached++;
      deliver_core(tile, spike);
      break;
    case PORT_N:
      route_flit(x, y + 1, PORT_S, route, spike);
      break;
    case PORT_E:
      route_flit(x + 1, y, PORT_W, route, spike);
      break;
    case PORT_S:
      route_flit(x, y - 1, PORT_N, route, spike);
      break;
    default:
      if (x == 0 && y == 0) {
        model.reached++;
        deliver_host(spike);
      } else {
        route_flit(x - 1, y, PORT_E, route, spike);
      }
      break;
  }
}

static void drop_flit(tile_t *tile, int counter) {
  tile->rcnt[counter]++;
  if (model.error_count != 0xFFFFFFFFu) model.error_count++;
  model.step_status |= MODEL_STEP_DROP;
  if (model.verbose) printf("model: drop at (%d,%d), counter %d\n", tile->x, tile->y, counter);
}

static void route_flit(int x, int y, int in_port, int route, int spike) {
  tile_t *tile = tile_at(x, y);
  if (!tile) {
    printf("model: internal error, flit left the mesh at (%d,%d)\n", x, y);
    exit(1);
  }
  tile->rcnt[RCNT_FLITS_IN]++;

  if (route & 0x400) {
    int group = route & 0x3FF;
    int row = group >> 3;
    int entry = (int)((tile->mcast[row] >> (6 * (group & 7))) & 0x3F);
    int mask = entry & 0x1F;
    int port;
    if (!tile->mcast_known[row]) model.step_status |= MODEL_STEP_UNINIT;
    if (!(entry & 0x20)) {
      drop_flit(tile, RCNT_UNPROGRAMMED);
      return;
    }
    if (!mask_legal(x, y, in_port, mask)) {
      drop_flit(tile, RCNT_ILLEGAL_MASK);
      return;
    }
    for (port = 0; port < PORTS; port++) {
      if (mask & (1 << port)) send_flit(x, y, port, route, spike);
    }
  } else {
    int dest_x = route & 0xF;
    int dest_y = (route >> 4) & 0xF;
    int host = (route >> 8) & 1;
    int port;
    if (dest_x >= model.mesh_x || dest_y >= model.mesh_y || (host && (dest_x || dest_y)) ||
        (host && x == 0 && y == 0 && in_port == PORT_W)) {
      drop_flit(tile, RCNT_OFF_MESH);
      return;
    }
    if (dest_x > x) {
      port = PORT_E;
    } else if (dest_x < x) {
      port = PORT_W;
    } else if (dest_y > y) {
      port = PORT_N;
    } else if (dest_y < y) {
      port = PORT_S;
    } else {
      port = host ? PORT_W : PORT_L;
    }
    send_flit(x, y, port, route, spike);
  }
}

/* One injected spike flit with its destination count */
static void inject(int x, int y, int in_port, int route, int spike, int dcount) {
  int before = model.step_status;
  model.reached = 0;
  cover_source_x = in_port == PORT_L ? x : -1;
  cover_source_y = in_port == PORT_L ? y : -1;
  cover_self_local = 0;
  cover_host_reached = 0;
  route_flit(x, y, in_port, route, spike);
  cover_tree(in_port == PORT_W, (route >> 10) & 1, model.reached, (model.step_status & ~before) & MODEL_STEP_DROP);
  if (!((model.step_status & ~before) & MODEL_STEP_DROP) && model.reached != dcount) {
    model.step_status |= MODEL_STEP_DCOUNT;
    if (model.verbose) {
      printf("model: flit %#x from (%d,%d) reaches %d destinations, count says %d\n", route, x, y, model.reached,
             dcount);
    }
  }
}

static void emit(tile_t *tile, uint32_t step) {
  int n;
  int k;
  for (n = 0; n < NEURONS; n++) {
    if (!tile->fired[n]) continue;
    for (k = 0; k < TARGETS; k++) {
      int word = 2 * n + k / 2;
      uint32_t target = (uint32_t)(tile->axon_out[word] >> (32 * (k & 1)));
      int dcount = (int)((target >> 23) & 0x1FF);
      int unicast = (int)((target >> 22) & 1);
      int dest = (int)((target >> 12) & 0x3FF);
      int axon = (int)(target & 0xFFF);
      int route;
      int spike;
      if (!tile->axon_out_known[word]) model.step_status |= MODEL_STEP_UNINIT;
      if (dcount == 0) continue;
      route = (unicast ? 0 : 0x400) | dest;
      spike = (int)((step & 1) << 21) | (axon << 9) | tile->fired_payload[n];
      tile->step_count[CCNT_FLITS_OUT]++;
      tile->total_count[CCNT_FLITS_OUT]++;
      inject(tile->x, tile->y, PORT_L, route, spike, unicast ? 1 : dcount);
    }
  }
}

static void host_inputs(uint32_t step) {
  while (model.input_head < model.input_count) {
    uint64_t beat = model.input[model.input_head++];
    int kind = (int)(beat >> 62);
    if (kind == 1) break;
    if (kind == 0) {
      int dcount = (int)((beat >> 32) & 0x1FF);
      int route = (int)((beat >> 21) & 0x7FF);
      int spike = (int)((step & 1) << 21) | (int)(beat & 0x1FFFFF);
      int payload = (int)(beat & 0x1FF);
      cover_count(MODEL_COVER_INPUT_PAYLOAD, payload == 0     ? 0
                                             : payload == 1   ? 1
                                             : payload < 255  ? 2
                                             : payload == 255 ? 3
                                             : payload == 256 ? 4
                                                              : 5);
      inject(0, 0, PORT_W, route, spike, dcount);
    }
  }
}

/* Array state */
static void clear_scratch(tile_t *tile) {
  memset(tile->acc, 0, sizeof(tile->acc));
  memset(tile->fired, 0, sizeof(tile->fired));
  memset(tile->fired_payload, 0, sizeof(tile->fired_payload));
  memset(tile->inbox_valid, 0, sizeof(tile->inbox_valid));
  memset(tile->inbox_payload, 0, sizeof(tile->inbox_payload));
  memset(tile->buffer_flits, 0, sizeof(tile->buffer_flits));
  memset(tile->buffer_collisions, 0, sizeof(tile->buffer_collisions));
  memset(tile->pre_trace, 0, sizeof(tile->pre_trace));
  memset(tile->post_trace, 0, sizeof(tile->post_trace));
  memset(tile->pre_known, 1, sizeof(tile->pre_known));
  memset(tile->post_known, 1, sizeof(tile->post_known));
  tile->epoch_pos = 0;
  tile->scratch_unknown = 0;
}

static void reset_core(tile_t *tile) {
  memset(tile->step_count, 0, sizeof(tile->step_count));
  memset(tile->total_count, 0, sizeof(tile->total_count));
  tile->step_comp_errors = 0;
  tile->total_comp_errors = 0;
  memset(tile->buffer_flits, 0, sizeof(tile->buffer_flits));
  memset(tile->buffer_collisions, 0, sizeof(tile->buffer_collisions));
  tile->core_step = 0;
  tile->core_released = 0;
  tile->core_enabled = 0;
  tile->fired_in_step = 0;
  tile->enable_written = 0;
  tile->enable_force = 0;
  tile->scratch_unknown = 1;
  memset(tile->pre_known, 0, sizeof(tile->pre_known));
  memset(tile->post_known, 0, sizeof(tile->post_known));
  tile->learn_config = 0;
  tile->epoch_pos = 0;
  tile->epoch_len = 0;
  tile->epoch_reward = 0;
}

static void reset_mesh_side(tile_t *tile) {
  memset(tile->rcnt, 0, sizeof(tile->rcnt));
  tile->drop_spikes = 0;
  tile->drop_requests = 0;
  tile->node_step = 0;
  tile->node_active = 0;
  tile->enable_written = 0;
  tile->enable_force = 0;
  list_free(&tile->expected[0]);
  list_free(&tile->expected[1]);
  list_free(&tile->observed[0]);
  list_free(&tile->observed[1]);
}

static void free_outputs(void) {
  uint32_t s;
  for (s = 0; s < model.output_capacity; s++) list_free(&model.outputs[s].beats);
  free(model.outputs);
  model.outputs = NULL;
  model.output_capacity = 0;
  list_free(&model.observed_output);
}

static void ensure_output(uint32_t step) {
  if (step >= model.output_capacity) {
    uint32_t capacity = model.output_capacity ? model.output_capacity : 64;
    while (capacity <= step) capacity *= 2;
    model.outputs = (step_output_t *)realloc(model.outputs, sizeof(step_output_t) * capacity);
    if (!model.outputs) {
      fprintf(stderr, "model: out of memory\n");
      exit(1);
    }
    memset(&model.outputs[model.output_capacity], 0,
           sizeof(step_output_t) * (capacity - model.output_capacity));
    model.output_capacity = capacity;
  }
}

/* The array reset: the mesh and every core, with configuration memories kept */
void model_array_reset(void) {
  int i;
  for (i = 0; i < tile_count(); i++) {
    reset_mesh_side(&model.tiles[i]);
    reset_core(&model.tiles[i]);
  }
  model.step = 0;
  model.run_active = 0;
  model.steps_left = 0;
  model.run_length = 0;
  model.error_count = 0;
  model.step_status = 0;
  model.learn_epoch = 0;
  model.learn_reward = 0;
  model.input_head = 0;
  model.input_count = 0;
  model.eos_started = 0;
  /* The step restarts at 0, for which no end-of-step word is sent, so a count-0 word that a host
     reset left expected never comes */
  model.host_reset_pending = 0;
  free_outputs();
  ensure_output(0);
}

/* A mesh reset alone: the mesh sides and the root start again at step 0. Every core keeps its memories,
   scratch and counters, and clears its done flag until it takes the next release. */
void model_mesh_reset(void) {
  int i;
  for (i = 0; i < tile_count(); i++) {
    reset_mesh_side(&model.tiles[i]);
    model.tiles[i].core_released = 0;
  }
  model.step = 0;
  model.run_active = 0;
  model.steps_left = 0;
  model.run_length = 0;
  model.error_count = 0;
  model.step_status = 0;
  model.input_head = 0;
  model.input_count = 0;
  model.eos_started = 0;
  model.host_reset_pending = 0;
  free_outputs();
  ensure_output(0);
}

void model_reset(int mesh_x, int mesh_y, int learning) {
  int x;
  int y;
  int *monitored = NULL;
  /* The router monitors register once after the array's reset, not the model's, so a model reset on
     the same mesh keeps their registrations */
  if (model.tiles) {
    if (model.mesh_x == mesh_x && model.mesh_y == mesh_y) {
      monitored = (int *)calloc((size_t)tile_count(), sizeof(int));
      if (!monitored) {
        fprintf(stderr, "model: out of memory\n");
        exit(1);
      }
    }
    for (x = 0; x < tile_count(); x++) {
      if (monitored) monitored[x] = model.tiles[x].monitored;
      reset_mesh_side(&model.tiles[x]);
    }
    free(model.tiles);
  }
  model.mesh_x = mesh_x;
  model.mesh_y = mesh_y;
  model.learning = learning;
  model.tiles = (tile_t *)calloc((size_t)(mesh_x * mesh_y), sizeof(tile_t));
  if (!model.tiles) {
    fprintf(stderr, "model: out of memory\n");
    exit(1);
  }
  for (y = 0; y < mesh_y; y++) {
    for (x = 0; x < mesh_x; x++) {
      tile_at(x, y)->x = x;
      tile_at(x, y)->y = y;
    }
  }
  if (monitored) {
    for (x = 0; x < tile_count(); x++) model.tiles[x].monitored = monitored[x];
    free(monitored);
  }
  model_array_reset();
}

void model_core_reset(int tile_x, int tile_y) {
  tile_t *tile = tile_at(tile_x, tile_y);
  if (tile) reset_core(tile);
}

/* The core reset input of one tile: the core resets as it falls and stays disabled while it is low */
void model_core_reset_input(int tile_x, int tile_y, int asserted) {
  tile_t *tile = tile_at(tile_x, tile_y);
  if (!tile) return;
  if (asserted) reset_core(tile);
  tile->core_in_reset = asserted != 0;
}

void model_set_verbose(int level) { model.verbose = level; }

/* Management */
static int core_window_valid(int addr) {
  if (addr < WIN_SYNAPSE + SYN_WORDS) return 1;
  if (addr >= WIN_AXON_IN && addr < WIN_AXON_IN + AXONS) return 1;
  if (addr >= WIN_AXON_OUT && addr < WIN_AXON_OUT + 2 * NEURONS) return 1;
  if (addr >= WIN_STATE && addr < WIN_STATE + NEURONS) return 1;
  if (addr >= WIN_PROFILE && addr < WIN_PROFILE + 2 * PROFILES) return 1;
  if (addr >= WIN_CORE_REG && addr < WIN_CORE_REG + 32) {
    int reg = addr - WIN_CORE_REG;
    if (reg == CREG_COMMAND || reg == CREG_STATUS) return 1;
    if (reg == CREG_LEARN_CONFIG) return model.learning;
    if (reg >= CREG_STEP_COUNT && reg < CREG_STEP_COUNT + CORE_COUNTERS) return 1;
    if (reg >= CREG_TOTAL_COUNT && reg < CREG_TOTAL_COUNT + CORE_COUNTERS) return 1;
    if (reg == CREG_STEP_COMP_ERRORS || reg == CREG_TOTAL_COMP_ERRORS) return 1;
    return 0;
  }
  if (addr >= WIN_FIRED && addr < WIN_FIRED + NEURONS / 64) return 1;
  if (addr >= WIN_FIRED_PAYLOAD && addr < WIN_FIRED_PAYLOAD + NEURONS) return 1;
  if (addr >= WIN_ACC && addr < WIN_ACC + NEURONS * SLOTS / 4) return 1;
  if (addr >= WIN_INBOX && addr < WIN_INBOX + 2 * AXONS) return 1;
  if (addr >= WIN_PRE_TRACE && addr < WIN_PRE_TRACE + AXONS) return model.learning;
  if (addr >= WIN_POST_TRACE && addr < WIN_POST_TRACE + NEURONS) return model.learning;
  return 0;
}

static int agent_window_valid(int addr) {
  if (addr >= WIN_MCAST && addr < WIN_MCAST + MCAST_ROWS) return 1;
  if (addr >= WIN_ROUTER_COUNT && addr < WIN_ROUTER_COUNT + ROUTER_COUNTERS) return 1;
  if (addr >= WIN_TILE_CTRL && addr <= WIN_TILE_CTRL + TCTL_STATUS) return 1;
  return 0;
}

static uint64_t fired_word(tile_t *tile, int w) {
  uint64_t value = 0;
  int i;
  for (i = 0; i < 64; i++) value |= (uint64_t)tile->fired[64 * w + i] << i;
  return value;
}

static uint64_t acc_word(tile_t *tile, int w) {
  int n = w >> 2;
  int k = w & 3;
  uint64_t value = 0;
  int j;
  for (j = 0; j < 4; j++) value |= (uint64_t)(uint16_t)tile->acc[n][4 * k + j] << (16 * j);
  return value;
}

static uint64_t inbox_word(tile_t *tile, int w) {
  int buffer = w >> 12;
  int axon = w & 0xFFF;
  /* A cleared entry reads 0 whatever payload it was written with */
  if (!tile->inbox_valid[buffer][axon]) return 0;
  return (1ULL << 9) | tile->inbox_payload[buffer][axon];
}

/* Current value of a word the model keeps, with a flag when it cannot be predicted */
static uint64_t peek(tile_t *tile, int addr, int *unknown) {
  *unknown = 0;
  if (addr >= WIN_ROUTER) {
    if (addr < WIN_MCAST + MCAST_ROWS) {
      *unknown = !tile->mcast_known[addr - WIN_MCAST];
      return tile->mcast[addr - WIN_MCAST];
    }
    if (addr >= WIN_ROUTER_COUNT && addr < WIN_ROUTER_COUNT + ROUTER_COUNTERS) {
      int counter = addr - WIN_ROUTER_COUNT;
      /* Management flits are counted too, so the flit totals depend on the traffic in flight */
      *unknown = counter == RCNT_FLITS_IN || counter == RCNT_FLITS_OUT;
      return tile->rcnt[counter];
    }
    switch (addr - WIN_TILE_CTRL) {
      case TCTL_CORE_ENABLE:
        return (uint64_t)tile->enable_written | ((uint64_t)tile->enable_force << 1);
      case TCTL_DROP_SPIKES:
        return tile->drop_spikes;
      case TCTL_DROP_REQUESTS:
        return tile->drop_requests;
      default:
        return (uint64_t)tile->node_step | ((uint64_t)(tile->core_in_reset ? 1 : 0) << 32) |
               ((uint64_t)tile->node_active << 33);
    }
  }
  if (addr < WIN_SYNAPSE + SYN_WORDS) {
    *unknown = !tile->syn_known[addr];
    return tile->syn[addr];
  }
  if (addr >= WIN_AXON_IN && addr < WIN_AXON_IN + AXONS) {
    *unknown = !tile->axon_in_known[addr - WIN_AXON_IN];
    return tile->axon_in[addr - WIN_AXON_IN];
  }
  if (addr >= WIN_AXON_OUT && addr < WIN_AXON_OUT + 2 * NEURONS) {
    *unknown = !tile->axon_out_known[addr - WIN_AXON_OUT];
    return tile->axon_out[addr - WIN_AXON_OUT];
  }
  if (addr >= WIN_STATE && addr < WIN_STATE + NEURONS) {
    *unknown = !tile->state_known[addr - WIN_STATE];
    return tile->state[addr - WIN_STATE];
  }
  if (addr >= WIN_PROFILE && addr < WIN_PROFILE + 2 * PROFILES) {
    int word = addr - WIN_PROFILE;
    *unknown = !tile->profile_known[word];
    return (word & 1) ? tile->profile[word] & 0x7FFFFFFF : tile->profile[word];
  }
  if (addr >= WIN_CORE_REG && addr < WIN_CORE_REG + 32) {
    int reg = addr - WIN_CORE_REG;
    if (reg == CREG_COMMAND) return 0;
    if (reg == CREG_STATUS) {
      /* Phase 0 and done: the model is read only between runs */
      *unknown = !tile->core_released;
      return (uint64_t)tile->core_step | ((uint64_t)tile->core_enabled << 32) |
             ((uint64_t)(tile->core_released ? 1 : 0) << 35);
    }
    if (reg == CREG_LEARN_CONFIG) return tile->learn_config;
    if (reg == CREG_STEP_COMP_ERRORS) return tile->step_comp_errors;
    if (reg == CREG_TOTAL_COMP_ERRORS) return tile->total_comp_errors;
    /* Stalls and phase lengths depend on timing, which the model does not have */
    if (reg >= CREG_TOTAL_COUNT) {
      int counter = reg - CREG_TOTAL_COUNT;
      *unknown = counter == CCNT_STALLS || counter == CCNT_INTEGRATE_CYCLES ||
                 counter == CCNT_UPDATE_CYCLES;
      return tile->total_count[counter];
    }
    /* A flit accepted after the next release counts in that step, so only totals are exact for these */
    {
      int counter = reg - CREG_STEP_COUNT;
      *unknown = counter == CCNT_STALLS || counter == CCNT_INTEGRATE_CYCLES ||
                 counter == CCNT_UPDATE_CYCLES || counter == CCNT_SPIKES_IN ||
                 counter == CCNT_COLLISIONS;
      return tile->step_count[counter];
    }
  }
  if (addr >= WIN_FIRED && addr < WIN_FIRED + NEURONS / 64) {
    *unknown = tile->scratch_unknown;
    return fired_word(tile, addr - WIN_FIRED);
  }
  if (addr >= WIN_FIRED_PAYLOAD && addr < WIN_FIRED_PAYLOAD + NEURONS) {
    *unknown = tile->scratch_unknown;
    return tile->fired_payload[addr - WIN_FIRED_PAYLOAD];
  }
  if (addr >= WIN_ACC && addr < WIN_ACC + NEURONS * SLOTS / 4) {
    *unknown = tile->scratch_unknown;
    return acc_word(tile, addr - WIN_ACC);
  }
  if (addr >= WIN_INBOX && addr < WIN_INBOX + 2 * AXONS) {
    *unknown = tile->scratch_unknown;
    return inbox_word(tile, addr - WIN_INBOX);
  }
  if (addr >= WIN_PRE_TRACE && addr < WIN_PRE_TRACE + AXONS) {
    *unknown = !tile->pre_known[addr - WIN_PRE_TRACE];
    return tile->pre_trace[addr - WIN_PRE_TRACE];
  }
  *unknown = !tile->post_known[addr - WIN_POST_TRACE];
  return tile->post_trace[addr - WIN_POST_TRACE];
}

static void init_command(tile_t *tile) { clear_scratch(tile); }

static void poke(tile_t *tile, int addr, uint64_t data, int strobe) {
  int unknown;
  uint64_t old_value = peek(tile, addr, &unknown);
  uint64_t value = merge_strobe(old_value, data, strobe);
  int whole = (strobe & 0xFF) == 0xFF;

  if (addr >= WIN_ROUTER) {
    if (addr < WIN_MCAST + MCAST_ROWS) {
      int row = addr - WIN_MCAST;
      tile->mcast[row] = value & 0xFFFFFFFFFFFFULL;
      tile->mcast_known[row] |= (uint8_t)((strobe & 0x3F) == 0x3F);
    } else if (addr == WIN_TILE_CTRL + TCTL_CORE_ENABLE) {
      tile->enable_written = (int)(value & 1);
      if (!tile->node_active) tile->enable_force = tile->enable_written;
    }
    return;
  }
  if (addr < WIN_SYNAPSE + SYN_WORDS) {
    tile->syn[addr] = value;
    tile->syn_known[addr] |= (uint8_t)whole;
  } else if (addr >= WIN_AXON_IN && addr < WIN_AXON_IN + AXONS) {
    tile->axon_in[addr - WIN_AXON_IN] = value;
    tile->axon_in_known[addr - WIN_AXON_IN] |= (uint8_t)whole;
  } else if (addr >= WIN_AXON_OUT && addr < WIN_AXON_OUT + 2 * NEURONS) {
    tile->axon_out[addr - WIN_AXON_OUT] = value;
    tile->axon_out_known[addr - WIN_AXON_OUT] |= (uint8_t)whole;
  } else if (addr >= WIN_STATE && addr < WIN_STATE + NEURONS) {
    tile->state[addr - WIN_STATE] = value;
    tile->state_known[addr - WIN_STATE] |= (uint8_t)whole;
  } else if (addr >= WIN_PROFILE && addr < WIN_PROFILE + 2 * PROFILES) {
    int word = addr - WIN_PROFILE;
    tile->profile[word] = (word & 1) ? value & 0x7FFFFFFF : value;
    tile->profile_known[word] |= (uint8_t)((word & 1) ? (strobe & 0xF) == 0xF : whole);
  } else if (addr >= WIN_CORE_REG && addr < WIN_CORE_REG + 32) {
    int reg = addr - WIN_CORE_REG;
    if (reg == CREG_COMMAND && (merge_strobe(0, data, strobe) & 1)) init_command(tile);
    if (reg == CREG_LEARN_CONFIG) tile->learn_config = value & 0x0FFFFFFF;
  } else if (addr >= WIN_FIRED && addr < WIN_FIRED + NEURONS / 64) {
    int i;
    for (i = 0; i < 64; i++) tile->fired[64 * (addr - WIN_FIRED) + i] = (uint8_t)((value >> i) & 1);
  } else if (addr >= WIN_FIRED_PAYLOAD && addr < WIN_FIRED_PAYLOAD + NEURONS) {
    tile->fired_payload[addr - WIN_FIRED_PAYLOAD] = (uint16_t)(value & 0x1FF);
  } else if (addr >= WIN_ACC && addr < WIN_ACC + NEURONS * SLOTS / 4) {
    int w = addr - WIN_ACC;
    int j;
    for (j = 0; j < 4; j++) tile->acc[w >> 2][4 * (w & 3) + j] = (int16_t)(uint16_t)(value >> (16 * j));
  } else if (addr >= WIN_INBOX && addr < WIN_INBOX + 2 * AXONS) {
    int w = addr - WIN_INBOX;
    tile->inbox_valid[w >> 12][w & 0xFFF] = (uint8_t)((value >> 9) & 1);
    tile->inbox_payload[w >> 12][w & 0xFFF] = (uint16_t)(value & 0x1FF);
  } else if (addr >= WIN_PRE_TRACE && addr < WIN_PRE_TRACE + AXONS) {
    tile->pre_trace[addr - WIN_PRE_TRACE] = (uint16_t)value;
    tile->pre_known[addr - WIN_PRE_TRACE] |= (uint8_t)((strobe & 3) == 3);
  } else if (addr >= WIN_POST_TRACE && addr < WIN_POST_TRACE + NEURONS) {
    tile->post_trace[addr - WIN_POST_TRACE] = (uint16_t)value;
    tile->post_known[addr - WIN_POST_TRACE] |= (uint8_t)((strobe & 3) == 3);
  }
}

/* Route, status and side effects shared by reads and writes */
static int access_status(tile_t *tile, int addr) {
  if (!tile || addr < 0 || addr >= (1 << 17)) return MODEL_ERR_ADDR;
  if (addr >= WIN_ROUTER) return agent_window_valid(addr) ? MODEL_OK : MODEL_ERR_ADDR;
  /* Refusal follows the written enable, not the one in force */
  if (!tile->enable_written) {
    tile->drop_requests++;
    return MODEL_ERR_CORE;
  }
  return core_window_valid(addr) ? MODEL_OK : MODEL_ERR_ADDR;
}

int model_write(int tile_x, int tile_y, int word_addr, long long data, int strobe) {
  tile_t *tile = tile_at(tile_x, tile_y);
  int status = access_status(tile, word_addr);
  if (status == MODEL_OK) poke(tile, word_addr, (uint64_t)data, strobe);
  return status;
}

int model_read(int tile_x, int tile_y, int word_addr, long long *data) {
  tile_t *tile = tile_at(tile_x, tile_y);
  int status = access_status(tile, word_addr);
  int unknown = 0;
  *data = 0;
  if (status == MODEL_OK) *data = (long long)peek(tile, word_addr, &unknown);
  return status | (unknown ? MODEL_UNKNOWN : 0);
}

int model_peek(int tile_x, int tile_y, int word_addr, long long *data) {
  tile_t *tile = tile_at(tile_x, tile_y);
  int unknown = 0;
  *data = 0;
  if (!tile || word_addr < 0 || word_addr >= (1 << 17)) return MODEL_ERR_ADDR;
  if (word_addr >= WIN_ROUTER ? !agent_window_valid(word_addr) : !core_window_valid(word_addr)) return MODEL_ERR_ADDR;
  *data = (long long)peek(tile, word_addr, &unknown);
  return MODEL_OK | (unknown ? MODEL_UNKNOWN : 0);
}

long long model_reg_read(int offset) {
  switch (offset) {
    case REG_ID:
      return (long long)(model.mesh_x | (model.mesh_y << 8) | (model.learning << 16));
    case REG_STATUS:
      return model.run_active;
    case REG_STEP:
      return (long long)model.step;
    case REG_ERROR_COUNT:
      return (long long)model.error_count;
    case REG_STEPS_LEFT:
      return (long long)model.steps_left;
    case REG_LEARN_EPOCH:
      return model.learning ? model.learn_epoch : 0;
    case REG_LEARN_REWARD:
      return model.learning ? model.learn_reward : 0;
    default:
      return 0;
  }
}

void model_reg_write(int offset, long long value) {
  if (!model.learning) return;
  if (offset == REG_LEARN_EPOCH) model.learn_epoch = (value & 0xF) > EPOCH_MAX ? EPOCH_MAX : (int)(value & 0xF);
  if (offset == REG_LEARN_REWARD) model.learn_reward = (int)(value & 0xFF);
}

/* Runs and steps */
int model_run_start(int steps, int gating) {
  int i;
  if (model.run_active || steps <= 0) return 0;
  model.run_active = 1;
  model.steps_left = (uint32_t)steps;
  model.run_length = (uint32_t)steps;
  model.gating = gating;
  for (i = 0; i < tile_count(); i++) model.tiles[i].node_active = 1;
  return 1;
}

void model_input_beat(long long beat) {
  if (model.input_count == model.input_capacity) {
    model.input_capacity = model.input_capacity ? 2 * model.input_capacity : 1024;
    model.input = (uint64_t *)realloc(model.input, sizeof(uint64_t) * (size_t)model.input_capacity);
    if (!model.input) {
      fprintf(stderr, "model: out of memory\n");
      exit(1);
    }
  }
  model.input[model.input_count++] = (uint64_t)beat;
}

static void release_tiles(uint32_t step, int stop) {
  int i;
  for (i = 0; i < tile_count(); i++) {
    tile_t *tile = &model.tiles[i];
    tile->node_step = step;
    tile->node_active = !stop;
    tile->enable_force = tile->enable_written;
    tile->core_step = step;
    tile->core_released = 1;
    tile->core_enabled = tile->enable_force;
    if (!stop) {
      memset(tile->step_count, 0, sizeof(tile->step_count));
      tile->step_comp_errors = 0;
      learn_release(tile, model.learn_epoch, model.learn_reward);
    }
  }
}

/* A disabled core drops the buffer that integrate of the step would walk */
static void discard_buffer(tile_t *tile, uint32_t step) {
  int buffer = (int)((step - 1) & 1);
  memset(tile->inbox_valid[buffer], 0, sizeof(tile->inbox_valid[buffer]));
  memset(tile->inbox_payload[buffer], 0, sizeof(tile->inbox_payload[buffer]));
  tile->buffer_flits[buffer] = 0;
  tile->buffer_collisions[buffer] = 0;
}

int model_run_step(void) {
  uint32_t step;
  int i;
  if (!model.run_active || model.steps_left == 0) return -1;
  step = model.step + 1;
  model.step = step;
  model.step_status = 0;
  ensure_output(step);
  list_free(&model.outputs[step].beats);
  release_tiles(step, 0);

  for (i = 0; i < tile_count(); i++) {
    tile_t *tile = &model.tiles[i];
    tile->fired_in_step = 0;
    if (tile->enable_force) {
      if (tile->scratch_unknown) model.step_status |= MODEL_STEP_UNINIT;
      integrate(tile, step);
      update(tile, step);
      learn_after_update(tile);
    } else {
      discard_buffer(tile, step);
    }
  }
  for (i = 0; i < tile_count(); i++) {
    if (model.tiles[i].enable_force) emit(&model.tiles[i], step);
  }
  if (model.gating) host_inputs(step);

  model.steps_left--;
  if (model.steps_left == 0) {
    model.run_active = 0;
    release_tiles(step, 1);
  }
  if (model.verbose) printf("model: step %u done, status %d\n", step, model.step_status);
  return (int)step;
}

int model_step(void) { return (int)model.step; }

/* A run stopped by the host after its current step: the root sends a stop instead of the next release */
void model_run_stop(void) {
  if (!model.run_active) return;
  model.steps_left = 0;
  model.run_active = 0;
  release_tiles(model.step, 1);
}

/* One core driven at its own ports: a spike flit, and a release with its epoch length and reward */
void model_core_spike(int tile_x, int tile_y, int spike) {
  tile_t *tile = tile_at(tile_x, tile_y);
  int parity = (spike >> 21) & 1;
  int axon = (spike >> 9) & 0xFFF;
  int payload = spike & 0x1FF;
  if (!tile) return;
  if (tile->inbox_valid[parity][axon]) {
    tile->buffer_collisions[parity]++;
    if (payload > tile->inbox_payload[parity][axon]) tile->inbox_payload[parity][axon] = (uint16_t)payload;
  } else {
    tile->inbox_valid[parity][axon] = 1;
    tile->inbox_payload[parity][axon] = (uint16_t)payload;
  }
  tile->buffer_flits[parity]++;
}

int model_core_step(int tile_x, int tile_y, int step, int enabled, int epoch, int reward) {
  tile_t *tile = tile_at(tile_x, tile_y);
  uint32_t sweeps;
  if (!tile) return -1;
  model.step_status = 0;
  sweeps = tile->sweeps;
  tile->core_step = (uint32_t)step;
  tile->core_released = 1;
  tile->core_enabled = enabled;
  memset(tile->step_count, 0, sizeof(tile->step_count));
  tile->step_comp_errors = 0;
  learn_release(tile, epoch, reward);
  if (enabled) {
    if (tile->scratch_unknown) model.step_status |= MODEL_STEP_UNINIT;
    integrate(tile, (uint32_t)step);
    update(tile, (uint32_t)step);
    learn_after_update(tile);
  } else {
    discard_buffer(tile, (uint32_t)step);
  }
  return (int)(tile->sweeps - sweeps);
}

int model_epoch_position(int tile_x, int tile_y) {
  tile_t *tile = tile_at(tile_x, tile_y);
  return tile ? tile->epoch_pos : -1;
}

int model_run_active(void) { return model.run_active; }

int model_step_status(void) { return model.step_status; }

int model_step_fired(int tile_x, int tile_y) {
  tile_t *tile = tile_at(tile_x, tile_y);
  return tile ? tile->fired_in_step : 0;
}

int model_get_fired(int tile_x, int tile_y, int neuron) {
  tile_t *tile = tile_at(tile_x, tile_y);
  if (!tile || neuron < 0 || neuron >= NEURONS || !tile->fired[neuron]) return -1;
  return tile->fired_payload[neuron];
}

int model_output_count(int step) {
  if (step < 0 || (uint32_t)step >= model.output_capacity) return 0;
  return model.outputs[step].beats.count;
}

/* Output stream */
void model_observe_output(long long beat) { list_push(&model.observed_output, (uint64_t)beat); }

int model_check_output(long long eos_beat) {
  uint32_t step = (uint32_t)((uint64_t)eos_beat & 0xFFFFFFFFu);
  int count = (int)(((uint64_t)eos_beat >> 32) & 0x3FFFFFFF);
  int kind = (int)((uint64_t)eos_beat >> 62);
  int mismatches = 0;
  char label[64];
  int i;
  key_list_t expected = {NULL, 0, 0};

  if (model.output_unchecked) {
    list_free(&model.observed_output);
    model.eos_started = 0;
    return 0;
  }
  if (kind != 1) {
    printf("model: end-of-step word %#llx has kind %d\n", (unsigned long long)eos_beat, kind);
    mismatches++;
  }

  /* The first word after a host reset closes a step the host saw only in part, with count 0 */
  if (model.host_reset_pending) {
    uint32_t first = model.eos_started && model.next_eos_step > 0 ? model.next_eos_step - 1 : 1;
    model.host_reset_pending = 0;
    if (count != 0 || model.observed_output.count != 0) {
      printf("model: first end-of-step word after a host reset counts %d spikes, %d beats seen, 0 expected\n", count,
             model.observed_output.count);
      mismatches++;
    }
    if (step < first || step > model.step) {
      printf("model: first end-of-step word after a host reset is for step %u, %u to %u expected\n", step, first,
             model.step);
      mismatches++;
    }
    list_free(&model.observed_output);
    model.eos_started = 1;
    model.next_eos_step = step + 1;
    return mismatches;
  }
  if (model.eos_started && step != model.next_eos_step) {
    printf("model: end-of-step word for step %u, step %u expected\n", step, model.next_eos_step);
    mismatches++;
  }
  if (step == 0 || step > model.step) {
    printf("model: end-of-step word for step %u, which has not run\n", step);
    list_free(&model.observed_output);
    return mismatches + 1;
  }
  model.eos_started = 1;
  model.next_eos_step = step + 1;

  for (i = 0; i < model.observed_output.count; i++) {
    if (model.observed_output.items[i] >> 21) {
      printf("model: output beat %#llx has kind or spare bits set\n",
             (unsigned long long)model.observed_output.items[i]);
      mismatches++;
    }
  }
  for (i = 0; i < model.outputs[step].beats.count; i++) list_push(&expected, model.outputs[step].beats.items[i]);
  if (count != expected.count) {
    printf("model: end-of-step word of step %u counts %d spikes, %d expected\n", step, count, expected.count);
    mismatches++;
  }
  snprintf(label, sizeof(label), "output of step %u", step);
  mismatches += compare_multisets(&expected, &model.observed_output, label);
  list_free(&expected);
  list_free(&model.observed_output);
  model.outputs[step].closed = 1;
  return mismatches;
}

/* Disturbed runs: end-of-step words are taken without a check until checking is turned on again */
void model_output_unchecked(int on) {
  model.output_unchecked = on;
  list_free(&model.observed_output);
}

/* A host reset drops the output spikes of the step in progress, the host's next word has count 0,
   and REG_ERROR_COUNT starts again from 0 */
void model_host_reset(void) {
  model.host_reset_pending = 1;
  model.error_count = 0;
  list_free(&model.observed_output);
}

/* Router delivery sets */
void model_monitor_register(int tile_x, int tile_y) {
  tile_t *tile = tile_at(tile_x, tile_y);
  if (tile) tile->monitored = 1;
}

void model_observe_flit(int tile_x, int tile_y, int port, int route, int spike, int upper_nonzero) {
  tile_t *tile = tile_at(tile_x, tile_y);
  if (!tile) {
    printf("model: flit observed at router (%d,%d), outside the mesh\n", tile_x, tile_y);
    return;
  }
  /* Body bits above the spike must be zero, so such a flit is kept apart from every expected key */
  list_push(&tile->observed[(spike >> 21) & 1],
            delivery_key(port, route, spike) | (upper_nonzero ? 1ULL << 60 : 0));
}

int model_check_deliveries(void) {
  int mismatches = 0;
  int i;
  int parity;
  char label[64];
  for (i = 0; i < tile_count(); i++) {
    tile_t *tile = &model.tiles[i];
    if (!tile->monitored) {
      printf("model: router (%d,%d) has no delivery monitor\n", tile->x, tile->y);
      mismatches++;
      continue;
    }
    for (parity = 0; parity < 2; parity++) {
      snprintf(label, sizeof(label), "router (%d,%d) parity %d", tile->x, tile->y, parity);
      mismatches += compare_multisets(&tile->expected[parity], &tile->observed[parity], label);
      list_free(&tile->expected[parity]);
      list_free(&tile->observed[parity]);
    }
  }
  return mismatches;
}

/* A model rebuilt from its reset holds the deliveries of every step it replayed, which the array sent
   and the monitors saw long before, so the testbench empties both sets and checks from there on */
void model_discard_deliveries(void) {
  int i;
  int parity;
  for (i = 0; i < tile_count(); i++) {
    for (parity = 0; parity < 2; parity++) {
      list_free(&model.tiles[i].expected[parity]);
      list_free(&model.tiles[i].observed[parity]);
    }
  }
}

/* An order-free digest of every router's expected delivery sets. It is a sum, so the digest of the steps
   run between two calls is the difference of the two. */
long long model_delivery_digest(void) {
  uint64_t digest = 0;
  int i;
  int parity;
  int j;
  for (i = 0; i < tile_count(); i++) {
    for (parity = 0; parity < 2; parity++) {
      for (j = 0; j < model.tiles[i].expected[parity].count; j++) {
        uint64_t z = model.tiles[i].expected[parity].items[j] ^ ((uint64_t)i << 48) ^ ((uint64_t)parity << 47);
        z += 0x9E3779B97F4A7C15ull;
        z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
        z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
        digest += z ^ (z >> 31);
      }
    }
  }
  return (long long)digest;
}

int model_get_delivery(int step, int tile_x, int tile_y, int port) {
  tile_t *tile = tile_at(tile_x, tile_y);
  int parity = step & 1;
  int count = 0;
  int i;
  if (!tile) return 0;
  for (i = 0; i < tile->expected[parity].count; i++) {
    uint64_t key = tile->expected[parity].items[i];
    if ((int)(key >> 40) == port) count++;
  }
  return count;
}

/* Coverage tallies
 * The model counts what the stimulus really exercised as it integrates, updates and routes, and the
 * testbench takes the counts after every step to sample its covergroups. */
static uint32_t cover_tally[MODEL_COVER_KINDS][MODEL_COVER_VALUES];

static void cover_count(int kind, int value) {
  if (kind >= 0 && kind < MODEL_COVER_KINDS && value >= 0 && value < MODEL_COVER_VALUES) cover_tally[kind][value]++;
}

static void cover_slot(tile_t *tile, int neuron, int slot, int delay, uint32_t step) {
  (void)step;
  if (delay == 0) tile->slot_delays[neuron][slot] |= 1;
  if (delay == 15) tile->slot_delays[neuron][slot] |= 2;
  if (tile->slot_delays[neuron][slot] == 3) cover_count(MODEL_COVER_SLOTS, 0);
}

static int decay_class(int decay_constant) { return decay_constant == 0 ? 0 : decay_constant == 4095 ? 2 : 1; }

static int rail_class(int64_t value) { return value == -0x800000 ? 0 : value == 0x7FFFFF ? 2 : 1; }

static void cover_update(uint64_t state, uint64_t new_state, uint64_t profile_lo, uint64_t profile_hi, int fired) {
  int64_t u = sext(state, 24);
  int64_t v = sext(state >> 24, 24);
  int64_t u_new = sext(new_state, 24);
  int64_t v_new = sext(new_state >> 24, 24);
  int refractory = (int)((state >> 48) & 0xFF);
  int expiry = refractory == 1 ? 4 : 0;
  int profile = (int)((state >> 56) & 0xF);
  int64_t bias = sext(profile_lo >> 16, 24);
  int64_t threshold = sext(profile_hi, 24);

  /* A decay is exercised only on a non-zero value it decays */
  if (u != 0) cover_count(MODEL_COVER_DECAY, decay_class((int)((profile_lo >> 52) & 0xFFF)));
  if (v != 0 && !refractory) cover_count(MODEL_COVER_DECAY, 3 + decay_class((int)((profile_lo >> 40) & 0xFFF)));
  if (u != 0 && v != 0 && !refractory) {
    cover_count(MODEL_COVER_DECAY, 6 + 3 * decay_class((int)((profile_lo >> 52) & 0xFFF)) +
                                       decay_class((int)((profile_lo >> 40) & 0xFFF)));
  }

  if (u_new == 0x7FFFFF) cover_count(MODEL_COVER_SATURATION, MODEL_SAT_U_HIGH + expiry);
  if (u_new == -0x800000) cover_count(MODEL_COVER_SATURATION, MODEL_SAT_U_LOW + expiry);
  if (v_new == 0x7FFFFF && !refractory) cover_count(MODEL_COVER_SATURATION, MODEL_SAT_V_HIGH);
  if (v_new == -0x800000 && !refractory) cover_count(MODEL_COVER_SATURATION, MODEL_SAT_V_LOW);
  if (refractory == 1 && (v == 0x7FFFFF || v == -0x800000)) cover_count(MODEL_COVER_SATURATION, MODEL_SAT_V_HELD);

  if (!refractory) cover_count(MODEL_COVER_BIAS_THRESHOLD, 3 * rail_class(bias) + rail_class(threshold));
  if (fired) {
    cover_count(MODEL_COVER_PROFILE, profile);
    cover_count(MODEL_COVER_RESET_MODE, (int)((profile_lo >> 6) & 3));
    cover_count(MODEL_COVER_PAYLOAD_KIND, (profile_lo >> 5) & 1 ? ((profile_lo & 31) == 0 ? 0 : (profile_lo & 31) == 31 ? 1 : 2) : 3);
  }
}

static void cover_compartment(uint64_t state, uint64_t profile_hi, int empty_pops, int dropped_push, int forced,
                              int withheld) {
  int refractory = (int)((state >> 48) & 0xFF) != 0;
  int pop = (int)((state >> 61) & 3);
  int push = (int)((state >> 60) & 1);
  int fire_join = (int)((profile_hi >> 28) & 3);
  int k;
  if (fire_join == 3) fire_join = 0;
  if (!refractory) cover_count(MODEL_COVER_COMPARTMENT, 8 * fire_join + 2 * pop + push);
  if (refractory && (pop || push)) cover_count(MODEL_COVER_JOIN_OUTCOME, MODEL_JOIN_REFRACTORY);
  if (forced) cover_count(MODEL_COVER_JOIN_OUTCOME, MODEL_JOIN_OR_FORCED);
  if (withheld) cover_count(MODEL_COVER_JOIN_OUTCOME, MODEL_JOIN_AND_WITHHELD);
  for (k = 0; k < empty_pops; k++) cover_count(MODEL_COVER_COMP_ERROR, MODEL_COMP_EMPTY_POP);
  if (dropped_push) cover_count(MODEL_COVER_COMP_ERROR, MODEL_COMP_DROPPED_PUSH);
}

static void cover_tree(int from_host, int mcast, int reached, int dropped) {
  if (dropped) return;
  if (!mcast) {
    cover_count(MODEL_COVER_TREE, cover_host_reached ? MODEL_TREE_UNICAST_HOST : MODEL_TREE_UNICAST);
    return;
  }
  if (from_host) {
    cover_count(MODEL_COVER_TREE, MODEL_TREE_FROM_HOST);
  } else {
    if (cover_self_local) cover_count(MODEL_COVER_TREE, MODEL_TREE_SELF);
    if (cover_host_reached) cover_count(MODEL_COVER_TREE, MODEL_TREE_HOST);
    if (!cover_self_local && !cover_host_reached) cover_count(MODEL_COVER_TREE, MODEL_TREE_CORES);
  }
  if (reached >= 4) cover_count(MODEL_COVER_TREE, MODEL_TREE_WIDE);
}

int model_cover_take(int kind, int value) {
  int count;
  if (kind < 0 || kind >= MODEL_COVER_KINDS || value < 0 || value >= MODEL_COVER_VALUES) return 0;
  count = (int)cover_tally[kind][value];
  cover_tally[kind][value] = 0;
  return count;
}

#ifdef __cplusplus
}
#endif
