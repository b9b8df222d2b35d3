/* Cahow-SNN transaction-level reference model, called from the testbenches over DPI-C */

#ifndef CHW_MODEL_H
#define CHW_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Management status, as chw_mgmt_status_e */
#define MODEL_OK 0
#define MODEL_ERR_ADDR 1
#define MODEL_ERR_CORE 2
#define MODEL_ERR_ABORT 3

/* Flag in the value returned by model_read: the data cannot be predicted */
#define MODEL_UNKNOWN 4

/* Flags of model_step_status */
#define MODEL_STEP_DROP 1
#define MODEL_STEP_DCOUNT 2
#define MODEL_STEP_UNINIT 4

/* Array */
void model_reset(int mesh_x, int mesh_y, int learning);
void model_array_reset(void);
void model_mesh_reset(void);
void model_core_reset(int tile_x, int tile_y);
void model_core_reset_input(int tile_x, int tile_y, int asserted);
void model_set_verbose(int level);

/* Management transactions on a tile window, one call per request */
int model_write(int tile_x, int tile_y, int word_addr, long long data, int strobe);
int model_read(int tile_x, int tile_y, int word_addr, long long *data);
/* A word as model_read gives it, without the refusal a disabled core counts: for the testbench's backdoor */
int model_peek(int tile_x, int tile_y, int word_addr, long long *data);

/* Global registers the model follows */
long long model_reg_read(int offset);
void model_reg_write(int offset, long long value);

/* Runs and steps */
int model_run_start(int steps, int gating);
void model_input_beat(long long beat);
int model_run_step(void);
int model_step(void);
void model_run_stop(void);
int model_run_active(void);
int model_step_status(void);
int model_step_fired(int tile_x, int tile_y);
int model_get_fired(int tile_x, int tile_y, int neuron);
int model_output_count(int step);

/* One core driven at its own ports; model_core_step returns the number of sweeps it ran */
void model_core_spike(int tile_x, int tile_y, int spike);
int model_core_step(int tile_x, int tile_y, int step, int enabled, int epoch, int reward);
int model_epoch_position(int tile_x, int tile_y);

/* Output stream, compared per step as a multiset */
void model_observe_output(long long beat);
int model_check_output(long long eos_beat);
void model_output_unchecked(int on);
void model_host_reset(void);

/* Router delivery sets, observed by monitors at the router outputs */
void model_monitor_register(int tile_x, int tile_y);
void model_observe_flit(int tile_x, int tile_y, int port, int route, int spike, int upper_nonzero);
int model_check_deliveries(void);
void model_discard_deliveries(void);
long long model_delivery_digest(void);
int model_get_delivery(int step, int tile_x, int tile_y, int port);

/* Coverage tallies since the last take, for the testbench's covergroups */
enum {
  MODEL_COVER_WEIGHT,          /* signed * 8 + width - 1, per synapse event */
  MODEL_COVER_EXPONENT,        /* exponent, per synapse event */
  MODEL_COVER_DELAY,           /* delay 0 to 15, 16 when base plus field was clamped */
  MODEL_COVER_DELAY_CODE,      /* delay width code 0 to 7 of a group with entries, 8 base delay 0, 9 base 15 */
  MODEL_COVER_SLOTS,           /* 0: delays 0 and 15 summed in one slot */
  MODEL_COVER_LIST,            /* MODEL_LIST_* */
  MODEL_COVER_PAYLOAD,         /* integrated payload: 0, 1, 2 to 254, 255, 256, above 256 */
  MODEL_COVER_INPUT_PAYLOAD,   /* the same classes for spike beats injected by the host */
  MODEL_COVER_COLLISION,       /* 0 later payload larger, 1 smaller, 2 equal */
  MODEL_COVER_DECAY,           /* du class, 3 + dv class, 6 + 3 du class + dv class (0, between, 4095) */
  MODEL_COVER_SATURATION,      /* MODEL_SAT_* */
  MODEL_COVER_BIAS_THRESHOLD,  /* 3 bias class + threshold class (minimum, between, maximum) */
  MODEL_COVER_PROFILE,         /* profile of a neuron that fired */
  MODEL_COVER_RESET_MODE,      /* reset mode of a neuron that fired */
  MODEL_COVER_PAYLOAD_KIND,    /* fired: graded shift 0, graded shift 31, graded other shift, binary */
  MODEL_COVER_TREE,            /* MODEL_TREE_* (multicast trees) */
  MODEL_COVER_COMPARTMENT,     /* 8 fire join (0 none, 1 AND, 2 OR) + 2 pop + push, per neuron updated while not
                                  refractory, 0 to 23 */
  MODEL_COVER_COMP_ERROR,      /* MODEL_COMP_*, one per compartment error */
  MODEL_COVER_REVERSE_PASS,    /* 0 pass run, 1 flagged compartment given a popped word, 2 given its own word
                                  by an empty pop */
  MODEL_COVER_JOIN_OUTCOME,    /* MODEL_JOIN_* */
  MODEL_COVER_KINDS
};
#define MODEL_COVER_VALUES 32

