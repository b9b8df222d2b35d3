// One current-based LIF lane, taking a neuron a cycle and returning its next state seven cycles
// later. The two decay products are built from three partial products each and kept at full width,
// then truncated toward zero, so the 24 x 13 multiply spans two stages at the core clock. A stack
// of compartment results sits at the voltage stage, and its pop, join, rail check, fire decision
// and push close in one cycle, so a parent takes its child's result from the neuron just before.

module chw_lif_lane
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage 1: the neuron state from its bank and the shared profiles
    input logic                             lanes_lane_valid,
    input logic                             lanes_lane_first,
    input logic                             lanes_lane_last,
    input chw_neuron_state_t                lanes_lane_state,
    input chw_profile_t      [PROFILES-1:0] lanes_lane_profiles,

    // Stage 2: the slot value read and cleared in the accumulators
    input logic signed [ACC_W-1:0] acc_lane_value,

    // Stage 8: the next state
    output logic                                  lane_lanes_valid,
    output chw_neuron_state_t                     lane_lanes_state,
    output logic                                  lane_lanes_fire,
    output logic              [    PAYLOAD_W-1:0] lane_lanes_payload,
    output logic              [LANE_ERRORS_W-1:0] lane_lanes_errors
);

  localparam int unsigned MULT_W = DECAY_W + 1;
  localparam int unsigned SLICE_W = STATE_W / 3;
  localparam int unsigned STATE_HI_W = STATE_W - 2 * SLICE_W;
  localparam int unsigned PART_W = SLICE_W + MULT_W;
  localparam int unsigned PART_HI_W = STATE_HI_W + MULT_W + 1;
  localparam int unsigned PRODUCT_W = STATE_W + MULT_W + 1;
  localparam int unsigned DIFF_W = STATE_W + 1;
  localparam int unsigned SUM_W = STATE_W + 3;
  localparam int unsigned POPS = 3;
  localparam int unsigned JOIN_SHIFTS = 1 << JOIN_SHIFT_W;
  localparam int unsigned DEPTH = TREE_STACK_DEPTH;
  localparam logic [MULT_W-1:0] DECAY_ONE = MULT_W'(1) << DECAY_W;
  localparam logic signed [STATE_W-1:0] STATE_MAX = {1'b0, {(STATE_W - 1) {1'b1}}};
  localparam logic signed [STATE_W-1:0] STATE_MIN = {1'b1, {(STATE_W - 1) {1'b0}}};

  typedef struct packed {
    logic                    first;
    logic                    last;
    logic [JOIN_SHIFT_W-1:0] join_shift;
    logic                    voltage_join;
    chw_fire_join_e          fire_join;
  } join_t;

  typedef struct packed {
    logic [POP_W-1:0]          pop;
    logic                      push;
    logic [REFRACT_W-1:0]      refractory;
    logic [PROFILE_W-1:0]      profile;
    logic signed [STATE_W-1:0] threshold;
    logic [REFRACT_W-1:0]      period;
    chw_reset_mode_e           reset_mode;
    logic                      graded;
    logic [SHIFT_W-1:0]        payload_shift;
  } late_t;

  typedef struct packed {
    join_t                     join_fields;
    late_t                     late;
    logic signed [STATE_W-1:0] voltage;
    logic signed [STATE_W-1:0] bias;
  } carry_t;

  // A stack entry keeps its voltage unsaturated, as the low bits of the sum and two rail flags,
  // so the join loop has no saturation multiplexer. The popping neuron takes a rail's value
  // from its shift select.
  typedef struct packed {
    logic                      fired;
    logic                      high;
    logic                      low;
    logic signed [STATE_W-1:0] voltage;
  } entry_t;

  typedef struct packed {
    logic [SUM_W-1:0] sum;
    logic [SUM_W-1:0] carry;
  } redundant_t;

  function automatic redundant_t carry_save(input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b,
                                            input logic [SUM_W-1:0] c);
    redundant_t result;
    result.sum   = a ^ b ^ c;
    result.carry = ((a & b) | (a & c) | (b & c)) << 1;
    return result;
  endfunction

  // Arithmetic right shift by a one-hot amount, sign-extended to the sum
  function automatic logic [SUM_W-1:0] shift_one_hot(input logic signed [STATE_W-1:0] value,
                                                     input logic [JOIN_SHIFTS-1:0] select);
    logic [SUM_W-1:0] result;
    result = '0;
    for (int amount = 0; amount < JOIN_SHIFTS; amount++) begin
      result = result | ({SUM_W{select[amount]}} & SUM_W'(value >>> amount));
    end
    return result;
  endfunction

  // Offset from entry k of the entry that it takes after a pop of pop entries, with one pushed
  // above them when push is set, clamped to the bottom of the stack
  function automatic int entry_offset(input int k, input logic push, input logic [POP_W-1:0] pop);
    int source;
    source = k - int'(push) + int'(pop);
    if (source > DEPTH - 1) begin
      source = DEPTH - 1;
    end
    return source - k;
  endfunction

  // Synthesis maps a plain add to a ripple chain, which misses the clock in the join loop, so the
  // loop's two adds are written as Kogge-Stone prefix adders.
  function automatic logic [SUM_W-1:0] prefix_add(input logic [SUM_W-1:0] a,
                                                  input logic [SUM_W-1:0] b);
    logic [SUM_W-1:0] generate_bits;
    logic [SUM_W-1:0] propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int span = 1; span < SUM_W; span = span * 2) begin
      for (int i = SUM_W - 1; i >= span; i--) begin
        generate_bits[i]  = generate_bits[i] | (propagate_bits[i] & generate_bits[i-span]);
        propagate_bits[i] = propagate_bits[i] & propagate_bits[i-span];
      end
    end
    return a ^ b ^ {generate_bits[SUM_W-2:0], 1'b0};
  endfunction

  // Stage 1: profile select and decay multipliers
  chw_profile_t profile_s1;
  carry_t carry_s1;

  assign profile_s1 = lanes_lane_profiles[lanes_lane_state.profile];

  logic unused_spare;
  assign unused_spare = lanes_lane_state.spare;

  always_comb begin
    carry_s1.join_fields.first = lanes_lane_first;
    carry_s1.join_fields.last = lanes_lane_last;
    carry_s1.join_fields.join_shift = profile_s1.hi.join_shift;
    carry_s1.join_fields.voltage_join = profile_s1.hi.voltage_join;
    carry_s1.join_fields.fire_join = profile_s1.hi.fire_join;
    carry_s1.late.pop = lanes_lane_state.pop;
    carry_s1.late.push = lanes_lane_state.push;
    carry_s1.late.refractory = lanes_lane_state.refractory;
    carry_s1.late.profile = lanes_lane_state.profile;
    carry_s1.late.threshold = profile_s1.hi.threshold;
    carry_s1.late.period = profile_s1.lo.refractory_period;
    carry_s1.late.reset_mode = profile_s1.lo.reset_mode;
    carry_s1.late.graded = profile_s1.lo.graded;
    carry_s1.late.payload_shift = profile_s1.lo.payload_shift;
    carry_s1.voltage = lanes_lane_state.voltage;
    carry_s1.bias = profile_s1.lo.bias;
  end

  logic valid_s2;
  carry_t carry_s2;
  logic signed [STATE_W-1:0] current_s2;
  logic [MULT_W-1:0] mult_current_s2;
  logic [MULT_W-1:0] mult_voltage_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= lanes_lane_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_lane_valid) begin
      carry_s2 <= carry_s1;
      current_s2 <= lanes_lane_state.current;
      mult_current_s2 <= DECAY_ONE - MULT_W'(profile_s1.lo.decay_current);
      mult_voltage_s2 <= DECAY_ONE - MULT_W'(profile_s1.lo.decay_voltage);
    end
  end

  // Stage 2: partial products
  // The state is split into two unsigned slices and a signed top slice, each multiplied by the
  // whole decay factor. Wider slices, or a split of the narrower factor, leave a carry chain in
  // this stage that misses the core clock.
  logic valid_s3;
  carry_t carry_s3;
  logic signed [ACC_W-1:0] input_s3;
  logic current_negative_s3;
  logic [PART_W-1:0] current_part_lo_s3;
  logic [PART_W-1:0] current_part_mid_s3;
  logic signed [PART_HI_W-1:0] current_part_hi_s3;
  logic [PART_W-1:0] voltage_part_lo_s3;
  logic [PART_W-1:0] voltage_part_mid_s3;
  logic signed [PART_HI_W-1:0] voltage_part_hi_s3;
  logic signed [STATE_HI_W-1:0] current_top_s2;
  logic signed [STATE_HI_W-1:0] voltage_top_s2;
  logic signed [MULT_W:0] current_factor_s2;
  logic signed [MULT_W:0] voltage_factor_s2;

  assign current_top_s2 = current_s2[STATE_W-1:2*SLICE_W];
  assign voltage_top_s2 = carry_s2.voltage[STATE_W-1:2*SLICE_W];
  assign current_factor_s2 = {1'b0, mult_current_s2};
  assign voltage_factor_s2 = {1'b0, mult_voltage_s2};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      carry_s3 <= carry_s2;
      input_s3 <= acc_lane_value;
      current_negative_s3 <= current_s2[STATE_W-1];
      current_part_lo_s3 <= PART_W'(current_s2[SLICE_W-1:0]) * PART_W'(mult_current_s2);
      current_part_mid_s3 <= PART_W'(current_s2[SLICE_W+:SLICE_W]) * PART_W'(mult_current_s2);
      current_part_hi_s3 <= current_top_s2 * current_factor_s2;
      voltage_part_lo_s3 <= PART_W'(carry_s2.voltage[SLICE_W-1:0]) * PART_W'(mult_voltage_s2);
      voltage_part_mid_s3 <= PART_W'(carry_s2.voltage[SLICE_W+:SLICE_W]) * PART_W'(mult_voltage_s2);
      voltage_part_hi_s3 <= voltage_top_s2 * voltage_factor_s2;
    end
  end

  // Stage 3: full products, truncated toward zero
  // Adding 4095 to a negative product before the arithmetic shift rounds it toward zero.
  logic signed [PRODUCT_W-1:0] current_product_s3;
  logic signed [PRODUCT_W-1:0] voltage_product_s3;
  logic signed [PRODUCT_W-1:0] current_round_s3;
  logic signed [PRODUCT_W-1:0] voltage_round_s3;

  assign current_round_s3 = current_negative_s3 ? PRODUCT_W'((1 << DECAY_W) - 1) : '0;
  assign voltage_round_s3 = carry_s3.voltage[STATE_W-1] ? PRODUCT_W'((1 << DECAY_W) - 1) : '0;
  assign current_product_s3 = (PRODUCT_W'(current_part_hi_s3) <<< (2 * SLICE_W)) +
      (PRODUCT_W'(current_part_mid_s3) << SLICE_W) + PRODUCT_W'(current_part_lo_s3) +
      current_round_s3;
  assign voltage_product_s3 = (PRODUCT_W'(voltage_part_hi_s3) <<< (2 * SLICE_W)) +
      (PRODUCT_W'(voltage_part_mid_s3) << SLICE_W) + PRODUCT_W'(voltage_part_lo_s3) +
      voltage_round_s3;

  // The shift drops the low bits, and the top bits only repeat the sign
  logic unused_product_bits;
  assign unused_product_bits = ^{current_product_s3[PRODUCT_W-1:DECAY_W+STATE_W],
                                 current_product_s3[DECAY_W-1:0],
                                 voltage_product_s3[PRODUCT_W-1:DECAY_W+STATE_W],
                                 voltage_product_s3[DECAY_W-1:0]};

  logic valid_s4;
  carry_t carry_s4;
  logic signed [ACC_W-1:0] input_s4;
  logic signed [STATE_W-1:0] current_decayed_s4;
  logic signed [STATE_W-1:0] voltage_decayed_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      carry_s4 <= carry_s3;
      input_s4 <= input_s3;
      current_decayed_s4 <= current_product_s3[DECAY_W+:STATE_W];
      voltage_decayed_s4 <= voltage_product_s3[DECAY_W+:STATE_W];
    end
  end

  // Stage 4: integrate the input, and add the bias to the decayed voltage
  logic valid_s5;
  join_t join_s5;
  late_t late_s5;
  logic signed [STATE_W-1:0] voltage_s5;
  logic signed [STATE_W-1:0] current_next_s5;
  logic signed [STATE_W:0] voltage_biased_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      join_s5 <= carry_s4.join_fields;
      late_s5 <= carry_s4.late;
      voltage_s5 <= carry_s4.voltage;
      current_next_s5 <= sat_state((STATE_W + 2)'(current_decayed_s4) + (STATE_W + 2)'(input_s4));
      voltage_biased_s5 <= (STATE_W + 1)'(voltage_decayed_s4) + (STATE_W + 1)'(carry_s4.bias);
    end
  end

  // Stage 5: the neuron's own terms of the sum, and the join controls
  // A refractory neuron enters the join with its held voltage and no popped terms, so the
  // join stage passes the voltage through unchanged. Its fire decision is masked there.
  logic refractory_s5;
  logic signed [SUM_W-1:0] own_s5;
  logic signed [SUM_W-1:0] own_over_s5;
  logic [POPS-1:0] pop_mask_s5;

  assign refractory_s5 = (late_s5.refractory != '0);
  assign own_s5 = refractory_s5 ? SUM_W'(voltage_s5) :
      SUM_W'(voltage_biased_s5) + SUM_W'(current_next_s5);
  assign own_over_s5 = SUM_W'(voltage_biased_s5) + SUM_W'(current_next_s5) -
      SUM_W'(late_s5.threshold);

  always_comb begin
    for (int k = 0; k < POPS; k++) begin
      pop_mask_s5[k] = (POP_W'(k) < late_s5.pop);
    end
  end

  logic [POPS-1:0] join_mask_s5;

  assign join_mask_s5 = (join_s5.voltage_join && !refractory_s5) ? pop_mask_s5 : '0;

  logic valid_s6;
  join_t join_s6;
  late_t late_s6;
  logic refractory_s6;
  logic signed [STATE_W-1:0] current_next_s6;
  logic [SUM_W-1:0] own_s6;
  logic [SUM_W-1:0] own_over_s6;
  logic [POPS-1:0] pop_mask_s6;
  logic [SUM_W-1:0] rail_high_term_s6;
  logic [SUM_W-1:0] rail_low_term_s6;
  logic threshold_min_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      join_s6 <= join_s5;
      late_s6 <= late_s5;
      refractory_s6 <= refractory_s5;
      current_next_s6 <= current_next_s5;
      own_s6 <= own_s5;
      own_over_s6 <= own_over_s5;
      pop_mask_s6 <= pop_mask_s5;
      threshold_min_s6 <= (late_s5.threshold == STATE_MIN);
      rail_high_term_s6 <= SUM_W'(STATE_MAX >>> join_s5.join_shift);
      rail_low_term_s6 <= SUM_W'(STATE_MIN >>> join_s5.join_shift);
    end
  end

  // Stage 6: the join loop
  // Entry 0 is the top of the stack, so a pop of k entries always takes entries 0 to k-1 and
  // shifts the rest up. The entry pushed here is popped by the next neuron of the lane in the
  // next cycle, so this stage must close from the stack registers back to them.
  entry_t [DEPTH-1:0] stack_q;
  logic [DEPTH-1:0] stack_valid_q;
  logic [DEPTH-1:0] held_s6;
  logic [POPS-1:0] taken_s6;
  logic [POPS-1:0] child_fired_s6;
  logic [POPS-1:0][SUM_W-1:0] term_s6;

  assign held_s6 = stack_valid_q;

  // The first neuron cleared the stack a stage earlier, and the voltage join and shift were
  // decoded there
  logic unused_join_fields;
  assign unused_join_fields = ^{join_s6.first, join_s6.voltage_join, join_s6.join_shift};

  // Each popped entry has its own registered shift select, already gated by whether the entry
  // joins, so neither the valid bits nor the select fan out into the shifters in the loop's
  // cycle. An entry's rail flags then choose between its shifted voltage and the rail's term.
  logic [POPS-1:0] joined_s6;
  logic [POPS-1:0][JOIN_SHIFTS-1:0] entry_select_s6;
  logic [POPS-1:0] railed_s6;

  always_comb begin
    for (int k = 0; k < POPS; k++) begin
      taken_s6[k] = pop_mask_s6[k] && held_s6[k];
      child_fired_s6[k] = taken_s6[k] && stack_q[k].fired;
      railed_s6[k] = stack_q[k].high || stack_q[k].low;
      term_s6[k] =
          ({SUM_W{!railed_s6[k]}} & shift_one_hot(stack_q[k].voltage, entry_select_s6[k])) |
          ({SUM_W{joined_s6[k] && stack_q[k].high}} & rail_high_term_s6) |
          ({SUM_W{joined_s6[k] && stack_q[k].low}} & rail_low_term_s6);
    end
  end

  // Carry-save sum of the popped terms, added once to the own sum and once to its difference
  // from the threshold, so the compare needs no add after the saturation
  redundant_t terms_s6;
  redundant_t total_s6;
  redundant_t total_over_s6;
  logic signed [SUM_W-1:0] sum_s6;
  logic signed [SUM_W-1:0] sum_over_s6;

  assign terms_s6 = carry_save(term_s6[0], term_s6[1], term_s6[2]);
  assign total_s6 = carry_save(own_s6, terms_s6.sum, terms_s6.carry);
  assign total_over_s6 = carry_save(own_over_s6, terms_s6.sum, terms_s6.carry);
  assign sum_s6 = prefix_add(total_s6.sum, total_s6.carry);
  assign sum_over_s6 = prefix_add(total_over_s6.sum, total_over_s6.carry);

  // Rails of the one saturation, and the compare of the saturated value
  // The saturated v' reaches the threshold exactly when the unsaturated sum does, or when the
  // threshold is the minimum, which v' always reaches. Above the rail both compares hold, and
  // below it only the minimum threshold is reached, so the fire decision needs no saturation.
  logic rail_high_s6;
  logic rail_low_s6;
  logic cross_s6;

  assign rail_high_s6 = !sum_s6[SUM_W-1] && (sum_s6[SUM_W-2:STATE_W-1] != '0);
  assign rail_low_s6 = sum_s6[SUM_W-1] && (sum_s6[SUM_W-2:STATE_W-1] != '1);
  assign cross_s6 = threshold_min_s6 || !sum_over_s6[SUM_W-1];

  // Fire join
  logic every_child_fired_s6;
  logic any_child_fired_s6;
  logic fire_s6;

  assign every_child_fired_s6 = &(child_fired_s6 | ~pop_mask_s6);
  assign any_child_fired_s6   = |child_fired_s6;

  always_comb begin
    case (join_s6.fire_join)
      FIRE_JOIN_AND: fire_s6 = cross_s6 && every_child_fired_s6;
      FIRE_JOIN_OR: fire_s6 = cross_s6 || any_child_fired_s6;
      default: fire_s6 = cross_s6;
    endcase
    if (refractory_s6) begin
      fire_s6 = 1'b0;
    end
  end

  // Pop, then push onto what is left
  // The valid bits follow the pop and push here. The entries take their next value through a
  // select that stage 5 works out for each entry and registers, because the pop and push fields
  // and the full flag would otherwise fan out to every bit of the stack through two decodes in
  // the loop's cycle. Source 0 is the pushed entry, and source 1 + d is the entry d - 1 below.
  localparam int unsigned SOURCES = POPS + 3;

  logic [DEPTH-1:0] popped_valid_s6;
  entry_t pushed_s6;
  logic push_kept_s6;
  logic [DEPTH-1:0][SOURCES-1:0] entry_source_s6;
  entry_t [DEPTH-1:0] stack_next_s6;
  logic [DEPTH-1:0] stack_valid_next_s6;

  always_comb begin
    popped_valid_s6 = held_s6;
    for (int k = 0; k < DEPTH; k++) begin
      for (int p = 1; p <= POPS; p++) begin
        if (late_s6.pop == POP_W'(p)) begin
          popped_valid_s6[k] = (k + p < DEPTH) ? held_s6[k+p] : 1'b0;
        end
      end
    end
  end

  assign pushed_s6 = '{
          fired: fire_s6,
          high: rail_high_s6,
          low: rail_low_s6,
          voltage: sum_s6[STATE_W-1:0]
      };

  always_comb begin
    stack_valid_next_s6 = popped_valid_s6;
    if (push_kept_s6) begin
      stack_valid_next_s6[0] = 1'b1;
      for (int k = 1; k < DEPTH; k++) begin
        stack_valid_next_s6[k] = popped_valid_s6[k-1];
      end
    end
  end

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      stack_next_s6[k] = '0;
      for (int s = 1; s < SOURCES; s++) begin
        if (entry_source_s6[k][s] && k + s >= 2 && k + s - 2 < DEPTH) begin
          stack_next_s6[k] = stack_next_s6[k] | stack_q[k+s-2];
        end
      end
      if (entry_source_s6[k][0]) begin
        stack_next_s6[k] = pushed_s6;
      end
    end
  end

  // The stack is emptied as the update's first neuron enters the stage before the loop. That
  // drops only what the previous update's last neuron left, and keeps the clear out of the loop.
  logic [DEPTH-1:0] stack_valid_d;

  always_comb begin
    if (valid_s5 && join_s5.first) begin
      stack_valid_d = '0;
    end else if (valid_s6) begin
      stack_valid_d = stack_valid_next_s6;
    end else begin
      stack_valid_d = stack_valid_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stack_valid_q <= '0;
    end else begin
      stack_valid_q <= stack_valid_d;
    end
  end

  // Selects of the neuron entering the loop, from the stack that it will find there
  // A push is dropped only when it pops nothing from a full stack. The entry that a push leaves
  // at k is the one the pops leave at k - 1, and a pop past the bottom repeats the bottom entry.
  // With no neuron entering, every entry keeps its value.
  logic push_kept_s5;
  logic [DEPTH-1:0][SOURCES-1:0] entry_source_s5;

  assign push_kept_s5 = late_s5.push && !(late_s5.pop == '0 && stack_valid_d[DEPTH-1]);

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      entry_source_s5[k] = SOURCES'(1) << 2;
      if (valid_s5) begin
        if (push_kept_s5 && k == 0) begin
          entry_source_s5[k] = SOURCES'(1);
        end else begin
          entry_source_s5[k] = SOURCES'(1) << (2 + entry_offset(k, push_kept_s5, late_s5.pop));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    entry_source_s6 <= entry_source_s5;
    if (valid_s5) begin
      push_kept_s6 <= push_kept_s5;
      for (int k = 0; k < POPS; k++) begin
        joined_s6[k] <= join_mask_s5[k] && stack_valid_d[k];
        entry_select_s6[k] <= (join_mask_s5[k] && stack_valid_d[k]) ?
            JOIN_SHIFTS'(1) << join_s5.join_shift : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    stack_q <= stack_next_s6;
  end

  // Compartment errors: empty pops, a dropped push, and the entries left after the lane's last
  // neuron
  logic [LANE_ERRORS_W-1:0] errors_s6;

  always_comb begin
    errors_s6 = '0;
    for (int k = 0; k < POPS; k++) begin
      errors_s6 = errors_s6 + LANE_ERRORS_W'(pop_mask_s6[k] && !held_s6[k]);
    end
    errors_s6 = errors_s6 + LANE_ERRORS_W'(late_s6.push && !push_kept_s6);
    if (join_s6.last) begin
      for (int k = 0; k < DEPTH; k++) begin
        errors_s6 = errors_s6 + LANE_ERRORS_W'(stack_valid_next_s6[k]);
      end
    end
  end

  logic valid_s7;
  late_t late_s7;
  logic refractory_s7;
  logic signed [STATE_W-1:0] current_next_s7;
  entry_t result_s7;
  logic signed [DIFF_W-1:0] over_sum_s7;
  logic signed [DIFF_W-1:0] over_max_s7;
  logic cross_s7;
  logic [LANE_ERRORS_W-1:0] errors_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      late_s7 <= late_s6;
      refractory_s7 <= refractory_s6;
      current_next_s7 <= current_next_s6;
      result_s7 <= pushed_s6;
      over_sum_s7 <= sum_over_s6[DIFF_W-1:0];
      over_max_s7 <= DIFF_W'(STATE_MAX) - DIFF_W'(late_s6.threshold);
      cross_s7 <= cross_s6;
      errors_s7 <= errors_s6;
    end
  end

  // Stage 7: saturation, payload and reset
  // The difference from the threshold comes from the join stage's compare. It is needed only
  // for a neuron that crossed, and at the lower rail that is a neuron at the minimum threshold,
  // whose difference is 0.
  // A neuron fired by the OR join below its threshold never rises: subtract and none keep v',
  // zero takes min(v', 0), and a graded payload is 0.
  logic signed [STATE_W-1:0] voltage_sat_s7;
  logic fire_s7;
  logic signed [DIFF_W-1:0] over_s7;
  logic [DIFF_W-1:0] over_shifted_s7;
  logic [PAYLOAD_W-1:0] payload_s7;
  logic signed [STATE_W-1:0] voltage_next_s7;
  logic [REFRACT_W-1:0] refractory_next_s7;

  always_comb begin
    if (result_s7.high) begin
      voltage_sat_s7 = STATE_MAX;
    end else if (result_s7.low) begin
      voltage_sat_s7 = STATE_MIN;
    end else begin
      voltage_sat_s7 = result_s7.voltage;
    end
  end

  assign fire_s7 = result_s7.fired;

  // The threshold was taken into the differences a stage earlier
  logic unused_threshold;
  assign unused_threshold = ^late_s7.threshold;

  always_comb begin
    if (result_s7.high) begin
      over_s7 = over_max_s7;
    end else if (result_s7.low) begin
      over_s7 = '0;
    end else begin
      over_s7 = over_sum_s7;
    end
  end
  assign over_shifted_s7 = over_s7 >> late_s7.payload_shift;

  always_comb begin
    payload_s7 = '0;
    if (fire_s7) begin
      if (!late_s7.graded) begin
        payload_s7 = PAYLOAD_BINARY;
      end else if (!cross_s7) begin
        payload_s7 = '0;
      end else if (over_shifted_s7 > DIFF_W'(PAYLOAD_GRADED_MAX)) begin
        payload_s7 = PAYLOAD_GRADED_MAX;
      end else begin
        payload_s7 = PAYLOAD_W'(over_shifted_s7);
      end
    end
  end

  always_comb begin
    voltage_next_s7 = voltage_sat_s7;
    if (fire_s7 && cross_s7) begin
      case (late_s7.reset_mode)
        RESET_ZERO, RESET_ZERO_ALT: voltage_next_s7 = '0;
        RESET_SUBTRACT: voltage_next_s7 = sat_state((STATE_W + 2)'(over_s7));
        default: voltage_next_s7 = voltage_sat_s7;
      endcase
    end else if (fire_s7) begin
      case (late_s7.reset_mode)
        RESET_ZERO, RESET_ZERO_ALT: begin
          voltage_next_s7 = voltage_sat_s7[STATE_W-1] ? voltage_sat_s7 : '0;
        end
        default: voltage_next_s7 = voltage_sat_s7;
      endcase
    end
  end

  always_comb begin
    if (refractory_s7) begin
      refractory_next_s7 = late_s7.refractory - 1'b1;
    end else if (fire_s7) begin
      refractory_next_s7 = late_s7.period;
    end else begin
      refractory_next_s7 = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_lanes_valid <= 1'b0;
    end else begin
      lane_lanes_valid <= valid_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      lane_lanes_state <= '{
          spare: 1'b0,
          pop: late_s7.pop,
          push: late_s7.push,
          profile: late_s7.profile,
          refractory: refractory_next_s7,
          voltage: voltage_next_s7,
          current: current_next_s7
      };
      lane_lanes_fire <= fire_s7;
      lane_lanes_payload <= payload_s7;
      lane_lanes_errors <= errors_s7;
    end
  end

endmodule
