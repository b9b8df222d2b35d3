/* A small network for the 2x2 array, every address and field taken from the register header. */

#include <stdint.h>
#include <string.h>

#include "../../sw/chw_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* The header gives no macro for a synapse entry, so its layout is the specification's: the
   10-bit target, then the delay field, then the weight field, LSB first. */
#define ENTRY_TARGET_BITS 10u

#define NET_TILES_X 2
#define NET_TILES_Y 2
#define NET_STEPS 3
#define NET_SYNAPSE_WORDS 32
#define MAX_WRITES 512
#define MAX_READS 512
#define MAX_BEATS 8

/* Groups, axons and neurons of the network */
#define HOST_GROUP 4u
#define RELAY_GROUP 9u
#define AXON_HOST_ALL 5u
#define AXON_HOST_ONE 6u
#define AXON_RELAY 33u
#define AXON_DEAD_END 34u
#define SOURCE_NEURON 10u
#define FIRST_LISTENER 20u
#define LISTENERS 4u
#define PROFILE_SOURCE 1u
#define PROFILE_LISTENER 2u
#define PROFILES 16u

struct net_write {
  uint32_t address;
  int x;
  int y;
  uint32_t word;
  uint64_t data;
};

struct net_read {
  uint32_t address;
  int x;
  int y;
  uint32_t word;
};

static struct net_write writes[MAX_WRITES];
static int write_count;
static struct net_read reads[MAX_READS];
static int read_count;
static uint64_t synapse[NET_TILES_X][NET_TILES_Y][NET_SYNAPSE_WORDS];
static uint32_t synapse_cursor[NET_TILES_X][NET_TILES_Y];
static int synapse_used[NET_TILES_X][NET_TILES_Y][NET_SYNAPSE_WORDS];

static void add_write(int x, int y, uint32_t word, uint64_t data) {
  if (write_count == MAX_WRITES) return;
  writes[write_count].address = CHW_TILE_WORD(x, y, word);
  writes[write_count].x = x;
  writes[write_count].y = y;
  writes[write_count].word = word;
  writes[write_count].data = data;
  write_count++;
}

static void add_read(int x, int y, uint32_t word) {
  if (read_count == MAX_READS) return;
  reads[read_count].address = CHW_TILE_WORD(x, y, word);
  reads[read_count].x = x;
  reads[read_count].y = y;
  reads[read_count].word = word;
  read_count++;
}

/* Descriptor and input axon entry */
static uint32_t descriptor(uint32_t count, uint32_t weight_w, uint32_t delay_w, int is_signed, uint32_t exponent,
                           uint32_t base_delay) {
  return ((count & CHW_DESC_COUNT_MASK) << CHW_DESC_COUNT_SHIFT) |
         (((weight_w - 1u) & CHW_DESC_WIDTH_MASK) << CHW_DESC_WEIGHT_W_M1_SHIFT) |
         ((delay_w & CHW_DESC_WIDTH_MASK) << CHW_DESC_DELAY_W_SHIFT) | (is_signed ? CHW_DESC_SIGNED : 0u) |
         ((exponent & CHW_DESC_EXPONENT_MASK) << CHW_DESC_EXPONENT_SHIFT) |
         ((base_delay & CHW_DESC_BASE_DELAY_MASK) << CHW_DESC_BASE_DELAY_SHIFT);
}

static uint64_t axon_entry(uint32_t groups, uint32_t start, uint32_t desc) {
  return CHW_AXON_VALID | (((uint64_t)groups & CHW_AXON_GROUPS_MASK) << CHW_AXON_GROUPS_SHIFT) |
         (((uint64_t)start & CHW_AXON_START_MASK) << CHW_AXON_START_SHIFT) | ((uint64_t)desc & CHW_AXON_DESC_MASK);
}

/* Synapse bitstream, LSB first from a bit address */
static void put_bits(int x, int y, uint32_t bit, uint32_t width, uint64_t value) {
  uint32_t i;
  for (i = 0; i < width; i++) {
    uint32_t address = bit + i;
    uint32_t word = address / 64u;
    if (word >= NET_SYNAPSE_WORDS) return;
    if ((value >> i) & 1u) synapse[x][y][word] |= 1ull << (address % 64u);
    else synapse[x][y][word] &= ~(1ull << (address % 64u));
    synapse_used[x][y][word] = 1;
  }
}

