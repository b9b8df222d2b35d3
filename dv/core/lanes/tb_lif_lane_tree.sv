`timescale 1ns / 1ps

// One LIF lane against a model of dendritic trees written from the specification: random
// updates of pushing and popping neurons, with the joins, rails, stack errors and idle cycles.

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
  int cover_full_pop_push = 0;
  int cover_partial_pop = 0;
  int cover_last_dropped = 0;
  int cover_first_after_left = 0;
  int cover_refractory_pop = 0;
  int cover_rail_entry = 0;
  int cover_gap_push_pop = 0;
  int cover_gap_first = 0;
  int cover_gap_last = 0;
  int cover_back_to_back = 0;
  int cover_single = 0;
  int cover_legal_deep = 0;
  int cover_tree_overflow = 0;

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
  bit left_previous = 1'b0;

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
    if (first && last) cover_single++;
    if (first && left_previous && s.pop != 0) cover_first_after_left++;
    if (stack.size() == TREE_STACK_DEPTH && s.pop != 0 && s.push) cover_full_pop_push++;
    if (stack.size() != 0 && stack.size() < int'(s.pop)) cover_partial_pop++;
    if (refractory != 0 && stack.size() != 0 && s.pop != 0) cover_refractory_pop++;
    for (int k = 0; k < int'(s.pop); k++) begin
      entry_t e;
      if (stack.size() == 0) begin
        e = '{voltage: 0, fired: 1'b0};
        errors_here++;
        cover_empty_pop++;
      end else begin
        e = stack.pop_front();
        if (p.hi.voltage_join && (e.voltage == MAX24 || e.voltage == MIN24)) cover_rail_entry++;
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
        if (last) cover_last_dropped++;
      end else begin
        stack.push_front('{voltage: pushed, fired: fire});
      end
    end
    if (last) begin
      left_previous = (stack.size() != 0);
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

  function automatic chw_neuron_state_t random_fields();
    chw_neuron_state_t s;
    s.spare = 1'b0;
    s.profile = PROFILE_W'($urandom_range(0, PROFILES - 1));
    s.refractory = ($urandom_range(0, 5) == 0) ? REFRACT_W'($urandom_range(1, 3)) : '0;
    s.voltage = STATE_W'(pick24());
    s.current = STATE_W'(pick24());
    s.pop = '0;
    s.push = 1'b0;
    return s;
  endfunction

  // Deep mode: runs of fills, of pops with a push at the top, of drains and of free mixes
  typedef enum int {
    RUN_FILL,
    RUN_CHURN,
    RUN_DRAIN,
    RUN_MIX
  } run_kind_e;

  run_kind_e run_kind = RUN_FILL;
  int run_left = 0;

  function automatic void deep_bits(ref chw_neuron_state_t s, input int depth);
    if (run_left == 0) begin
      run_kind = run_kind_e'($urandom_range(0, 3));
      run_left = $urandom_range(2, 20);
    end
    run_left--;
    case (run_kind)
      RUN_FILL: begin
        s.pop  = '0;
        s.push = 1'b1;
      end
      RUN_CHURN: begin
        if (depth == TREE_STACK_DEPTH) begin
          s.pop = POP_W'(($urandom_range(0, 9) < 6) ? 1 : $urandom_range(2, 3));
        end else begin
          s.pop = '0;
        end
        s.push = 1'b1;
      end
      RUN_DRAIN: begin
        s.pop  = POP_W'($urandom_range(1, 3));
        s.push = 1'b0;
      end
      default: begin
        s.pop  = POP_W'($urandom_range(0, 3));
        s.push = 1'($urandom_range(0, 1));
      end
    endcase
  endfunction

  // Pops follow the pushes before them, so most updates are trees listed in post-order, and
  // some pop an empty stack, push onto a full one or leave entries at the end
  function automatic chw_neuron_state_t random_state(ref int depth, input bit last, input int mode);
    chw_neuron_state_t s = random_fields();
    if (mode == 3) begin
      deep_bits(s, depth);
    end else if (mode == 1) begin
      s.pop = POP_W'($urandom_range(0, 3));
    end else begin
      s.pop = POP_W'($urandom_range(0, (depth < 3) ? depth : 3));
    end
    depth = (depth > int'(s.pop)) ? depth - int'(s.pop) : 0;
    if (mode == 2) s.pop = '0;
    if (mode != 3) begin
      s.push = (mode == 2) ? 1'b1 : ((last && mode == 0) ? 1'b0 : 1'($urandom_range(0, 1)));
    end
    if (s.push && depth < TREE_STACK_DEPTH) depth++;
    return s;
  endfunction

  int x_next;

  // Idle cycles: with +gaps the lane's inputs other than valid take random values
  int gap_percent = -1;
  bit idle_before = 1'b0;
  bit pushed_before = 1'b0;

  task automatic idle(int cycles);
    repeat (cycles) begin
      lanes_lane_valid <= 1'b0;
      lanes_lane_state <= chw_neuron_state_t'({$urandom(), $urandom()});
      if (gap_percent >= 0) begin
        lanes_lane_first <= 1'($urandom_range(0, 1));
        lanes_lane_last  <= 1'($urandom_range(0, 1));
      end
      x_next <= int'($urandom_range(0, 65535)) - 32768;
      idle_before = 1'b1;
      @(posedge clk);
    end
  endtask

  function automatic int gap_length();
    return ($urandom_range(0, 7) == 0) ? $urandom_range(5, 12) : $urandom_range(1, 4);
  endfunction

  // Tree layouts in post-order, each a pop count and a push bit per compartment
  typedef struct {
    int pop;
    bit push;
  } tree_bits_t;

  tree_bits_t layout[$];

  function automatic void add_ternary(int levels, bit push);
    if (levels > 1) for (int k = 0; k < 3; k++) add_ternary(levels - 1, 1'b1);
    layout.push_back('{pop: (levels > 1) ? 3 : 0, push: push});
  endfunction

  function automatic void add_chain(int length, bit push);
    for (int k = 0; k < length; k++) begin
      layout.push_back('{pop: (k == 0) ? 0 : 1, push: (k == length - 1) ? push : 1'b1});
    end
  endfunction

  // The stack the layout needs without a depth limit, and its entries left at the end
  function automatic int layout_needs(output int left);
    int depth = 0;
    int peak = 0;
    foreach (layout[k]) begin
      depth = (depth > layout[k].pop) ? depth - layout[k].pop : 0;
      if (layout[k].push) depth++;
      if (depth > peak) peak = depth;
    end
    left = depth;
    return peak;
  endfunction

  // 0: the complete ternary tree of 121 compartments, which needs all 9 entries. 1: the
  // 94-compartment tree with its children listed deepest first, which needs 10
  task automatic run_tree(int shape);
    int points = $urandom_range(0, 7);
    int peak;
    int left;
    layout.delete();
    repeat (points) layout.push_back('{pop: 0, push: 1'b0});
    if (shape == 0) begin
      add_ternary(5, 1'b0);
    end else begin
      add_chain(6, 1'b1);
      add_chain(6, 1'b1);
      add_ternary(4, 1'b1);
      add_ternary(4, 1'b1);
      layout.push_back('{pop: 2, push: 1'b1});
      layout.push_back('{pop: 3, push: 1'b0});
    end
    repeat ($urandom_range(0, 128 - layout.size())) layout.push_back('{pop: 0, push: 1'b0});
    peak = layout_needs(left);
    if (left != 0 || peak != ((shape == 0) ? TREE_STACK_DEPTH : TREE_STACK_DEPTH + 1)) begin
      fail_check($sformatf("layout %0d needs %0d entries and leaves %0d", shape, peak, left));
    end
    if (shape == 0) cover_legal_deep++;
    else cover_tree_overflow++;
    run_update(layout.size(), 4, 1'b0);
  endtask

  bit previous_last = 1'b0;

  task automatic run_update(int count, int mode, bit gaps);
    int depth = 0;
    for (int n = 0; n < count; n++) begin
      chw_neuron_state_t s;
      int x;
      bit first = (n == 0);
      bit last = (n == count - 1);
      if (gap_percent >= 0) begin
        if ($urandom_range(0, 99) < gap_percent) idle(gap_length());
      end else begin
        while (gaps && ($urandom_range(0, 7) == 0)) idle(1);
      end
      if (mode == 4) begin
        s = random_fields();
        s.pop = POP_W'(layout[n].pop);
        s.push = layout[n].push;
      end else begin
        s = random_state(depth, last, mode);
      end
      if (idle_before) begin
        if (first) cover_gap_first++;
        if (last && !first) cover_gap_last++;
        if (!first && pushed_before && s.pop != 0) cover_gap_push_pop++;
      end else if (first && previous_last) begin
        cover_back_to_back++;
      end
      idle_before = 1'b0;
      pushed_before = s.push;
      previous_last = last;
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

    // With +gaps every idle cycle comes from idle(). Verilator kept the first of two nonblocking
    // assignments to valid made in one time step, which lost the next update's first neuron.
    if (gap_percent < 0) lanes_lane_valid <= 1'b0;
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

  int overflow = 0;

  initial begin
    int unsigned seed;
    int updates;
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("updates=%d", updates)) updates = 200;
    if (!$value$plusargs("test=%s", name)) name = "lif_lane_trees";
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = -1;
    if (!$value$plusargs("overflow=%d", overflow)) overflow = 0;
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
      // The lane reads the profiles as it takes a state, so they change between updates, after
      // an idle cycle. Otherwise, with +gaps, an update can follow the last one without a gap.
      if (gap_percent < 0) begin
        @(posedge clk);
        idle_before = 1'b1;
      end else if (update % 10 == 0) begin
        idle(1);
      end
      if (update % 10 == 0) random_profiles();
      if (overflow != 0) begin
        case (update % 6)
          0: run_tree(0);
          1: run_tree(1);
          2, 3, 4: run_update($urandom_range(20, 128), 3, 1'b0);
          default: run_update($urandom_range(1, 128), 1, 1'b0);
        endcase
      end else if (gap_percent >= 0) begin
        run_update(($urandom_range(0, 7) == 0) ? $urandom_range(1, 3) : $urandom_range(4, 130),
                   (update % 7 == 3) ? 1 : ((update % 11 == 5) ? 2 : 0), 1'b0);
      end else begin
        run_update($urandom_range(1, 130), (update % 7 == 3) ? 1 : ((update % 11 == 5) ? 2 : 0),
                   (update % 4 == 1));
      end
      if (gap_percent >= 0) begin
        if ($urandom_range(0, 3) != 0) idle(gap_length());
      end else begin
        repeat ($urandom_range(0, 3)) @(posedge clk);
        idle_before = 1'b1;
      end
    end
    idle(12);

    $display("INFO %0d results checked", checked);
    $display("INFO cover: OR-forced %0d, AND blocked %0d, join past a rail %0d, low-rail fire %0d",
             cover_or_forced, cover_and_blocked, cover_join_rail, cover_low_rail_fire);
    $display("INFO cover: empty pops %0d, dropped pushes %0d, left at the end %0d",
             cover_empty_pop, cover_dropped_push, cover_left);
    $display("INFO cover: pop and push at a full stack %0d, pops past the bottom %0d",
             cover_full_pop_push, cover_partial_pop);
    $display("INFO cover: dropped push at the last neuron %0d, first pops after leftovers %0d",
             cover_last_dropped, cover_first_after_left);
    $display("INFO cover: refractory pops %0d, rail entries joined %0d, single-neuron updates %0d",
             cover_refractory_pop, cover_rail_entry, cover_single);
    $display("INFO cover: gap before a first %0d, a last %0d, a pop after a push %0d, no gap %0d",
             cover_gap_first, cover_gap_last, cover_gap_push_pop, cover_back_to_back);
    $display("INFO cover: ternary tree of 121 %0d, tree of 94 listed deepest first %0d",
             cover_legal_deep, cover_tree_overflow);
    if (expected.size() != 0) fail_check($sformatf("%0d results missing", expected.size()));
    if (cover_or_forced == 0 || cover_and_blocked == 0 || cover_join_rail == 0 ||
        cover_low_rail_fire == 0 ||
        cover_empty_pop == 0 || cover_dropped_push == 0 || cover_left == 0)
      fail_check("a tree case was not reached");
    if (gap_percent >= 0 && (cover_gap_first == 0 || cover_gap_last == 0 ||
        cover_gap_push_pop == 0 || cover_back_to_back == 0 || cover_single == 0 ||
        cover_first_after_left == 0))
      fail_check("an idle-cycle case was not reached");
    if (overflow != 0 && (cover_full_pop_push == 0 || cover_partial_pop == 0 ||
        cover_last_dropped == 0 || cover_first_after_left == 0 || cover_refractory_pop == 0 ||
        cover_rail_entry == 0 || cover_legal_deep == 0 || cover_tree_overflow == 0))
      fail_check("a full-stack case was not reached");
    if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", name, errors);
      $fatal(1, "mismatches");
    end
    $display("PASS %s", name);
    $finish;
  end

endmodule
