// Dendritic trees at the top level: directed trees on the range scripts, in both builds

// Draws for the directed trees
// A small LCG of our own keeps the stimulus the same in both simulators, whose $urandom streams differ.
int unsigned tree_draw_state;

function automatic int tree_draw(input int low, input int high);
  tree_draw_state = tree_draw_state * 32'd1664525 + 32'd1013904223;
  return low + int'((tree_draw_state >> 8) % (high - low + 1));
endfunction

// State and profile words with the tree fields
function automatic longint tree_state(input int profile, input int pop, input bit push, input int voltage,
                                      input int current, input int refractory = 0);
  chw_neuron_state_t state;
  state            = '0;
  state.pop        = POP_W'(pop);
  state.push       = push;
  state.profile    = PROFILE_W'(profile);
  state.refractory = REFRACT_W'(refractory);
  state.voltage    = STATE_W'(voltage);
  state.current    = STATE_W'(current);
  return 64'(state);
endfunction

function automatic longint tree_profile_hi(input int threshold, input int join_shift, input bit voltage_join,
                                           input int fire_join, input bit learn_from_root);
  chw_profile_hi_t hi;
  hi                 = '0;
  hi.learn_from_root = learn_from_root;
  hi.fire_join       = chw_fire_join_e'(fire_join);
  hi.voltage_join    = voltage_join;
  hi.join_shift      = JOIN_SHIFT_W'(join_shift);
  hi.threshold       = STATE_W'(threshold);
  return 64'(hi);
endfunction

function automatic void tree_profile(input int x, input int y, input int profile, input longint lo,
                                     input longint hi);
  range_word(x, y, WIN_PROFILE + 2 * profile, lo);
  range_word(x, y, WIN_PROFILE + 2 * profile + 1, hi);
endfunction

// A compartment: its state, and no output target so that it may fire
function automatic void tree_neuron(input int x, input int y, input int neuron, input longint state);
  chw_target_t none[TARGETS] = '{default: '0};
  range_word(x, y, WIN_STATE + neuron, state);
  range_targets(x, y, neuron, none);
endfunction

