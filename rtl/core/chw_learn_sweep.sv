// Entry pipeline of the end-of-epoch sweep: takes up to four entries a cycle from the unpacker,
// reads the post trace of each target from its lane bank, rebuilds both traces over the epoch in
// eight stages and forms LTP, LTD and the new weight field, which the row cache writes back. Two
// batches share the banks' read ports, and a batch that waits for its rows in the cache holds the
// whole pipe, so entries leave in the order they came. We also hold the unpacker's next plan when
// the bits it may read meet a batch not yet merged.

module chw_learn_sweep
  import chw_pkg::*;
#(
    localparam int unsigned ENTRIES = UNPACK_WIDTH,
    localparam int unsigned LIST_TAG_W = PAYLOAD_W,
    localparam int unsigned POS_W = SWEEP_POS_W,
    localparam int unsigned SUM_W = 11,
    localparam int unsigned AHEAD = SWEEP_AHEAD
) (
    input logic clk,
    input logic rst_n,

    // Rule
    input logic [      EPOCH_W-1:0] seq_learn_epoch_len,
    input logic [     REWARD_W-1:0] seq_learn_reward,
    input logic [LEARN_SHIFT_W-1:0] learn_shift,
    input logic [      TRACE_W-1:0] learn_decay_pre,
    input logic [      TRACE_W-1:0] learn_decay_post,
    input logic [      TRACE_W-1:0] learn_bump,

    // Raw entries from the unpacker
    input  logic [       ENTRIES-1:0]                      unpack_learn_valid,
    input  logic [       ENTRIES-1:0][       NEURON_W-1:0] unpack_learn_target,
    input  logic [       ENTRIES-1:0][   WEIGHT_MAX_W-1:0] unpack_learn_field,
    input  logic [       ENTRIES-1:0][   WIDTH_CODE_W-1:0] unpack_learn_width_m1,
    input  logic [       ENTRIES-1:0]                      unpack_learn_signed,
    input  logic [       ENTRIES-1:0][     LIST_TAG_W-1:0] unpack_learn_tag,
    input  logic [       ENTRIES-1:0][UNPACK_OFFSET_W-1:0] unpack_learn_offset,
    input  logic [       ENTRIES-1:0][   WIDTH_CODE_W-1:0] unpack_learn_delay_w,
    input  logic [SYN_BIT_ADDR_W-1:0]                      unpack_learn_origin,
    input  logic [RANGE_LENGTH_W-1:0]                      unpack_learn_length,
    output logic                                           learn_unpack_advance,

    // Bits the unpacker's plans of the next cycle may read, and those its first two stages read
    input  logic [SYN_BIT_ADDR_W-1:0]                     unpack_learn_plan_origin,
    input  logic [RANGE_LENGTH_W-1:0]                     unpack_learn_plan_length,
    input  logic [ UNPACK_STAGES-1:0]                     unpack_learn_stage_valid,
    input  logic [ UNPACK_STAGES-1:0][SYN_BIT_ADDR_W-1:0] unpack_learn_stage_origin,
    input  logic [ UNPACK_STAGES-1:0][RANGE_LENGTH_W-1:0] unpack_learn_stage_length,
    output logic                                          learn_unpack_hold,

    // Post trace reads
    output logic       [LANES-1:0]                    learn_lanes_post_read_valid,
    output logic       [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index,
    input  chw_trace_t [LANES-1:0]                    lanes_learn_post_read_data,

    // Old pre trace words
    output logic       [   ENTRIES-1:0][LIST_TAG_W-1:0] sweep_pre_tag,
    input  chw_trace_t [   ENTRIES-1:0]                 pre_sweep_word,
    output logic                                        sweep_pre_consumed,
    output logic       [LIST_TAG_W-1:0]                 sweep_pre_consumed_tag,
    output logic                                        sweep_read_idle,

    // Row cache: the batch to write, and the rows of the six batches behind it
    output logic                                            sweep_cache_valid,
    output logic [SYN_ROW_ADDR_W-1:0]                       sweep_cache_row,
    output logic [       ENTRIES-1:0]                       sweep_cache_change,
    output logic [       ENTRIES-1:0][           POS_W-1:0] sweep_cache_pos,
    output logic [       ENTRIES-1:0][    WIDTH_CODE_W-1:0] sweep_cache_width_m1,
    output logic [       ENTRIES-1:0][    WEIGHT_MAX_W-1:0] sweep_cache_field,
    output logic [         AHEAD-1:0]                       sweep_cache_ahead_valid,
    output logic [         AHEAD-1:0][  SYN_ROW_ADDR_W-1:0] sweep_cache_ahead_row,
    output logic [         AHEAD-1:0][SWEEP_BATCH_ROWS-1:0] sweep_cache_ahead_need,
    input  logic                                            cache_sweep_merge,
    output logic                                            sweep_idle
);

  localparam int unsigned CHAIN = EPOCH_MAX;
  localparam int unsigned BANK_W = LANE_W;
  localparam int unsigned DIFF_W = SUM_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + REWARD_W;
  localparam int unsigned CLAMP_W = 10;
  localparam int unsigned VALUE_W = CLAMP_W + 1;

  typedef struct packed {
    logic                    valid;
    logic [TRACE_W-1:0]      p;
    logic [TRACE_W-1:0]      q;
    logic [TRACE_W-1:0]      pre_history;
    logic [TRACE_W-1:0]      post_history;
    logic [SUM_W-1:0]        ltp;
    logic [SUM_W-1:0]        ltd;
    logic [TRACE_W-1:0]      ltp_add;
    logic [TRACE_W-1:0]      ltd_add;
    logic [WEIGHT_MAX_W-1:0] field;
    logic [WIDTH_CODE_W-1:0] width_m1;
    logic                    is_signed;
    logic [POS_W-1:0]        pos;
  } chain_lane_t;

  // A batch's bit range and the rows it writes, carried from the decode stage to the write stage
  typedef struct packed {
    logic [SYN_BIT_ADDR_W-1:0]   origin;
    logic [RANGE_LENGTH_W-1:0]   length;
    logic [SWEEP_BATCH_ROWS-1:0] need;
  } batch_t;

  // Stages that hold a batch, beside the chain and the field stages: the unpacker's output, the
  // read and decode stages, and the write stage
  localparam int unsigned INPUT_STAGES = 1;
  localparam int unsigned READ_STAGES = 2;
  localparam int unsigned WRITE_STAGES = 1;
  localparam int unsigned PENDING = UNPACK_STAGES + INPUT_STAGES + READ_STAGES + CHAIN +
      SWEEP_FIELD_STAGES + WRITE_STAGES;

  // Pipe enable: everything from the decode stage on moves unless the cache holds the last stage
  logic flow;

  // Read window
  // Two batches read post traces at once: the one in the read stage first, then the one at the
  // unpacker's output on the banks left over. A grant's data comes back one cycle later and
  // follows its entry, so an entry may move on in the cycle of its grant.
  typedef struct packed {
    logic [NEURON_W-1:0]     target;
    logic [WEIGHT_MAX_W-1:0] field;
    logic [WIDTH_CODE_W-1:0] width_m1;
    logic                    is_signed;
    logic [LIST_TAG_W-1:0]   tag;
    logic [POS_W-1:0]        pos;
  } entry_t;

  entry_t [ENTRIES-1:0] in_entry;
  logic [ENTRIES-1:0] in_issued_q;
  logic [ENTRIES-1:0] in_late_q;
  chw_trace_t [ENTRIES-1:0] in_hold_q;
  chw_trace_t [ENTRIES-1:0] in_data;
  logic [ENTRIES-1:0] in_grant;
  logic any_valid;
  logic in_move;

  logic r_valid_q;
  logic [SYN_BIT_ADDR_W-1:0] r_origin_q;
  logic [RANGE_LENGTH_W-1:0] r_length_q;
  logic [ENTRIES-1:0] r_lane_q;
  entry_t [ENTRIES-1:0] r_entry_q;
  logic [ENTRIES-1:0] r_issued_q;
  logic [ENTRIES-1:0] r_late_q;
  chw_trace_t [ENTRIES-1:0] r_hold_q;
  chw_trace_t [ENTRIES-1:0] r_data;
  logic [ENTRIES-1:0] r_grant;
  logic covered;
  logic move;

  // Each entry's weight field is placed from the start of the batch's first row
  logic [ENTRIES-1:0][POS_W-1:0] in_pos;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      in_pos[k] = POS_W'(unpack_learn_origin[ROW_BIT_W-1:0]) + POS_W'(unpack_learn_offset[k]) +
          POS_W'(NEURON_W) + POS_W'(unpack_learn_delay_w[k]);
      in_entry[k] = '{
          target: unpack_learn_target[k],
          field: unpack_learn_field[k],
          width_m1: unpack_learn_width_m1[k],
          is_signed: unpack_learn_signed[k],
          tag: unpack_learn_tag[k],
          pos: in_pos[k]
      };
      in_data[k] = in_late_q[k] ? lanes_learn_post_read_data[in_entry[k].target[BANK_W-1:0]] :
          in_hold_q[k];
      r_data[k] = r_late_q[k] ? lanes_learn_post_read_data[r_entry_q[k].target[BANK_W-1:0]] :
          r_hold_q[k];
    end
  end

  // Grants, in order of age: the read stage's entries, then the unpacker's. An entry is granted
  // unless an older pending entry names its bank, which is the same as the bank being taken by an
  // older grant, and the comparisons run side by side to keep them off the lanes' read path.
  localparam int unsigned WINDOW = 2 * ENTRIES;

  logic [WINDOW-1:0] window_pending;
  logic [WINDOW-1:0][NEURON_W-1:0] window_target;
  logic [WINDOW-1:0] window_grant;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      window_pending[k] = r_lane_q[k] && !r_issued_q[k];
      window_target[k] = r_entry_q[k].target;
      window_pending[ENTRIES+k] = unpack_learn_valid[k] && !in_issued_q[k];
      window_target[ENTRIES+k] = in_entry[k].target;
    end
    for (int k = 0; k < WINDOW; k++) begin
      logic blocked;
      blocked = 1'b0;
      for (int j = 0; j < k; j++) begin
        blocked = blocked || (window_pending[j] &&
            (window_target[j][BANK_W-1:0] == window_target[k][BANK_W-1:0]));
      end
      window_grant[k] = window_pending[k] && !blocked;
    end
    r_grant  = window_grant[ENTRIES-1:0];
    in_grant = window_grant[WINDOW-1:ENTRIES];
  end

  always_comb begin
    learn_lanes_post_read_valid = '0;
    learn_lanes_post_read_index = '0;
    for (int b = 0; b < LANES; b++) begin
      for (int k = 0; k < WINDOW; k++) begin
        if (window_grant[k] && (window_target[k][BANK_W-1:0] == BANK_W'(b))) begin
          learn_lanes_post_read_valid[b] = 1'b1;
          learn_lanes_post_read_index[b] = learn_lanes_post_read_index[b] |
              window_target[k][NEURON_W-1:BANK_W];
        end
      end
    end
  end

  assign covered = (r_lane_q & ~(r_issued_q | r_grant)) == '0;
  assign move = flow && r_valid_q && covered;
  assign any_valid = unpack_learn_valid != '0;
  assign in_move = any_valid && (!r_valid_q || move);
  assign learn_unpack_advance = !any_valid || in_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_issued_q <= '0;
      in_late_q <= '0;
      r_valid_q <= 1'b0;
      r_lane_q <= '0;
      r_issued_q <= '0;
      r_late_q <= '0;
    end else begin
      if (learn_unpack_advance) begin
        in_issued_q <= '0;
        in_late_q   <= '0;
      end else begin
        in_issued_q <= in_issued_q | in_grant;
        in_late_q   <= in_grant;
      end
      if (in_move) begin
        r_valid_q  <= 1'b1;
        r_lane_q   <= unpack_learn_valid;
        r_issued_q <= in_issued_q | in_grant;
        r_late_q   <= in_grant;
      end else if (move) begin
        r_valid_q <= 1'b0;
        r_lane_q  <= '0;
        r_late_q  <= '0;
      end else begin
        r_issued_q <= r_issued_q | r_grant;
        r_late_q   <= r_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!learn_unpack_advance) begin
      in_hold_q <= in_data;
    end
    if (in_move) begin
      r_origin_q <= unpack_learn_origin;
      r_length_q <= unpack_learn_length;
      r_entry_q  <= in_entry;
      r_hold_q   <= in_data;
    end else begin
      r_hold_q <= r_data;
    end
  end

  // The ring slot of the last entry taken stays protected until a later axon is taken
  always_comb begin
    sweep_pre_consumed_tag = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      sweep_pre_tag[k] = r_entry_q[k].tag;
      if (r_lane_q[k]) begin
        sweep_pre_consumed_tag = r_entry_q[k].tag;
      end
    end
  end

  assign sweep_pre_consumed = move;
  assign sweep_read_idle = !r_valid_q;

  // Decode stage
  logic d_valid_q;
  logic [SYN_BIT_ADDR_W-1:0] d_origin_q;
  logic [RANGE_LENGTH_W-1:0] d_length_q;
  logic [ENTRIES-1:0] d_lane_valid_q;
  logic [ENTRIES-1:0] d_late_q;
  logic [ENTRIES-1:0][BANK_W-1:0] d_bank_q;
  chw_trace_t [ENTRIES-1:0] d_post_q;
  chw_trace_t [ENTRIES-1:0] d_pre_q;
  logic [ENTRIES-1:0][WEIGHT_MAX_W-1:0] d_field_q;
  logic [ENTRIES-1:0][WIDTH_CODE_W-1:0] d_width_m1_q;
  logic [ENTRIES-1:0] d_signed_q;
  logic [ENTRIES-1:0][POS_W-1:0] d_pos_q;
  chw_trace_t [ENTRIES-1:0] d_post;
  logic [SWEEP_BATCH_ROWS-1:0] d_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      d_lane_valid_q <= '0;
      d_late_q <= '0;
    end else begin
      if (flow) begin
        d_valid_q <= move;
        d_lane_valid_q <= move ? r_lane_q : '0;
      end
      d_late_q <= move ? r_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (move) begin
      d_origin_q <= r_origin_q;
      d_length_q <= r_length_q;
      for (int k = 0; k < ENTRIES; k++) begin
        d_bank_q[k] <= r_entry_q[k].target[BANK_W-1:0];
        d_post_q[k] <= r_data[k];
        d_pre_q[k] <= pre_sweep_word[k];
        d_field_q[k] <= r_entry_q[k].field;
        d_width_m1_q[k] <= r_entry_q[k].width_m1;
        d_signed_q[k] <= r_entry_q[k].is_signed;
        d_pos_q[k] <= r_entry_q[k].pos;
      end
    end else begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (d_late_q[k]) begin
          d_post_q[k] <= lanes_learn_post_read_data[d_bank_q[k]];
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      d_post[k] = d_late_q[k] ? lanes_learn_post_read_data[d_bank_q[k]] : d_post_q[k];
    end
  end

  assign d_need = sweep_batch_need(d_lane_valid_q, d_pos_q, d_width_m1_q);

  // Trace chain
  // Stage k rebuilds P(k) and Q(k), adds P(k) to LTP when the target fired in step k and the
  // decayed Q(k-1) to LTD when the axon spiked in step k. Histories are cut to the epoch first.
  logic [TRACE_W-1:0] epoch_mask;
  chain_lane_t [ENTRIES-1:0] chain_in;
  batch_t chain_batch_in;
  chain_lane_t [CHAIN-1:0][ENTRIES-1:0] chain_q;
  logic [CHAIN-1:0] chain_valid_q;
  batch_t [CHAIN-1:0] chain_batch_q;

  assign epoch_mask = TRACE_W'(((TRACE_W + 1)'(1) << seq_learn_epoch_len) - (TRACE_W + 1)'(1));
  assign chain_batch_in = '{origin: d_origin_q, length: d_length_q, need: d_need};

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      chain_in[k] = '{
          valid: d_lane_valid_q[k],
          p: d_pre_q[k].start,
          q: d_post[k].start,
          pre_history: d_pre_q[k].history & epoch_mask,
          post_history: d_post[k].history & epoch_mask,
          ltp: '0,
          ltd: '0,
          ltp_add: '0,
          ltd_add: '0,
          field: d_field_q[k],
          width_m1: d_width_m1_q[k],
          is_signed: d_signed_q[k],
          pos: d_pos_q[k]
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid_q <= '0;
    end else if (flow) begin
      chain_valid_q <= {chain_valid_q[CHAIN-2:0], d_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (flow) begin
      for (int s = 0; s < CHAIN; s++) begin
        chain_batch_q[s] <= (s == 0) ? chain_batch_in : chain_batch_q[s-1];
        for (int k = 0; k < ENTRIES; k++) begin
          chain_lane_t lane;
          logic [TRACE_W-1:0] post_decayed;
          logic [TRACE_W-1:0] pre_next;
          lane = (s == 0) ? chain_in[k] : chain_q[s-1][k];
          post_decayed = trace_decay(lane.q, learn_decay_post);
          pre_next = trace_step(lane.p, learn_decay_pre, learn_bump, lane.pre_history[s]);
          chain_q[s][k] <= lane;
          chain_q[s][k].p <= pre_next;
          chain_q[s][k].q <= trace_step(lane.q, learn_decay_post, learn_bump, lane.post_history[s]);
          chain_q[s][k].ltp <= lane.ltp + SUM_W'(lane.ltp_add);
          chain_q[s][k].ltd <= lane.ltd + SUM_W'(lane.ltd_add);
          chain_q[s][k].ltp_add <= lane.post_history[s] ? pre_next : '0;
          chain_q[s][k].ltd_add <= lane.pre_history[s] ? post_decayed : '0;
        end
      end
    end
  end

  // Sums
  // Each chain stage adds the previous stage's terms, which keeps the add off the multiply, so
  // the last terms are added here.
  logic m0_valid_q;
  batch_t m0_batch_q;
  logic [ENTRIES-1:0] m0_lane_valid_q;
  logic [ENTRIES-1:0][DIFF_W-1:0] m0_difference_q;
  logic [ENTRIES-1:0][REWARD_W-1:0] m0_reward_q;
  logic [ENTRIES-1:0][WEIGHT_MAX_W-1:0] m0_field_q;
  logic [ENTRIES-1:0][WIDTH_CODE_W-1:0] m0_width_m1_q;
  logic [ENTRIES-1:0] m0_signed_q;
  logic [ENTRIES-1:0][POS_W-1:0] m0_pos_q;
  logic [ENTRIES-1:0][SUM_W-1:0] last_ltp;
  logic [ENTRIES-1:0][SUM_W-1:0] last_ltd;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      last_ltp[k] = chain_q[CHAIN-1][k].ltp + SUM_W'(chain_q[CHAIN-1][k].ltp_add);
      last_ltd[k] = chain_q[CHAIN-1][k].ltd + SUM_W'(chain_q[CHAIN-1][k].ltd_add);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m0_valid_q <= 1'b0;
    end else if (flow) begin
      m0_valid_q <= chain_valid_q[CHAIN-1];
    end
  end

  always_ff @(posedge clk) begin
    if (flow) begin
      m0_batch_q <= chain_batch_q[CHAIN-1];
      for (int k = 0; k < ENTRIES; k++) begin
        m0_lane_valid_q[k] <= chain_q[CHAIN-1][k].valid;
        m0_difference_q[k] <= DIFF_W'(last_ltp[k]) - DIFF_W'(last_ltd[k]);
        // Each lane has its own copy of the reward, which drives a multiplier. An empty lane takes
        // 0, which keeps the copies apart in synthesis, and its product is not used.
        m0_reward_q[k] <= chain_q[CHAIN-1][k].valid ? seq_learn_reward : '0;
        m0_field_q[k] <= chain_q[CHAIN-1][k].field;
        m0_width_m1_q[k] <= chain_q[CHAIN-1][k].width_m1;
        m0_signed_q[k] <= chain_q[CHAIN-1][k].is_signed;
        m0_pos_q[k] <= chain_q[CHAIN-1][k].pos;
      end
    end
  end

  // Scaled difference
  logic m1_valid_q;
  batch_t m1_batch_q;
  logic [ENTRIES-1:0] m1_lane_valid_q;
  logic [ENTRIES-1:0][PRODUCT_W-1:0] m1_product_q;
  logic [ENTRIES-1:0][WEIGHT_MAX_W-1:0] m1_field_q;
  logic [ENTRIES-1:0][WIDTH_CODE_W-1:0] m1_width_m1_q;
  logic [ENTRIES-1:0] m1_signed_q;
  logic [ENTRIES-1:0][POS_W-1:0] m1_pos_q;
  logic [ENTRIES-1:0][LEARN_SHIFT_W-1:0] m1_shift_q;
  logic [PRODUCT_W-1:0] round_bias;

  // A negative product carries the bias of the rounding toward zero, so the next stage only
  // shifts. The operands' signs tell a negative product, and the bias leaves a zero at zero.
  assign round_bias = (PRODUCT_W'(1) << learn_shift) - PRODUCT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m1_valid_q <= 1'b0;
    end else if (flow) begin
      m1_valid_q <= m0_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (flow) begin
      m1_batch_q <= m0_batch_q;
      for (int k = 0; k < ENTRIES; k++) begin
        logic toward_zero;
        toward_zero = m0_reward_q[k][REWARD_W-1] ^ m0_difference_q[k][DIFF_W-1];
        // Each lane has its own copy of the shift, which drives a wide shifter. An empty lane
        // takes 0, which keeps the copies apart in synthesis, and its result is not used.
        m1_shift_q[k] <= m0_lane_valid_q[k] ? learn_shift : '0;
        m1_lane_valid_q[k] <= m0_lane_valid_q[k];
        m1_product_q[k] <= PRODUCT_W'(PRODUCT_W'($signed(
            m0_reward_q[k]
        )) * PRODUCT_W'($signed(
            m0_difference_q[k]
        ))) + (toward_zero ? round_bias : '0);
        m1_field_q[k] <= m0_field_q[k];
        m1_width_m1_q[k] <= m0_width_m1_q[k];
        m1_signed_q[k] <= m0_signed_q[k];
        m1_pos_q[k] <= m0_pos_q[k];
      end
    end
  end

  // New field: the product shifted toward zero, added and clamped to the field
  logic m2_valid_q;
  batch_t m2_batch_q;
  logic [ENTRIES-1:0] m2_lane_valid_q;
  logic [ENTRIES-1:0][WEIGHT_MAX_W-1:0] m2_old_field_q;
  logic [ENTRIES-1:0][WEIGHT_MAX_W-1:0] m2_field_q;
  logic [ENTRIES-1:0][WIDTH_CODE_W-1:0] m2_width_m1_q;
  logic [ENTRIES-1:0][POS_W-1:0] m2_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m2_valid_q <= 1'b0;
    end else if (flow) begin
      m2_valid_q <= m1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (flow) begin
      m2_batch_q <= m1_batch_q;
      for (int k = 0; k < ENTRIES; k++) begin
        logic signed [PRODUCT_W-1:0] delta;
        logic signed [CLAMP_W-1:0] step;
        logic signed [VALUE_W-1:0] value;
        logic signed [VALUE_W-1:0] low;
        logic signed [VALUE_W-1:0] high;
        logic [WEIGHT_MAX_W-1:0] width_mask;
        logic [WEIGHT_MAX_W-1:0] field_new;
        width_mask = weight_field_mask(m1_width_m1_q[k]);
        delta = $signed(m1_product_q[k]) >>> m1_shift_q[k];
        // A step beyond +-512 clamps any field as the whole step would, so the add and the
        // compares below are only VALUE_W bits wide.
        if (!delta[PRODUCT_W-1] && (delta[PRODUCT_W-2:CLAMP_W-1] != '0)) begin
          step = $signed({1'b0, {(CLAMP_W - 1) {1'b1}}});
        end else if (delta[PRODUCT_W-1] && (delta[PRODUCT_W-2:CLAMP_W-1] != '1)) begin
          step = $signed({1'b1, {(CLAMP_W - 1) {1'b0}}});
        end else begin
          step = CLAMP_W'(delta);
        end
        if (m1_signed_q[k]) begin
          value = VALUE_W'($signed(m1_field_q[k] << (WIDTH_CODE_MAX - m1_width_m1_q[k])) >>>
                           (WIDTH_CODE_MAX - m1_width_m1_q[k]));
          high = VALUE_W'(width_mask >> 1);
          low = -high - VALUE_W'(1);
        end else begin
          value = VALUE_W'({1'b0, m1_field_q[k]});
          high  = VALUE_W'({1'b0, width_mask});
          low   = '0;
        end
        value = value + VALUE_W'(step);
        if (value > high) begin
          value = high;
        end else if (value < low) begin
          value = low;
        end
        field_new = WEIGHT_MAX_W'(value) & width_mask;
        m2_lane_valid_q[k] <= m1_lane_valid_q[k];
        m2_old_field_q[k] <= m1_field_q[k];
        m2_field_q[k] <= field_new;
        m2_width_m1_q[k] <= m1_width_m1_q[k];
        m2_pos_q[k] <= m1_pos_q[k];
      end
    end
  end

  // Write stage, held until the cache has the rows
  logic w_valid_q;
  logic [SYN_BIT_ADDR_W-1:0] w_origin_q;
  logic [RANGE_LENGTH_W-1:0] w_length_q;

  assign flow = !(w_valid_q && !cache_sweep_merge);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (flow) begin
      w_valid_q <= m2_valid_q;
    end
  end

  // High bits of the origin stepped up and down, for the read hazard below
  localparam int unsigned HIGH_W = SYN_BIT_ADDR_W - RANGE_LENGTH_W;

  logic [HIGH_W-1:0] w_high_up_q;
  logic [HIGH_W-1:0] w_high_down_q;

  always_ff @(posedge clk) begin
    if (flow) begin
      w_origin_q <= m2_batch_q.origin;
      w_high_up_q <= m2_batch_q.origin[SYN_BIT_ADDR_W-1-:HIGH_W] + HIGH_W'(1);
      w_high_down_q <= m2_batch_q.origin[SYN_BIT_ADDR_W-1-:HIGH_W] - HIGH_W'(1);
      w_length_q <= m2_batch_q.length;
      for (int k = 0; k < ENTRIES; k++) begin
        sweep_cache_change[k] <= m2_lane_valid_q[k] && (m2_field_q[k] != m2_old_field_q[k]);
      end
      sweep_cache_pos <= m2_pos_q;
      sweep_cache_width_m1 <= m2_width_m1_q;
      sweep_cache_field <= m2_field_q;
    end
  end

  assign sweep_cache_valid = w_valid_q;
  assign sweep_cache_row   = w_origin_q[SYN_BIT_ADDR_W-1:SYN_BIT_ADDR_W-SYN_ROW_ADDR_W];

  // Batches behind the write stage, nearest first: the field stages, then the last chain stages
  logic   [AHEAD-1:0] ahead_valid;
  batch_t [AHEAD-1:0] ahead_batch;

  always_comb begin
    ahead_valid[SWEEP_FIELD_STAGES-1:0] = {m0_valid_q, m1_valid_q, m2_valid_q};
    ahead_batch[SWEEP_FIELD_STAGES-1:0] = {m0_batch_q, m1_batch_q, m2_batch_q};
    for (int j = 0; j < SWEEP_AHEAD_CHAIN; j++) begin
      ahead_valid[SWEEP_FIELD_STAGES+j] = chain_valid_q[CHAIN-1-j];
      ahead_batch[SWEEP_FIELD_STAGES+j] = chain_batch_q[CHAIN-1-j];
    end
    for (int b = 0; b < AHEAD; b++) begin
      sweep_cache_ahead_row[b]  = ahead_batch[b].origin[SYN_BIT_ADDR_W-1-:SYN_ROW_ADDR_W];
      sweep_cache_ahead_need[b] = ahead_batch[b].need;
    end
  end

  assign sweep_cache_ahead_valid = ahead_valid;

  // Read hazard
  // The unpacker's next plan waits while the bits it may read meet those of a batch not yet merged,
  // so every rewrite is seen by every later read, also where lists overlap. The hold is worked out
  // a cycle ahead and registered, which keeps the twenty-bit compares off the unpacker's plan
  // decision. A batch that merges in this cycle still counts, so the hold errs only toward waiting.
  // Packed lists never meet, because each batch ends where the next begins. Ranges are short, so a
  // 20-bit difference below the length tells. We subtract only the bits below the range length and
  // compare the high bits for equality, against the batch's high bits plus or minus one where the
  // low bits borrow. Those come from registers, so no 20-bit carry chain follows the plan origin.
  logic [PENDING-1:0] pending_valid;
  logic [PENDING*SYN_BIT_ADDR_W-1:0] pending_origin;
  logic [PENDING*RANGE_LENGTH_W-1:0] pending_length;
  logic [CHAIN-1:0][SYN_BIT_ADDR_W-1:0] chain_origin;
  logic [CHAIN-1:0][RANGE_LENGTH_W-1:0] chain_length;
  logic [PENDING-1:0][HIGH_W-1:0] pending_high;
  logic [PENDING-1:0][HIGH_W-1:0] pending_high_up;
  logic [PENDING-1:0][HIGH_W-1:0] pending_high_down;
  logic [HIGH_W-1:0] plan_high;
  logic [RANGE_LENGTH_W-1:0] plan_low;
  logic plan_meets_pending;

  always_comb begin
    for (int s = 0; s < CHAIN; s++) begin
      chain_origin[s] = chain_batch_q[s].origin;
      chain_length[s] = chain_batch_q[s].length;
    end
  end

  always_comb begin
    pending_valid = {
      unpack_learn_stage_valid,
      any_valid,
      r_valid_q,
      d_valid_q,
      chain_valid_q,
      m0_valid_q,
      m1_valid_q,
      m2_valid_q,
      w_valid_q
    };
    pending_origin = {
      unpack_learn_stage_origin,
      unpack_learn_origin,
      r_origin_q,
      d_origin_q,
      chain_origin,
      m0_batch_q.origin,
      m1_batch_q.origin,
      m2_batch_q.origin,
      w_origin_q
    };
    pending_length = {
      unpack_learn_stage_length,
      unpack_learn_length,
      r_length_q,
      d_length_q,
      chain_length,
      m0_batch_q.length,
      m1_batch_q.length,
      m2_batch_q.length,
      w_length_q
    };
  end

  // High bits of each batch, and those bits plus and minus one, from registers only. The write
  // stage's steps are registered with it, because its origin flops also drive the cache's row
  // compares ahead of the merge and must not carry the steps' load.
  always_comb begin
    for (int i = 0; i < PENDING; i++) begin
      pending_high[i] = pending_origin[i*SYN_BIT_ADDR_W+RANGE_LENGTH_W+:HIGH_W];
      pending_high_up[i] = pending_high[i] + HIGH_W'(1);
      pending_high_down[i] = pending_high[i] - HIGH_W'(1);
    end
    pending_high_up[0]   = w_high_up_q;
    pending_high_down[0] = w_high_down_q;
  end

  assign plan_high = unpack_learn_plan_origin[SYN_BIT_ADDR_W-1:RANGE_LENGTH_W];
  assign plan_low  = unpack_learn_plan_origin[RANGE_LENGTH_W-1:0];

  always_comb begin
    plan_meets_pending = 1'b0;
    for (int i = 0; i < PENDING; i++) begin
      logic [RANGE_LENGTH_W-1:0] pending_low;
      logic [RANGE_LENGTH_W:0] after_pending_low;
      logic [RANGE_LENGTH_W:0] after_plan_low;
      logic after_pending_near;
      logic after_plan_near;
      pending_low = pending_origin[i*SYN_BIT_ADDR_W+:RANGE_LENGTH_W];
      after_pending_low = {1'b0, plan_low} - {1'b0, pending_low};
      after_plan_low = {1'b0, pending_low} - {1'b0, plan_low};

      // The top bit of each low difference is its borrow
      after_pending_near = after_pending_low[RANGE_LENGTH_W] ? (plan_high == pending_high_up[i]) :
          (plan_high == pending_high[i]);
      after_plan_near = after_plan_low[RANGE_LENGTH_W] ? (plan_high == pending_high_down[i]) :
          (plan_high == pending_high[i]);

      if (pending_valid[i] &&
          ((after_pending_near &&
            (after_pending_low[RANGE_LENGTH_W-1:0] <
             pending_length[i*RANGE_LENGTH_W+:RANGE_LENGTH_W])) ||
           (after_plan_near &&
            (after_plan_low[RANGE_LENGTH_W-1:0] < unpack_learn_plan_length)))) begin
        plan_meets_pending = 1'b1;
      end
    end
  end

  // Held out of reset until the first range has been compared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      learn_unpack_hold <= 1'b1;
    end else begin
      learn_unpack_hold <= plan_meets_pending;
    end
  end

  always_comb begin
    sweep_idle = !r_valid_q && !d_valid_q && (chain_valid_q == '0) && !m0_valid_q &&
        !m1_valid_q && !m2_valid_q && !w_valid_q;
  end

endmodule
