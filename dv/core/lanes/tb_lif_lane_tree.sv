`timescale 1ns / 1ps

// One LIF lane against a model of dendritic trees written from the specification: random
// updates of pushing and popping neurons, with the joins, rails and stack errors.

module tb_lif_lane_tree;
  import chw_pkg::*;

  localparam int MAX24 = 8388607;
  localparam int MIN24 = -8388608;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Lane
  logic lanes_lane_valid;
  logic lanes_lane_first;
  logic lanes_lane_last;
  chw_neuron_state_t lanes_lane_state;
  chw_profile_t [PROFILES-1:0] lanes_lane_profiles;
  logic signed [ACC_W-1:0] acc_lane_value;
  logic lane_lanes_valid;
  chw_neuron_state_t lane_lanes_state;
  logic lane_lanes_fire;
  logic [PAYLOAD_W-1:0] lane_lanes_payload;
  logic [LANE_ERRORS_W-1:0] lane_lanes_errors;

  chw_lif_lane u_lane (
      .clk(clk),
      .rst_n(rst_n),
      .lanes_lane_valid(lanes_lane_valid),
      .lanes_lane_first(lanes_lane_first),
      .lanes_lane_last(lanes_lane_last),
      .lanes_lane_state(lanes_lane_state),
      .lanes_lane_profiles(lanes_lane_profiles),
      .acc_lane_value(acc_lane_value),
      .lane_lanes_valid(lane_lanes_valid),
      .lane_lanes_state(lane_lanes_state),
      .lane_lanes_fire(lane_lanes_fire),
      .lane_lanes_payload(lane_lanes_payload),
      .lane_lanes_errors(lane_lanes_errors)
  );

  // Expected results in lane order
  typedef struct {
    chw_neuron_state_t state;
    bit fire;
    int payload;
    int errors;
  } result_t;

  result_t expected[$];
  int errors = 0;
  int checked = 0;
  int cover_or_forced = 0;
  int cover_and_blocked = 0;
  int cover_join_rail = 0;
  int cover_empty_pop = 0;
  int cover_dropped_push = 0;
  int cover_left = 0;
  int cover_low_rail_fire = 0;

  task automatic fail_check(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s", what);
  endtask

  // Model
  typedef struct {
    int voltage;
    bit fired;
  } entry_t;

  entry_t stack[$];

  function automatic int sat24(longint value);
    if (value > MAX24) return MAX24;
    if (value < MIN24) return MIN24;
    return int'(value);
  endfunction

  function automatic int decay(int value, int constant);
    longint product = longint'(value) * longint'(4096 - constant);
    if (product < 0) return -int'((-product) >> 12);
    return int'(product >> 12);
  endfunction

  function automatic result_t model_update(chw_neuron_state_t s, int x, bit first, bit last);
    chw_profile_t p = lanes_lane_profiles[s.profile];
    result_t r;
    int u = int'(s.current);
    int v = int'(s.voltage);
    int threshold = int'(p.hi.threshold);
    int u_next;
    int v_next;
    int pushed;
    longint join_sum = 0;
    longint sum;
    bit all_fired = 1'b1;
    bit any_fired = 1'b0;
    bit crossed = 1'b0;
    bit fire = 1'b0;
    int payload = 0;
    int errors_here = 0;
    int refractory = int'(s.refractory);
    int refractory_next;

    if (first) stack.delete();
    for (int k = 0; k < int'(s.pop); k++) begin
      entry_t e;
      if (stack.size() == 0) begin
        e = '{voltage: 0, fired: 1'b0};
        errors_here++;
        cover_empty_pop++;
      end else begin
        e = stack.pop_front();
      end
      if (p.hi.voltage_join) join_sum += longint'(e.voltage >>> p.hi.join_shift);
      all_fired &= e.fired;
      any_fired |= e.fired;
    end

    u_next = sat24(longint'(decay(u, int'(p.lo.decay_current))) + longint'(x));
    if (refractory != 0) begin
      v_next = v;
      pushed = v;
      refractory_next = refractory - 1;
    end else begin
      sum = longint'(decay(v, int'(p.lo.decay_voltage))) + longint'(u_next) +
          longint'(int'(p.lo.bias)) + join_sum;
      if (join_sum != 0 && (sum > MAX24 || sum < MIN24)) cover_join_rail++;
      v_next  = sat24(sum);
      pushed  = v_next;
      crossed = (v_next >= threshold);
      case (p.hi.fire_join)
        FIRE_JOIN_AND: fire = crossed && all_fired;
        FIRE_JOIN_OR: fire = crossed || any_fired;
        default: fire = crossed;
      endcase
      if (p.hi.fire_join == FIRE_JOIN_AND && crossed && !fire) cover_and_blocked++;
      if (fire && crossed && sum < MIN24) cover_low_rail_fire++;
      refractory_next = 0;
      if (fire && crossed) begin
        payload = p.lo.graded ? (((v_next - threshold) >> p.lo.payload_shift) > 255 ? 255 :
            ((v_next - threshold) >> p.lo.payload_shift)) : 256;
        case (p.lo.reset_mode)
          RESET_SUBTRACT: v_next = sat24(longint'(v_next) - longint'(threshold));
          RESET_NONE: ;
          default: v_next = 0;
        endcase
        refractory_next = int'(p.lo.refractory_period);
      end else if (fire) begin
        cover_or_forced++;
        payload = p.lo.graded ? 0 : 256;
        if (p.lo.reset_mode == RESET_ZERO || p.lo.reset_mode == RESET_ZERO_ALT) begin
          v_next = (v_next < 0) ? v_next : 0;
        end
        refractory_next = int'(p.lo.refractory_period);
      end
    end

    if (s.push) begin
      if (stack.size() == TREE_STACK_DEPTH) begin
        errors_here++;
        cover_dropped_push++;
      end else begin
        stack.push_front('{voltage: pushed, fired: fire});
      end
    end
    if (last) begin
      if (stack.size() != 0) cover_left++;
      errors_here += stack.size();
      stack.delete();
    end

    r.state = s;
    r.state.spare = 1'b0;
    r.state.refractory = REFRACT_W'(refractory_next);
    r.state.voltage = STATE_W'(v_next);
    r.state.current = STATE_W'(u_next);
    r.fire = fire;
    r.payload = payload;
    r.errors = errors_here;
    return r;
  endfunction

  // Stimulus
  function automatic int pick24();
    case ($urandom_range(
        0, 9
    ))
      0: return MAX24;
      1: return MIN24;
      2: return 0;
      3: return MAX24 - int'($urandom_range(0, 1000));
      4: return MIN24 + int'($urandom_range(0, 1000));
      5, 6: return int'($urandom_range(0, 20000)) - 10000;
      default: return int'($urandom_range(0, 16777215)) + MIN24;
    endcase
  endfunction

  function automatic void random_profiles();
    for (int i = 0; i < PROFILES; i++) begin
      chw_profile_t p;
      p = '0;
      p.lo.decay_current = DECAY_W'(($urandom_range(0, 3) == 0) ? 4095 : $urandom_range(0, 600));
      p.lo.decay_voltage = DECAY_W'(($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, 4095));
      p.lo.bias = STATE_W'(($urandom_range(0, 3) == 0) ? pick24() : $urandom_range(0, 400) - 200);
      p.lo.refractory_period = REFRACT_W'($urandom_range(0, 2));
      p.lo.reset_mode = chw_reset_mode_e'($urandom_range(0, 3));
      p.lo.graded = 1'($urandom_range(0, 1));
      p.lo.payload_shift = SHIFT_W'($urandom_range(0, 12));
      case ($urandom_range(
          0, 5
      ))
        0: p.hi.threshold = STATE_W'(MIN24);
        1: p.hi.threshold = STATE_W'(MAX24);
        2: p.hi.threshold = STATE_W'($urandom_range(0, 20000) - 10000);
        default: p.hi.threshold = STATE_W'($urandom_range(0, 4000000));
      endcase
      p.hi.join_shift = JOIN_SHIFT_W'($urandom_range(0, 7));
      p.hi.voltage_join = ($urandom_range(0, 4) != 0);
      p.hi.fire_join = chw_fire_join_e'($urandom_range(0, 3));
      p.hi.learn_from_root = 1'($urandom_range(0, 1));
      p.hi.spare = '0;
      lanes_lane_profiles[i] = p;
    end
  endfunction

  // Pops follow the pushes before them, so most updates are trees listed in post-order, and
  // some pop an empty stack, push onto a full one or leave entries at the end
  function automatic chw_neuron_state_t random_state(ref int depth, input bit last, input int mode);
    chw_neuron_state_t s;
    s.spare = 1'b0;
    s.profile = PROFILE_W'($urandom_range(0, PROFILES - 1));
    s.refractory = ($urandom_range(0, 5) == 0) ? REFRACT_W'($urandom_range(1, 3)) : '0;
    s.voltage = STATE_W'(pick24());
    s.current = STATE_W'(pick24());
    if (mode == 1) begin
      s.pop = POP_W'($urandom_range(0, 3));
    end else begin
      s.pop = POP_W'($urandom_range(0, (depth < 3) ? depth : 3));
    end
    depth = (depth > int'(s.pop)) ? depth - int'(s.pop) : 0;
    if (mode == 2) s.pop = '0;
    s.push = (mode == 2) ? 1'b1 : ((last && mode == 0) ? 1'b0 : 1'($urandom_range(0, 1)));
    if (s.push && depth < TREE_STACK_DEPTH) depth++;
    return s;
  endfunction

  int x_next;

  task automatic run_update(int count, int mode, bit gaps);
    int depth = 0;
    for (int n = 0; n < count; n++) begin
      chw_neuron_state_t s;
      int x;
      bit first = (n == 0);
      bit last = (n == count - 1);
      while (gaps && $urandom_range(
          0, 7
      ) == 0) begin
        lanes_lane_valid <= 1'b0;
        lanes_lane_state <= chw_neuron_state_t'({$urandom(), $urandom()});
        x_next <= int'($urandom_range(0, 65535)) - 32768;
        @(posedge clk);
      end
      s = random_state(depth, last, mode);
      x = ($urandom_range(0, 3) == 0) ? (($urandom_range(0, 1) == 0) ? 32767 : -32768) :
          int'($urandom_range(0, 2000)) - 1000;
      expected.push_back(model_update(s, x, first, last));
      lanes_lane_valid <= 1'b1;
      lanes_lane_first <= first;
      lanes_lane_last <= last;
      lanes_lane_state <= s;
      x_next <= x;
      @(posedge clk);
    end
    lanes_lane_valid <= 1'b0;
  endtask

  // Slot value one cycle after the state
  always @(posedge clk) acc_lane_value <= ACC_W'(x_next);

  // Check
  always @(posedge clk) begin
    if (rst_n && lane_lanes_valid) begin
      result_t r;
      if (expected.size() == 0) begin
        fail_check("result with nothing expected");
      end else begin
        r = expected.pop_front();
        checked++;
        if (lane_lanes_state !== r.state || lane_lanes_fire !== r.fire ||
            int'(lane_lanes_payload) != r.payload || int'(lane_lanes_errors) != r.errors) begin
          fail_check($sformatf(
                     "result %0d: %h %0d %0d %0d, expected %h %0d %0d %0d",
                     checked,
                     lane_lanes_state,
                     lane_lanes_fire,
                     lane_lanes_payload,
                     lane_lanes_errors,
                     r.state,
                     r.fire,
                     r.payload,
                     r.errors
                     ));
        end
      end
    end
  end

  initial begin
    int unsigned seed;
    int updates;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("updates=%d", updates)) updates = 200;
    void'($urandom(seed));
    lanes_lane_valid = 1'b0;
    lanes_lane_first = 1'b0;
    lanes_lane_last = 1'b0;
    lanes_lane_state = '0;
    acc_lane_value = '0;
    x_next = 0;
    random_profiles();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Point neuron at the negative rail, threshold and v at the minimum and u' = -10: it fires
    begin
      chw_neuron_state_t s;
      lanes_lane_profiles[0] = '0;
      lanes_lane_profiles[0].lo.reset_mode = RESET_NONE;
      lanes_lane_profiles[0].hi.threshold = STATE_W'(MIN24);
      s = '0;
      s.voltage = STATE_W'(MIN24);
      s.current = STATE_W'(-10);
      expected.push_back(model_update(s, 0, 1'b1, 1'b1));
      if (!expected[$].fire) fail_check("model: the negative rail case does not fire");
      lanes_lane_valid <= 1'b1;
      lanes_lane_first <= 1'b1;
      lanes_lane_last <= 1'b1;
      lanes_lane_state <= s;
      x_next <= 0;
      @(posedge clk);
      lanes_lane_valid <= 1'b0;
      repeat (12) @(posedge clk);
    end

    for (int update = 0; update < updates; update++) begin
      // The lane reads the profiles as it takes a state, so they change between updates
      @(posedge clk);
      if (update % 10 == 0) random_profiles();
      run_update($urandom_range(1, 130), (update % 7 == 3) ? 1 : ((update % 11 == 5) ? 2 : 0),
                 (update % 4 == 1));
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
    repeat (12) @(posedge clk);

    $display("INFO %0d results checked", checked);
    $display("INFO cover: OR-forced %0d, AND blocked %0d, join past a rail %0d, low-rail fire %0d",
             cover_or_forced, cover_and_blocked, cover_join_rail, cover_low_rail_fire);
    $display("INFO cover: empty pops %0d, dropped pushes %0d, left at the end %0d",
             cover_empty_pop, cover_dropped_push, cover_left);
    if (expected.size() != 0) fail_check($sformatf("%0d results missing", expected.size()));
    if (cover_or_forced == 0 || cover_and_blocked == 0 || cover_join_rail == 0 ||
        cover_low_rail_fire == 0 ||
        cover_empty_pop == 0 || cover_dropped_push == 0 || cover_left == 0)
      fail_check("a tree case was not reached");
    if (errors != 0) begin
      $display("FAIL lif_lane_trees: %0d mismatches", errors);
      $fatal(1, "mismatches");
    end
    $display("PASS lif_lane_trees");
    $finish;
  end

endmodule
