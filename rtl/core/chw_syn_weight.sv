// Contribution of one synapse entry and its delay slot, in two stages. The first multiplies the
// weight field by the payload, and the second applies the exponent and the division by 256 as one
// right shift, because value * p / 256 equals field * p / 2^(8 - exponent).

module chw_syn_weight
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              syn_weight_advance,
    input logic [SLOT_W-1:0] syn_weight_slot_base,

    input logic                    unpack_weight_valid,
    input logic [    NEURON_W-1:0] unpack_weight_target,
    input logic [ DELAY_MAX_W-1:0] unpack_weight_delay,
    input logic [WEIGHT_MAX_W-1:0] unpack_weight_field,
    input logic [WIDTH_CODE_W-1:0] unpack_weight_width_m1,
    input logic                    unpack_weight_signed,
    input logic [       EXP_W-1:0] unpack_weight_exponent,
    input logic [ DELAY_MAX_W-1:0] unpack_weight_base,
    input logic [   PAYLOAD_W-1:0] unpack_weight_payload,

    output logic           weight_syn_valid,
    output chw_syn_event_t weight_syn_event,
    output logic           weight_syn_pending
);

  localparam int unsigned FIELD_W = WEIGHT_MAX_W + 1;
  localparam int unsigned PRODUCT_W = FIELD_W + PAYLOAD_W + 1;
  localparam int unsigned SCALE_SHIFT = 8;
  localparam int unsigned SCALE_SHIFT_W = $clog2(SCALE_SHIFT + 1);
  localparam int unsigned QUOTIENT_W = ACC_W + 2;

  // Field value
  // The unpacker clears the bits above the field, so a negative field only needs them set.
  logic [WEIGHT_MAX_W-1:0] field_mask;
  logic field_negative;
  logic [WEIGHT_MAX_W-1:0] field_bits;
  logic signed [FIELD_W-1:0] field_value;
  logic signed [PRODUCT_W-1:0] product;

  assign field_mask = weight_field_mask(unpack_weight_width_m1);
  assign field_negative = unpack_weight_signed && unpack_weight_field[unpack_weight_width_m1];
  assign field_bits = field_negative ? (unpack_weight_field | ~field_mask) : unpack_weight_field;
  assign field_value = $signed({field_negative, field_bits});
  assign product = field_value * $signed({1'b0, unpack_weight_payload});

  // Delay slot
  logic [DELAY_MAX_W:0] delay_sum;
  logic [SLOT_W-1:0] delay;

  assign delay_sum = unpack_weight_base + unpack_weight_delay;
  assign delay = delay_sum[DELAY_MAX_W] ? {SLOT_W{1'b1}} : delay_sum[SLOT_W-1:0];

  // Product stage
  logic product_valid_q;
  logic signed [PRODUCT_W-1:0] product_q;
  logic [EXP_W-1:0] exponent_q;
  logic [NEURON_W-1:0] target_q;
  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else if (syn_weight_advance) begin
      product_valid_q <= unpack_weight_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (syn_weight_advance) begin
      product_q <= product;
      exponent_q <= unpack_weight_exponent;
      target_q <= unpack_weight_target;
      slot_q <= syn_weight_slot_base + delay;
    end
  end

  assign weight_syn_pending = product_valid_q;

  // Scale toward zero and saturate
  // A negative product is biased by one less than the divisor before the arithmetic shift, which
  // truncates toward zero.
  logic [SCALE_SHIFT_W-1:0] scale_shift;
  logic [SCALE_SHIFT-1:0] bias;
  logic signed [PRODUCT_W-1:0] biased;
  logic signed [QUOTIENT_W-1:0] quotient;
  logic signed [ACC_W-1:0] contribution;

  assign scale_shift = SCALE_SHIFT_W'(SCALE_SHIFT) - SCALE_SHIFT_W'(exponent_q);
  assign bias = product_q[PRODUCT_W-1] ? ({SCALE_SHIFT{1'b1}} >> exponent_q) : '0;
  assign biased = product_q + PRODUCT_W'(bias);
  assign quotient = QUOTIENT_W'(biased >>> scale_shift);
  assign contribution = sat_acc(quotient);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_syn_valid <= 1'b0;
    end else if (syn_weight_advance) begin
      weight_syn_valid <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (syn_weight_advance) begin
      weight_syn_event <= '{neuron: target_q, slot: slot_q, value: contribution};
    end
  end

endmodule
