`timescale 1ns / 1ps

// Dendritic tree testbench of the neuron lanes, checked against its own compartment model

module tb_lane_trees #(
    parameter bit LEARNING = 1'b0
);
  import chw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4000000;
  localparam int unsigned UPDATE_TARGET = 140;
  localparam int unsigned STATE_MAX = 8388607;
  localparam int STATE_MIN = -8388608;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Sequencer side
  logic seq_lane_start;
  logic [STEP_W-1:0] seq_lane_step;
  logic lanes_seq_done;
  logic [COUNT_W-1:0] lanes_seq_fired;
  logic [COUNT_W-1:0] lanes_seq_comp_errors;

  // Accumulator side
  logic lanes_acc_read_valid;
  logic [LANE_NEURON_W-1:0] lanes_acc_read_index;
  logic [SLOT_W-1:0] lanes_acc_read_slot;
  logic [LANES-1:0][ACC_W-1:0] acc_lanes_read_value;

  // Emitter side, left idle
  logic lanes_emit_valid;
  logic [LANE_NEURON_W-1:0] lanes_emit_row;
  logic [LANES-1:0] lanes_emit_fired;
  logic lanes_emit_done;
  logic [LANES-1:0][PAYLOAD_W-1:0] lanes_emit_payload_row;

  // Management ports
  typedef enum int {
    PORT_STATE,
    PORT_PROFILE,
    PORT_FIRED,
    PORT_PAYLOAD,
    PORT_POST
  } mgmt_port_e;

  logic [4:0] mgmt_valid;
  logic mgmt_write;
  logic [16:0] mgmt_addr;
  logic [MGMT_DATA_W-1:0] mgmt_wdata;
  logic [4:0] mgmt_ready;
  logic [4:0] mgmt_rvalid;
  logic [4:0][MGMT_DATA_W-1:0] mgmt_rdata;
  logic mgmt_lanes_init;
  logic lanes_mgmt_init_busy;

  // Learning side
  logic [EPOCH_POS_W-1:0] seq_lanes_epoch_pos;
  logic seq_lanes_learn_active;
  logic [EPOCH_W-1:0] seq_lanes_epoch_len;
  chw_trace_t [LANES-1:0] lanes_learn_post_read_data;
  logic learn_lanes_close_start;
  logic lanes_learn_close_done;
  logic learn_lanes_reverse_start;
  logic lanes_learn_reverse_done;
  logic lanes_learn_any_from_root;

  chw_neuron_lanes #(
      .LEARNING(LEARNING)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .seq_lane_start(seq_lane_start),
      .seq_lane_step(seq_lane_step),
      .lanes_seq_done(lanes_seq_done),
      .lanes_seq_fired(lanes_seq_fired),
      .lanes_seq_comp_errors(lanes_seq_comp_errors),
      .lanes_acc_read_valid(lanes_acc_read_valid),
      .lanes_acc_read_index(lanes_acc_read_index),
      .lanes_acc_read_slot(lanes_acc_read_slot),
      .acc_lanes_read_value(acc_lanes_read_value),
      .lanes_emit_valid(lanes_emit_valid),
      .lanes_emit_row(lanes_emit_row),
      .lanes_emit_fired(lanes_emit_fired),
      .lanes_emit_done(lanes_emit_done),
      .emit_lanes_payload_read_en(1'b0),
      .emit_lanes_payload_read_row('0),
      .lanes_emit_payload_row(lanes_emit_payload_row),
      .emit_lanes_busy(1'b0),
      .mgmt_state_valid(mgmt_valid[PORT_STATE]),
      .mgmt_state_write(mgmt_write),
      .mgmt_state_addr(mgmt_addr[$clog2(WIN_STATE_WORDS)-1:0]),
      .mgmt_state_wdata(mgmt_wdata),
      .state_mgmt_ready(mgmt_ready[PORT_STATE]),
      .state_mgmt_rvalid(mgmt_rvalid[PORT_STATE]),
      .state_mgmt_rdata(mgmt_rdata[PORT_STATE]),
      .mgmt_profile_valid(mgmt_valid[PORT_PROFILE]),
      .mgmt_profile_write(mgmt_write),
      .mgmt_profile_addr(mgmt_addr[$clog2(WIN_PROFILE_WORDS)-1:0]),
      .mgmt_profile_wdata(mgmt_wdata),
      .profile_mgmt_ready(mgmt_ready[PORT_PROFILE]),
      .profile_mgmt_rvalid(mgmt_rvalid[PORT_PROFILE]),
      .profile_mgmt_rdata(mgmt_rdata[PORT_PROFILE]),
      .mgmt_fired_valid(mgmt_valid[PORT_FIRED]),
      .mgmt_fired_write(mgmt_write),
      .mgmt_fired_addr(mgmt_addr[$clog2(WIN_FIRED_WORDS)-1:0]),
      .mgmt_fired_wdata(mgmt_wdata),
      .fired_mgmt_ready(mgmt_ready[PORT_FIRED]),
      .fired_mgmt_rvalid(mgmt_rvalid[PORT_FIRED]),
      .fired_mgmt_rdata(mgmt_rdata[PORT_FIRED]),
      .mgmt_payload_valid(mgmt_valid[PORT_PAYLOAD]),
      .mgmt_payload_write(mgmt_write),
      .mgmt_payload_addr(mgmt_addr[$clog2(WIN_FIRED_PAYLOAD_WORDS)-1:0]),
      .mgmt_payload_wdata(mgmt_wdata),
      .payload_mgmt_ready(mgmt_ready[PORT_PAYLOAD]),
      .payload_mgmt_rvalid(mgmt_rvalid[PORT_PAYLOAD]),
      .payload_mgmt_rdata(mgmt_rdata[PORT_PAYLOAD]),
      .mgmt_lanes_init(mgmt_lanes_init),
      .lanes_mgmt_init_busy(lanes_mgmt_init_busy),
      .seq_lanes_epoch_pos(seq_lanes_epoch_pos),
      .seq_lanes_learn_active(seq_lanes_learn_active),
      .seq_lanes_epoch_len(seq_lanes_epoch_len),
      .learn_lanes_post_read_valid('0),
      .learn_lanes_post_read_index('0),
      .lanes_learn_post_read_data(lanes_learn_post_read_data),
      .learn_lanes_close_start(learn_lanes_close_start),
      .mgmt_learn_config('0),
      .lanes_learn_close_done(lanes_learn_close_done),
      .learn_lanes_reverse_start(learn_lanes_reverse_start),
      .lanes_learn_reverse_done(lanes_learn_reverse_done),
      .lanes_learn_any_from_root(lanes_learn_any_from_root),
      .mgmt_post_valid(mgmt_valid[PORT_POST]),
      .mgmt_post_write(mgmt_write),
      .mgmt_post_addr(mgmt_addr[$clog2(WIN_POST_TRACE_WORDS)-1:0]),
      .mgmt_post_wdata(mgmt_wdata),
      .post_mgmt_ready(mgmt_ready[PORT_POST]),
      .post_mgmt_rvalid(mgmt_rvalid[PORT_POST]),
      .post_mgmt_rdata(mgmt_rdata[PORT_POST])
  );

  // Bookkeeping
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;

  task automatic fail_check(string what);
    errors++;
    if (errors <= 40) $display("ERROR %s", what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Model state
  typedef struct {
    int current;
    int voltage;
    int refractory;
    int profile;
    int pop;
    bit push;
  } neuron_t;

  typedef struct {
    int decay_current;
    int decay_voltage;
    int bias;
    int threshold;
    int period;
    int reset_mode;
    int graded;
    int shift;
    int fire_join;
    bit voltage_join;
    int join_shift;
    bit learn_from_root;
  } profile_m_t;

  neuron_t model_state[NEURONS];
  profile_m_t model_profile[PROFILES];
  int model_input[NEURONS][SLOTS];
  bit model_fired[NEURONS];
  int model_payload[NEURONS];
  int model_errors;
  int model_fired_count;
  int model_depth_max;
  int model_post[NEURONS];

  // Cover points
  int cover_join;
  int cover_pop;
  bit cover_push;
  int cover_error;
  int cover_event;

  typedef enum int {
    ERROR_EMPTY_POP,
    ERROR_FULL_PUSH,
    ERROR_LEFTOVER
  } error_kind_e;

  typedef enum int {
    EVENT_REFRACTORY_POP,
    EVENT_AND_BLOCKED,
    EVENT_OR_FORCED_ZERO,
    EVENT_OR_FORCED_SUBTRACT,
    EVENT_OR_FORCED_NONE,
    EVENT_OR_FORCED_GRADED,
    EVENT_OR_FORCED_BINARY,
    EVENT_FORCED_AT_LOW_RAIL,
    EVENT_SUBTRACT_AT_HIGH_RAIL,
    EVENT_FIRE_AT_LOW_RAIL,
    EVENT_JOIN_SATURATES,
    EVENTS
  } tree_event_e;

  covergroup cg_compartment_join;
    join_kind: coverpoint cover_join {
      bins none = {0}; bins and_join = {1}; bins or_join = {2}; bins none_alt = {3};
    }
    pop_count: coverpoint cover_pop {bins count[] = {[0 : 3]};}
    push: coverpoint cover_push {bins off = {0}; bins on = {1};}
    join_pop_push: cross join_kind, pop_count, push;
  endgroup

  covergroup cg_compartment_error;
    kind: coverpoint cover_error {
      bins empty_pop = {ERROR_EMPTY_POP};
      bins full_push = {ERROR_FULL_PUSH};
      bins leftover = {ERROR_LEFTOVER};
    }
  endgroup

  covergroup cg_compartment_event;
    kind: coverpoint cover_event {
      bins refractory_pop = {EVENT_REFRACTORY_POP};
      bins and_blocked = {EVENT_AND_BLOCKED};
      bins or_forced_zero = {EVENT_OR_FORCED_ZERO};
      bins or_forced_subtract = {EVENT_OR_FORCED_SUBTRACT};
      bins or_forced_none = {EVENT_OR_FORCED_NONE};
      bins or_forced_graded = {EVENT_OR_FORCED_GRADED};
      bins or_forced_binary = {EVENT_OR_FORCED_BINARY};
      bins forced_at_low_rail = {EVENT_FORCED_AT_LOW_RAIL};
      bins subtract_at_high_rail = {EVENT_SUBTRACT_AT_HIGH_RAIL};
      bins fire_at_low_rail = {EVENT_FIRE_AT_LOW_RAIL};
      bins join_saturates = {EVENT_JOIN_SATURATES};
    }
  endgroup

  cg_compartment_join cover_compartment_join = new;
  cg_compartment_error cover_compartment_error = new;
  cg_compartment_event cover_compartment_event = new;

  // Tallies beside the covergroups, so a directed run can insist on its cases
  int join_hits[4][4][2];
  int error_hits[3];
  int event_hits[EVENTS];
  int shift_hits[8];
  int voltage_join_hits[2];

  function automatic void note_error(error_kind_e kind);
    cover_error = kind;
    cover_compartment_error.sample();
    error_hits[kind]++;
    model_errors++;
  endfunction

  function automatic void note_event(tree_event_e kind);
    cover_event = kind;
    cover_compartment_event.sample();
    event_hits[kind]++;
  endfunction

  function automatic int sat24(longint value);
    if (value > longint'(STATE_MAX)) return STATE_MAX;
    if (value < longint'(STATE_MIN)) return STATE_MIN;
    return int'(value);
  endfunction

  function automatic int decay(int value, int constant);
    longint product = longint'(value) * longint'(4096 - constant);
    if (product < 0) return -int'((-product) >> 12);
    return int'(product >> 12);
  endfunction

  // One lane's update, in its neuron order, with its own stack
  function automatic void lane_update(int lane, int slot);
    int stack_voltage[TREE_STACK_DEPTH];
    bit stack_fired  [TREE_STACK_DEPTH];
    int depth = 0;
    for (int row = 0; row < LANE_NEURONS; row++) begin
      int n = LANES * row + lane;
      neuron_t s = model_state[n];
      profile_m_t p = model_profile[s.profile];
      bit refractory = (s.refractory != 0);
      int r_next = refractory ? s.refractory - 1 : 0;
      int u_next;
      int v_next;
      int v_pushed;
      longint join_sum = 0;
      longint v_sum;
      bit any_fired = 1'b0;
      bit all_fired = 1'b1;
      bit crossed = 1'b0;
      bit fire = 1'b0;
      int popped_voltage;
      bit popped_fired;

      cover_join = p.fire_join;
      cover_pop  = s.pop;
      cover_push = s.push;
      cover_compartment_join.sample();
      join_hits[p.fire_join][s.pop][s.push]++;
      if (s.pop != 0) begin
        shift_hits[p.join_shift]++;
        voltage_join_hits[p.voltage_join]++;
      end

      u_next = sat24(longint'(decay(s.current, p.decay_current)) + longint'(model_input[n][slot]));

      // Pops
      for (int k = 0; k < s.pop; k++) begin
        if (depth == 0) begin
          popped_voltage = 0;
          popped_fired   = 1'b0;
          note_error(ERROR_EMPTY_POP);
        end else begin
          depth--;
          popped_voltage = stack_voltage[depth];
          popped_fired   = stack_fired[depth];
        end
        if (p.voltage_join) join_sum += longint'(popped_voltage >>> p.join_shift);
        any_fired = any_fired | popped_fired;
        all_fired = all_fired & popped_fired;
      end
      if (refractory && s.pop != 0) note_event(EVENT_REFRACTORY_POP);

      model_fired[n]   = 1'b0;
      model_payload[n] = 0;
      if (refractory) begin
        v_next = s.voltage;
        v_pushed = s.voltage;
        s.refractory = r_next;
      end else begin
        v_sum = longint'(decay(s.voltage, p.decay_voltage)) + longint'(u_next) + longint'(p.bias) +
            join_sum;
        v_next = sat24(v_sum);
        if (join_sum != 0 && (v_sum > longint'(STATE_MAX) || v_sum < longint'(STATE_MIN)))
          note_event(EVENT_JOIN_SATURATES);
        v_pushed = v_next;
        crossed  = (v_next >= p.threshold);
        case (p.fire_join)
          1: fire = crossed && all_fired;
          2: fire = crossed || any_fired;
          default: fire = crossed;
        endcase
        if (p.fire_join == 1 && crossed && !fire) note_event(EVENT_AND_BLOCKED);
        s.refractory = 0;
        if (fire && crossed) begin
          longint over = longint'(v_next) - longint'(p.threshold);
          if (p.graded != 0) begin
            longint graded_value = over >> p.shift;
            model_payload[n] = (graded_value > 255) ? 255 : int'(graded_value);
          end else begin
            model_payload[n] = 256;
          end
          if (v_next == STATE_MIN) note_event(EVENT_FIRE_AT_LOW_RAIL);
          case (p.reset_mode)
            0, 3: v_next = 0;
            1: begin
              if (over > longint'(STATE_MAX)) note_event(EVENT_SUBTRACT_AT_HIGH_RAIL);
              v_next = sat24(over);
            end
            default: ;
          endcase
          s.refractory = p.period;
        end else if (fire) begin
          model_payload[n] = (p.graded != 0) ? 0 : 256;
          note_event((p.graded != 0) ? EVENT_OR_FORCED_GRADED : EVENT_OR_FORCED_BINARY);
          if (v_next == STATE_MIN) note_event(EVENT_FORCED_AT_LOW_RAIL);
          case (p.reset_mode)
            0, 3: begin
              note_event(EVENT_OR_FORCED_ZERO);
              if (v_next > 0) v_next = 0;
            end
            1: note_event(EVENT_OR_FORCED_SUBTRACT);
            default: note_event(EVENT_OR_FORCED_NONE);
          endcase
          s.refractory = p.period;
        end
      end
      model_fired[n] = fire;
      if (fire) model_fired_count++;

      // Push
      if (s.push) begin
        if (depth == TREE_STACK_DEPTH) begin
          note_error(ERROR_FULL_PUSH);
        end else begin
          stack_voltage[depth] = v_pushed;
          stack_fired[depth]   = fire;
          depth++;
          if (depth > model_depth_max) model_depth_max = depth;
        end
      end

      s.current = u_next;
      s.voltage = v_next;
      model_state[n] = s;
    end
    for (int k = 0; k < depth; k++) note_error(ERROR_LEFTOVER);
  endfunction

  function automatic void model_update(int slot);
    model_errors = 0;
    model_fired_count = 0;
    model_depth_max = 0;
    for (int lane = 0; lane < LANES; lane++) lane_update(lane, slot);
  endfunction

  // Reverse pass of the learning build, every lane from its last neuron to its first
  function automatic void model_reverse();
    for (int lane = 0; lane < LANES; lane++) begin
      int stack_word[TREE_STACK_DEPTH];
      int depth = 0;
      for (int row = LANE_NEURONS - 1; row >= 0; row--) begin
        int n = LANES * row + lane;
        neuron_t s = model_state[n];
        int word = model_post[n];
        if (s.push) begin
          if (depth != 0) begin
            depth--;
            word = stack_word[depth];
          end
          if (model_profile[s.profile].learn_from_root) model_post[n] = word;
        end
        for (int k = 0; k < s.pop; k++) begin
          if (depth < TREE_STACK_DEPTH) begin
            stack_word[depth] = word;
            depth++;
          end
        end
      end
    end
  endfunction

  // The reference model's lane update and reverse pass, run beside the testbench's own model
  import "DPI-C" function int model_lane_update(
    input longint states[LANE_NEURONS],
    input longint profiles[2*PROFILES],
    input int slot_values[LANE_NEURONS],
    output longint next_states[LANE_NEURONS],
    output int fired[LANE_NEURONS],
    output int payloads[LANE_NEURONS]
  );
  import "DPI-C" function void model_reverse_pass(
    input longint states[LANE_NEURONS],
    input longint profiles[2*PROFILES],
    inout int post_words[LANE_NEURONS]
  );

  longint reference_state[NEURONS];
  bit reference_fired[NEURONS];
  int reference_payload[NEURONS];
  int reference_errors;
  int reference_post[NEURONS];
  int model_disagreements = 0;

  function automatic void reference_profiles(output longint words[2*PROFILES]);
    for (int p = 0; p < PROFILES; p++) begin
      words[2*p]   = longint'(profile_lo_word(p));
      words[2*p+1] = longint'(profile_hi_word(p));
    end
  endfunction

  function automatic void reference_update(int slot);
    longint profiles[2*PROFILES];
    longint states[LANE_NEURONS];
    longint next_states[LANE_NEURONS];
    int slot_values[LANE_NEURONS];
    int fired[LANE_NEURONS];
    int payloads[LANE_NEURONS];
    reference_profiles(profiles);
    reference_errors = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int row = 0; row < LANE_NEURONS; row++) begin
        states[row] = longint'(state_word(LANES * row + lane));
        slot_values[row] = model_input[LANES*row+lane][slot];
      end
      reference_errors += model_lane_update(
          states, profiles, slot_values, next_states, fired, payloads
      );
      for (int row = 0; row < LANE_NEURONS; row++) begin
        reference_state[LANES*row+lane]   = next_states[row];
        reference_fired[LANES*row+lane]   = (fired[row] != 0);
        reference_payload[LANES*row+lane] = payloads[row];
      end
    end
  endfunction

  function automatic void reference_reverse();
    longint profiles[2*PROFILES];
    longint states[LANE_NEURONS];
    int words[LANE_NEURONS];
    reference_profiles(profiles);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int row = 0; row < LANE_NEURONS; row++) begin
        states[row] = longint'(state_word(LANES * row + lane));
        words[row]  = model_post[LANES*row+lane];
      end
      model_reverse_pass(states, profiles, words);
      for (int row = 0; row < LANE_NEURONS; row++) reference_post[LANES*row+lane] = words[row];
    end
  endfunction

  // Both models must agree before the design is compared with them
  task automatic compare_models(string what);
    if (reference_errors != model_errors) begin
      model_disagreements++;
      fail_check($sformatf(
                 "%s: reference model counts %0d compartment errors, testbench %0d",
                 what,
                 reference_errors,
                 model_errors
                 ));
    end
    for (int n = 0; n < NEURONS; n++) begin
      if (reference_state[n] != longint'(state_word(
              n
          )) || reference_fired[n] != model_fired[n] ||
              reference_payload[n] != model_payload[n]) begin
        model_disagreements++;
        fail_check($sformatf(
                   "%s: neuron %0d, reference model %h fired %0d payload %0d, testbench %h fired %0d payload %0d",
                   what,
                   n,
                   reference_state[n],
                   reference_fired[n],
                   reference_payload[n],
                   state_word(
                       n
                   ),
                   model_fired[n],
                   model_payload[n]
                   ));
      end
    end
  endtask

  // Random values with the rails and zero well represented
  function automatic int pick24();
    case ($urandom_range(
        0, 9
    ))
      0: return STATE_MAX;
      1: return STATE_MIN;
      2: return 0;
      3, 4: return int'($urandom_range(0, 2000)) - 1000;
      5: return int'($urandom_range(0, 200000)) - 100000;
      default: return int'($urandom_range(0, 16777215)) - 8388608;
    endcase
  endfunction

  function automatic int pick16();
    case ($urandom_range(
        0, 7
    ))
      0: return 32767;
      1: return -32768;
      2: return 0;
      3, 4: return int'($urandom_range(0, 2000)) - 1000;
      default: return int'($urandom_range(0, 65535)) - 32768;
    endcase
  endfunction

  function automatic int pick_decay();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return 4095;
      2: return int'($urandom_range(0, 64));
      default: return int'($urandom_range(0, 4095));
    endcase
  endfunction

  function automatic profile_m_t random_profile();
    profile_m_t p;
    p.decay_current = pick_decay();
    p.decay_voltage = pick_decay();
    p.bias = ($urandom_range(0, 3) == 0) ? pick24() : int'($urandom_range(0, 4000)) - 2000;
    case ($urandom_range(
        0, 6
    ))
      0: p.threshold = STATE_MAX;
      1: p.threshold = STATE_MIN;
      2: p.threshold = int'($urandom_range(0, 20000)) - 5000;
      3: p.threshold = int'($urandom_range(0, 100000));
      default: p.threshold = int'($urandom_range(0, 4000000));
    endcase
    p.period = ($urandom_range(0, 2) == 0) ? int'($urandom_range(0, 255)) :
        int'($urandom_range(0, 3));
    p.reset_mode = $urandom_range(0, 3);
    p.graded = $urandom_range(0, 1);
    p.shift = ($urandom_range(0, 3) == 0) ? int'($urandom_range(0, 31)) :
        int'($urandom_range(0, 12));
    p.fire_join = $urandom_range(0, 3);
    p.voltage_join = 1'($urandom_range(0, 3) != 0);
    p.join_shift = $urandom_range(0, 7);
    p.learn_from_root = 1'($urandom_range(0, 1));
    return p;
  endfunction

  function automatic void random_state(int n);
    model_state[n].current = pick24();
    model_state[n].voltage = pick24();
    case ($urandom_range(
        0, 5
    ))
      0: model_state[n].refractory = 1;
      1: model_state[n].refractory = int'($urandom_range(2, 255));
      default: model_state[n].refractory = 0;
    endcase
  endfunction

  // Management, one access at a time
  task automatic mgmt_access(mgmt_port_e port, bit write, int addr, logic [63:0] wdata,
                             output logic [63:0] rdata);
    int waited = 0;
    mgmt_valid[port] <= 1'b1;
    mgmt_write <= write;
    mgmt_addr <= 17'(addr);
    mgmt_wdata <= wdata;
    @(posedge clk);
    while (!mgmt_ready[port]) begin
      @(posedge clk);
      if (++waited > 20000) begin
        fail_check($sformatf("management port %0d never ready", port));
        break;
      end
    end
    mgmt_valid[port] <= 1'b0;
    waited = 0;
    while (!mgmt_rvalid[port]) begin
      @(posedge clk);
      if (++waited > 100) begin
        fail_check("management access never answered");
        break;
      end
    end
    rdata = mgmt_rdata[port];
  endtask

  function automatic logic [63:0] profile_lo_word(int index);
    chw_profile_lo_t lo;
    profile_m_t p = model_profile[index];
    lo.decay_current = DECAY_W'(p.decay_current);
    lo.decay_voltage = DECAY_W'(p.decay_voltage);
    lo.bias = STATE_W'(p.bias);
    lo.refractory_period = REFRACT_W'(p.period);
    lo.reset_mode = chw_reset_mode_e'(p.reset_mode);
    lo.graded = p.graded[0];
    lo.payload_shift = SHIFT_W'(p.shift);
    return lo;
  endfunction

  function automatic logic [63:0] profile_hi_word(int index);
    chw_profile_hi_t hi;
    profile_m_t p = model_profile[index];
    hi.spare = '0;
    hi.learn_from_root = p.learn_from_root;
    hi.fire_join = chw_fire_join_e'(p.fire_join);
    hi.voltage_join = p.voltage_join;
    hi.join_shift = JOIN_SHIFT_W'(p.join_shift);
    hi.threshold = STATE_W'(p.threshold);
    return hi;
  endfunction

  task automatic write_profiles();
    logic [63:0] rdata;
    bit any_from_root;
    for (int p = 0; p < PROFILES; p++) begin
      mgmt_access(PORT_PROFILE, 1'b1, 2 * p, profile_lo_word(p), rdata);
      mgmt_access(PORT_PROFILE, 1'b1, 2 * p + 1, profile_hi_word(p), rdata);
      mgmt_access(PORT_PROFILE, 1'b0, 2 * p + 1, '0, rdata);
      if (rdata !== profile_hi_word(p))
        fail_check($sformatf(
                   "profile %0d high word reads %h, written %h", p, rdata, profile_hi_word(p)));
    end
    any_from_root = 1'b0;
    for (int p = 0; p < PROFILES; p++)
      any_from_root = any_from_root | model_profile[p].learn_from_root;
    repeat (2) @(posedge clk);
    if (lanes_learn_any_from_root !== (LEARNING && any_from_root))
      fail_check($sformatf("lanes_learn_any_from_root %b with a flagged profile %b",
                           lanes_learn_any_from_root, any_from_root));
  endtask

  function automatic logic [63:0] state_word(int n);
    chw_neuron_state_t w;
    neuron_t s = model_state[n];
    w.spare = 1'b0;
    w.pop = POP_W'(s.pop);
    w.push = s.push;
    w.profile = PROFILE_W'(s.profile);
    w.refractory = REFRACT_W'(s.refractory);
    w.voltage = STATE_W'(s.voltage);
    w.current = STATE_W'(s.current);
    return w;
  endfunction

  task automatic write_states();
    logic [63:0] rdata;
    for (int n = 0; n < NEURONS; n++) mgmt_access(PORT_STATE, 1'b1, n, state_word(n), rdata);
  endtask

  // Accumulator stand-in: values three cycles after the read, slot cleared behind
  logic [LANES-1:0][ACC_W-1:0] acc_stage1_value;
  logic [LANES-1:0][ACC_W-1:0] acc_stage2_value;
  int expected_slot;
  int acc_reads[LANE_NEURONS];

  always @(posedge clk) begin
    acc_stage2_value <= acc_stage1_value;
    acc_lanes_read_value <= acc_stage2_value;
    if (rst_n && lanes_acc_read_valid) begin
      if (int'(lanes_acc_read_slot) != expected_slot)
        fail_check($sformatf(
                   "lane read of slot %0d, expected %0d", lanes_acc_read_slot, expected_slot));
      acc_reads[lanes_acc_read_index]++;
      for (int i = 0; i < LANES; i++) begin
        automatic int n = LANES * lanes_acc_read_index + i;
        acc_stage1_value[i] <= ACC_W'(model_input[n][lanes_acc_read_slot]);
        model_input[n][lanes_acc_read_slot] = 0;
      end
    end
  end

  // Post words of the learning build: history bit k of every neuron fired in update
  function automatic logic [63:0] post_word(int n);
    return 64'(model_post[n] & 16'hffff);
  endfunction

  task automatic write_post_random();
    logic [63:0] rdata;
    for (int n = 0; n < NEURONS; n++) begin
      model_post[n] = int'($urandom_range(0, 65535));
      mgmt_access(PORT_POST, 1'b1, n, post_word(n), rdata);
    end
  endtask

  task automatic check_post(string what);
    logic [63:0] rdata;
    for (int n = 0; n < NEURONS; n++) begin
      mgmt_access(PORT_POST, 1'b0, n, '0, rdata);
      if (rdata !== post_word(n)) begin
        fail_check($sformatf(
                   "%s: post word of %0d reads %h, expected %h", what, n, rdata, post_word(n)));
        model_post[n] = int'(rdata[15:0]);
      end
    end
  endtask

  function automatic bit every_neuron_in_tree();
    for (int n = 0; n < NEURONS; n++) begin
      if (model_state[n].pop == 0 && !model_state[n].push) return 1'b0;
    end
    return 1'b1;
  endfunction

  // One update, then every state, fired bit and payload read back
  int update_cycles_max = 0;
  int tree_update_cycles_max = -1;
  int steps_run = 0;
  int step_number = 0;
  int comp_errors_seen = 0;
  int fired_seen = 0;

  task automatic run_step(string what, int epoch_pos);
    int start_cycle;
    int done_cycle;
    int waited = 0;
    logic [63:0] rdata;
    logic [63:0] expected_word;
    int fired_at_done;
    int errors_at_done;

    step_number++;
    expected_slot = step_number % SLOTS;
    foreach (acc_reads[j]) acc_reads[j] = 0;
    reference_update(expected_slot);
    model_update(expected_slot);
    compare_models(what);
    if (LEARNING) begin
      for (int n = 0; n < NEURONS; n++) begin
        if (model_fired[n]) model_post[n] = model_post[n] | (1 << (8 + epoch_pos));
      end
      seq_lanes_epoch_pos <= EPOCH_POS_W'(epoch_pos);
      seq_lanes_learn_active <= 1'b1;
      seq_lanes_epoch_len <= EPOCH_W'(EPOCH_MAX);
    end

    seq_lane_start <= 1'b1;
    seq_lane_step  <= STEP_W'(step_number);
    @(posedge clk);
    seq_lane_start <= 1'b0;
    start_cycle = int'(cycle);
    do begin
      @(posedge clk);
      if (++waited > 2000) begin
        fail_check($sformatf("%s: no lanes_seq_done", what));
        break;
      end
    end while (!lanes_seq_done);
    done_cycle = int'(cycle);
    fired_at_done = int'(lanes_seq_fired);
    errors_at_done = int'(lanes_seq_comp_errors);
    repeat (2) @(posedge clk);
    if (lanes_seq_done) fail_check($sformatf("%s: lanes_seq_done held", what));
    if (done_cycle - start_cycle > update_cycles_max) update_cycles_max = done_cycle - start_cycle;
    if (every_neuron_in_tree() && done_cycle - start_cycle > tree_update_cycles_max)
      tree_update_cycles_max = done_cycle - start_cycle;
    steps_run++;
    comp_errors_seen += model_errors;
    fired_seen += model_fired_count;

    foreach (acc_reads[j]) begin
      if (acc_reads[j] != 1)
        fail_check($sformatf(
                   "%s: index %0d read %0d times from the accumulators", what, j, acc_reads[j]));
    end
    if (fired_at_done != model_fired_count || int'(lanes_seq_fired) != model_fired_count)
      fail_check($sformatf(
                 "%s: lanes_seq_fired %0d at done, %0d after, expected %0d",
                 what,
                 fired_at_done,
                 lanes_seq_fired,
                 model_fired_count
                 ));
    if (errors_at_done != model_errors || int'(lanes_seq_comp_errors) != model_errors)
      fail_check($sformatf(
                 "%s: lanes_seq_comp_errors %0d at done, %0d after, expected %0d",
                 what,
                 errors_at_done,
                 lanes_seq_comp_errors,
                 model_errors
                 ));

    for (int n = 0; n < NEURONS; n++) begin
      mgmt_access(PORT_STATE, 1'b0, n, '0, rdata);
      if (rdata !== state_word(n)) begin
        fail_check($sformatf("%s: neuron %0d state %h, expected %h", what, n, rdata, state_word(n)
                   ));
        model_state[n].current = int'($signed(rdata[23:0]));
        model_state[n].voltage = int'($signed(rdata[47:24]));
        model_state[n].refractory = int'(rdata[55:48]);
      end
    end
    for (int w = 0; w < WIN_FIRED_WORDS; w++) begin
      for (int i = 0; i < 64; i++) expected_word[i] = model_fired[64*w+i];
      mgmt_access(PORT_FIRED, 1'b0, w, '0, rdata);
      if (rdata !== expected_word)
        fail_check($sformatf("%s: fired word %0d %h, expected %h", what, w, rdata, expected_word));
    end
    for (int n = 0; n < NEURONS; n++) begin
      mgmt_access(PORT_PAYLOAD, 1'b0, n, '0, rdata);
      if (rdata !== 64'(model_payload[n]))
        fail_check($sformatf("%s: payload of %0d %h, expected %0d", what, n, rdata, model_payload[n]
                   ));
    end
    if (LEARNING) check_post($sformatf("%s, epoch position %0d", what, epoch_pos));
    $display(
        "INFO %s: step %0d, %0d fired, %0d compartment errors, stack depth %0d, update %0d cycles",
        what, step_number, model_fired_count, model_errors, model_depth_max,
        done_cycle - start_cycle);
  endtask

  // Layout builders. A lane's neurons are filled from a row on, in post-order.
  int fill_row[LANES];

  function automatic void place(int lane, int pop, bit push, int profile);
    int n;
    if (fill_row[lane] >= LANE_NEURONS) return;
    n = LANES * fill_row[lane] + lane;
    model_state[n].pop = pop;
    model_state[n].push = push;
    model_state[n].profile = profile;
    fill_row[lane]++;
  endfunction

  function automatic void clear_layout();
    foreach (fill_row[i]) fill_row[i] = 0;
    for (int n = 0; n < NEURONS; n++) begin
      model_state[n].pop = 0;
      model_state[n].push = 1'b0;
      model_state[n].profile = $urandom_range(0, PROFILES - 1);
      random_state(n);
    end
  endfunction

  // A tree of a given size with up to three children a node. The sizes are split top down,
  // then the nodes are listed in post-order with the children in the order of their sizes:
  // largest first under the rule, or smallest first to break it. Shape 1 builds the smallest
  // tree that needs its number of entries (121 is then the complete ternary tree and 81 a root
  // over two trees of 40), shape 2 a chain, and shape 0 splits at random.
  localparam int unsigned TREE_MAX = LANE_NEURONS;

  function automatic bit smallest_tree(int size);
    return size inside {1, 3, 4, 9, 13, 27, 40, 81, 121};
  endfunction

  function automatic void place_tree(int lane, int size, bit is_root_pushed, int shape,
                                     bit break_rule, int root_profile);
    int node_size[TREE_MAX];
    int child_first[TREE_MAX];
    int child_count[TREE_MAX];
    int nodes = 1;
    int order[TREE_MAX];
    int visit_node[TREE_MAX];
    int visit_state[TREE_MAX];
    int top = 0;
    node_size[0] = size;
    for (int k = 0; k < size; k++) begin
      int rest = node_size[k] - 1;
      int parts[3];
      int count;
      child_first[k] = nodes;
      if (rest == 0) begin
        child_count[k] = 0;
        continue;
      end
      if (shape == 1 && rest % 3 == 0 && smallest_tree(rest / 3)) begin
        count = 3;
        parts = '{rest / 3, rest / 3, rest / 3};
      end else if (shape == 1 && rest % 2 == 0) begin
        count = 2;
        parts = '{rest / 2, rest / 2, 0};
      end else if (shape == 2) begin
        count = 1;
        parts = '{rest, 0, 0};
      end else begin
        count = $urandom_range(1, (rest < 3) ? rest : 3);
        parts = '{1, 1, 1};
        for (int c = count; c < 3; c++) parts[c] = 0;
        for (int left = rest - count; left > 0; left--) parts[$urandom_range(0, count-1)]++;
      end
      // Largest first, or smallest first when the rule is broken
      for (int a = 0; a < count; a++) begin
        for (int b = a + 1; b < count; b++) begin
          if ((parts[b] > parts[a]) != break_rule && parts[b] != parts[a]) begin
            int swap = parts[a];
            parts[a] = parts[b];
            parts[b] = swap;
          end
        end
      end
      child_count[k] = count;
      for (int c = 0; c < count; c++) node_size[nodes+c] = parts[c];
      nodes += count;
    end

    // Post-order walk with an explicit stack
    visit_node[0] = 0;
    visit_state[0] = 0;
    top = 1;
    while (top > 0) begin
      int k = visit_node[top-1];
      int c = visit_state[top-1];
      if (c < child_count[k]) begin
        visit_state[top-1]++;
        visit_node[top]  = child_first[k] + c;
        visit_state[top] = 0;
        top++;
      end else begin
        top--;
        if (k == 0) place(lane, child_count[k], is_root_pushed, root_profile);
        else place(lane, child_count[k], 1'b1, $urandom_range(0, PROFILES - 1));
      end
    end
  endfunction

  function automatic void fill_points(int lane);
    while (fill_row[lane] < LANE_NEURONS) place(lane, 0, 1'b0, $urandom_range(0, PROFILES - 1));
  endfunction

  function automatic void random_inputs();
    for (int n = 0; n < NEURONS; n++) begin
      for (int s = 0; s < SLOTS; s++) model_input[n][s] = pick16();
    end
  endfunction

  // Join matrix: every profile is one of the 16 joins (fire join, voltage join, shift 0 or 7),
  // and every parent pops 0 to 3 children with and without its own push
  task automatic phase_join_matrix(int steps);
    int combo = 0;
    for (int p = 0; p < PROFILES; p++) begin
      model_profile[p] = random_profile();
      model_profile[p].fire_join = p % 4;
      model_profile[p].voltage_join = 1'((p / 4) % 2);
      model_profile[p].join_shift = (p >= 8) ? 7 : 0;
      if (p % 3 == 0) model_profile[p].threshold = int'($urandom_range(0, 3000));
    end
    clear_layout();
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < 16; k++) begin
        int pops = combo % 4;
        bit push = 1'((combo / 4) % 2);
        int profile = (combo / 8) % PROFILES;
        combo++;
        for (int c = 0; c < pops; c++) place(lane, 0, 1'b1, $urandom_range(0, PROFILES - 1));
        place(lane, pops, push, profile);
        if (push) place(lane, 1, 1'b0, $urandom_range(0, PROFILES - 1));
      end
      fill_points(lane);
    end
    write_profiles();
    for (int step = 0; step < steps; step++) begin
      if (step % 2 == 0) begin
        for (int n = 0; n < NEURONS; n++) random_state(n);
        write_states();
      end
      random_inputs();
      run_step("join matrix", step % EPOCH_MAX);
    end
  endtask

  // Join sums far past the rails: three popped voltages at the rails, whose exact sum with the
  // parent's own terms may come back inside the range
  function automatic int pick_rail();
    case ($urandom_range(0, 5))
      0: return STATE_MAX;
      1: return STATE_MIN;
      2: return STATE_MAX - int'($urandom_range(0, 3));
      3: return STATE_MIN + int'($urandom_range(0, 3));
      4: return 0;
      default: return int'($urandom_range(0, 16777215)) - 8388608;
    endcase
  endfunction

  task automatic phase_join_extremes(int steps);
    profile_m_t child;
    child = random_profile();
    child.decay_current = 0;
    child.decay_voltage = 0;
    child.bias = 0;
    child.threshold = STATE_MAX;
    child.fire_join = 0;
    for (int p = 0; p < PROFILES; p++) begin
      model_profile[p] = random_profile();
      model_profile[p].voltage_join = 1'b1;
      model_profile[p].join_shift = (p % 4 == 3) ? 7 : p % 3;
      model_profile[p].decay_voltage = (p % 2 == 0) ? 0 : model_profile[p].decay_voltage;
    end
    model_profile[0] = child;
    clear_layout();
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < LANE_NEURONS / 4; k++) begin
        for (int c = 0; c < 3; c++) place(lane, 0, 1'b1, 0);
        place(lane, 3, 1'b0, 1 + k % (PROFILES - 1));
      end
    end
    write_profiles();
    for (int step = 0; step < steps; step++) begin
      for (int n = 0; n < NEURONS; n++) begin
        model_state[n].voltage = pick_rail();
        model_state[n].current = (model_state[n].profile == 0) ? 0 : pick_rail();
        model_state[n].refractory = ($urandom_range(0, 7) == 0) ? 1 : 0;
        for (int s = 0; s < SLOTS; s++)
          model_input[n][s] = (model_state[n].profile == 0) ? 0 : pick16();
      end
      write_states();
      run_step("join extremes", step % EPOCH_MAX);
    end
  endtask

  // Errors: pops from an empty stack, pushes onto a full one, entries left at a lane's end, and
  // a refractory parent that pops its children
  task automatic phase_errors(int steps);
    for (int p = 0; p < PROFILES; p++) begin
      model_profile[p] = random_profile();
      model_profile[p].voltage_join = 1'b1;
    end
    clear_layout();
    // Lane 0: pops of 3, 2 and 1 from an empty stack, then a pop of 2 above one entry
    place(0, 3, 1'b0, 1);
    place(0, 2, 1'b0, 2);
    place(0, 1, 1'b0, 3);
    place(0, 0, 1'b1, 4);
    place(0, 2, 1'b0, 5);
    fill_points(0);
    // Lane 1: ten pushes, the tenth dropped, then three pops of three
    for (int k = 0; k < 10; k++) place(1, 0, 1'b1, k % PROFILES);
    for (int k = 0; k < 3; k++) place(1, 3, 1'b0, k + 6);
    fill_points(1);
    // Lane 2: a push at the lane's last neuron is left over
    fill_row[2] = LANE_NEURONS - 1;
    place(2, 0, 1'b1, 7);
    // Lane 3: a refractory parent pops three children, then its own parent pops it
    for (int k = 0; k < 3; k++) place(3, 0, 1'b1, 8 + k);
    place(3, 3, 1'b1, 11);
    place(3, 1, 1'b0, 12);
    fill_points(3);
    // Lane 4: a full stack whose pops are all shifted by the dropped push
    for (int k = 0; k < 12; k++) place(4, 0, 1'b1, k % PROFILES);
    place(4, 3, 1'b1, 13);
    place(4, 3, 1'b1, 14);
    place(4, 3, 1'b0, 15);
    fill_points(4);
    // Lanes 5 to 7: random pop and push bits
    for (int lane = 5; lane < LANES; lane++) begin
      while (fill_row[lane] < LANE_NEURONS)
      place(lane, ($urandom_range(0, 2) == 0) ? $urandom_range(0, 3) : 0, 1'($urandom_range(0, 2
            ) == 0), $urandom_range(0, PROFILES - 1));
    end
    write_profiles();
    for (int step = 0; step < steps; step++) begin
      for (int n = 0; n < NEURONS; n++) random_state(n);
      model_state[LANES*3+3].refractory = 1 + step % 3;
      model_state[LANES*3+3].voltage = pick24();
      write_states();
      random_inputs();
      run_step("compartment errors", step % EPOCH_MAX);
    end
  endtask

  // Complete ternary trees of 121 compartments, which need exactly nine entries, and in lane 7
  // a tree ordered by depth that needs ten. Every neuron of the core is in a tree.
  task automatic phase_ternary(int steps);
    for (int p = 0; p < PROFILES; p++) begin
      model_profile[p] = random_profile();
      model_profile[p].voltage_join = 1'b1;
    end
    clear_layout();
    for (int lane = 0; lane < LANES - 1; lane++) begin
      place_tree(lane, 121, 1'b0, 1, 1'b0, lane);
      place_tree(lane, 7, 1'b0, 0, 1'b0, lane + 8);
    end
    // Two chains of six ahead of a ternary tree of 81, under a root
    place_tree(LANES - 1, 6, 1'b1, 2, 1'b0, 1);
    place_tree(LANES - 1, 6, 1'b1, 2, 1'b0, 2);
    place_tree(LANES - 1, 81, 1'b1, 1, 1'b0, 3);
    place(LANES - 1, 3, 1'b0, 4);
    place_tree(LANES - 1, 34, 1'b0, 0, 1'b0, 5);
    if (fill_row[LANES-1] != LANE_NEURONS)
      fail_check($sformatf("lane 7 holds %0d compartments", fill_row[LANES-1]));
    write_profiles();
    for (int step = 0; step < steps; step++) begin
      if (step % 2 == 0) begin
        for (int n = 0; n < NEURONS; n++) random_state(n);
        write_states();
      end
      random_inputs();
      run_step("ternary trees", step % EPOCH_MAX);
      if (model_depth_max != TREE_STACK_DEPTH)
        fail_check($sformatf("the trees reached a stack depth of %0d", model_depth_max));
    end
  endtask

  // Rails: OR-forced spikes at the negative rail in every reset mode, three steps running,
  // subtract resets at the positive rail, and a point neuron firing at threshold -2^23
  task automatic phase_rails(int steps);
    profile_m_t child;
    profile_m_t soma;
    child = random_profile();
    child.decay_current = 0;
    child.decay_voltage = 0;
    child.bias = 0;
    child.threshold = STATE_MIN;
    child.reset_mode = 2;
    child.period = 0;
    child.fire_join = 0;
    for (int p = 0; p < PROFILES; p++) model_profile[p] = child;
    // Somas 1 to 8: OR join, high threshold, reset zero, subtract, none and zero again, graded
    // and binary
    for (int p = 1; p <= 8; p++) begin
      soma = child;
      soma.threshold = STATE_MAX - int'($urandom_range(0, 10));
      soma.decay_voltage = 0;
      soma.bias = -int'($urandom_range(0, 2000));
      soma.fire_join = 2;
      soma.voltage_join = 1'((p / 2) % 2);
      soma.join_shift = 7;
      soma.reset_mode = (p - 1) % 4;
      soma.graded = (p > 4) ? 1 : 0;
      soma.shift = 0;
      model_profile[p] = soma;
    end
    // Profile 9: subtract reset with threshold -2^23, which saturates at the positive rail
    soma = child;
    soma.reset_mode = 1;
    soma.bias = STATE_MAX;
    model_profile[9] = soma;
    // Profile 10: point neuron at threshold -2^23 with a falling current
    soma = child;
    soma.reset_mode = 2;
    soma.graded = 1;
    model_profile[10] = soma;
    // Profile 11: OR soma below threshold in zero mode with a positive voltage
    soma = child;
    soma.threshold = STATE_MAX;
    soma.fire_join = 2;
    soma.voltage_join = 1'b0;
    soma.reset_mode = 0;
    soma.bias = 1000;
    model_profile[11] = soma;
    // Profiles 12 to 14: OR somas at rest with a high threshold, in subtract, none and zero mode,
    // which a spike below threshold must leave at 0 step after step
    for (int p = 12; p <= 14; p++) begin
      soma = child;
      soma.threshold = STATE_MAX - int'($urandom_range(0, 1000));
      soma.fire_join = 2;
      soma.voltage_join = 1'(p == 13);
      soma.reset_mode = (p == 12) ? 1 : ((p == 13) ? 2 : 0);
      soma.graded = (p == 14) ? 1 : 0;
      model_profile[p] = soma;
    end

    clear_layout();
    for (int lane = 0; lane < LANES; lane++) begin
      for (int k = 0; k < 12; k++) begin
        int profile = 1 + k % 8;
        place(lane, 0, 1'b1, 0);
        place(lane, 1, 1'b0, profile);
      end
      place(lane, 0, 1'b0, 9);
      place(lane, 0, 1'b0, 10);
      place(lane, 0, 1'b1, 0);
      place(lane, 1, 1'b0, 11);
      for (int p = 12; p <= 14; p++) begin
        place(lane, 0, 1'b1, 0);
        place(lane, 1, 1'b0, p);
      end
      fill_points(lane);
    end
    for (int n = 0; n < NEURONS; n++) begin
      model_state[n].refractory = 0;
      if (model_state[n].profile >= 1 && model_state[n].profile <= 8) begin
        model_state[n].voltage = STATE_MIN +
            int'($urandom_range(0, 3)) * int'($urandom_range(0, 1));
        model_state[n].current = -int'($urandom_range(0, 100));
      end else if (model_state[n].profile == 9) begin
        model_state[n].voltage = STATE_MAX;
        model_state[n].current = int'($urandom_range(0, 100));
      end else if (model_state[n].profile == 10) begin
        model_state[n].voltage = STATE_MIN;
        model_state[n].current = -10;
      end else if (model_state[n].profile == 11) begin
        model_state[n].voltage = int'($urandom_range(1, 5000));
        model_state[n].current = 0;
      end else if (model_state[n].profile == 0 || model_state[n].profile >= 12) begin
        model_state[n].voltage = 0;
        model_state[n].current = 0;
      end
    end
    for (int n = 0; n < NEURONS; n++) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (model_state[n].profile inside {0, 10, 11, [12 : 14]}) model_input[n][s] = 0;
        else model_input[n][s] = -int'($urandom_range(0, 30000));
      end
    end
    write_profiles();
    write_states();
    for (int step = 0; step < steps; step++) begin
      run_step("rails", step % EPOCH_MAX);
      // The forced somas stay at the rail in the model too, or the case was not made
      for (int n = 0; n < NEURONS; n++) begin
        if (model_state[n].profile inside {[1 : 8]} && model_state[n].voltage >= 0)
          fail_check($sformatf("rails: forced soma %0d left the negative rail in the model", n));
        if (model_state[n].profile inside {[12 : 14]} && model_state[n].voltage != 0)
          fail_check($sformatf("rails: forced soma %0d left rest in the model", n));
      end
    end
  endtask

  // Random trees, error cases among them, over many steps
  task automatic phase_random(int steps);
    for (int step = 0; step < steps; step++) begin
      if (step % 4 == 0) begin
        for (int p = 0; p < PROFILES; p++) model_profile[p] = random_profile();
        clear_layout();
        for (int lane = 0; lane < LANES; lane++) begin
          while (fill_row[lane] < LANE_NEURONS) begin
            int left = LANE_NEURONS - fill_row[lane];
            int size = $urandom_range(1, (left < 60) ? left : 60);
            case ($urandom_range(
                0, 11
            ))
              0: place_tree(lane, size, 1'b0, 0, 1'b1, $urandom_range(0, PROFILES - 1));
              3: begin
                for (int k = $urandom_range(6, 12); k > 0; k--)
                place(lane, 0, 1'b1, $urandom_range(0, PROFILES - 1));
                for (int k = 0; k < 4; k++) place(lane, 3, 1'b0, $urandom_range(0, PROFILES - 1));
              end
              1:
              place(lane, $urandom_range(0, 3), 1'($urandom_range(0, 1)), $urandom_range(
                    0, PROFILES - 1));
              2: place_tree(lane, size, 1'b0, 2, 1'b0, $urandom_range(0, PROFILES - 1));
              default: place_tree(lane, size, 1'b0, 0, 1'b0, $urandom_range(0, PROFILES - 1));
            endcase
          end
        end
        write_profiles();
        write_states();
      end else if (step % 2 == 0) begin
        for (int n = 0; n < NEURONS; n++) begin
          if ($urandom_range(0, 3) == 0) random_state(n);
        end
        write_states();
      end
      random_inputs();
      run_step("random trees", step % EPOCH_MAX);
    end
  endtask

  // Reverse pass of the learning build after random post words
  task automatic run_reverse(string what);
    int waited = 0;
    int done_count = 0;
    int cycles = 0;
    write_post_random();
    reference_reverse();
    model_reverse();
    for (int n = 0; n < NEURONS; n++) begin
      if (reference_post[n] != model_post[n]) begin
        model_disagreements++;
        fail_check($sformatf(
                   "%s: post word of %0d, reference model %h, testbench %h",
                   what,
                   n,
                   reference_post[n],
                   model_post[n]
                   ));
      end
    end
    learn_lanes_reverse_start <= 1'b1;
    @(posedge clk);
    learn_lanes_reverse_start <= 1'b0;
    while (!lanes_learn_reverse_done) begin
      @(posedge clk);
      cycles++;
      if (cycles > 2000) begin
        fail_check($sformatf("%s: no lanes_learn_reverse_done", what));
        break;
      end
    end
    repeat (4) begin
      @(posedge clk);
      if (lanes_learn_reverse_done) done_count++;
    end
    if (done_count != 0) fail_check($sformatf("%s: reverse pass done held", what));
    check_post(what);
    $display("INFO %s: reverse pass of %0d cycles", what, cycles);
  endtask

  task automatic phase_reverse(int passes);
    for (int pass = 0; pass < passes; pass++) begin
      for (int p = 0; p < PROFILES; p++) begin
        model_profile[p] = random_profile();
        model_profile[p].learn_from_root = 1'((p + pass) % 3 != 0 && pass != passes - 1);
      end
      clear_layout();
      for (int lane = 0; lane < LANES; lane++) begin
        if (pass == 0) begin
          place_tree(lane, 121, 1'b0, 1, 1'b0, lane);
          place_tree(lane, 7, 1'b0, 0, 1'b0, lane);
        end else begin
          while (fill_row[lane] < LANE_NEURONS) begin
            int left = LANE_NEURONS - fill_row[lane];
            int size = $urandom_range(1, (left < 50) ? left : 50);
            case ($urandom_range(
                0, 7
            ))
              0:
              place(lane, $urandom_range(0, 3), 1'($urandom_range(0, 1)), $urandom_range(
                    0, PROFILES - 1));
              1: place_tree(lane, size, 1'b0, 0, 1'b1, $urandom_range(0, PROFILES - 1));
              default: place_tree(lane, size, 1'b0, 0, 1'b0, $urandom_range(0, PROFILES - 1));
            endcase
          end
        end
      end
      write_profiles();
      write_states();
      run_reverse($sformatf("reverse pass %0d", pass));
    end
  endtask

  initial begin
    int steps;
    logic [63:0] rdata;
    string mode;
    if (!$value$plusargs("test=%s", test_name)) test_name = "lane_trees";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("steps=%d", steps)) steps = 24;
    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    void'($urandom(seed));

    seq_lane_start = 1'b0;
    seq_lane_step = '0;
    mgmt_valid = '0;
    mgmt_write = 1'b0;
    mgmt_addr = '0;
    mgmt_wdata = '0;
    mgmt_lanes_init = 1'b0;
    seq_lanes_epoch_pos = '0;
    seq_lanes_learn_active = 1'b0;
    seq_lanes_epoch_len = '0;
    learn_lanes_close_start = 1'b0;
    learn_lanes_reverse_start = 1'b0;
    acc_lanes_read_value = '0;
    acc_stage1_value = '0;
    foreach (model_post[n]) model_post[n] = 0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    mgmt_lanes_init <= 1'b1;
    @(posedge clk);
    mgmt_lanes_init <= 1'b0;
    @(posedge clk);
    while (lanes_mgmt_init_busy) @(posedge clk);

    if (mode == "directed") begin
      phase_join_matrix(6);
      phase_join_extremes(3);
      phase_errors(3);
      phase_ternary(4);
      phase_rails(4);
      foreach (join_hits[j, k, b]) begin
        if (join_hits[j][k][b] == 0)
          fail_check($sformatf("join %0d with pop %0d and push %0d never updated", j, k, b));
      end
      foreach (error_hits[k]) begin
        if (error_hits[k] == 0) fail_check($sformatf("compartment error kind %0d never made", k));
      end
      foreach (event_hits[k]) begin
        if (event_hits[k] == 0) fail_check($sformatf("tree case %0d never reached", k));
      end
      if (shift_hits[0] == 0 || shift_hits[7] == 0) fail_check("join shift 0 or 7 not used");
      if (voltage_join_hits[0] == 0 || voltage_join_hits[1] == 0)
        fail_check("voltage join not used both ways");
    end else begin
      phase_random(steps);
      if (comp_errors_seen == 0) fail_check("random trees made no compartment error");
    end
    if (LEARNING) phase_reverse(4);
    if (fired_seen == 0) fail_check("no neuron fired");

    // The figure counts the updates in which every neuron is a compartment of a tree
    if (tree_update_cycles_max < 0) begin
      if (mode == "directed") fail_check("no update had every neuron in a tree");
    end else if (tree_update_cycles_max > UPDATE_TARGET) begin
      $display("FIGURE neuron_update_cycles_trees%s %0d cycles target <= %0d MISS",
               LEARNING ? "_learning" : "", tree_update_cycles_max, UPDATE_TARGET);
    end else begin
      $display("FIGURE neuron_update_cycles_trees%s %0d cycles target <= %0d",
               LEARNING ? "_learning" : "", tree_update_cycles_max, UPDATE_TARGET);
    end
    $display("INFO %s: longest update of any layout %0d cycles", test_name, update_cycles_max);
    $display("INFO cover: errors %0d/%0d/%0d, events %p", error_hits[0], error_hits[1],
             error_hits[2], event_hits);
    $display(
        "INFO %s: %0d steps, %0d fired, %0d compartment errors, %0d disagreements of the two models",
        test_name, steps_run, fired_seen, comp_errors_seen, model_disagreements);
    if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1, "mismatches");
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
