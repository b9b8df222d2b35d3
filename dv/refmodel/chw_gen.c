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
    {"dendrites", 0, "percent of each lane's neurons placed in dendritic trees"},
    {"dendrite_max", 32, "largest tree, 2 to 128 compartments"},
    {"dendrite_shape", 0, "0 random, 1 complete ternary trees as large as fit, 2 chains"},
    {"dendrite_break", 0, "in one lane per core: 1 overflow by a depth-ordered tree, 2 orphan pop, 3 leftovers"},
    {"dendrite_learn_percent", 25, "profiles with learn_from_root in a learning network with trees"},
    {"dendrite_order", 0, "1 lists children deepest subtree first and keeps, with a report, trees that break the rule"},
    {"sink_tile", -1, "tile y * mesh_x + x that no tree, target or input beat reaches and whose neurons have no targets"},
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
  int comp_errors[MAX_TILES];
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
      if (include && d != knob("sink_tile")) {
        path(source_x, source_y, d % gen.mesh_x, d / gen.mesh_x, group, PORT_L);
        dcount++;
      }
    }
    if (!host_source && percent(knob("host_percent"))) {
      path(source_x, source_y, 0, 0, group, PORT_W);
      dcount++;
    }
    if (dcount == 0) {
      do {
        d = uniform(0, tiles - 1);
      } while (d == knob("sink_tile"));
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

/* Dendritic trees
 * A tree is kept as a node pool with children in list order, and written into a lane in post-order. */
#define TREE_STACK_DEPTH 9
#define LANES 8
#define LANE_NEURONS (NEURONS / LANES)
#define TREE_NODES 256

typedef struct {
  int children[3];
  int child_count;
  int size;
} tree_node_t;

static tree_node_t tree_nodes[TREE_NODES];
static int tree_node_count;

static int new_node(void) {
  tree_node_t *node = &tree_nodes[tree_node_count];
  memset(node, 0, sizeof(*node));
  node->size = 1;
  return tree_node_count++;
}

static void add_child(int parent, int child) {
  tree_nodes[parent].children[tree_nodes[parent].child_count++] = child;
  tree_nodes[parent].size += tree_nodes[child].size;
}

/* Random shape of a given size: every node splits what is left of its subtree among one to three children */
static int random_tree(int size) {
  int node = new_node();
  int left = size - 1;
  int count;
  int parts[3];
  int k;
  if (left == 0) return node;
  count = uniform(1, left < 3 ? left : 3);
  for (k = 0; k < count; k++) parts[k] = 1;
  for (k = count; k < left; k++) parts[uniform(0, count - 1)]++;
  for (k = 0; k < count; k++) add_child(node, random_tree(parts[k]));
  return node;
}

static int chain_tree(int size) {
  int node = new_node();
  if (size > 1) add_child(node, chain_tree(size - 1));
  return node;
}

/* Complete ternary tree of the given number of levels: 1, 4, 13, 40 or 121 compartments */
static int ternary_tree(int levels) {
  int node = new_node();
  int k;
  if (levels > 1) {
    for (k = 0; k < 3; k++) add_child(node, ternary_tree(levels - 1));
  }
  return node;
}

/* Children largest subtree first; the draw above left them in random order */
static void order_children(int node) {
  tree_node_t *t = &tree_nodes[node];
  int i;
  int j;
  for (i = 0; i < t->child_count; i++) order_children(t->children[i]);
  for (i = 1; i < t->child_count; i++) {
    for (j = i; j > 0 && tree_nodes[t->children[j - 1]].size < tree_nodes[t->children[j]].size; j--) {
      int swap = t->children[j];
      t->children[j] = t->children[j - 1];
      t->children[j - 1] = swap;
    }
  }
}

static int height(int node) {
  tree_node_t *t = &tree_nodes[node];
  int tallest = 0;
  int i;
  for (i = 0; i < t->child_count; i++) {
    int h = height(t->children[i]);
    if (h > tallest) tallest = h;
  }
  return tallest + 1;
}

/* Deepest subtree first, the order the rule replaced; a stable sort, so equal depths stay largest first */
static void order_by_depth(int node) {
  tree_node_t *t = &tree_nodes[node];
  int i;
  int j;
  for (i = 0; i < t->child_count; i++) order_by_depth(t->children[i]);
  for (i = 1; i < t->child_count; i++) {
    for (j = i; j > 0 && height(t->children[j - 1]) < height(t->children[j]); j--) {
      int swap = t->children[j];
      t->children[j] = t->children[j - 1];
      t->children[j - 1] = swap;
    }
  }
}

static int keeps_rule(int node) {
  tree_node_t *t = &tree_nodes[node];
  int i;
  for (i = 0; i < t->child_count; i++) {
    if (!keeps_rule(t->children[i])) return 0;
    if (i > 0 && tree_nodes[t->children[i - 1]].size < tree_nodes[t->children[i]].size) return 0;
  }
  return 1;
}

/* Tree bits of a lane position: pop in bits 2:1, push in bit 0 */
static uint8_t lane_bits[LANES][LANE_NEURONS];
static int lane_fill[LANES];

static void place_tree(int lane, int node, int is_root) {
  tree_node_t *t = &tree_nodes[node];
  int i;
  for (i = 0; i < t->child_count; i++) place_tree(lane, t->children[i], 0);
  lane_bits[lane][lane_fill[lane]++] = (uint8_t)((t->child_count << 1) | (is_root ? 0 : 1));
}

/* Stack errors of one lane per update, counted the way the update counts them */
static int lane_errors(int lane) {
  int depth = 0;
  int errors = 0;
  int j;
  for (j = 0; j < LANE_NEURONS; j++) {
    int pop = lane_bits[lane][j] >> 1;
    int push = lane_bits[lane][j] & 1;
    int k;
    for (k = 0; k < pop; k++) {
      if (depth > 0) {
        depth--;
      } else {
        errors++;
      }
    }
    if (push) {
      if (depth < TREE_STACK_DEPTH) {
        depth++;
      } else {
        errors++;
      }
    }
  }
  return errors + depth;
}

/* Smallest tree that needs the given number of stack entries: its root's last child needs all but the
 * entries of the siblings waiting ahead of it, so two or three equal children of the next sizes down */
static int smallest_size(int entries) {
  int two;
  int three;
  if (entries <= 1) return 1;
  two = 1 + 2 * smallest_size(entries - 1);
  three = entries >= 3 ? 1 + 3 * smallest_size(entries - 2) : two + 1;
  return two <= three ? two : three;
}

static int smallest_tree(int entries) {
  int node = new_node();
  int two;
  int three;
  int children;
  int k;
  if (entries <= 1) return node;
  two = 1 + 2 * smallest_size(entries - 1);
  three = entries >= 3 ? 1 + 3 * smallest_size(entries - 2) : two + 1;
  children = two <= three ? 2 : 3;
  for (k = 0; k < children; k++) add_child(node, smallest_tree(entries - children + 1));
  return node;
}

/* Stack entries a tree needs: the peak while its list is worked, as the lane would see it alone */
static int tree_entries(int node) {
  tree_node_t *t = &tree_nodes[node];
  int peak = 1;
  int i;
  for (i = 0; i < t->child_count; i++) {
    int need = i + tree_entries(t->children[i]);
    if (need > peak) peak = need;
  }
  return peak;
}

static int shaped_tree(int size) {
  int shape = knob("dendrite_shape");
  if (shape == 1) {
    int levels = 1;
    int full = 1;
    while (3 * full + 1 <= size) {
      full = 3 * full + 1;
      levels++;
    }
    return ternary_tree(levels);
  }
  if (shape == 2) return chain_tree(size);
  return random_tree(size);
}

/* The case asked for by dendrite_break, in its own lane: the depth-ordered tree at the start, an orphan pop at a
 * point where the stack is empty, or neurons that push and are never popped at the end */
static void place_broken_case(int tile, int lane, int at_end) {
  int kind = knob("dendrite_break");
  int k;
  if (kind == 1 && !at_end) {
    int root;
    tree_node_count = 0;
    root = new_node();
    add_child(root, chain_tree(6));
    add_child(root, chain_tree(6));
    add_child(root, smallest_tree(8));
    printf("gen: core (%d,%d) lane %d holds a depth-ordered tree of 94 compartments that breaks the listing rule\n",
           tile % gen.mesh_x, tile / gen.mesh_x, lane);
    place_tree(lane, root, 1);
  } else if (kind == 2 && !at_end) {
    lane_bits[lane][lane_fill[lane]++] = (uint8_t)(uniform(1, 3) << 1);
  } else if (kind == 3 && at_end) {
    int count = uniform(1, 3);
    for (k = 0; k < count && lane_fill[lane] < LANE_NEURONS; k++) lane_bits[lane][lane_fill[lane]++] = 1;
  }
}

/* Trees of one core; returns -1 when a tree breaks the listing rule without being asked to */
static int build_tree_layout(int tile) {
  int budget_total = LANE_NEURONS * knob("dendrites") / 100;
  int tree_max = knob("dendrite_max");
  int broken_lane = knob("dendrite_break") ? uniform(0, LANES - 1) : -1;
  int lane;
  if (tree_max < 2) tree_max = 2;
  if (tree_max > LANE_NEURONS) tree_max = LANE_NEURONS;
  gen.comp_errors[tile] = 0;
  for (lane = 0; lane < LANES; lane++) {
    int budget = budget_total;
    int reserve = lane == broken_lane && knob("dendrite_break") == 3 ? 3 : 0;
    memset(lane_bits[lane], 0, sizeof(lane_bits[lane]));
    lane_fill[lane] = 0;
    if (lane == broken_lane) place_broken_case(tile, lane, 0);
    while (lane_fill[lane] < LANE_NEURONS - reserve) {
      int room = LANE_NEURONS - reserve - lane_fill[lane];
      int points = room - budget;
      if (budget >= 2 && (points <= 0 || uniform(0, points + budget - 1) < budget)) {
        int largest = budget < tree_max ? budget : tree_max;
        int size = knob("dendrite_shape") == 1 ? largest : uniform(2, largest);
        int root;
        tree_node_count = 0;
        root = shaped_tree(size > room ? room : size);
        order_children(root);
        if (knob("dendrite_order") == 1) order_by_depth(root);
        if (!keeps_rule(root) || tree_entries(root) > TREE_STACK_DEPTH) {
          if (knob("dendrite_order") != 1) {
            fprintf(stderr, "gen: a tree of %d compartments in lane %d of core (%d,%d) breaks the listing rule\n",
                    tree_nodes[root].size, lane, tile % gen.mesh_x, tile / gen.mesh_x);
            return -1;
          }
          printf("gen: core (%d,%d) lane %d holds a tree of %d compartments listed deepest first that needs %d "
                 "entries\n",
                 tile % gen.mesh_x, tile / gen.mesh_x, lane, tree_nodes[root].size, tree_entries(root));
        }
        budget -= tree_nodes[root].size;
        place_tree(lane, root, 1);
      } else {
        lane_fill[lane]++;
      }
    }
    if (lane == broken_lane) place_broken_case(tile, lane, 1);
    gen.comp_errors[tile] += lane_errors(lane);
  }
  return 0;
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
    int dest;
    int host;
    int dcount;
    uint32_t route;
    do {
      dest = uniform(0, tiles - 1);
    } while (dest == knob("sink_tile"));
    host = percent(knob("host_percent"));
    dcount = percent(knob("unicast_count_percent")) ? uniform(2, 511) : 1;
    route = host ? 0x100 : (uint32_t)(((dest / gen.mesh_x) << 4) | (dest % gen.mesh_x));
    return ((uint32_t)dcount << 23) | (1u << 22) | (route << 12) | (uint32_t)axon;
  }
}