/* A list of one group on an axon: targets and weight fields of its entries */
static void add_list(int x, int y, uint32_t axon, uint32_t weight_w, uint32_t delay_w, int is_signed, uint32_t exponent,
                     uint32_t base_delay, const uint32_t *targets, const uint32_t *delays, const uint32_t *weights,
                     uint32_t count) {
  uint32_t width = ENTRY_TARGET_BITS + delay_w + weight_w;
  uint32_t start = synapse_cursor[x][y];
  uint32_t i;
  for (i = 0; i < count; i++) {
    uint64_t entry = (uint64_t)targets[i] | ((uint64_t)delays[i] << ENTRY_TARGET_BITS) |
                     ((uint64_t)(weights[i] & ((1u << weight_w) - 1u)) << (ENTRY_TARGET_BITS + delay_w));
    put_bits(x, y, start + i * width, width, entry);
  }
  synapse_cursor[x][y] = start + count * width;
  add_write(x, y, CHW_WIN_AXON_IN + axon,
            axon_entry(1u, start, descriptor(count, weight_w, delay_w, is_signed, exponent, base_delay)));
}

/* Output axon target */
static uint32_t unicast_target(int x, int y, int host, uint32_t axon) {
  return (1u << CHW_TARGET_DCOUNT_SHIFT) | CHW_TARGET_UNICAST |
         ((CHW_ROUTE_UNICAST(CHW_DEST(x, y, host)) & CHW_TARGET_DEST_MASK) << CHW_TARGET_DEST_SHIFT) |
         (axon & CHW_TARGET_AXON_MASK);
}

static uint32_t multicast_target(uint32_t group, uint32_t dcount, uint32_t axon) {
  return ((dcount & CHW_TARGET_DCOUNT_MASK) << CHW_TARGET_DCOUNT_SHIFT) |
         ((group & CHW_TARGET_DEST_MASK) << CHW_TARGET_DEST_SHIFT) | (axon & CHW_TARGET_AXON_MASK);
}

/* Targets k and k+1 of a neuron share a word */
static void add_targets(int x, int y, uint32_t neuron, uint32_t pair, uint32_t even, uint32_t odd) {
  add_write(x, y, CHW_AXON_OUT_WORD(neuron, 2u * pair), ((uint64_t)odd << 32) | even);
}

/* Profile and neuron state */
static uint64_t profile_lo(uint32_t decay_current, uint32_t decay_voltage, int32_t bias, uint32_t refractory,
                           uint32_t reset_mode, int graded, uint32_t payload_shift) {
  return (((uint64_t)decay_current & CHW_PROFILE_DECAY_MASK) << CHW_PROFILE_DECAY_CURRENT_SHIFT) |
         (((uint64_t)decay_voltage & CHW_PROFILE_DECAY_MASK) << CHW_PROFILE_DECAY_VOLTAGE_SHIFT) |
         (((uint64_t)(uint32_t)bias & CHW_PROFILE_BIAS_MASK) << CHW_PROFILE_BIAS_SHIFT) |
         (((uint64_t)refractory & CHW_PROFILE_REFRACTORY_MASK) << CHW_PROFILE_REFRACTORY_SHIFT) |
         (((uint64_t)reset_mode & CHW_PROFILE_RESET_MODE_MASK) << CHW_PROFILE_RESET_MODE_SHIFT) |
         (graded ? CHW_PROFILE_GRADED : 0u) | ((uint64_t)payload_shift & CHW_PROFILE_PAYLOAD_SHIFT_MASK);
}

static uint64_t neuron_state(uint32_t profile) {
  return ((uint64_t)profile & CHW_STATE_PROFILE_MASK) << CHW_STATE_PROFILE_SHIFT;
}

/* Multicast entry of a group in its row */
static uint64_t mcast_entry(uint32_t group, uint32_t ports) {
  return ((uint64_t)(CHW_MCAST_VALID | ports)) << CHW_MCAST_ENTRY_SHIFT(group);
}

#define PORT(p) (1u << (p))

/* The network. The source neuron of (0,0) fires every other step, one spike to the host and one down
   a tree to (1,0) and (1,1). The host sends a binary spike down a tree to every core and a graded one
   to (0,1), and the listeners pass what they get on to the host. */
