/* Random network generator: configuration writes and input beats from a seed and a few knobs */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "chw_gen.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NEURONS 1024
#define AXONS 4096
#define PROFILES 16
#define SYN_WORDS 16384
#define SYN_BITS (SYN_WORDS * 64)
#define MCAST_ROWS 128
#define GROUPS 1024
#define MAX_TILES 256
#define MAX_TREES 64

#define WIN_SYNAPSE 0x00000
#define WIN_AXON_IN 0x04000
#define WIN_AXON_OUT 0x05000
#define WIN_STATE 0x06000
#define WIN_PROFILE 0x06400
#define WIN_CORE_REG 0x06600
#define CREG_LEARN_CONFIG 2
#define WIN_MCAST 0x1E000

#define PORT_L 0
#define PORT_N 1
#define PORT_E 2
#define PORT_S 3
#define PORT_W 4

typedef struct {
  const char *name;
  int value;
  const char *meaning;
} knob_t;

/* Knobs and their defaults */
static knob_t knobs[] = {
    {"axons", 256, "axons per core that can receive spikes"},
    {"list_percent", 90, "axons with a synapse list, the rest empty or invalid"},
    {"share_percent", 5, "axons sharing the list of an earlier axon"},
    {"groups_max", 3, "groups per list"},
    {"entries_max", 24, "entries per group"},
    {"weight_w_min", 1, "narrowest weight field"},
    {"weight_w_max", 8, "widest weight field"},
    {"delay_w_min", 0, "narrowest delay field"},
    {"delay_w_max", 4, "widest delay field"},
    {"reserved_delay_percent", 5, "groups with a reserved delay width code (5 to 7)"},
    {"exponent_max", 7, "largest weight exponent"},
    {"wrap_list", 1, "place one list per core across the end of the synapse memory"},
    {"target_percent", 10, "neurons with output targets"},
    {"mcast_percent", 70, "targets and input beats that use a multicast tree"},
    {"host_percent", 15, "trees and unicast targets that reach the host port"},
    {"local_percent", 50, "trees that include the source core's own local port"},
    {"trees_per_source", 8, "multicast trees per source tile and for the host"},
    {"tree_tile_percent", 50, "tiles a tree reaches"},
    {"unicast_count_percent", 20, "unicast targets with a destination count above 1"},
    {"beats_per_step", 16, "mean input spike beats per step"},
    {"graded_percent", 50, "graded input payloads and graded profiles"},
    {"over_payload_percent", 2, "input payloads above 256"},
    {"decay_mode", 0, "0 mixed, 1 decays 0 only, 2 decays 4095 only"},
    {"disable_percent", 0, "cores left disabled"},
    {"threshold_min", 2000, "smallest threshold"},
    {"threshold_max", 400000, "largest threshold"},
    {"edge_payload_percent", 0, "input payloads drawn from 0, 1, 255, 256 and above 256"},
    {"extreme_profiles", 0, "1: profiles 10 to 13 also at the bias and threshold rails and shifts 0 and 31"},
    {"learning", 0, "1 writes a random learning configuration to every core and draws epochs and rewards"},
    {"learn_epoch", 0, "epoch length, 0 draws one from 1 to 8"},
    {"learn_shift_max", 6, "largest reward shift"},
};

#define KNOB_COUNT ((int)(sizeof(knobs) / sizeof(knobs[0])))

typedef struct {
  int x;
  int y;
  int addr;
  uint64_t data;
} write_t;

typedef struct {
  int group;
  int dcount;
} tree_t;

static struct {
  uint64_t rng;
  int mesh_x;
  int mesh_y;
  int steps;
  int next_group;

  write_t *writes;
  int write_count;
  int write_capacity;

  uint64_t **beats;
  int *beat_count;

  uint8_t enabled[MAX_TILES];
  int learn_epoch;
  int *learn_reward;
  tree_t trees[MAX_TILES + 1][MAX_TREES];
  int tree_count[MAX_TILES + 1];

  uint64_t syn[SYN_WORDS];
  uint8_t syn_used[SYN_WORDS];
  uint64_t mcast[MAX_TILES][MCAST_ROWS];
  uint8_t mcast_used[MAX_TILES][MCAST_ROWS];
} gen;

