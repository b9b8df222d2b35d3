// Window and extract stages of the synapse list unpacker. The window stage aligns 128 bits of the
// row pair at the plan's first bit and cuts an in-stream group descriptor for the plan stage,
// which waits for it. The extract stage cuts each entry's target, delay and weight fields out of
// the window at the entry's offset, and registers them with the entry's format.

module chw_syn_extract
  import chw_pkg::*;
#(
    parameter  bit          LEARNING = 1'b0,
    localparam int unsigned OFFSET_W = UNPACK_OFFSET_W
) (
    input logic clk,
    input logic rst_n,

    // Pipeline enable
    input logic unpack_extract_advance,

    // Plan stage
    input logic                                        unpack_extract_valid,
    input logic [ROW_SLOT_SEL_W-1:0]                   unpack_extract_slot,
    input logic [     ROW_BIT_W-1:0]                   unpack_extract_bit,
    input logic                                        unpack_extract_desc,
    input logic [       ROW_BIT_W:0]                   unpack_extract_desc_bit,
    input logic [  UNPACK_WIDTH-1:0]                   unpack_extract_lane_valid,
    input logic [  UNPACK_WIDTH-1:0][    OFFSET_W-1:0] unpack_extract_offset,
    input logic [  UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] unpack_extract_width_m1,
    input logic [  UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] unpack_extract_delay_w,
    input logic [  UNPACK_WIDTH-1:0]                   unpack_extract_signed,
    input logic [  UNPACK_WIDTH-1:0][       EXP_W-1:0] unpack_extract_exponent,
    input logic [  UNPACK_WIDTH-1:0][ DELAY_MAX_W-1:0] unpack_extract_base,
    input logic [  UNPACK_WIDTH-1:0][   PAYLOAD_W-1:0] unpack_extract_payload,

    // Row buffer
    input logic                                 rows_unpack_lead_copy,
    input logic [LEAD_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_lead_data,
    input logic [ ROW_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_data,

    // Window stage
    output logic            extract_unpack_desc_valid,
    output chw_group_desc_t extract_unpack_desc,
    output logic            extract_unpack_window_valid,
    output logic            extract_unpack_window_entries,

    // Extracted entries
    output logic [UNPACK_WIDTH-1:0]                   unpack_weight_valid,
    output logic [UNPACK_WIDTH-1:0][    NEURON_W-1:0] unpack_weight_target,
    output logic [UNPACK_WIDTH-1:0][ DELAY_MAX_W-1:0] unpack_weight_delay,
    output logic [UNPACK_WIDTH-1:0][WEIGHT_MAX_W-1:0] unpack_weight_field,
    output logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] unpack_weight_width_m1,
    output logic [UNPACK_WIDTH-1:0]                   unpack_weight_signed,
    output logic [UNPACK_WIDTH-1:0][       EXP_W-1:0] unpack_weight_exponent,
    output logic [UNPACK_WIDTH-1:0][ DELAY_MAX_W-1:0] unpack_weight_base,
    output logic [UNPACK_WIDTH-1:0][   PAYLOAD_W-1:0] unpack_weight_payload,

    // Entry positions for the sweep, learning build only
    output logic [UNPACK_WIDTH-1:0][    OFFSET_W-1:0] unpack_learn_offset,
    output logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] unpack_learn_delay_w
);

  localparam int unsigned WINDOW_W = UNPACK_WINDOW_W;

  typedef struct packed {
    logic                    valid;
    logic [OFFSET_W-1:0]     offset;
    logic [WIDTH_CODE_W-1:0] weight_w_m1;
    logic [WIDTH_CODE_W-1:0] delay_w;
    logic                    is_signed;
    logic [EXP_W-1:0]        exponent;
    logic [DELAY_MAX_W-1:0]  base_delay;
    logic [PAYLOAD_W-1:0]    payload;
  } lane_t;

  // Window stage
  logic [ROW_SLOT_SEL_W-1:0] next_slot;
  logic [2*SYN_ROW_W-1:0] row_pair;
  logic [   WINDOW_W-1:0] window;

  assign next_slot = unpack_extract_slot + ROW_SLOT_SEL_W'(1);
  // A plan from the lead slots reads them in the cycle their rows are copied into the buffer
  assign row_pair = rows_unpack_lead_copy ? {rows_unpack_lead_data[1], rows_unpack_lead_data[0]} :
      {rows_unpack_data[next_slot], rows_unpack_data[unpack_extract_slot]};
  assign window = WINDOW_W'(row_pair >> unpack_extract_bit);

  // The descriptor is cut in this stage already, so the next plan waits for it one cycle only.
  // Its bit in the row pair is added up in the plan stage, so it is cut by one shift beside the
  // window's alignment, not behind it, which keeps the group decode off a second shifter.
  assign extract_unpack_desc_valid = unpack_extract_valid && unpack_extract_desc;
  assign extract_unpack_desc = GROUP_DESC_W'(row_pair >> unpack_extract_desc_bit);

  // Window stage registers
  logic window_valid_q;
  logic [WINDOW_W-1:0] window_q;
  lane_t [UNPACK_WIDTH-1:0] window_lane_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid_q <= 1'b0;
    end else if (unpack_extract_advance) begin
      window_valid_q <= unpack_extract_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (unpack_extract_advance) begin
      window_q <= window;
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        window_lane_q[k] <= '{
            valid: unpack_extract_valid && unpack_extract_lane_valid[k],
            offset: unpack_extract_offset[k],
            weight_w_m1: unpack_extract_width_m1[k],
            delay_w: unpack_extract_delay_w[k],
            is_signed: unpack_extract_signed[k],
            exponent: unpack_extract_exponent[k],
            base_delay: unpack_extract_base[k],
            payload: unpack_extract_payload[k]
        };
      end
    end
  end

  assign extract_unpack_window_valid = window_valid_q;

  always_comb begin
    extract_unpack_window_entries = 1'b0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      extract_unpack_window_entries = extract_unpack_window_entries || window_lane_q[k].valid;
    end
  end

  // Extract stage
  logic [UNPACK_WIDTH-1:0][ ENTRY_MAX_W-1:0] entry_bits;
  logic [UNPACK_WIDTH-1:0][ DELAY_MAX_W-1:0] entry_delay;
  logic [UNPACK_WIDTH-1:0][WEIGHT_MAX_W-1:0] entry_weight;

  always_comb begin
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      logic [ENTRY_MAX_W-NEURON_W-1:0] upper;
      logic [WIDTH_CODE_W-1:0] delay_w;
      logic [WIDTH_CODE_W-1:0] weight_w_m1;
      delay_w = window_lane_q[k].delay_w;
      weight_w_m1 = window_lane_q[k].weight_w_m1;
      entry_bits[k] = ENTRY_MAX_W'(window_q >> window_lane_q[k].offset);
      upper = entry_bits[k][ENTRY_MAX_W-1:NEURON_W];
      entry_delay[k] = DELAY_MAX_W'(upper) & ~({DELAY_MAX_W{1'b1}} << delay_w);
      entry_weight[k] = WEIGHT_MAX_W'(upper >> delay_w) & weight_field_mask(weight_w_m1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpack_weight_valid <= '0;
    end else if (unpack_extract_advance) begin
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        unpack_weight_valid[k] <= window_valid_q && window_lane_q[k].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (unpack_extract_advance) begin
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        unpack_weight_target[k] <= entry_bits[k][NEURON_W-1:0];
        unpack_weight_delay[k] <= entry_delay[k];
        unpack_weight_field[k] <= entry_weight[k];
        unpack_weight_width_m1[k] <= window_lane_q[k].weight_w_m1;
        unpack_weight_signed[k] <= window_lane_q[k].is_signed;
        unpack_weight_exponent[k] <= window_lane_q[k].exponent;
        unpack_weight_base[k] <= window_lane_q[k].base_delay;
        unpack_weight_payload[k] <= window_lane_q[k].payload;
      end
    end
  end

  // Entry positions
  if (LEARNING) begin : g_learn
    always_ff @(posedge clk) begin
      if (unpack_extract_advance) begin
        for (int k = 0; k < UNPACK_WIDTH; k++) begin
          unpack_learn_offset[k]  <= window_lane_q[k].offset;
          unpack_learn_delay_w[k] <= window_lane_q[k].delay_w;
        end
      end
    end
  end else begin : g_no_learn
    assign unpack_learn_offset  = '0;
    assign unpack_learn_delay_w = '0;
  end

endmodule