static int build_tile(int x, int y) {
  int tile = y * gen.mesh_x + x;
  int trees = knob("dendrites") > 0 || knob("dendrite_break") > 0;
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
    if (tile != knob("sink_tile") && percent(knob("target_percent"))) {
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
    uint64_t hi = (uint64_t)(thresholds[p] & 0xFFFFFF);
    if (trees) {
      int fire_join = uniform(0, 3);
      int voltage_join = uniform(0, 1);
      int join_shift = uniform(0, 7);
      int from_root = knob("learning") && percent(knob("dendrite_learn_percent"));
      hi |= ((uint64_t)from_root << 30) | ((uint64_t)fire_join << 28) | ((uint64_t)voltage_join << 27) |
            ((uint64_t)join_shift << 24);
    }
    add_write(x, y, WIN_PROFILE + 2 * p, lo);
    add_write(x, y, WIN_PROFILE + 2 * p + 1, hi);
  }
  if (trees && build_tree_layout(tile) < 0) {
    free(entries);
    return -1;
  }
  for (n = 0; n < NEURONS; n++) {
    int profile = uniform(0, PROFILES - 1);
    int scale = thresholds[profile] < 0 ? 1000 : thresholds[profile] > 0x100000 ? 0x100000 : thresholds[profile];
    int v = uniform(-scale, scale);
    int u = uniform(-scale / 4, scale / 4);
    int refractory = percent(20) ? uniform(1, 3) : 0;
    uint64_t state = ((uint64_t)profile << 56) | ((uint64_t)refractory << 48) | ((uint64_t)(v & 0xFFFFFF) << 24) |
                     (uint64_t)(u & 0xFFFFFF);
    if (trees) state |= (uint64_t)lane_bits[n % LANES][n / LANES] << 60;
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
  return 0;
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
        int dest;
        do {
          dest = uniform(0, tiles - 1);
        } while (dest == knob("sink_tile"));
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
  memset(gen.comp_errors, 0, sizeof(gen.comp_errors));
  for (t = 0; t < tiles; t++) {
    if (build_tile(t % mesh_x, t / mesh_x) < 0) return -1;
  }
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

/* Compartment errors the trees of a core make in every update, from the generator's own walk of the stacks */
int gen_comp_errors(int tile_x, int tile_y) { return gen.comp_errors[tile_y * gen.mesh_x + tile_x]; }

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