int chw_net_build(void) {
  int x;
  int y;
  uint32_t p;
  uint32_t w;
  static const uint32_t all_targets[2] = {FIRST_LISTENER, FIRST_LISTENER + 1u};
  static const uint32_t all_delays[2] = {0u, 0u};
  static const uint32_t all_weights[2] = {100u, (uint32_t)-50};
  static const uint32_t relay_targets[1] = {FIRST_LISTENER + 2u};
  static const uint32_t relay_delays[1] = {1u};
  static const uint32_t relay_weights[1] = {120u};
  static const uint32_t one_targets[1] = {FIRST_LISTENER + 3u};
  static const uint32_t one_delays[1] = {0u};
  static const uint32_t one_weights[1] = {90u};

  write_count = 0;
  read_count = 0;
  memset(synapse, 0, sizeof(synapse));
  memset(synapse_used, 0, sizeof(synapse_used));

  for (y = 0; y < NET_TILES_Y; y++) {
    for (x = 0; x < NET_TILES_X; x++) {
      synapse_cursor[x][y] = 64u * 8u + 3u;

      /* Profiles: unused ones never fire */
      for (p = 0; p < PROFILES; p++) {
        uint64_t lo = 0;
        uint64_t threshold = CHW_PROFILE_THRESHOLD_MASK >> 1;
        if (p == PROFILE_SOURCE) {
          lo = profile_lo(2048u, 1024u, 600, 1u, CHW_RESET_ZERO, 1, 0u);
          threshold = 500u;
        } else if (p == PROFILE_LISTENER) {
          lo = profile_lo(1024u, 512u, 0, 0u, CHW_RESET_SUBTRACT, 1, 2u);
          threshold = 300u;
        }
        add_write(x, y, CHW_PROFILE_LO_WORD(p), lo);
        add_write(x, y, CHW_PROFILE_HI_WORD(p), threshold & CHW_PROFILE_THRESHOLD_MASK);
      }
      for (p = 0; p < LISTENERS; p++) add_write(x, y, CHW_WIN_STATE + FIRST_LISTENER + p, neuron_state(PROFILE_LISTENER));

      add_list(x, y, AXON_HOST_ALL, 8u, 0u, 1, 2u, 0u, all_targets, all_delays, all_weights, 2u);
      if (x == 1) add_list(x, y, AXON_RELAY, 8u, 2u, 0, 3u, 1u, relay_targets, relay_delays, relay_weights, 1u);
      if (x == 0 && y == 1) add_list(x, y, AXON_HOST_ONE, 8u, 0u, 0, 2u, 0u, one_targets, one_delays, one_weights, 1u);
      for (w = 0; w < NET_SYNAPSE_WORDS; w++) {
        if (synapse_used[x][y][w]) add_write(x, y, CHW_WIN_SYNAPSE + w, synapse[x][y][w]);
      }
    }
  }

  /* The source and the listeners that report to the host */
  add_write(0, 0, CHW_WIN_STATE + SOURCE_NEURON, neuron_state(PROFILE_SOURCE));
  add_targets(0, 0, SOURCE_NEURON, 0u, unicast_target(0, 0, 1, 200u), multicast_target(RELAY_GROUP, 2u, AXON_RELAY));
  add_targets(1, 1, FIRST_LISTENER, 0u, unicast_target(0, 0, 1, 300u), 0u);
  add_targets(1, 0, FIRST_LISTENER + 2u, 0u, unicast_target(0, 0, 1, 301u), 0u);
  add_targets(0, 1, FIRST_LISTENER + 3u, 1u, 0u, unicast_target(1, 1, 0, AXON_DEAD_END));
  add_targets(0, 1, FIRST_LISTENER + 3u, 0u, unicast_target(0, 0, 1, 302u), 0u);

  /* Trees, X then Y: the host's reaches every core, the relay (1,0) and (1,1) */
  add_write(0, 0, CHW_WIN_MCAST + CHW_MCAST_ROW(HOST_GROUP),
            mcast_entry(HOST_GROUP, PORT(CHW_PORT_L) | PORT(CHW_PORT_E) | PORT(CHW_PORT_N)));
  add_write(1, 0, CHW_WIN_MCAST + CHW_MCAST_ROW(HOST_GROUP),
            mcast_entry(HOST_GROUP, PORT(CHW_PORT_L) | PORT(CHW_PORT_N)));
  add_write(0, 1, CHW_WIN_MCAST + CHW_MCAST_ROW(HOST_GROUP), mcast_entry(HOST_GROUP, PORT(CHW_PORT_L)));
  add_write(1, 1, CHW_WIN_MCAST + CHW_MCAST_ROW(HOST_GROUP), mcast_entry(HOST_GROUP, PORT(CHW_PORT_L)));
  add_write(0, 0, CHW_WIN_MCAST + CHW_MCAST_ROW(RELAY_GROUP), mcast_entry(RELAY_GROUP, PORT(CHW_PORT_E)));
  add_write(1, 0, CHW_WIN_MCAST + CHW_MCAST_ROW(RELAY_GROUP),
            mcast_entry(RELAY_GROUP, PORT(CHW_PORT_L) | PORT(CHW_PORT_N)));
  add_write(1, 1, CHW_WIN_MCAST + CHW_MCAST_ROW(RELAY_GROUP), mcast_entry(RELAY_GROUP, PORT(CHW_PORT_L)));

  /* Words read back after every run */
  for (y = 0; y < NET_TILES_Y; y++) {
    for (x = 0; x < NET_TILES_X; x++) {
      for (w = 0; w < 1024u; w += 64u) add_read(x, y, CHW_FIRED_WORD(w));
      add_read(x, y, CHW_WIN_FIRED_PAYLOAD + SOURCE_NEURON);
      for (p = 0; p < LISTENERS; p++) {
        add_read(x, y, CHW_WIN_FIRED_PAYLOAD + FIRST_LISTENER + p);
        add_read(x, y, CHW_WIN_STATE + FIRST_LISTENER + p);
      }
      add_read(x, y, CHW_WIN_STATE + SOURCE_NEURON);
      for (p = 0; p < 16u; p += 4u) add_read(x, y, CHW_ACC_WORD(FIRST_LISTENER + 2u, p));
      add_read(x, y, CHW_WIN_CORE_REG + CHW_CREG_STATUS);
      for (p = CHW_CCNT_SPIKES_IN; p <= CHW_CCNT_COLLISIONS; p++) {
        if (p == CHW_CCNT_STALLS) continue;
        add_read(x, y, CHW_WIN_CORE_REG + CHW_CREG_STEP_COUNT + p);
        add_read(x, y, CHW_WIN_CORE_REG + CHW_CREG_TOTAL_COUNT + p);
      }
      for (p = CHW_RCNT_ILLEGAL_MASK; p <= CHW_RCNT_FLITS_OUT; p++) add_read(x, y, CHW_WIN_ROUTER_COUNT + p);
      add_read(x, y, CHW_WIN_TILE_CTRL + CHW_TCTL_CORE_ENABLE);
      add_read(x, y, CHW_WIN_TILE_CTRL + CHW_TCTL_STATUS);
    }
  }
  return write_count < MAX_WRITES && read_count < MAX_READS ? write_count : -1;
}

