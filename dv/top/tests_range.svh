// Range sweeps and corner cases at the top level

import "DPI-C" function void model_array_reset();
import "DPI-C" function int gen_write_count();
import "DPI-C" function void model_core_reset_input(
  input int tile_x,
  input int tile_y,
  input int asserted
);

// Directed networks
// A directed test enables the tiles it uses and puts all their neurons in the quiet profile 0. It then
// writes only the lists, states, profiles and targets it needs. Every write also goes to the model, so
// a word the test forgot makes the model refuse the step instead of passing unnoticed.
//
// A test is a script: its function queues actions, and range_play runs them. Verilator inlines every
// call of a task that waits, so a test that called the AXI tasks directly would compile to megabytes
// of C++; here each waiting task has one call site.

typedef enum int {
  RANGE_WRITE,
  RANGE_CHECK,
  RANGE_RUN,
  RANGE_EXPECT,
  RANGE_ENABLE,
  RANGE_CORE_RESET,
  RANGE_STEP_IS,
  RANGE_OUTPUTS,
  RANGE_REGISTER,
  RANGE_UPDATE_FIGURE,
  RANGE_MEMORY_CHECK
} range_action_e;

range_action_e range_kinds[$];
int range_xs[$];
int range_ys[$];
int range_words[$];
int range_counts[$];
longint range_datas[$];
longint range_masks[$];
string range_whats[$];

function automatic void range_push(input range_action_e kind, input int x, input int y, input int word,
                                   input int count, input longint data, input longint mask,
                                   input string what);
  range_kinds.push_back(kind);
  range_xs.push_back(x);
  range_ys.push_back(y);
  range_words.push_back(word);
  range_counts.push_back(count);
  range_datas.push_back(data);
  range_masks.push_back(mask);
  range_whats.push_back(what);
endfunction

// A directed test that cannot be built as written stops here
function automatic void range_refuse(input string reason);
  $display("FAIL %s: %s", test_name, reason);
  $fatal(1, "%s failed", test_name);
endfunction

localparam int RANGE_RAIL_HIGH = 24'h7F_FFFF;
localparam int RANGE_RAIL_LOW = -24'h80_0000;

function automatic longint range_state(input int profile, input int refractory, input int voltage,
                                       input int current);
  chw_neuron_state_t state;
  state            = '0;
  state.profile    = PROFILE_W'(profile);
  state.refractory = REFRACT_W'(refractory);
  state.voltage    = STATE_W'(voltage);
  state.current    = STATE_W'(current);
  return 64'(state);
endfunction

function automatic longint range_profile_lo(input int decay_current, input int decay_voltage,
                                            input int bias, input int refractory_period,
                                            input chw_reset_mode_e reset_mode, input bit graded,
                                            input int shift);
  chw_profile_lo_t lo;
  lo.decay_current     = DECAY_W'(decay_current);
  lo.decay_voltage     = DECAY_W'(decay_voltage);
  lo.bias              = STATE_W'(bias);
  lo.refractory_period = REFRACT_W'(refractory_period);
  lo.reset_mode        = reset_mode;
  lo.graded            = graded;
  lo.payload_shift     = SHIFT_W'(shift);
  return 64'(lo);
endfunction

function automatic void range_word(input int x, input int y, input int word, input longint value);
  range_push(RANGE_WRITE, x, y, word, 1, value, 0, "");
endfunction

function automatic void range_profile(input int x, input int y, input int profile, input longint lo,
                                      input int threshold);
  range_word(x, y, WIN_PROFILE + 2 * profile, lo);
  range_word(x, y, WIN_PROFILE + 2 * profile + 1, longint'(threshold) & 64'hFF_FFFF);
endfunction

// Enables the listed tiles and quiets their neurons; the others stay disabled
function automatic void range_enable(input bit enabled[MESH_X][MESH_Y]);
  longint mask = 0;
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) mask[y*MESH_X+x] = enabled[x][y];
  end
  range_push(RANGE_ENABLE, 0, 0, 0, 0, mask, 0, "");
endfunction

function automatic void range_tiles(input bit enabled[MESH_X][MESH_Y]);
  inputs_from_generator = 1'b0;
  range_enable(enabled);
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      if (!enabled[x][y]) continue;
      range_profile(x, y, 0, range_profile_lo(0, 0, 0, 0, RESET_ZERO, 1'b0, 0), RANGE_RAIL_HIGH);
      for (int n = 0; n < NEURONS; n++) range_word(x, y, WIN_STATE + n, range_state(0, 0, 0, 0));
    end
  end
endfunction

// Synapse lists, built bit by bit into an image of each tile's memory and written at the end
longint range_syn[int];
int range_cursor;

function automatic void range_put_bits(input int x, input int y, input int bit_addr, input longint value,
                              input int width);
  for (int i = 0; i < width; i++) begin
    int position = (bit_addr + i) % (SYN_WORDS * 64);
    int key = (y * MESH_X + x) * SYN_WORDS + position / 64;
    if (!range_syn.exists(key)) range_syn[key] = 0;
    range_syn[key][position%64] = value[i];
  end
endfunction

function automatic chw_group_desc_t range_desc(input int count, input int weight_w,
                                               input int delay_code, input bit is_signed,
                                               input int exponent, input int base_delay);
  chw_group_desc_t desc;
  desc.count       = GROUP_ENTRIES_W'(count);
  desc.weight_w_m1 = WIDTH_CODE_W'(weight_w - 1);
  desc.delay_w     = WIDTH_CODE_W'(delay_code);
  desc.is_signed   = is_signed;
  desc.exponent    = EXP_W'(exponent);
  desc.base_delay  = DELAY_MAX_W'(base_delay);
  return desc;
endfunction

// Appends one entry of the group desc at the cursor
function automatic void range_entry(input int x, input int y, input chw_group_desc_t desc, input int target,
                           input int delay_field, input int weight_field);
  int delay_w = desc.delay_w > 4 ? 4 : int'(desc.delay_w);
  int weight_w = int'(desc.weight_w_m1) + 1;
  longint value = longint'(target) & 64'h3FF;
  value |= (longint'(delay_field) & ((64'd1 << delay_w) - 1)) << 10;
  value |= (longint'(weight_field) & ((64'd1 << weight_w) - 1)) << (10 + delay_w);
  range_put_bits(x, y, range_cursor, value, 10 + delay_w + weight_w);
  range_cursor += 10 + delay_w + weight_w;