static int knob(const char *name) {
  int i;
  for (i = 0; i < KNOB_COUNT; i++) {
    if (strcmp(knobs[i].name, name) == 0) return knobs[i].value;
  }
  fprintf(stderr, "gen: unknown knob %s\n", name);
  exit(1);
}

int gen_set_knob(const char *name, int value) {
  int i;
  for (i = 0; i < KNOB_COUNT; i++) {
    if (strcmp(knobs[i].name, name) == 0) {
      knobs[i].value = value;
      return 1;
    }
  }
  return 0;
}

/* Random numbers: splitmix64, so a seed gives the same network on every host */
static uint64_t next_random(void) {
  uint64_t z = (gen.rng += 0x9E3779B97F4A7C15ULL);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static int uniform(int low, int high) {
  if (high <= low) return low;
  return low + (int)(next_random() % (uint64_t)(high - low + 1));
}

static int percent(int p) { return uniform(0, 99) < p; }

static void add_write(int x, int y, int addr, uint64_t data) {
  if (gen.write_count == gen.write_capacity) {
    gen.write_capacity = gen.write_capacity ? 2 * gen.write_capacity : 4096;
    gen.writes = (write_t *)realloc(gen.writes, sizeof(write_t) * (size_t)gen.write_capacity);
    if (!gen.writes) {
      fprintf(stderr, "gen: out of memory\n");
      exit(1);
    }
  }
  gen.writes[gen.write_count].x = x;
  gen.writes[gen.write_count].y = y;
  gen.writes[gen.write_count].addr = addr;
  gen.writes[gen.write_count].data = data;
  gen.write_count++;
}

static void add_beat(int step, uint64_t beat) {
  gen.beats[step] = (uint64_t *)realloc(gen.beats[step], sizeof(uint64_t) * (size_t)(gen.beat_count[step] + 1));
  if (!gen.beats[step]) {
    fprintf(stderr, "gen: out of memory\n");
    exit(1);
  }
  gen.beats[step][gen.beat_count[step]++] = beat;
}

static void put_bits(uint32_t bit_addr, uint64_t value, int width) {
  int i;
  for (i = 0; i < width; i++) {
    uint32_t b = (bit_addr + (uint32_t)i) & (SYN_BITS - 1);
    gen.syn_used[b >> 6] = 1;
    if ((value >> i) & 1) {
      gen.syn[b >> 6] |= 1ULL << (b & 63);
    } else {
      gen.syn[b >> 6] &= ~(1ULL << (b & 63));
    }
  }
}

/* Multicast trees, X then Y from the source, so every router on the tree sees it arrive on one port */
static void mark(int x, int y, int group, int port) {
  int tile = y * gen.mesh_x + x;
  int row = group >> 3;
  int shift = 6 * (group & 7);
  gen.mcast[tile][row] |= (uint64_t)(0x20 | (1 << port)) << shift;
  gen.mcast_used[tile][row] = 1;
}

static void path(int source_x, int source_y, int dest_x, int dest_y, int group, int last_port) {
  int x = source_x;
  int y = source_y;
  while (x != dest_x) {
    mark(x, y, group, dest_x > x ? PORT_E : PORT_W);
    x += dest_x > x ? 1 : -1;
  }
  while (y != dest_y) {
    mark(x, y, group, dest_y > y ? PORT_N : PORT_S);
    y += dest_y > y ? 1 : -1;
  }
  mark(x, y, group, last_port);
}

/* Source index: tile index, or mesh_x * mesh_y for the host */
static void build_trees(int source) {
  int tiles = gen.mesh_x * gen.mesh_y;
  int host_source = source == tiles;
  int source_x = host_source ? 0 : source % gen.mesh_x;
  int source_y = host_source ? 0 : source / gen.mesh_x;
  int t;
  gen.tree_count[source] = 0;
  for (t = 0; t < knob("trees_per_source") && t < MAX_TREES && gen.next_group < GROUPS; t++) {
    int group = gen.next_group++;
    int dcount = 0;
    int d;
    for (d = 0; d < tiles; d++) {
      int include = d == source ? percent(knob("local_percent")) : percent(knob("tree_tile_percent"));
      if (include) {
        path(source_x, source_y, d % gen.mesh_x, d / gen.mesh_x, group, PORT_L);
        dcount++;
      }
    }
    if (!host_source && percent(knob("host_percent"))) {
      path(source_x, source_y, 0, 0, group, PORT_W);
      dcount++;
    }
    if (dcount == 0) {
      d = uniform(0, tiles - 1);
      path(source_x, source_y, d % gen.mesh_x, d / gen.mesh_x, group, PORT_L);
      dcount++;
    }
    gen.trees[source][t].group = group;
    gen.trees[source][t].dcount = dcount;
    gen.tree_count[source]++;
  }
}

static uint32_t group_desc(int count, int weight_w, int delay_code, int is_signed, int exponent, int base_delay) {
  return ((uint32_t)count << 14) | ((uint32_t)(weight_w - 1) << 11) | ((uint32_t)delay_code << 8) |
         ((uint32_t)is_signed << 7) | ((uint32_t)exponent << 4) | (uint32_t)base_delay;
}

static uint32_t random_desc(int *entry_w) {
  int count = uniform(0, knob("entries_max"));
  int weight_w = uniform(knob("weight_w_min"), knob("weight_w_max"));
  int delay_code = percent(knob("reserved_delay_percent")) ? uniform(5, 7) : uniform(knob("delay_w_min"), knob("delay_w_max"));
  int delay_w = delay_code > 4 ? 4 : delay_code;
  int base_delay;
  int exponent;
  int is_signed;
  *entry_w = 10 + delay_w + weight_w;

  /* Drawn one at a time, last field first, because the order of evaluation of arguments and of the two
   * sides of an assignment is left open, and the two simulators compile this file as C and as C++ */
  base_delay = uniform(0, 15);
  exponent = uniform(0, knob("exponent_max"));
  is_signed = uniform(0, 1);
  return group_desc(count, weight_w, delay_code, is_signed, exponent, base_delay);
}

/* One list at bit_addr; returns its length in bits and the axon entry */
static uint32_t build_list(uint32_t bit_addr, uint64_t *entry) {
  int groups = uniform(1, knob("groups_max"));
  uint32_t position = bit_addr;
  uint32_t first = 0;
  int g;
  for (g = 0; g < groups; g++) {
    int entry_w;
    uint32_t desc = random_desc(&entry_w);
    int count = (int)((desc >> 14) & 0x7FF);
    int i;
    if (g == 0) {
      first = desc;
    } else {
      put_bits(position, desc, 25);
      position += 25;
    }
    for (i = 0; i < count; i++) {
      uint64_t value = (uint64_t)uniform(0, NEURONS - 1) | (next_random() << 10);
      put_bits(position, value, entry_w);
      position += (uint32_t)entry_w;
    }
  }
  *entry = (1ULL << 53) | ((uint64_t)groups << 45) | ((uint64_t)(bit_addr & (SYN_BITS - 1)) << 25) | first;
  return position - bit_addr;
}

static uint64_t random_profile_lo(int p, int *threshold) {
  int mode = knob("decay_mode");
  int choices[3];
  int du;
  int dv;
  int bias;
  int refractory_period;
  int range_low = knob("threshold_min");
  int range_high = knob("threshold_max");
  choices[0] = 0;
  choices[1] = 4095;
  choices[2] = uniform(1, 4094);
  du = mode == 1 ? 0 : mode == 2 ? 4095 : choices[uniform(0, 2)];
  dv = mode == 1 ? 0 : mode == 2 ? 4095 : choices[uniform(0, 2)];

  /* Mode 3: one decay at 0 or 4,095 and the other between, taking turns over the profiles */
  if (mode == 3) {
    int extreme = (p >> 1) & 1 ? 4095 : 0;
    du = p & 1 ? uniform(1, 4094) : extreme;
    dv = p & 1 ? extreme : uniform(1, 4094);
  }
  *threshold = uniform(range_low, range_high);
  bias = uniform(-*threshold / 8, *threshold / 4);
  refractory_period = percent(10) ? 255 : uniform(0, 4);

  /* Two profiles sit at the rails so saturation is exercised every run */
  if (p == 14) {
    *threshold = 0x7FFFFF;
    bias = 0x7FFFFF;
  } else if (p == 15) {
    *threshold = -0x800000;
    bias = -0x800000;
    refractory_period = uniform(0, 2);
  }
  {
    int reset_mode = uniform(0, 3);
    int graded = percent(knob("graded_percent"));
    int shift = percent(70) ? uniform(0, 12) : uniform(0, 31);

    /* The other two corners of bias and threshold, and the extreme payload shifts */
    if (knob("extreme_profiles")) {
      if (p == 13) {
        *threshold = 0x7FFFFF;
        bias = -0x800000;
      } else if (p == 12) {
        *threshold = -0x800000;
        bias = 0x7FFFFF;
        refractory_period = 1;
      } else if (p == 11) {
        graded = 1;
        shift = 31;
      } else if (p == 10) {
        graded = 1;
        shift = 0;
      }
    }
    return ((uint64_t)du << 52) | ((uint64_t)dv << 40) | ((uint64_t)(bias & 0xFFFFFF) << 16) |
           ((uint64_t)refractory_period << 8) | ((uint64_t)reset_mode << 6) | ((uint64_t)graded << 5) |
           (uint64_t)shift;
  }
}

static uint32_t random_target(int source) {
  int tiles = gen.mesh_x * gen.mesh_y;
  int axon = uniform(0, knob("axons") - 1);
  if (gen.tree_count[source] > 0 && percent(knob("mcast_percent"))) {
    tree_t *tree = &gen.trees[source][uniform(0, gen.tree_count[source] - 1)];
    return ((uint32_t)tree->dcount << 23) | ((uint32_t)tree->group << 12) | (uint32_t)axon;
  } else {
    int dest = uniform(0, tiles - 1);
    int host = percent(knob("host_percent"));
    int dcount = percent(knob("unicast_count_percent")) ? uniform(2, 511) : 1;
    uint32_t route = host ? 0x100 : (uint32_t)(((dest / gen.mesh_x) << 4) | (dest % gen.mesh_x));
    return ((uint32_t)dcount << 23) | (1u << 22) | (route << 12) | (uint32_t)axon;
  }
}

static void build_tile(int x, int y) {
  int tile = y * gen.mesh_x + x;
  int axons = knob("axons");
  uint64_t *entries = (uint64_t *)calloc((size_t)axons, sizeof(uint64_t));
  int thresholds[PROFILES];
  uint32_t cursor = (uint32_t)uniform(2048, 4096);
  int a;
  int n;
  int p;
  int w;

  memset(gen.syn, 0, sizeof(gen.syn));
  memset(gen.syn_used, 0, sizeof(gen.syn_used));

  /* Synapse lists and input axon table */
  for (a = 0; a < axons; a++) {
    if (a > 0 && percent(knob("share_percent"))) {
      entries[a] = entries[uniform(0, a - 1)];
    } else if (percent(knob("list_percent"))) {
      uint32_t start = cursor;
      if (a == axons / 2 && knob("wrap_list")) start = SYN_BITS - (uint32_t)uniform(1, 600);
      {
        uint32_t length = build_list(start, &entries[a]);
        if (start == cursor) cursor += length + (uint32_t)uniform(0, 70);
      }
    } else if (percent(50)) {
      entries[a] = (1ULL << 53) | ((uint64_t)uniform(0, SYN_BITS - 1) << 25) | (next_random() & 0x1FFFFFF);
    } else {
      entries[a] = ((uint64_t)uniform(0, 255) << 45) | (next_random() & 0x1FFFFFFFFFFULL);
    }
  }
  for (w = 0; w < SYN_WORDS; w++) {
    if (gen.syn_used[w]) add_write(x, y, WIN_SYNAPSE + w, gen.syn[w]);
  }
  for (a = 0; a < axons; a++) add_write(x, y, WIN_AXON_IN + a, entries[a]);

  /* Output targets */
  for (n = 0; n < NEURONS; n++) {
    uint32_t targets[4] = {0, 0, 0, 0};
    if (percent(knob("target_percent"))) {
      int k;
      int count = uniform(1, 4);
      for (k = 0; k < count; k++) {
        /* The slot is drawn before the target, in a statement of its own, for the same reason */
        int slot = uniform(0, 3);
        targets[slot] = random_target(tile);
      }
    }
    add_write(x, y, WIN_AXON_OUT + 2 * n, ((uint64_t)targets[1] << 32) | targets[0]);
    add_write(x, y, WIN_AXON_OUT + 2 * n + 1, ((uint64_t)targets[3] << 32) | targets[2]);
  }

  /* Profiles, then states in every profile with values around the thresholds */
  for (p = 0; p < PROFILES; p++) {
    uint64_t lo = random_profile_lo(p, &thresholds[p]);
    add_write(x, y, WIN_PROFILE + 2 * p, lo);
    add_write(x, y, WIN_PROFILE + 2 * p + 1, (uint64_t)(thresholds[p] & 0xFFFFFF));
  }
  for (n = 0; n < NEURONS; n++) {
    int profile = uniform(0, PROFILES - 1);
    int scale = thresholds[profile] < 0 ? 1000 : thresholds[profile] > 0x100000 ? 0x100000 : thresholds[profile];
    int v = uniform(-scale, scale);
    int u = uniform(-scale / 4, scale / 4);
    int refractory = percent(20) ? uniform(1, 3) : 0;
    uint64_t state = ((uint64_t)profile << 56) | ((uint64_t)refractory << 48) | ((uint64_t)(v & 0xFFFFFF) << 24) |
                     (uint64_t)(u & 0xFFFFFF);
    add_write(x, y, WIN_STATE + n, state);
  }
  free(entries);

  /* Learning configuration, drawn only when asked for so that other networks keep their seeds. The sweep
   * parses every axon entry, so the ones without spikes are written empty. */
  if (knob("learning")) {
    uint64_t config = (uint64_t)uniform(0, knob("learn_shift_max")) << 24;
    int k;
    for (a = axons; a < AXONS; a++) add_write(x, y, WIN_AXON_IN + a, 0);
    for (k = 0; k < 3; k++) {
      int pick = uniform(0, 9);
      int value = pick == 0 ? 0 : pick == 1 ? 255 : uniform(1, 254);
      config |= (uint64_t)value << (8 * k);
    }
    add_write(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG, config);
  }
}

/* One reward per step index: the testbench writes the one of the step that starts each run */
static void build_learning(void) {
  int i;
  gen.learn_epoch = knob("learn_epoch") ? knob("learn_epoch") : uniform(1, 8);
  gen.learn_reward = (int *)calloc((size_t)(gen.steps > 0 ? gen.steps : 1), sizeof(int));
  for (i = 0; i < gen.steps; i++) gen.learn_reward[i] = percent(10) ? 0 : uniform(0, 255);
}

static void build_beats(void) {
  int tiles = gen.mesh_x * gen.mesh_y;
  int step;
  for (step = 0; step < gen.steps; step++) {
    int count = uniform(0, 2 * knob("beats_per_step"));
    int i;
    for (i = 0; i < count; i++) {
      int axon = uniform(0, knob("axons") - 1);
      int payload = percent(knob("over_payload_percent")) ? uniform(257, 511)
                    : percent(knob("graded_percent"))      ? uniform(0, 255)
                                                           : 256;
      if (knob("edge_payload_percent") && percent(knob("edge_payload_percent"))) {
        static const int edges[6] = {0, 1, 255, 256, 257, 511};
        payload = edges[uniform(0, 5)];
      }
      uint32_t route;
      int dcount;
      if (gen.tree_count[tiles] > 0 && percent(knob("mcast_percent"))) {
        tree_t *tree = &gen.trees[tiles][uniform(0, gen.tree_count[tiles] - 1)];
        route = 0x400 | (uint32_t)tree->group;
        dcount = tree->dcount;
      } else {
        int dest = uniform(0, tiles - 1);
        route = (uint32_t)(((dest / gen.mesh_x) << 4) | (dest % gen.mesh_x));
        dcount = 1;
      }
      add_beat(step, ((uint64_t)dcount << 32) | ((uint64_t)route << 21) | ((uint64_t)axon << 9) | (uint64_t)payload);
    }
  }
}

static void release(void) {
  int step;
  if (gen.beats) {
    for (step = 0; step < gen.steps; step++) free(gen.beats[step]);
  }
  free(gen.beats);
  free(gen.beat_count);
  free(gen.writes);
  free(gen.learn_reward);
  gen.learn_reward = NULL;
  gen.beats = NULL;
  gen.beat_count = NULL;
  gen.writes = NULL;
  gen.write_count = 0;
  gen.write_capacity = 0;
}

/* Builds a network; returns the number of writes */
int gen_build(int seed, int mesh_x, int mesh_y, int steps) {
  int tiles = mesh_x * mesh_y;
  int t;
  int r;
  release();
  if (tiles > MAX_TILES || knob("axons") < 1 || knob("axons") > AXONS) {
    fprintf(stderr, "gen: bad mesh size or axon count\n");
    return -1;
  }
  gen.rng = 0x2545F4914F6CDD1DULL ^ (uint64_t)(uint32_t)seed;
  gen.mesh_x = mesh_x;
  gen.mesh_y = mesh_y;
  gen.steps = steps;
  gen.next_group = 0;
  gen.beats = (uint64_t **)calloc((size_t)(steps > 0 ? steps : 1), sizeof(uint64_t *));
  gen.beat_count = (int *)calloc((size_t)(steps > 0 ? steps : 1), sizeof(int));
  memset(gen.mcast, 0, sizeof(gen.mcast));
  memset(gen.mcast_used, 0, sizeof(gen.mcast_used));

  for (t = 0; t < tiles; t++) gen.enabled[t] = (uint8_t)!percent(knob("disable_percent"));
  for (t = 0; t <= tiles; t++) build_trees(t);
  for (t = 0; t < tiles; t++) build_tile(t % mesh_x, t / mesh_x);
  for (t = 0; t < tiles; t++) {
    for (r = 0; r < MCAST_ROWS; r++) {
      if (gen.mcast_used[t][r]) add_write(t % mesh_x, t / mesh_x, WIN_MCAST + r, gen.mcast[t][r]);
    }
  }
  build_beats();
  if (knob("learning")) build_learning();
  return gen.write_count;
}

int gen_write_count(void) { return gen.write_count; }

void gen_get_write(int index, int *tile_x, int *tile_y, int *word_addr, long long *data) {
  write_t *w = &gen.writes[index];
  *tile_x = w->x;
  *tile_y = w->y;
  *word_addr = w->addr;
  *data = (long long)w->data;
}

int gen_beat_count(int step_index) {
  if (step_index < 0 || step_index >= gen.steps) return 0;
  return gen.beat_count[step_index];
}

long long gen_get_beat(int step_index, int index) { return (long long)gen.beats[step_index][index]; }

int gen_core_enabled(int tile_x, int tile_y) { return gen.enabled[tile_y * gen.mesh_x + tile_x]; }

int gen_learn_epoch(void) { return gen.learn_reward ? gen.learn_epoch : 0; }

int gen_learn_reward(int step_index) {
  if (!gen.learn_reward || step_index < 0 || step_index >= gen.steps) return 0;
  return gen.learn_reward[step_index];
}

#ifdef CHW_GEN_MAIN
/* Command line: chw_gen SEED MESH_X MESH_Y STEPS [knob=value ...] */
int main(int argc, char **argv) {
  int i;
  int step;
  if (argc < 5) {
    fprintf(stderr, "usage: %s SEED MESH_X MESH_Y STEPS [knob=value ...]\n", argv[0]);
    for (i = 0; i < KNOB_COUNT; i++) {
      fprintf(stderr, "  %-24s %8d  %s\n", knobs[i].name, knobs[i].value, knobs[i].meaning);
    }
    return 2;
  }
  for (i = 5; i < argc; i++) {
    char name[64];
    int value;
    if (sscanf(argv[i], "%63[^=]=%d", name, &value) != 2 || !gen_set_knob(name, value)) {
      fprintf(stderr, "gen: bad knob %s\n", argv[i]);
      return 2;
    }
  }
  if (gen_build(atoi(argv[1]), atoi(argv[2]), atoi(argv[3]), atoi(argv[4])) < 0) return 1;
  for (i = 0; i < gen.mesh_x * gen.mesh_y; i++) {
    printf("E %d %d %d\n", i % gen.mesh_x, i / gen.mesh_x, gen.enabled[i]);
  }
  for (i = 0; i < gen.write_count; i++) {
    printf("W %d %d %05x %016llx\n", gen.writes[i].x, gen.writes[i].y, gen.writes[i].addr,
           (unsigned long long)gen.writes[i].data);
  }
  for (step = 0; step < gen.steps; step++) {
    for (i = 0; i < gen.beat_count[step]; i++) printf("B %d %016llx\n", step, (unsigned long long)gen.beats[step][i]);
  }
  return 0;
}
#endif

#ifdef __cplusplus
}
#endif