#define MODEL_LIST_INVALID 0
#define MODEL_LIST_NO_GROUPS 1
#define MODEL_LIST_EMPTY_GROUP 2
#define MODEL_LIST_DESC_IN_WORD 3
#define MODEL_LIST_WIDTH_CHANGE 4
#define MODEL_LIST_WRAPS 5

#define MODEL_SAT_U_HIGH 0
#define MODEL_SAT_U_LOW 1
#define MODEL_SAT_V_HIGH 2
#define MODEL_SAT_V_LOW 3
#define MODEL_SAT_U_HIGH_EXPIRY 4
#define MODEL_SAT_U_LOW_EXPIRY 5
#define MODEL_SAT_V_HELD 6
#define MODEL_SAT_ACC_HIGH 8
#define MODEL_SAT_ACC_LOW 9

#define MODEL_TREE_UNICAST 0
#define MODEL_TREE_UNICAST_HOST 1
#define MODEL_TREE_CORES 2
#define MODEL_TREE_SELF 3
#define MODEL_TREE_HOST 4
#define MODEL_TREE_FROM_HOST 5
#define MODEL_TREE_WIDE 6

#define MODEL_COMP_EMPTY_POP 0
#define MODEL_COMP_DROPPED_PUSH 1
#define MODEL_COMP_LEFTOVER 2

#define MODEL_JOIN_OR_FORCED 0    /* fired by OR below threshold */
#define MODEL_JOIN_AND_WITHHELD 1 /* crossed, held back by AND */
#define MODEL_JOIN_REFRACTORY 2   /* refractory neuron with pop or push */

int model_cover_take(int kind, int value);

/* Directed self-test of the model, returns the number of failures */
int model_selftest(void);

/* Arithmetic, shared with the floating-point check */
/* A point neuron's update: pop and push are ignored and kept */
uint64_t model_lif_update(uint64_t state, uint64_t profile_lo, uint64_t profile_hi, int slot_value, int *fired,
                          int *payload);

/* One lane's update with its stack, for unit testbenches. Entry j of each array is neuron 8j + lane; profiles
 * holds 32 words, lo then hi of each profile. Returns the lane's compartment errors; model_lane_last_errors
 * gives them per neuron, with the leftover entries counted at entry 127. */
int model_lane_update(const long long *states, const long long *profiles, const int *slot_values,
                      long long *next_states, int *fired, int *payloads);
void model_lane_last_errors(int *errors);

/* The learning build's reverse pass over one lane; post_words holds the 128 trace words, in and out */
void model_reverse_pass(const long long *states, const long long *profiles, int *post_words);
int model_contribution(int weight_value, int payload);
int model_learn_weight(int field, int width, int is_signed, int reward, int ltp, int ltd, int shift);

#ifdef __cplusplus
}
#endif

#endif