endfunction

function automatic void range_stream_desc(input int x, input int y, input chw_group_desc_t desc);
  range_put_bits(x, y, range_cursor, 64'(desc), GROUP_DESC_W);
  range_cursor += GROUP_DESC_W;
endfunction

function automatic void range_axon(input int x, input int y, input int axon, input bit valid,
                          input int groups, input int start, input chw_group_desc_t desc);
  chw_axon_entry_t entry;
  entry        = '0;
  entry.valid  = valid;
  entry.groups = GROUP_COUNT_W'(groups);
  entry.start  = SYN_BIT_ADDR_W'(start);
  entry.desc   = desc;
  range_word(x, y, WIN_AXON_IN + axon, 64'(entry));
endfunction

function automatic void range_syn_flush();
  foreach (range_syn[key]) begin
    int tile = key / SYN_WORDS;
    range_word(tile % MESH_X, tile / MESH_X, key % SYN_WORDS, range_syn[key]);
  end
  range_syn.delete();
endfunction

// Output targets and multicast tables
function automatic chw_target_t range_target(input int dcount, input bit unicast, input int dest,
                                             input int axon);
  chw_target_t target;
  target.dcount  = DCOUNT_W'(dcount);
  target.unicast = unicast;
  target.dest    = GROUP_W'(dest);
  target.axon    = AXON_W'(axon);
  return target;
endfunction

function automatic int range_unicast(input int x, input int y, input bit host);
  chw_dest_t dest;
  dest.spare = 1'b0;
  dest.host  = host;
  dest.y     = COORD_W'(y);
  dest.x     = COORD_W'(x);
  return int'(dest);
endfunction

function automatic void range_targets(input int x, input int y, input int neuron,
                             input chw_target_t targets[TARGETS]);
  range_word(x, y, WIN_AXON_OUT + 2 * neuron, {32'(targets[1]), 32'(targets[0])});
  range_word(x, y, WIN_AXON_OUT + 2 * neuron + 1, {32'(targets[3]), 32'(targets[2])});
endfunction

longint range_mcast_rows[int];

function automatic void range_mcast(input int x, input int y, input int group, input chw_port_mask_t mask);
  int key = (y * MESH_X + x) * MCAST_ROWS + group / 8;
  chw_mcast_entry_t entry;
  entry.valid = 1'b1;
  entry.mask  = mask;
  if (!range_mcast_rows.exists(key)) range_mcast_rows[key] = 0;
  range_mcast_rows[key][6*(group%8)+:6] = 6'(entry);
  range_word(x, y, WIN_MCAST + group / 8, range_mcast_rows[key]);
endfunction

function automatic chw_port_mask_t range_ports(input bit local_port, input bit north, input bit east,
                                               input bit south, input bit west);
  return {west, south, east, north, local_port};
endfunction

// Input beats
function automatic longint range_beat(input int route, input int dcount, input int axon,
                                      input int payload);
  chw_in_beat_t beat;
  beat         = '0;
  beat.kind    = BEAT_SPIKE;
  beat.dcount  = DCOUNT_W'(dcount);
  beat.route   = 11'(route);
  beat.axon    = AXON_W'(axon);
  beat.payload = PAYLOAD_W'(payload);
  return 64'(beat);
endfunction

function automatic int range_group_route(input int group);
  return (1 << GROUP_W) | group;
endfunction

// Script actions
function automatic void range_input(input int step_index, input longint beat);
  directed_beats.push_back(beat);
  directed_step_of_beat.push_back(step_index);
endfunction

// Steps in runs of per_run, dumping every neuron state after every dump_every runs (0: never)
function automatic void range_run(input int count, input int per_run, input int dump_every);
  range_syn_flush();
  range_push(RANGE_RUN, per_run, dump_every, 0, count, 0, 0, "");
endfunction

function automatic void range_check(input int x, input int y, input int word, input int count,
                                    input string what);
  range_push(RANGE_CHECK, x, y, word, count, 0, 0, what);
endfunction

// The same for memory words, read through the backdoor where it serves the core
function automatic void range_check_memory(input int x, input int y, input int word, input int count,
                                           input string what);
  range_push(RANGE_MEMORY_CHECK, x, y, word, count, 0, 0, what);
endfunction

function automatic void range_check_neurons(input int x, input int y, input int first, input int count);
  range_check(x, y, WIN_STATE + first, count, "neuron state");
  range_check(x, y, WIN_ACC + 4 * first, 4 * count, "accumulators");
endfunction

// A word of the model that the test needs at a given value, or away from it with differs set, so the
// stimulus provably reached it
function automatic void range_expect(input int x, input int y, input int word, input longint mask,
                                     input longint value, input string what, input bit differs = 1'b0);
  range_push(RANGE_EXPECT, x, y, word, int'(differs), value, mask, what);
endfunction

// A global register written to the array and to the model
function automatic void range_register(input logic [11:0] offset, input longint value);
  range_push(RANGE_REGISTER, 0, 0, int'(offset), 0, value, 0, "");
endfunction

function automatic void range_core_reset(input int x, input int y, input bit asserted);
  range_push(RANGE_CORE_RESET, x, y, 0, int'(asserted), 0, 0, "");
endfunction

function automatic void range_step_is(input int step);
  range_push(RANGE_STEP_IS, 0, 0, 0, 0, step, 0, "");
endfunction

// The player
bit range_started = 1'b0;
longint range_worst_update = 0;

task automatic range_play();
  int index = 0;
  while (index < range_kinds.size()) begin
    case (range_kinds[index])
      RANGE_WRITE: begin
        int list_x[$];
        int list_y[$];
        int list_word[$];
        longint list_data[$];
        while (index < range_kinds.size() && range_kinds[index] == RANGE_WRITE) begin
          list_x.push_back(range_xs[index]);
          list_y.push_back(range_ys[index]);
          list_word.push_back(range_words[index]);
          list_data.push_back(range_datas[index]);
          index++;
        end
        write_list(list_x, list_y, list_word, list_data);
        continue;
      end
      RANGE_CHECK: begin
        tile_check(range_xs[index], range_ys[index], range_words[index], range_counts[index],
                   range_whats[index]);
      end
      RANGE_RUN: begin
        if (!range_started) begin
          commit_configuration();
          start_array();
          range_started = 1'b1;
        end
        run_steps(range_counts[index], range_xs[index], range_ys[index]);
      end
      RANGE_EXPECT: begin
        longint data;
        int status = model_read(range_xs[index], range_ys[index], range_words[index], data);
        bit same = (data & range_masks[index]) == (range_datas[index] & range_masks[index]);
        if (status != MGMT_OK || same == (range_counts[index] != 0))
          fail($sformatf("the stimulus misses its aim: %s (model word %h is %h, status %0d)",
                         range_whats[index], range_words[index], data, status));
      end
      RANGE_MEMORY_CHECK: begin
        if (backdoor != 0) backdoor_fetch();
        queue_memory_check(range_xs[index], range_ys[index], range_words[index], range_counts[index],
                           range_whats[index]);
        run_segments();
      end
      RANGE_REGISTER: begin
        reg_write(12'(range_words[index]), range_datas[index]);
        model_reg_write(range_words[index], range_datas[index]);
      end
      RANGE_UPDATE_FIGURE: begin
        // Update cycles of every core in the last step, and at the end the worst of them as the figure
        for (int y = 0; y < MESH_Y; y++) begin
          for (int x = 0; x < MESH_X; x++) begin
            longint data[$];
            logic [1:0] resp[$];
            axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT + chw_pkg::CCNT_UPDATE_CYCLES), 1, data,
                     resp);
            if (resp[0] != AXI_RESP_OKAY || data[0] == 0)
              report_error($sformatf("update cycles of (%0d,%0d) answer %0d with %0d", x, y, resp[0], data[0]));
            else if (data[0] > range_worst_update) range_worst_update = data[0];
          end
        end
        if (range_counts[index] != 0) begin
          $display("FIGURE %s %0d cycles target <= 140%s", range_whats[index], range_worst_update,
                   range_worst_update <= 140 ? "" : " MISS");
          if (range_worst_update > 140) report_error($sformatf("update takes %0d cycles", range_worst_update));
        end
      end
      RANGE_ENABLE: begin
        bit enabled[MESH_X][MESH_Y];
        for (int y = 0; y < MESH_Y; y++) begin
          for (int x = 0; x < MESH_X; x++) enabled[x][y] = range_datas[index][y*MESH_X+x];
        end
        enable_cores(enabled);
      end
      RANGE_CORE_RESET: begin
        // The reset input changes while the core's clock is low, away from its edges
        int core = range_ys[index] * MESH_X + range_xs[index];
        while (clk_core[core]) #0.01;
        rst_core_n[core] = range_counts[index] == 0;
        model_core_reset_input(range_xs[index], range_ys[index], range_counts[index]);
        repeat (20) @(posedge clk_host);
      end
      RANGE_OUTPUTS: begin
        if (model_output_count(int'(range_datas[index])) != range_counts[index])
          fail($sformatf("the stimulus misses its aim: %s", range_whats[index]));
      end
      default: begin
        longint value;
        reg_read(REG_STEP, value);
        if (value != range_datas[index])
          report_error($sformatf("REG_STEP is %0d, the test ran %0d steps", value, range_datas[index]));
      end
    endcase
    index++;
  end
endtask

// Spikes to an axon with an empty list and to an invalid axon entry
function automatic void range_test_axon_empty();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  chw_group_desc_t garbage = chw_group_desc_t'(25'h0ABCDEF);
  chw_group_desc_t empty = range_desc(0, 4, 1, 1'b0, 0, 0);
  chw_group_desc_t single = range_desc(1, 4, 0, 1'b0, 0, 0);
  chw_group_desc_t wide = range_desc(2, 8, 0, 1'b0, 7, 0);
  chw_target_t none[TARGETS] = '{default: '0};
  int route = range_unicast(1, 0, 1'b0);
  enabled[1][0] = 1'b1;
  range_tiles(enabled);

  // Valid with no groups, invalid with groups, one group of count 0, and a control list
  range_axon(1, 0, 10, 1'b1, 0, 12345, garbage);
  range_axon(1, 0, 11, 1'b0, 3, 500, garbage);
  range_axon(1, 0, 12, 1'b1, 1, 2000, empty);
  range_cursor = 3000;
  range_axon(1, 0, 13, 1'b1, 2, range_cursor, empty);
  range_stream_desc(1, 0, single);
  range_entry(1, 0, single, 5, 0, 7);
  range_cursor = 4000;
  range_axon(1, 0, 14, 1'b1, 1, range_cursor, wide);
  range_entry(1, 0, wide, 6, 0, 200);
  range_entry(1, 0, wide, 7, 0, 200);
  range_profile(1, 0, 1, range_profile_lo(0, 0, 0, 0, RESET_ZERO, 1'b0, 0), 10_000);
  range_word(1, 0, WIN_STATE + 6, range_state(1, 0, 0, 0));
  range_targets(1, 0, 6, none);

  for (int step = 0; step < 2; step++) begin
    for (int axon = 10; axon <= 14; axon++) range_input(step, range_beat(route, 1, axon, step == 0 ? 256 : 100));
  end
  range_run(3, 1, 3);
  range_expect(1, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + CCNT_SYN_EVENTS, 64'hFFFF_FFFF, 6,
                     "6 synapse events, all from axons 13 and 14");
  range_expect(1, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + CCNT_SPIKES_IN, 64'hFFFF_FFFF, 10,
                     "10 spikes integrated");
  range_check(1, 0, WIN_CORE_REG + CREG_TOTAL_COUNT, CORE_COUNTERS, "total counters");
  range_check_neurons(1, 0, 0, 16);
  range_check(1, 0, WIN_INBOX + 8, 8, "inbox");
  range_check(1, 0, WIN_INBOX + AXONS + 8, 8, "inbox");
endfunction

// Multicast trees through the source's own local port, to the host port and from the host
function automatic void range_test_multicast();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b1};
  chw_group_desc_t one = range_desc(1, 4, 0, 1'b0, 0, 0);
  chw_target_t targets[TARGETS];
  if (MESH_X != 2 || MESH_Y != 2) range_refuse("the multicast test is written for a 2x2 mesh");
  range_tiles(enabled);

  // Group 1 from (1,1) to itself, (0,1) and (1,0)
  range_mcast(1, 1, 1, range_ports(1, 0, 0, 1, 1));
  range_mcast(0, 1, 1, range_ports(1, 0, 0, 0, 0));
  range_mcast(1, 0, 1, range_ports(1, 0, 0, 0, 0));
  // Group 2 from (1,0) to itself, (0,0), (0,1) and the host port
  range_mcast(1, 0, 2, range_ports(1, 0, 0, 0, 1));
  range_mcast(0, 0, 2, range_ports(1, 1, 0, 0, 1));
  range_mcast(0, 1, 2, range_ports(1, 0, 0, 0, 0));
  // Group 3 from the host to every core
  range_mcast(0, 0, 3, range_ports(1, 1, 1, 0, 0));
  range_mcast(1, 0, 3, range_ports(1, 1, 0, 0, 0));
  range_mcast(1, 1, 3, range_ports(1, 0, 0, 0, 0));
  range_mcast(0, 1, 3, range_ports(1, 0, 0, 0, 0));
  // Group 4 from (0,1) to its own core only
  range_mcast(0, 1, 4, range_ports(1, 0, 0, 0, 0));

  // Sources fire every step
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      range_profile(x, y, 1, range_profile_lo(0, 0, 1000, 0, RESET_ZERO, 1'b0, 0), 500);
    end
  end
  targets = '{default: '0};
  targets[0] = range_target(3, 1'b0, 1, 7);
  targets[2] = range_target(1, 1'b1, range_unicast(0, 0, 1'b1), 99);
  range_targets(1, 1, 1, targets);
  range_word(1, 1, WIN_STATE + 1, range_state(1, 0, 0, 0));
  targets = '{default: '0};
  targets[3] = range_target(4, 1'b0, 2, 8);
  range_targets(1, 0, 2, targets);
  range_word(1, 0, WIN_STATE + 2, range_state(1, 0, 0, 0));
  targets = '{default: '0};
  targets[1] = range_target(1, 1'b0, 4, 9);
  range_targets(0, 1, 3, targets);
  range_word(0, 1, WIN_STATE + 3, range_state(1, 0, 0, 0));

  // Every receiving axon adds to its own neuron
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      for (int axon = 7; axon <= 10; axon++) begin
        range_cursor = 64 * (100 + axon);
        range_axon(x, y, axon, 1'b1, 1, range_cursor, one);
        range_entry(x, y, one, 20 + axon, 0, axon);
      end
    end
  end

  for (int step = 0; step < 3; step++) range_input(step, range_beat(range_group_route(3), 4, 10, 128));
  range_run(3, 1, 3);
  range_expect(1, 1, WIN_STATE + 27, 64'hFF_FFFF, 2 * 7 * 256 / 256, "own-port delivery at (1,1)");
  range_expect(0, 1, WIN_STATE + 29, 64'hFF_FFFF, 2 * 9, "own-port delivery at (0,1)");
  range_push(RANGE_OUTPUTS, 0, 0, 0, 2, 2, 0, "two spikes to the host port in step 2");
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) range_check_neurons(x, y, 24, 8);
  end
endfunction

// Delay 15 and delay 0 landing in one slot
function automatic void range_test_delay_slot();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  chw_group_desc_t late = range_desc(3, 8, 0, 1'b0, 7, 15);
  chw_group_desc_t late_field = range_desc(1, 8, 2, 1'b0, 0, 12);
  chw_group_desc_t clamped = range_desc(1, 8, 6, 1'b0, 0, 15);
  chw_group_desc_t now = range_desc(3, 8, 0, 1'b0, 7, 0);
  chw_group_desc_t now_small = range_desc(2, 8, 0, 1'b0, 0, 0);
  chw_group_desc_t negative = range_desc(2, 8, 0, 1'b1, 7, 15);
  chw_group_desc_t negative_now = range_desc(1, 8, 0, 1'b1, 7, 0);
  int route = range_unicast(0, 0, 1'b0);
  enabled[0][0] = 1'b1;
  range_tiles(enabled);

  // Axon 1: delay 15 by base, by base plus field and clamped from 18; weights times 128 at exponent 7
  range_cursor = 64 * 40 + 7;
  range_axon(0, 0, 1, 1'b1, 4, range_cursor, late);
  range_entry(0, 0, late, 3, 0, 100);
  range_entry(0, 0, late, 4, 0, 200);
  range_entry(0, 0, late, 8, 0, 1);
  range_stream_desc(0, 0, late_field);
  range_entry(0, 0, late_field, 5, 3, 11);
  range_stream_desc(0, 0, clamped);
  range_entry(0, 0, clamped, 6, 3, 13);
  range_stream_desc(0, 0, negative);
  range_entry(0, 0, negative, 7, 0, -128);
  range_entry(0, 0, negative, 7, 0, -128);

  // Axon 2: delay 0 into the same neurons, fifteen steps later
  range_cursor = 64 * 80 + 50;
  range_axon(0, 0, 2, 1'b1, 3, range_cursor, now);
  range_entry(0, 0, now, 3, 0, 50);
  range_entry(0, 0, now, 4, 0, 100);
  range_entry(0, 0, now, 8, 0, 1);
  range_stream_desc(0, 0, now_small);
  range_entry(0, 0, now_small, 5, 0, 17);
  range_entry(0, 0, now_small, 6, 0, 19);
  range_stream_desc(0, 0, negative_now);
  range_entry(0, 0, negative_now, 7, 0, -128);

  // Injected in steps 1 and 16, integrated in steps 2 and 17, both read by update in step 17
  range_input(0, range_beat(route, 1, 1, 256));
  range_input(15, range_beat(route, 1, 2, 256));
  range_run(16, 8, 0);
  range_expect(0, 0, WIN_ACC + 4 * 4, 64'hFFFF_0000, 64'd25600 << 16,
                     "neuron 4 holds its delay-15 event in slot 1");
  range_check_neurons(0, 0, 0, 16);
  range_run(1, 1, 0);
  range_expect(0, 0, WIN_STATE + 4, 64'hFF_FFFF, 32767, "neuron 4 sums both into a saturated slot");
  range_expect(0, 0, WIN_STATE + 7, 64'hFF_FFFF, -32768, "neuron 7 sums both into the low rail");
  range_expect(0, 0, WIN_STATE + 3, 64'hFF_FFFF, 12800 + 6400, "neuron 3 sums both");
  range_check_neurons(0, 0, 0, 16);
endfunction

// Weight width changes inside one word, every format, a list across the end of the memory, payloads
function automatic void range_test_formats();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  chw_group_desc_t first = range_desc(1, 3, 2, 1'b0, 1, 4);
  chw_group_desc_t second = range_desc(2, 8, 0, 1'b1, 0, 0);
  chw_group_desc_t wrap = range_desc(3, 8, 4, 1'b0, 2, 0);
  chw_group_desc_t format;
  int route = range_unicast(0, 0, 1'b0);
  enabled[0][0] = 1'b1;
  range_tiles(enabled);

  // Axon 20: one 3-bit entry, a descriptor and an 8-bit entry, all in word 100
  range_cursor = 64 * 100;
  range_axon(0, 0, 20, 1'b1, 2, range_cursor, first);
  range_entry(0, 0, first, 30, 3, 6);
  range_stream_desc(0, 0, second);
  range_entry(0, 0, second, 31, 0, -128);
  range_entry(0, 0, second, 32, 0, 127);

  // Axon 21: the sixteen weight formats, each exponent and each delay code, crossing a row boundary
  range_cursor = 256 * 50 - 40;
  for (int g = 0; g < 16; g++) begin
    int width = g % 8 + 1;
    bit is_signed = g >= 8;
    format = range_desc(1, width, g % 8, is_signed, g % 8, g / 8);
    if (g == 0) range_axon(0, 0, 21, 1'b1, 16, range_cursor, format);
    else range_stream_desc(0, 0, format);
    range_entry(0, 0, format, 40 + g, -1, is_signed ? 1 << (width - 1) : -1);
  end

  // Axon 22: a list that runs past the end of the memory and wraps to bit 0
  range_cursor = SYN_WORDS * 64 - 30;
  range_axon(0, 0, 22, 1'b1, 1, range_cursor, wrap);
  range_entry(0, 0, wrap, 60, 5, 255);
  range_entry(0, 0, wrap, 61, 15, 1);
  range_entry(0, 0, wrap, 62, 0, 128);

  // Axon 23: every delay 0 to 15 from a 4-bit field
  range_cursor = 64 * 700 + 33;
  format = range_desc(16, 2, 4, 1'b0, 0, 0);
  range_axon(0, 0, 23, 1'b1, 1, range_cursor, format);
  for (int delay = 0; delay < 16; delay++) range_entry(0, 0, format, 70 + delay, delay, 3);

  // Payloads 255, 256 and 1, then 0, above 256 and 511, then collisions in both orders and equal
  range_input(0, range_beat(route, 1, 20, 255));
  range_input(0, range_beat(route, 1, 21, 256));
  range_input(0, range_beat(route, 1, 22, 1));
  range_input(0, range_beat(route, 1, 23, 256));
  range_input(1, range_beat(route, 1, 20, 0));
  range_input(1, range_beat(route, 1, 21, 300));
  range_input(1, range_beat(route, 1, 22, 511));
  range_input(2, range_beat(route, 1, 20, 100));
  range_input(2, range_beat(route, 1, 20, 200));
  range_input(2, range_beat(route, 1, 21, 200));
  range_input(2, range_beat(route, 1, 21, 100));
  range_input(2, range_beat(route, 1, 22, 50));
  range_input(2, range_beat(route, 1, 22, 50));
  range_run(4, 1, 0);
  range_expect(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + CCNT_COLLISIONS, 64'hFFFF_FFFF, 3,
                     "three collisions");
  range_expect(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + CCNT_SYN_EVENTS, 64'hFFFF_FFFF, 3 * 22 + 16,
                     "every entry of the three lists in each of three steps, and the delay list once");
  range_check(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT, CORE_COUNTERS, "total counters");
  range_check_neurons(0, 0, 30, 3);
  range_check_neurons(0, 0, 40, 16);
  range_check_neurons(0, 0, 60, 3);
  range_check_neurons(0, 0, 70, 16);
endfunction

// Binary and graded sources into one axon, with payloads 0, 255 and 256 meeting in collisions
function automatic void range_test_payload_mix();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b1};
  chw_group_desc_t negative = range_desc(1, 8, 0, 1'b1, 0, 0);
  chw_target_t targets[TARGETS];
  if (MESH_X != 2 || MESH_Y != 2) range_refuse("the payload test is written for a 2x2 mesh");
  range_tiles(enabled);

  // Sources that fire every step: binary, graded at exactly the threshold (payload 0), graded far above (255)
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      range_profile(x, y, 1, range_profile_lo(0, 0, 1000, 0, RESET_ZERO, 1'b0, 0), 500);
      range_profile(x, y, 2, range_profile_lo(0, 0, 700, 0, RESET_ZERO, 1'b1, 3), 700);
      range_profile(x, y, 3, range_profile_lo(0, 0, 20_000, 0, RESET_ZERO, 1'b1, 0), 700);
    end
  end
  targets = '{default: '0};
  targets[0] = range_target(1, 1'b1, range_unicast(0, 0, 1'b0), 3);
  range_targets(1, 0, 1, targets);
  range_word(1, 0, WIN_STATE + 1, range_state(1, 0, 0, 0));
  range_targets(0, 1, 2, targets);
  range_word(0, 1, WIN_STATE + 2, range_state(2, 0, 0, 0));
  range_targets(0, 1, 3, targets);
  range_word(0, 1, WIN_STATE + 3, range_state(3, 0, 0, 0));
  targets[0] = range_target(1, 1'b1, range_unicast(0, 0, 1'b0), 4);
  range_targets(1, 1, 2, targets);
  range_word(1, 1, WIN_STATE + 2, range_state(2, 0, 0, 0));
  targets[0] = range_target(1, 1'b1, range_unicast(0, 0, 1'b0), 5);
  range_targets(1, 1, 4, targets);
  range_word(1, 1, WIN_STATE + 4, range_state(2, 0, 0, 0));

  // Each axon of (0,0) subtracts from its own neuron, so the larger payload gives the smaller sum
  for (int axon = 3; axon <= 5; axon++) begin
    range_cursor = 64 * (200 + axon) + axon;
    range_axon(0, 0, axon, 1'b1, 1, range_cursor, negative);
    range_entry(0, 0, negative, 10 + axon, 0, -100);
  end

  // The host adds payload 0 to axon 3 and 255 to axon 4 in every step
  for (int step = 0; step < 3; step++) begin
    range_input(step, range_beat(range_unicast(0, 0, 1'b0), 1, 3, 0));
    range_input(step, range_beat(range_unicast(0, 0, 1'b0), 1, 4, 255));
  end
  range_run(3, 1, 0);
  range_expect(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + CCNT_COLLISIONS, 64'hFFFF_FFFF, 2 * 4,
                     "three collisions on axon 3 and one on axon 4 in each integrated step");
  range_expect(0, 0, WIN_STATE + 13, 64'hFF_FFFF, -200, "binary wins on axon 3");
  range_expect(0, 0, WIN_STATE + 14, 64'hFF_FFFF, 2 * (-100 * 255 / 256), "255 wins on axon 4");
  range_check(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT, CORE_COUNTERS, "total counters");
  range_check_neurons(0, 0, 8, 8);
endfunction

// Current and voltage at both rails, accumulators at both rails, refractory expiry in the same step
function automatic void range_test_saturation();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  chw_group_desc_t high = range_desc(3, 8, 0, 1'b0, 7, 0);
  chw_group_desc_t low = range_desc(3, 8, 0, 1'b1, 7, 0);
  chw_target_t none[TARGETS] = '{default: '0};
  int route = range_unicast(0, 0, 1'b0);
  enabled[0][0] = 1'b1;
  range_tiles(enabled);

  // Profile 2 keeps v at the rail after firing; profile 3 sits at the rails of bias and threshold
  range_profile(0, 0, 2, range_profile_lo(0, 0, 0, 3, RESET_NONE, 1'b0, 0), RANGE_RAIL_HIGH);
  range_profile(0, 0, 3, range_profile_lo(4095, 4095, RANGE_RAIL_LOW, 0, RESET_SUBTRACT, 1'b1, 31),
                RANGE_RAIL_HIGH);
  range_profile(0, 0, 4, range_profile_lo(4095, 0, RANGE_RAIL_HIGH, 1, RESET_ZERO_ALT, 1'b1, 0),
                RANGE_RAIL_LOW);
  range_profile(0, 0, 5, range_profile_lo(0, 0, 1000, 0, RESET_SUBTRACT, 1'b1, 31), 500);

  // Refractory 2 at the start, so the input integrated in step 2 meets the expiry
  range_word(0, 0, WIN_STATE + 100, range_state(2, 2, 24'h7F_FFF0, 24'h7F_FF00));
  range_word(0, 0, WIN_STATE + 101, range_state(2, 2, -24'h7F_FFF0, -24'h7F_FF00));
  range_word(0, 0, WIN_STATE + 102, range_state(2, 0, 24'h60_0000, 24'h40_0000));
  range_word(0, 0, WIN_STATE + 103, range_state(2, 0, -24'h60_0000, -24'h40_0000));
  range_word(0, 0, WIN_STATE + 104, range_state(3, 0, -24'h7F_0000, 24'h10_0000));
  range_word(0, 0, WIN_STATE + 105, range_state(4, 1, 24'h7F_FFFF, -24'h10_0000));
  range_word(0, 0, WIN_STATE + 106, range_state(5, 0, 0, 0));
  for (int n = 100; n <= 106; n++) range_targets(0, 0, n, none);

  // Two events of +32,640 into neuron 100 and three of -16,384 into neuron 101, in one slot
  range_cursor = 64 * 300 + 3;
  range_axon(0, 0, 0, 1'b1, 2, range_cursor, high);
  range_entry(0, 0, high, 100, 0, 255);
  range_entry(0, 0, high, 100, 0, 255);
  range_entry(0, 0, high, 105, 0, 1);
  range_stream_desc(0, 0, low);
  range_entry(0, 0, low, 101, 0, -128);
  range_entry(0, 0, low, 101, 0, -128);
  range_entry(0, 0, low, 101, 0, -128);

  range_input(0, range_beat(route, 1, 0, 256));
  range_run(2, 1, 0);
  range_expect(0, 0, WIN_STATE + 100, 64'hFF_FFFF_FFFF_FFFF, {8'd0, 24'h7F_FFF0, 24'h7F_FFFF},
                     "neuron 100: u at the high rail as its refractory period expires");
  range_expect(0, 0, WIN_STATE + 101, 64'hFF_FFFF_FFFF_FFFF, {8'd0, -24'sh7F_FFF0, 24'h80_0000},
                     "neuron 101: u at the low rail as its refractory period expires");
  range_check_neurons(0, 0, 100, 7);
  range_run(2, 1, 0);
  range_expect(0, 0, WIN_STATE + 101, 64'hFFFF_FF00_0000, {24'h80_0000, 24'h0},
                     "neuron 101: v at the low rail");
  range_expect(0, 0, WIN_STATE + 103, 64'hFFFF_FF00_0000, {24'h80_0000, 24'h0},
                     "neuron 103: v at the low rail");
  range_check_neurons(0, 0, 100, 7);
endfunction

// Reset of one core while the array is stopped: the core leaves the array and comes back after an init
function automatic void range_test_core_reset();
  bit enabled[MESH_X][MESH_Y] = '{default: 1'b0};
  chw_group_desc_t one = range_desc(1, 4, 0, 1'b0, 0, 0);
  chw_target_t targets[TARGETS] = '{default: '0};
  enabled[0][0] = 1'b1;
  enabled[1][0] = 1'b1;
  range_tiles(enabled);

  // Neuron 1 of (1,0) fires every step into axon 5 of (0,0); the host feeds axon 6 of (1,0)
  range_profile(1, 0, 1, range_profile_lo(0, 0, 1000, 0, RESET_ZERO, 1'b0, 0), 500);
  targets[0] = range_target(1, 1'b1, range_unicast(0, 0, 1'b0), 5);
  range_targets(1, 0, 1, targets);
  range_word(1, 0, WIN_STATE + 1, range_state(1, 0, 0, 0));
  range_cursor = 64 * 10;
  range_axon(0, 0, 5, 1'b1, 1, range_cursor, one);
  range_entry(0, 0, one, 2, 0, 3);
  range_cursor = 64 * 20;
  range_axon(1, 0, 6, 1'b1, 1, range_cursor, one);
  range_entry(1, 0, one, 8, 0, 5);
  for (int step = 0; step < 6; step++) range_input(step, range_beat(range_unicast(1, 0, 1'b0), 1, 6, 256));
  range_run(2, 1, 0);

  // Core (1,0) held in reset for a step: it answers SLVERR, TCTL_STATUS bit 32 is set, it counts as
  // done and its spikes are dropped
  range_core_reset(1, 0, 1'b1);
  range_check(1, 0, WIN_TILE_CTRL + TCTL_STATUS, 1, "tile status in reset");
  range_check(1, 0, WIN_CORE_REG + CREG_STATUS, 1, "core status in reset");
  range_run(1, 1, 0);
  range_check(1, 0, WIN_TILE_CTRL, 4, "tile control in reset");

  // Back out of reset: disabled, counters cleared, and after an enable and an init it matches again
  range_core_reset(1, 0, 1'b0);
  range_check(1, 0, WIN_TILE_CTRL, 4, "tile control after reset");
  range_check(1, 0, WIN_CORE_REG + CREG_TOTAL_COUNT, CORE_COUNTERS, "total counters after reset");
  range_enable(enabled);
  range_word(1, 0, WIN_CORE_REG + CREG_COMMAND, 64'd1);
  range_check(1, 0, WIN_CORE_REG + CREG_TOTAL_COUNT, CORE_COUNTERS, "total counters after reset");
  range_check(1, 0, WIN_CORE_REG + CREG_STEP_COUNT, CORE_COUNTERS, "step counters after reset");
  range_run(3, 1, 0);
  range_check_neurons(1, 0, 0, 16);
  range_check_neurons(0, 0, 0, 16);
  range_step_is(6);
endfunction

// One network at several clock ratios and stall patterns: the rasters of every pass must be equal
task automatic range_array_reset();
  longint value;
  reg_write(REG_ARRAY_RESET, 1);
  do reg_read(REG_ARRAY_RESET, value); while (value[0]);
  model_array_reset();
  eos_step = 0;
endtask

task automatic range_ratio_sweep();
  string ratios[$] = '{"1_4", "1_1", "1_2"};
  int stalls[$] = '{0, 40, 10};
  int bursts[$] = '{0, 0, 24};
  longint first_raster[$];
  bit enabled[MESH_X][MESH_Y];
  int list_x[$];
  int list_y[$];
  int list_word[$];
  longint list_data[$];

  configure();
  start_array();
  for (int index = 0; index < gen_write_count(); index++) begin
    int x;
    int y;
    int word;
    longint data;
    gen_get_write(index, x, y, word, data);
    if (word >= WIN_STATE && word < WIN_STATE + NEURONS) begin
      list_x.push_back(x);
      list_y.push_back(y);
      list_word.push_back(word);
      list_data.push_back(data);
    end
  end
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) enabled[x][y] = gen_core_enabled(x, y) != 0;
  end

  foreach (ratios[pass]) begin
    if (pass > 0) begin
      range_array_reset();
      set_ratio(ratios[pass]);
      enable_cores(enabled);
      write_list(list_x, list_y, list_word, list_data);
      commit_configuration();
      start_array();
      done_steps = 0;
    end
    stall_percent = stalls[pass];
    stall_burst   = bursts[pass];
    $display("%s: pass %0d at ratio %s, stalls %0d%%, bursts %0d", test_name, pass, ratios[pass],
             stall_percent, stall_burst);
    captured.delete();
    capture_reads = 1'b1;
    run_steps(steps, steps_per_run, steps / steps_per_run);
    capture_reads = 1'b0;
    if (pass == 0) begin
      first_raster = captured;
    end else begin
      int first_difference = 0;
      while (first_difference < captured.size() && first_difference < first_raster.size() &&
             captured[first_difference] == first_raster[first_difference])
        first_difference++;
      if (first_difference != first_raster.size() || captured.size() != first_raster.size())
        report_error($sformatf("pass %0d raster differs from pass 0 at word %0d of %0d", pass,
                               first_difference, first_raster.size()));
      else $display("%s: pass %0d read the same %0d words as pass 0", test_name, pass, captured.size());
    end
  end
  if (fired == 0) report_error("no neuron fired, so the test checked little");
endtask

initial begin : range_tests
  wait (scenario_go);
  case (scenario)
    "axon_empty": range_test_axon_empty();
    "multicast": range_test_multicast();
    "delay_slot": range_test_delay_slot();
    "formats": range_test_formats();
    "payload_mix": range_test_payload_mix();
    "saturation": range_test_saturation();
    "core_reset": range_test_core_reset();
    default: ;
  endcase
  if (range_kinds.size() != 0 || scenario == "ratio_sweep") begin
    scenario_takers++;
    if (scenario == "ratio_sweep") range_ratio_sweep();
    else range_play();
    scenario_done = 1'b1;
  end
end
