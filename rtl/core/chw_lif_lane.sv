// One current-based LIF lane, taking a neuron a cycle and returning its next state six cycles
// later. The two decay products are built from three partial products each and kept at full width,
// then truncated toward zero, so the 24 x 13 multiply spans two stages at the core clock. The order
// of refractory hold, integration, saturation, fire and reset is fixed: current always decays and
// integrates, voltage is held while refractory.

module chw_lif_lane
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage 1: the neuron state from its bank and the shared profiles
    input logic                             lanes_lane_valid,
    input chw_neuron_state_t                lanes_lane_state,
    input chw_profile_t      [PROFILES-1:0] lanes_lane_profiles,

    // Stage 2: the slot value read and cleared in the accumulators
    input logic signed [ACC_W-1:0] acc_lane_value,

    // Stage 7: the next state
    output logic                              lane_lanes_valid,
    output chw_neuron_state_t                 lane_lanes_state,
    output logic                              lane_lanes_fire,
    output logic              [PAYLOAD_W-1:0] lane_lanes_payload
);

  localparam int unsigned MULT_W = DECAY_W + 1;
  localparam int unsigned SLICE_W = STATE_W / 3;
  localparam int unsigned STATE_HI_W = STATE_W - 2 * SLICE_W;
  localparam int unsigned PART_W = SLICE_W + MULT_W;
  localparam int unsigned PART_HI_W = STATE_HI_W + MULT_W + 1;
  localparam int unsigned PRODUCT_W = STATE_W + MULT_W + 1;
  localparam int unsigned DIFF_W = STATE_W + 1;
  localparam logic [MULT_W-1:0] DECAY_ONE = MULT_W'(1) << DECAY_W;
  localparam logic signed [STATE_W-1:0] STATE_MAX = {1'b0, {(STATE_W - 1) {1'b1}}};

  typedef struct packed {
    logic [REFRACT_W-1:0]      refractory;
    logic [PROFILE_W-1:0]      profile;
    logic signed [STATE_W-1:0] threshold;
    logic [REFRACT_W-1:0]      period;
    chw_reset_mode_e           reset_mode;
    logic                      graded;
    logic [SHIFT_W-1:0]        payload_shift;
  } late_t;

  typedef struct packed {
    late_t                     late;
    logic signed [STATE_W-1:0] voltage;
    logic signed [STATE_W-1:0] bias;
  } carry_t;

  // Stage 1: profile select and decay multipliers
  chw_profile_t profile_s1;
  carry_t carry_s1;

  assign profile_s1 = lanes_lane_profiles[lanes_lane_state.profile];

  logic unused_spare;
  assign unused_spare = ^{lanes_lane_state.spare, lanes_lane_state.pop, lanes_lane_state.push};

  always_comb begin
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
      late_s5 <= carry_s4.late;
      voltage_s5 <= carry_s4.voltage;
      current_next_s5 <= sat_state((STATE_W + 2)'(current_decayed_s4) + (STATE_W + 2)'(input_s4));
      voltage_biased_s5 <= (STATE_W + 1)'(voltage_decayed_s4) + (STATE_W + 1)'(carry_s4.bias);
    end
  end

  // Stage 5: one saturation of the three-term sum, or the held voltage
  logic valid_s6;
  late_t late_s6;
  logic signed [STATE_W-1:0] current_next_s6;
  logic signed [STATE_W-1:0] voltage_sum_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s5) begin
      late_s6 <= late_s5;
      current_next_s6 <= current_next_s5;
      if (late_s5.refractory != '0) begin
        voltage_sum_s6 <= voltage_s5;
      end else begin
        voltage_sum_s6 <=
            sat_state((STATE_W + 2)'(voltage_biased_s5) + (STATE_W + 2)'(current_next_s5));
      end
    end
  end

  // Stage 6: fire, payload and reset
  logic refractory_s6;
  logic signed [DIFF_W-1:0] over_s6;
  logic fire_s6;
  logic [DIFF_W-1:0] over_shifted_s6;
  logic [PAYLOAD_W-1:0] payload_s6;
  logic signed [STATE_W-1:0] voltage_next_s6;
  logic [REFRACT_W-1:0] refractory_next_s6;

  assign refractory_s6 = (late_s6.refractory != '0);
  assign over_s6 = DIFF_W'(voltage_sum_s6) - DIFF_W'(late_s6.threshold);
  assign fire_s6 = !refractory_s6 && !over_s6[DIFF_W-1];
  assign over_shifted_s6 = over_s6 >> late_s6.payload_shift;

  always_comb begin
    payload_s6 = '0;
    if (fire_s6) begin
      if (!late_s6.graded) begin
        payload_s6 = PAYLOAD_BINARY;
      end else if (over_shifted_s6 > DIFF_W'(PAYLOAD_GRADED_MAX)) begin
        payload_s6 = PAYLOAD_GRADED_MAX;
      end else begin
        payload_s6 = PAYLOAD_W'(over_shifted_s6);
      end
    end
  end

  always_comb begin
    voltage_next_s6 = voltage_sum_s6;
    if (fire_s6) begin
      case (late_s6.reset_mode)
        RESET_ZERO, RESET_ZERO_ALT: voltage_next_s6 = '0;
        RESET_SUBTRACT: begin
          if (over_s6 > DIFF_W'(STATE_MAX)) begin
            voltage_next_s6 = STATE_MAX;
          end else begin
            voltage_next_s6 = over_s6[STATE_W-1:0];
          end
        end
        default: voltage_next_s6 = voltage_sum_s6;
      endcase
    end
  end

  always_comb begin
    if (refractory_s6) begin
      refractory_next_s6 = late_s6.refractory - 1'b1;
    end else if (fire_s6) begin
      refractory_next_s6 = late_s6.period;
    end else begin
      refractory_next_s6 = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_lanes_valid <= 1'b0;
    end else begin
      lane_lanes_valid <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s6) begin
      lane_lanes_state <= '{
          spare: '0,
          pop: '0,
          push: 1'b0,
          profile: late_s6.profile,
          refractory: refractory_next_s6,
          voltage: voltage_next_s6,
          current: current_next_s6
      };
      lane_lanes_fire <= fire_s6;
      lane_lanes_payload <= payload_s6;
    end
  end

endmodule
