// Contribution of one synapse entry: weight value times payload, and its delay slot, in two stages.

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
    input logic [             2:0] unpack_weight_width_m1,
    input logic                    unpack_weight_signed,
    input logic [       EXP_W-1:0] unpack_weight_exponent,
    input logic [ DELAY_MAX_W-1:0] unpack_weight_base,
    input logic [   PAYLOAD_W-1:0] unpack_weight_payload,

    output logic           weight_syn_valid,
    output chw_syn_event_t weight_syn_event,
    output logic           weight_syn_pending
);

  localparam int unsigned PRODUCT_W = ACC_W + PAYLOAD_W + 1;
  localparam int unsigned SCALE_SHIFT = 8;
  localparam int unsigned QUOTIENT_W = PRODUCT_W - SCALE_SHIFT;

  // Weight value
  logic [2:0] align_shift;
  logic [WEIGHT_MAX_W-1:0] aligned;
  logic signed [WEIGHT_MAX_W-1:0] signed_field;
  logic signed [ACC_W-1:0] extended;
  logic signed [ACC_W-1:0] value;
  logic signed [PRODUCT_W-1:0] product;

  assign align_shift = 3'd7 - unpack_weight_width_m1;
  assign aligned = unpack_weight_field << align_shift;
  assign signed_field = $signed(aligned) >>> align_shift;
  assign extended = unpack_weight_signed ? ACC_W'(signed_field) : $signed(
      ACC_W'(unpack_weight_field)
  );
  assign value = extended <<< unpack_weight_exponent;
  assign product = value * $signed({1'b0, unpack_weight_payload});

  // Delay slot
  logic [DELAY_MAX_W:0] delay_sum;
  logic [SLOT_W-1:0] delay;

  assign delay_sum = unpack_weight_base + unpack_weight_delay;
  assign delay = delay_sum[DELAY_MAX_W] ? {SLOT_W{1'b1}} : delay_sum[SLOT_W-1:0];

  // Product stage
  logic product_valid_q;
  logic signed [PRODUCT_W-1:0] product_q;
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
      target_q <= unpack_weight_target;
      slot_q <= syn_weight_slot_base + delay;
    end
  end

  assign weight_syn_pending = product_valid_q;

  // Scale toward zero and saturate
  // A negative product is biased by 255 before the arithmetic shift, which truncates toward zero.
  logic signed [PRODUCT_W-1:0] biased;
  logic signed [QUOTIENT_W-1:0] quotient;
  logic signed [ACC_W-1:0] contribution;

  assign biased = product_q + (product_q[PRODUCT_W-1] ? PRODUCT_W'(255) : PRODUCT_W'(0));
  assign quotient = QUOTIENT_W'(biased >>> SCALE_SHIFT);
  assign contribution = sat_acc((ACC_W + 2)'(quotient));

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