// One list of signed 8-bit weights at the given exponent, one entry a target, placed at the cursor
function automatic void tree_list(input int x, input int y, input int axon, input int targets[$],
                                  input int weights[$], input int exponent);
  chw_group_desc_t group = range_desc(targets.size(), 8, 0, 1'b1, exponent, 0);
  range_axon(x, y, axon, 1'b1, 1, range_cursor, group);
  foreach (targets[i]) range_entry(x, y, group, targets[i], 0, weights[i]);
endfunction

// State and accumulators of a run of neurons, through the backdoor
function automatic void tree_check_neurons(input int x, input int y, input int first, input int count);
  range_check_memory(x, y, WIN_STATE + first, count, "neuron state");
  range_check_memory(x, y, WIN_ACC + 4 * first, 4 * count, "accumulators");
endfunction

// Compartment errors of every enabled tile, in the model at the end of the script
function automatic void tree_expect_no_errors(input bit enabled[MESH_X][MESH_Y]);
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      if (!enabled[x][y]) continue;
      range_expect(x, y, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS, 64'hFFFF_FFFF, 0,
                   $sformatf("trees of (%0d,%0d) that keep the rule count no error", x, y));
    end
  end
endfunction

// Join fields of the sixteen profiles: every fire join with the voltage join off and on, every shift
int tree_fire_join[16] = '{2, 0, 1, 2, 3, 0, 1, 2, 3, 0, 1, 2, 3, 1, 2, 0};
bit tree_voltage_join[16] = '{1, 0, 0, 0, 0, 1, 1, 1, 1, 1, 0, 1, 0, 1, 1, 1};
int tree_join_shift[16] = '{7, 0, 1, 2, 3, 4, 5, 6, 7, 0, 3, 5, 1, 6, 2, 4};
bit tree_learn_from_root[16] = '{1, 0, 1, 0, 1, 0, 1, 0, 1, 1, 0, 0, 1, 1, 0, 1};

// Shapes in post-order, as (pop, push) of each compartment, the root last
// 0: three leaves into a node that pops 3 and pushes, into a root that pops 1
// 1: a node of two leaves, then a leaf, into a root that pops 2
// 2: a chain of two, then two leaves, into a root that pops 3
// 3: a leaf into a root that pops 1
function automatic void tree_shape(input int shape, output int pops[$], output bit pushes[$]);
  case (shape)
    0: begin
      pops = '{0, 0, 0, 3, 1};
      pushes = '{1, 1, 1, 1, 0};
    end
    1: begin
      pops = '{0, 0, 2, 0, 2};
      pushes = '{1, 1, 1, 1, 0};
    end
    2: begin
      pops = '{0, 1, 0, 0, 3};
      pushes = '{1, 1, 1, 1, 0};
    end
    default: begin
      pops = '{0, 1};
      pushes = '{1, 0};
    end
  endcase
endfunction

// Join range: all sixteen profiles with every join field, as roots of trees of every shape
// Each lane holds the trees rooted in profiles l and l+8. The children take other profiles, so
// every kind of compartment fires in some steps and not in others. Host spikes reach every
// compartment through one list per tree.
function automatic void tree_test_joins();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  int route = range_unicast(0, 0, 1'b0);
  enabled[0][0] = 1'b1;
  range_tiles(enabled);
  tree_draw_state = 32'(seed) ^ 32'h5EED_7EE5;

  for (int p = 0; p < PROFILES; p++) begin
    int decays[3] = '{0, 4095, tree_draw(1, 4094)};
    int threshold = p == 0 ? RANGE_RAIL_HIGH : tree_draw(300, 6000);
    longint lo = range_profile_lo(decays[p%3], decays[(p/3)%3], tree_draw(-400, 800), p % 5 == 4 ? 2 : 0,
                                  chw_reset_mode_e'(p % 4), p[0], p % 2 == 1 ? tree_draw(0, 5) : 0);
    tree_profile(0, 0, p, lo, tree_profile_hi(threshold, tree_join_shift[p], tree_voltage_join[p],
                                              tree_fire_join[p], tree_learn_from_root[p]));
  end

  for (int lane = 0; lane < LANES; lane++) begin
    int position = 0;
    for (int half = 0; half < 2; half++) begin
      int root = lane + 8 * half;
      int pops[$];
      bit pushes[$];
      int targets[$];
      int weights[$];
      tree_shape((lane + half) % 4, pops, pushes);
      foreach (pops[k]) begin
        int neuron = lane + LANES * position;
        int profile = k == pops.size() - 1 ? root : (root + 3 + 5 * k) % PROFILES;
        tree_neuron(0, 0, neuron, tree_state(profile, pops[k], pushes[k], tree_draw(-3000, 3000), 0));
        targets.push_back(neuron);
        weights.push_back(tree_draw(-60, 127));
        position++;
      end
      range_cursor = 64 * (100 + 4 * root);
      tree_list(0, 0, root, targets, weights, tree_draw(2, 5));
    end

    // A point neuron after the two trees, with push and pop clear
    tree_neuron(0, 0, lane + LANES * position, tree_state(lane + 8, 0, 1'b0, 0, 0));
  end

  for (int step = 0; step < 6; step++) begin
    for (int axon = 0; axon < PROFILES; axon++) begin
      if (tree_draw(0, 99) < 70) range_input(step, range_beat(route, 1, axon, 256));
    end
  end
  // Tile (0,0) alone is enabled, and its state is read after every step
  for (int step = 0; step < 6; step++) begin
    range_run(1, 1, 0);
    tree_check_neurons(0, 0, 0, 160);
  end
  tree_expect_no_errors(enabled);
  range_check(0, 0, WIN_PROFILE, 2 * PROFILES, "profiles");
endfunction

// Compartment errors: a push onto a full stack, pops from an empty one, entries left at the end,
// and a tree whose children are listed smallest first
// Lane 0 pushes ten leaves and pops none: the tenth push is dropped and nine entries are left, ten
// errors a step. Lane 1 pops three from an empty stack. Lane 2 holds a caterpillar of five levels, each
// node popping two leaves and the next node, listed leaves first. Its eleven leaves overflow the stack
// by two, and its root then finds one entry for three pops.
function automatic void tree_test_errors();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  int route = range_unicast(1, 0, 1'b0);
  int targets[$];
  int weights[$];
  int position;
  enabled[1][0] = 1'b1;
  range_tiles(enabled);
  tree_draw_state = 32'(seed) ^ 32'hE770_0E55;

  tree_profile(1, 0, 1, range_profile_lo(4095, 1024, 0, 0, RESET_ZERO, 1'b0, 0),
               tree_profile_hi(2000, 1, 1'b1, FIRE_JOIN_OR, 1'b0));
  tree_profile(1, 0, 2, range_profile_lo(4095, 0, 100, 0, RESET_SUBTRACT, 1'b1, 2),
               tree_profile_hi(1500, 0, 1'b1, FIRE_JOIN_AND, 1'b0));

  for (int k = 0; k < 10; k++) begin
    tree_neuron(1, 0, LANES * k, tree_state(1, 0, 1'b1, 0, 0));
    targets.push_back(LANES * k);
  end
  tree_neuron(1, 0, 1, tree_state(2, 3, 1'b0, 0, 0));
  targets.push_back(1);

  position = 0;
  for (int level = 0; level < 5; level++) begin
    tree_neuron(1, 0, 2 + LANES * position, tree_state(1, 0, 1'b1, 0, 0));
    tree_neuron(1, 0, 2 + LANES * (position + 1), tree_state(1, 0, 1'b1, 0, 0));
    targets.push_back(2 + LANES * position);
    position += 2;
  end
  tree_neuron(1, 0, 2 + LANES * position, tree_state(1, 0, 1'b1, 0, 0));
  targets.push_back(2 + LANES * position);
  position++;
  for (int level = 0; level < 5; level++) begin
    tree_neuron(1, 0, 2 + LANES * position, tree_state(2, 3, level != 4, 0, 0));
    targets.push_back(2 + LANES * position);
    position++;
  end

  foreach (targets[i]) weights.push_back(tree_draw(20, 127));
  range_cursor = 64 * 300;
  tree_list(1, 0, 7, targets, weights, 4);
  for (int step = 0; step < 4; step++) range_input(step, range_beat(route, 1, 7, 256));
  for (int step = 0; step < 4; step++) begin
    range_run(1, 1, 0);
    tree_check_neurons(1, 0, 0, 128);
  end
  range_expect(1, 0, WIN_CORE_REG + CREG_STEP_COMP_ERRORS, 64'hFFFF_FFFF, 17,
               "17 errors a step: 1 dropped and 9 left in lane 0, 3 in lane 1, 2 dropped and 2 empty in lane 2");
  range_expect(1, 0, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS, 64'hFFFF_FFFF, 4 * 17, "17 errors in each of 4 steps");
endfunction

// OR-forced spikes in both reset modes at both rails, and a point neuron at the negative rail with
// threshold -2^23
// Profile 1 is a child that fires every step. Each soma pops it with the OR join and no voltage join.
function automatic void tree_test_or_rails();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  int high = RANGE_RAIL_HIGH;
  int low = RANGE_RAIL_LOW;
  int somas[$];
  enabled[0][0] = 1'b1;
  range_tiles(enabled);

  tree_profile(0, 0, 1, range_profile_lo(0, 0, 1000, 0, RESET_ZERO, 1'b0, 0),
               tree_profile_hi(500, 0, 1'b0, FIRE_JOIN_NONE, 1'b0));
  // Somas with a threshold at the high rail: subtract and zero, binary and graded
  tree_profile(0, 0, 2, range_profile_lo(0, 0, 0, 0, RESET_SUBTRACT, 1'b0, 0),
               tree_profile_hi(high, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  tree_profile(0, 0, 3, range_profile_lo(0, 0, 0, 0, RESET_ZERO, 1'b1, 3),
               tree_profile_hi(high, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  // The same held at the low rail by their bias
  tree_profile(0, 0, 4, range_profile_lo(0, 0, -1000, 0, RESET_SUBTRACT, 1'b1, 0),
               tree_profile_hi(high, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  tree_profile(0, 0, 5, range_profile_lo(0, 0, -1000, 0, RESET_ZERO_ALT, 1'b0, 0),
               tree_profile_hi(high, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  // Somas that cross a threshold at the low rail, from both rails: the subtract saturates high
  tree_profile(0, 0, 6, range_profile_lo(0, 0, 1000, 0, RESET_SUBTRACT, 1'b1, 0),
               tree_profile_hi(low, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  tree_profile(0, 0, 7, range_profile_lo(0, 0, -1000, 0, RESET_ZERO, 1'b0, 0),
               tree_profile_hi(low, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  // An OR soma with a refractory period, and one under AND whose child never fires
  tree_profile(0, 0, 8, range_profile_lo(0, 0, 0, 2, RESET_SUBTRACT, 1'b0, 0),
               tree_profile_hi(high, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  tree_profile(0, 0, 9, range_profile_lo(0, 0, 0, 0, RESET_NONE, 1'b0, 0),
               tree_profile_hi(low, 0, 1'b0, FIRE_JOIN_AND, 1'b0));
  // Point neurons at the low rail with threshold -2^23, reset none and subtract
  tree_profile(0, 0, 10, range_profile_lo(0, 0, 0, 0, RESET_NONE, 1'b1, 0),
               tree_profile_hi(low, 0, 1'b0, FIRE_JOIN_NONE, 1'b0));
  tree_profile(0, 0, 11, range_profile_lo(0, 0, 0, 0, RESET_SUBTRACT, 1'b0, 0),
               tree_profile_hi(low, 0, 1'b0, FIRE_JOIN_NONE, 1'b0));
  // A soma at the low rail joining a child's negative voltage, threshold -2^23
  tree_profile(0, 0, 12, range_profile_lo(0, 0, 0, 0, RESET_NONE, 1'b0, 0),
               tree_profile_hi(low, 0, 1'b1, FIRE_JOIN_NONE, 1'b0));
  // Somas one below a threshold at the high rail, forced in subtract and zero mode
  tree_profile(0, 0, 13, range_profile_lo(0, 0, 0, 0, RESET_SUBTRACT, 1'b1, 5),
               tree_profile_hi(high, 0, 1'b0, FIRE_JOIN_OR, 1'b0));
  tree_profile(0, 0, 14, range_profile_lo(0, 0, 0, 0, RESET_ZERO, 1'b0, 0),
               tree_profile_hi(high, 0, 1'b0, FIRE_JOIN_OR, 1'b0));

  // Lanes 0 to 3: a child and a soma each, the somas at rest, at the low rail and at the high rail
  somas = '{2, 3, 4, 5, 6, 7, 8, 9};
  foreach (somas[i]) begin
    int lane = i % 4;
    int position = 2 * (i / 4);
    int start = somas[i] == 6 ? high : somas[i] >= 4 && somas[i] <= 7 ? low : 0;
    tree_neuron(0, 0, lane + LANES * position, tree_state(somas[i] == 9 ? 0 : 1, 0, 1'b1, 0, 0));
    tree_neuron(0, 0, lane + LANES * (position + 1), tree_state(somas[i], 1, 1'b0, start, 0));
  end
  tree_neuron(0, 0, 4, tree_state(10, 0, 1'b0, low, -10));
  tree_neuron(0, 0, 5, tree_state(11, 0, 1'b0, low, -10));
  tree_neuron(0, 0, 6, tree_state(0, 0, 1'b1, low + 5, -200_000));
  tree_neuron(0, 0, 14, tree_state(12, 1, 1'b0, low, -10));
  tree_neuron(0, 0, 7, tree_state(1, 0, 1'b1, 0, 0));
  tree_neuron(0, 0, 15, tree_state(13, 1, 1'b0, high - 1, 0));
  tree_neuron(0, 0, 12, tree_state(1, 0, 1'b1, 0, 0));
  tree_neuron(0, 0, 20, tree_state(14, 1, 1'b0, high - 1, 0));

  for (int step = 0; step < 4; step++) begin
    range_run(1, 1, 0);
    tree_check_neurons(0, 0, 0, 32);
  end
  range_expect(0, 0, WIN_STATE + 8, 64'hFFFF_FF00_0000, 0, "subtract soma at rest left at 0 by forced spikes");
  range_expect(0, 0, WIN_STATE + 9, 64'hFFFF_FF00_0000, 0, "zero soma at rest kept at 0");
  range_expect(0, 0, WIN_STATE + 10, 64'hFFFF_FF00_0000, longint'(low) << 24, "subtract soma held at the low rail");
  range_expect(0, 0, WIN_STATE + 11, 64'hFFFF_FF00_0000, longint'(low) << 24, "zero soma held at the low rail");
  range_expect(0, 0, WIN_STATE + 4, 64'hFFFF_FF00_0000, longint'(low) << 24,
               "point neuron at the low rail with threshold -2^23");
  range_expect(0, 0, WIN_STATE + 15, 64'hFFFF_FF00_0000, longint'(high - 1) << 24,
               "subtract soma held one below the high rail");
  range_expect(0, 0, WIN_STATE + 20, 64'hFFFF_FF00_0000, 0, "zero soma forced from one below the high rail");
endfunction

// Learn from root: a dendrite that never fires, its soma firing through the voltage join
// Lane 0 has the flag on the dendrite's profile and lane 1 the same tree without it. Axon 1 reaches
// both dendrites, whose weights sit in word 50 at bits 17:10 and 35:28. Lane 2 holds a flagged
// compartment that pushes with no parent, which the reverse pass gives its own word (one error a step).
function automatic void tree_test_learn_from_root();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  int route = range_unicast(0, 0, 1'b0);
  chw_group_desc_t group = range_desc(2, 8, 0, 1'b0, 1, 0);
  if (!LEARNING) range_refuse("learn from root needs the learning build");
  enabled[0][0] = 1'b1;
  range_tiles(enabled);

  range_word(0, 0, WIN_CORE_REG + CREG_LEARN_CONFIG, {36'd0, 4'd4, 8'd128, 8'd64, 8'd64});
  tree_profile(0, 0, 1, range_profile_lo(4095, 0, 0, 0, RESET_ZERO, 1'b0, 0),
               tree_profile_hi(RANGE_RAIL_HIGH, 0, 1'b0, FIRE_JOIN_NONE, 1'b1));
  tree_profile(0, 0, 2, range_profile_lo(4095, 0, 0, 0, RESET_ZERO, 1'b0, 0),
               tree_profile_hi(RANGE_RAIL_HIGH, 0, 1'b0, FIRE_JOIN_NONE, 1'b0));
  tree_profile(0, 0, 3, range_profile_lo(4095, 2048, 0, 0, RESET_ZERO, 1'b0, 0),
               tree_profile_hi(300, 0, 1'b1, FIRE_JOIN_NONE, 1'b0));
  tree_neuron(0, 0, 0, tree_state(1, 0, 1'b1, 0, 0));
  tree_neuron(0, 0, 8, tree_state(3, 1, 1'b0, 0, 0));
  tree_neuron(0, 0, 1, tree_state(2, 0, 1'b1, 0, 0));
  tree_neuron(0, 0, 9, tree_state(3, 1, 1'b0, 0, 0));
  tree_neuron(0, 0, 2, tree_state(1, 0, 1'b1, 0, 0));

  // The sweep walks every axon entry, so all are written
  for (int axon = 0; axon < AXONS; axon++) range_word(0, 0, WIN_AXON_IN + axon, 0);
  range_cursor = 64 * 50;
  range_axon(0, 0, 1, 1'b1, 1, range_cursor, group);
  range_entry(0, 0, group, 0, 0, 200);
  range_entry(0, 0, group, 1, 0, 200);
  range_register(REG_LEARN_EPOCH, 3);
  range_register(REG_LEARN_REWARD, 100);
  for (int step = 0; step < 6; step++) range_input(step, range_beat(route, 1, 1, 256));
  for (int epoch = 0; epoch < 2; epoch++) begin
    range_run(3, 3, 0);
    range_check_memory(0, 0, WIN_SYNAPSE + 50, 1, "synapse word of both dendrites");
    range_check_memory(0, 0, WIN_POST_TRACE, 16, "post traces");
    range_check_memory(0, 0, WIN_PRE_TRACE, 4, "pre traces");
    tree_check_neurons(0, 0, 0, 16);
  end
  range_expect(0, 0, WIN_SYNAPSE + 50, 64'h3_FC00, 64'(200) << 10, "the flagged dendrite's weight moves", 1'b1);
  range_expect(0, 0, WIN_SYNAPSE + 50, 64'hF_F000_0000, 64'(200) << 28, "the other dendrite's weight stays");
endfunction

// Every neuron of every core in a tree, for the update figure
// Each lane holds the complete ternary tree of 121 compartments, which needs all nine stack entries,
// and a tree of seven. Sixteen lists a core spread host spikes over every compartment.
function automatic void tree_test_figure();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b1};
  int tail[7] = '{0, 0, 2, 0, 1, 0, 3};
  int pops[$];
  bit pushes[$];
  tree_draw_state = 32'(seed) ^ 32'hF16_0BE5;
  range_tiles(enabled);

  // Post-order of the ternary tree, built level by level: each level is three copies of the one below
  // and its own root
  pops = '{0};
  for (int level = 1; level < 5; level++) begin
    int below[$] = pops;
    pops = {below, below, below};
    pops.push_back(3);
  end
  foreach (tail[i]) pops.push_back(tail[i]);
  foreach (pops[k]) pushes.push_back(k != 120 && k != 127);

  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      int route = range_unicast(x, y, 1'b0);
      tree_profile(x, y, 1, range_profile_lo(2048, 1024, 50, 1, RESET_ZERO, 1'b0, 0),
                   tree_profile_hi(800, 0, 1'b0, FIRE_JOIN_NONE, 1'b0));
      tree_profile(x, y, 2, range_profile_lo(2048, 2048, 0, 0, RESET_SUBTRACT, 1'b1, 2),
                   tree_profile_hi(1500, 2, 1'b1, FIRE_JOIN_OR, 1'b0));
      tree_profile(x, y, 3, range_profile_lo(1024, 512, 0, 0, RESET_ZERO, 1'b1, 4),
                   tree_profile_hi(3000, 1, 1'b1, FIRE_JOIN_AND, 1'b0));
      for (int n = 0; n < NEURONS; n++) begin
        int k = n / LANES;
        int profile = pops[k] == 0 ? 1 : pushes[k] ? 2 : 3;
        tree_neuron(x, y, n, tree_state(profile, pops[k], pushes[k], 0, 0));
      end
      for (int axon = 0; axon < 16; axon++) begin
        int targets[$];
        int weights[$];
        for (int n = axon; n < NEURONS; n += 16) begin
          targets.push_back(n);
          weights.push_back(tree_draw(-40, 127));
        end
        range_cursor = 64 * (1000 + 32 * axon);
        tree_list(x, y, axon, targets, weights, 3);
      end
      for (int step = 0; step < 4; step++) begin
        for (int axon = 0; axon < 16; axon++) begin
          if (tree_draw(0, 99) < 60) range_input(step, range_beat(route, 1, axon, 256));
        end
      end
    end
  end

  for (int step = 0; step < 4; step++) begin
    range_run(1, 1, 1);
    range_push(RANGE_UPDATE_FIGURE, 0, 0, 0, step == 3, 0, 0, "top_tree_update_cycles");
  end
  tree_expect_no_errors(enabled);
endfunction

initial begin : tree_tests
  string names[] = '{"tree_joins", "tree_errors", "tree_or_rails", "tree_learn_from_root", "tree_figure"};
  bit mine = 1'b0;
  wait (scenario_go);
  foreach (names[i]) mine |= scenario == names[i];
  if (mine) begin
    scenario_takers++;

    // The range file looks for its own script at scenario_go, so this one is built a cycle later
    @(posedge clk_host);
    case (scenario)
      "tree_joins": tree_test_joins();
      "tree_errors": tree_test_errors();
      "tree_or_rails": tree_test_or_rails();
      "tree_learn_from_root": tree_test_learn_from_root();
      default: tree_test_figure();
    endcase
    range_play();
    if (fired == 0) report_error("no neuron fired, so the test checked little");
    scenario_done = 1'b1;
  end
end

import "DPI-C" function int gen_comp_errors(
  input int tile_x,
  input int tile_y
);

// Random tree networks name the compartment errors they aim at, +comp_errors=none or some. The array's
// counters are compared with the model after every run. Here the model's count of the last step is
// held to the generator's own walk of each core's stacks, and the totals to the aim.
function automatic void check_comp_error_aim();
  string aim;
  longint total = 0;
  if (!$value$plusargs("comp_errors=%s", aim)) return;
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      longint step_errors;
      longint value;
      if (model_read(x, y, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS, value) != MGMT_OK) continue;
      total += value[31:0];
      void'(model_read(x, y, WIN_CORE_REG + CREG_STEP_COMP_ERRORS, step_errors));
      if (step_errors[31:0] != gen_comp_errors(x, y))
        report_error($sformatf("(%0d,%0d): %0d compartment errors in the model's last step, %0d by the generator",
                               x, y, step_errors[31:0], gen_comp_errors(x, y)));
    end
  end
  $display("%s: %0d compartment errors in the model's totals", test_name, total);
  if (aim == "none" && total != 0)
    report_error($sformatf("trees that keep the rule made %0d compartment errors", total));
  if (aim == "some" && total == 0) report_error("the rule-breaking trees made no compartment error");
endfunction