void chw_net_write(int index, uint32_t *address, int *x, int *y, int *word, uint64_t *data) {
  const struct net_write *w = &writes[index];
  *address = w->address;
  *x = w->x;
  *y = w->y;
  *word = (int)w->word;
  *data = w->data;
}

int chw_net_read_count(void) { return read_count; }

void chw_net_read(int index, uint32_t *address, int *x, int *y, int *word) {
  const struct net_read *r = &reads[index];
  *address = r->address;
  *x = r->x;
  *y = r->y;
  *word = (int)r->word;
}

/* Window words for the enable and the init command of a tile */
uint32_t chw_net_enable_address(int x, int y) { return CHW_TILE_WORD(x, y, CHW_WIN_TILE_CTRL + CHW_TCTL_CORE_ENABLE); }
int chw_net_enable_word(void) { return (int)(CHW_WIN_TILE_CTRL + CHW_TCTL_CORE_ENABLE); }
uint32_t chw_net_init_address(int x, int y) { return CHW_TILE_WORD(x, y, CHW_WIN_CORE_REG + CHW_CREG_COMMAND); }
int chw_net_init_word(void) { return (int)(CHW_WIN_CORE_REG + CHW_CREG_COMMAND); }
uint64_t chw_net_init_value(void) { return CHW_CREG_COMMAND_INIT; }

/* Input beats of a step (0 based): the binary spike down the host's tree, the graded one to (0,1)
   and the end-of-step beat */
int chw_net_beat_count(void) { return 3; }

uint64_t chw_net_beat(int step, int index) {
  if (index == 0) return chw_in_spike_beat(4u, CHW_ROUTE_MCAST(HOST_GROUP), AXON_HOST_ALL, CHW_PAYLOAD_BINARY);
  if (index == 1)
    return chw_in_spike_beat(1u, CHW_ROUTE_UNICAST(CHW_DEST(0, 1, 0)), AXON_HOST_ONE, 96u + 32u * (uint32_t)step);
  return chw_in_end_of_step_beat();
}

/* Words worked out by hand from the specification's LIF update, delay slots and weight decode.
   The source fires with payload 600 - 500 = 100 in steps 1 and 3 and is refractory in step 2. Each
   listener 20 integrates 4 x 100 = 400 from step 2 on and listener 21 4 x -50 = -200 (du 1,024, dv 512,
   threshold 300, reset by subtraction, payload shift 2). Listener 23 of (0,1) takes 4 x 90 x 96 / 256
   = 135 in step 2 and 4 x 90 x 128 / 256 = 180 in step 3. The source's step-1 spike reaches
   listener 22 of (1,0) and (1,1) as 8 x 120 x 100 / 256 = 375 in slot 2 + 2 = 4. */
struct net_expect {
  int x;
  int y;
  uint32_t word;
  uint64_t value;
};

static uint64_t state_word(uint32_t profile, uint32_t refractory, int32_t voltage, int32_t current) {
  return neuron_state(profile) | (((uint64_t)refractory & CHW_STATE_REFRACTORY_MASK) << CHW_STATE_REFRACTORY_SHIFT) |
         (((uint64_t)(uint32_t)voltage & CHW_STATE_VALUE_MASK) << CHW_STATE_VOLTAGE_SHIFT) |
         (((uint64_t)(uint32_t)current & CHW_STATE_VALUE_MASK) << CHW_STATE_CURRENT_SHIFT);
}

static struct net_expect expects[64];
static int expect_count;

static void expect(int x, int y, uint32_t word, uint64_t value) {
  if (expect_count == 64) return;
  expects[expect_count].x = x;
  expects[expect_count].y = y;
  expects[expect_count].word = word;
  expects[expect_count].value = value;
  expect_count++;
}

/* Hand-worked words after a step: 1 or 3 */
int chw_net_expect_build(int step) {
  int x;
  int y;
  expect_count = 0;
  expect(0, 0, CHW_WIN_STATE + SOURCE_NEURON, state_word(PROFILE_SOURCE, 1u, 0, 0));
  expect(0, 0, CHW_WIN_FIRED_PAYLOAD + SOURCE_NEURON, 100u);
  for (y = 0; y < NET_TILES_Y; y++) {
    for (x = 0; x < NET_TILES_X; x++) {
      uint64_t fired = 0;
      if (x == 0 && y == 0) fired |= CHW_FIRED_BIT(SOURCE_NEURON);
      if (step == 1) {
        expect(x, y, CHW_WIN_STATE + FIRST_LISTENER, state_word(PROFILE_LISTENER, 0u, 0, 0));
        expect(x, y, CHW_WIN_STATE + FIRST_LISTENER + 1u, state_word(PROFILE_LISTENER, 0u, 0, 0));
      } else {
        fired |= CHW_FIRED_BIT(FIRST_LISTENER);
        expect(x, y, CHW_WIN_STATE + FIRST_LISTENER, state_word(PROFILE_LISTENER, 0u, 487, 700));
        expect(x, y, CHW_WIN_FIRED_PAYLOAD + FIRST_LISTENER, 121u);
        expect(x, y, CHW_WIN_STATE + FIRST_LISTENER + 1u, state_word(PROFILE_LISTENER, 0u, -525, -350));
        if (x == 0 && y == 1) {
          fired |= CHW_FIRED_BIT(FIRST_LISTENER + 3u);
          expect(x, y, CHW_WIN_STATE + FIRST_LISTENER + 3u, state_word(PROFILE_LISTENER, 0u, 99, 281));
          expect(x, y, CHW_WIN_FIRED_PAYLOAD + FIRST_LISTENER + 3u, 24u);
        }
        if (x == 1) expect(x, y, CHW_ACC_WORD(FIRST_LISTENER + 2u, 4u), (uint64_t)375u << CHW_ACC_SLOT_SHIFT(4u));
      }
      expect(x, y, CHW_FIRED_WORD(0u), fired);
    }
  }
  return expect_count;
}

void chw_net_expect(int index, uint32_t *address, int *x, int *y, int *word, uint64_t *value) {
  *address = CHW_TILE_WORD(expects[index].x, expects[index].y, expects[index].word);
  *x = expects[index].x;
  *y = expects[index].y;
  *word = (int)expects[index].word;
  *value = expects[index].value;
}

/* Aims of the network, read from the words the array returns */
uint32_t chw_net_global_address(uint32_t offset) { return CHW_GLOBAL_BASE + offset; }

int chw_net_source_fired(uint64_t fired_word) { return (fired_word & CHW_FIRED_BIT(SOURCE_NEURON)) != 0; }

int chw_net_source_word(void) { return (int)CHW_FIRED_WORD(SOURCE_NEURON); }

int chw_net_fired_counter_word(void) { return (int)(CHW_WIN_CORE_REG + CHW_CREG_STEP_COUNT + CHW_CCNT_FIRED); }

int chw_net_is_fired_word(int word) { return word >= (int)CHW_WIN_FIRED && word < (int)CHW_FIRED_WORD(1023u) + 1; }

int chw_net_steps(void) { return NET_STEPS; }

#ifdef __cplusplus
}
#endif
