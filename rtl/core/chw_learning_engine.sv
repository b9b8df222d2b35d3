// Learning engine of the learning build. It keeps the pre traces, marks the history of every
// axon integrate walks, and runs the end-of-epoch sweep when the sequencer asks: the synapse
// engine parses every list in its sweep mode, the entry pipeline forms each synapse's new weight
// field, and the row cache writes the rows back in place. When a profile takes its post word from
// the tree root, the lanes' reverse pass runs first and the sweep starts on its done. After the
// last row we start the lanes' close pass and report done when it ends.

module chw_learning_engine
  import chw_pkg::*;
#(
    localparam int unsigned ENTRIES    = UNPACK_WIDTH,
    localparam int unsigned LIST_TAG_W = PAYLOAD_W
) (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic                                seq_learn_sweep_start,
    output logic                                learn_seq_done,
    output logic                                learn_seq_walk_busy,
    input  logic              [EPOCH_POS_W-1:0] seq_learn_epoch_pos,
    input  logic              [    EPOCH_W-1:0] seq_learn_epoch_len,
    input  logic              [   REWARD_W-1:0] seq_learn_reward,
    input  chw_learn_config_t                   mgmt_learn_config,

    // Inbox words of the integrate walk
    input  logic                         inbox_learn_word_valid,
    input  logic [AXON_WORD_INDEX_W-1:0] inbox_learn_word_index,
    input  logic [   AXON_WORD_BITS-1:0] inbox_learn_word_bits,
    output logic                         learn_inbox_stall,

    // Synapse engine in sweep mode
    output logic                                           learn_syn_sweep,
    output logic                                           learn_syn_hold,
    output logic                                           learn_syn_sweep_start,
    output logic                                           learn_fetch_valid,
    output logic [        AXON_W-1:0]                      learn_fetch_axon,
    output logic [    LIST_TAG_W-1:0]                      learn_fetch_tag,
    input  logic                                           fetch_learn_ready,
    output logic                                           learn_syn_advance,
    input  logic [       ENTRIES-1:0]                      syn_learn_valid,
    input  logic [       ENTRIES-1:0][       NEURON_W-1:0] syn_learn_target,
    input  logic [       ENTRIES-1:0][   WEIGHT_MAX_W-1:0] syn_learn_field,
    input  logic [       ENTRIES-1:0][   WIDTH_CODE_W-1:0] syn_learn_width_m1,
    input  logic [       ENTRIES-1:0]                      syn_learn_signed,
    input  logic [       ENTRIES-1:0][     LIST_TAG_W-1:0] syn_learn_tag,
    input  logic [       ENTRIES-1:0][UNPACK_OFFSET_W-1:0] syn_learn_offset,
    input  logic [       ENTRIES-1:0][   WIDTH_CODE_W-1:0] syn_learn_delay_w,
    input  logic [SYN_BIT_ADDR_W-1:0]                      syn_learn_origin,
    input  logic [RANGE_LENGTH_W-1:0]                      syn_learn_length,
    input  logic [SYN_BIT_ADDR_W-1:0]                      syn_learn_plan_origin,
    input  logic [RANGE_LENGTH_W-1:0]                      syn_learn_plan_length,
    input  logic [ UNPACK_STAGES-1:0]                      syn_learn_stage_valid,
    input  logic [ UNPACK_STAGES-1:0][ SYN_BIT_ADDR_W-1:0] syn_learn_stage_origin,
    input  logic [ UNPACK_STAGES-1:0][ RANGE_LENGTH_W-1:0] syn_learn_stage_length,
    output logic                                           learn_syn_plan_hold,
    input  logic                                           syn_learn_idle,

    // Synapse SRAM port and the cached rows
    output logic                                          cache_rows_req,
    output logic                                          cache_rows_write,
    output logic [SYN_ROW_ADDR_W-1:0]                     cache_rows_addr,
    output logic [     SYN_ROW_W-1:0]                     cache_rows_wdata,
    input  logic                                          rows_cache_grant,
    input  logic [     SYN_ROW_W-1:0]                     rows_cache_rdata,
    output logic [     ROW_SLOTS-1:0]                     cache_rows_slot_valid,
    output logic [     ROW_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] cache_rows_slot_row,
    output logic [     ROW_SLOTS-1:0][     SYN_ROW_W-1:0] cache_rows_slot_data,
    output logic [     ROW_SLOTS-1:0]                     cache_rows_slot_changed,

    // Lanes: reverse pass, post trace reads and the close pass
    input  logic                                      lanes_learn_any_from_root = 1'b0,
    output logic                                      learn_lanes_reverse_start,
    input  logic                                      lanes_learn_reverse_done = 1'b0,
    output logic       [LANES-1:0]                    learn_lanes_post_read_valid,
    output logic       [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index,
    input  chw_trace_t [LANES-1:0]                    lanes_learn_post_read_data,
    output logic                                      learn_lanes_close_start,
    input  logic                                      lanes_learn_close_done,

    // Management window WIN_PRE_TRACE and the init clear
    input  logic                   mgmt_pre_valid,
    input  logic                   mgmt_pre_write,
    input  logic [     AXON_W-1:0] mgmt_pre_addr,
    input  logic [MGMT_DATA_W-1:0] mgmt_pre_wdata,
    output logic                   pre_mgmt_ready,
    output logic                   pre_mgmt_rvalid,
    output logic [MGMT_DATA_W-1:0] pre_mgmt_rdata,
    input  logic                   mgmt_learn_init,
    output logic                   learn_mgmt_init_busy
);

  typedef enum logic [2:0] {
    SWEEP_IDLE = 3'd0,
    SWEEP_RUN = 3'd1,
    SWEEP_FLUSH = 3'd2,
    SWEEP_CLOSE = 3'd3,
    SWEEP_DONE = 3'd4,
    SWEEP_REVERSE = 3'd5
  } sweep_state_e;

  sweep_state_e state_q;
  logic walk_done_q;

  // Pre traces and the sweep walk
  logic pre_done;
  logic pipe_idle;
  logic [ENTRIES-1:0][LIST_TAG_W-1:0] pre_tag;
  chw_trace_t [ENTRIES-1:0] pre_word;
  logic pre_consumed;
  logic read_idle;
  logic [LIST_TAG_W-1:0] pre_consumed_tag;

  chw_learn_pre u_pre (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_learn_epoch_pos   (seq_learn_epoch_pos),
      .seq_learn_epoch_len   (seq_learn_epoch_len),
      .learn_decay_pre       (mgmt_learn_config.decay_pre),
      .learn_bump            (mgmt_learn_config.bump),
      .inbox_learn_word_valid(inbox_learn_word_valid),
      .inbox_learn_word_index(inbox_learn_word_index),
      .inbox_learn_word_bits (inbox_learn_word_bits),
      .learn_inbox_stall     (learn_inbox_stall),
      .pre_walk_busy         (learn_seq_walk_busy),
      .sweep_pre_start       (learn_syn_sweep_start),
      .learn_fetch_valid     (learn_fetch_valid),
      .learn_fetch_axon      (learn_fetch_axon),
      .learn_fetch_tag       (learn_fetch_tag),
      .fetch_learn_ready     (fetch_learn_ready),
      .sweep_pre_pipe_idle   (syn_learn_idle && read_idle),
      .pre_sweep_done        (pre_done),
      .sweep_pre_tag         (pre_tag),
      .pre_sweep_word        (pre_word),
      .sweep_pre_consumed    (pre_consumed),
      .sweep_pre_consumed_tag(pre_consumed_tag),
      .mgmt_pre_valid        (mgmt_pre_valid),
      .mgmt_pre_write        (mgmt_pre_write),
      .mgmt_pre_addr         (mgmt_pre_addr),
      .mgmt_pre_wdata        (mgmt_pre_wdata),
      .pre_mgmt_ready        (pre_mgmt_ready),
      .pre_mgmt_rvalid       (pre_mgmt_rvalid),
      .pre_mgmt_rdata        (pre_mgmt_rdata),
      .mgmt_learn_init       (mgmt_learn_init),
      .pre_init_busy         (learn_mgmt_init_busy)
  );

  // Entry pipeline
  logic cache_valid;
  logic [SYN_ROW_ADDR_W-1:0] cache_row;
  logic [ENTRIES-1:0] cache_change;
  logic [ENTRIES-1:0][SWEEP_POS_W-1:0] cache_pos;
  logic [ENTRIES-1:0][WIDTH_CODE_W-1:0] cache_width_m1;
  logic [ENTRIES-1:0][WEIGHT_MAX_W-1:0] cache_field;
  logic [SWEEP_AHEAD-1:0] ahead_valid;
  logic [SWEEP_AHEAD-1:0][SYN_ROW_ADDR_W-1:0] ahead_row;
  logic [SWEEP_AHEAD-1:0][SWEEP_BATCH_ROWS-1:0] ahead_need;
  logic cache_merge;
  logic sweep_idle;

  chw_learn_sweep u_sweep (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_learn_epoch_len        (seq_learn_epoch_len),
      .seq_learn_reward           (seq_learn_reward),
      .learn_shift                (mgmt_learn_config.shift),
      .learn_decay_pre            (mgmt_learn_config.decay_pre),
      .learn_decay_post           (mgmt_learn_config.decay_post),
      .learn_bump                 (mgmt_learn_config.bump),
      .unpack_learn_valid         (syn_learn_valid),
      .unpack_learn_target        (syn_learn_target),
      .unpack_learn_field         (syn_learn_field),
      .unpack_learn_width_m1      (syn_learn_width_m1),
      .unpack_learn_signed        (syn_learn_signed),
      .unpack_learn_tag           (syn_learn_tag),
      .unpack_learn_offset        (syn_learn_offset),
      .unpack_learn_delay_w       (syn_learn_delay_w),
      .unpack_learn_origin        (syn_learn_origin),
      .unpack_learn_length        (syn_learn_length),
      .learn_unpack_advance       (learn_syn_advance),
      .unpack_learn_plan_origin   (syn_learn_plan_origin),
      .unpack_learn_plan_length   (syn_learn_plan_length),
      .unpack_learn_stage_valid   (syn_learn_stage_valid),
      .unpack_learn_stage_origin  (syn_learn_stage_origin),
      .unpack_learn_stage_length  (syn_learn_stage_length),
      .learn_unpack_hold          (learn_syn_plan_hold),
      .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
      .learn_lanes_post_read_index(learn_lanes_post_read_index),
      .lanes_learn_post_read_data (lanes_learn_post_read_data),
      .sweep_pre_tag              (pre_tag),
      .pre_sweep_word             (pre_word),
      .sweep_pre_consumed         (pre_consumed),
      .sweep_read_idle            (read_idle),
      .sweep_pre_consumed_tag     (pre_consumed_tag),
      .sweep_cache_valid          (cache_valid),
      .sweep_cache_row            (cache_row),
      .sweep_cache_change         (cache_change),
      .sweep_cache_pos            (cache_pos),
      .sweep_cache_width_m1       (cache_width_m1),
      .sweep_cache_field          (cache_field),
      .sweep_cache_ahead_valid    (ahead_valid),
      .sweep_cache_ahead_row      (ahead_row),
      .sweep_cache_ahead_need     (ahead_need),
      .cache_sweep_merge          (cache_merge),
      .sweep_idle                 (sweep_idle)
  );

  // Row cache
  logic cache_clean;

  chw_learn_cache u_cache (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sweep_cache_start      (learn_syn_sweep_start),
      .sweep_cache_flush      (state_q == SWEEP_FLUSH),
      .cache_clean            (cache_clean),
      .sweep_cache_valid      (cache_valid),
      .sweep_cache_row        (cache_row),
      .sweep_cache_change     (cache_change),
      .sweep_cache_pos        (cache_pos),
      .sweep_cache_width_m1   (cache_width_m1),
      .sweep_cache_field      (cache_field),
      .sweep_cache_ahead_valid(ahead_valid),
      .sweep_cache_ahead_row  (ahead_row),
      .sweep_cache_ahead_need (ahead_need),
      .cache_sweep_merge      (cache_merge),
      .cache_rows_req         (cache_rows_req),
      .cache_rows_write       (cache_rows_write),
      .cache_rows_addr        (cache_rows_addr),
      .cache_rows_wdata       (cache_rows_wdata),
      .rows_cache_grant       (rows_cache_grant),
      .rows_cache_rdata       (rows_cache_rdata),
      .cache_rows_slot_valid  (cache_rows_slot_valid),
      .cache_rows_slot_row    (cache_rows_slot_row),
      .cache_rows_slot_data   (cache_rows_slot_data),
      .cache_rows_slot_changed(cache_rows_slot_changed)
  );

  // Sweep control
  assign pipe_idle = syn_learn_idle && sweep_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SWEEP_IDLE;
      walk_done_q <= 1'b0;
    end else begin
      if (pre_done) begin
        walk_done_q <= 1'b1;
      end
      case (state_q)
        SWEEP_IDLE: begin
          if (learn_lanes_reverse_start) begin
            state_q <= SWEEP_REVERSE;
          end else if (seq_learn_sweep_start) begin
            state_q <= SWEEP_RUN;
            walk_done_q <= 1'b0;
          end
        end
        SWEEP_REVERSE: begin
          if (lanes_learn_reverse_done) begin
            state_q <= SWEEP_RUN;
            walk_done_q <= 1'b0;
          end
        end
        SWEEP_RUN: begin
          if (walk_done_q && pipe_idle) begin
            state_q <= SWEEP_FLUSH;
          end
        end
        SWEEP_FLUSH: begin
          if (cache_clean) begin
            state_q <= SWEEP_CLOSE;
          end
        end
        SWEEP_CLOSE: begin
          if (lanes_learn_close_done) begin
            state_q <= SWEEP_DONE;
          end
        end
        SWEEP_DONE: begin
          state_q <= SWEEP_IDLE;
        end
        default: state_q <= SWEEP_IDLE;
      endcase
    end
  end

  // With no profile flagged the sweep starts in the sequencer's start cycle
  assign learn_lanes_reverse_start = (state_q == SWEEP_IDLE) && seq_learn_sweep_start &&
      lanes_learn_any_from_root;
  assign learn_syn_sweep_start = ((state_q == SWEEP_IDLE) && seq_learn_sweep_start &&
      !lanes_learn_any_from_root) || ((state_q == SWEEP_REVERSE) && lanes_learn_reverse_done);

  // The close pass starts in the cycle the last row goes back
  assign learn_syn_sweep = (state_q == SWEEP_RUN) || (state_q == SWEEP_FLUSH);
  assign learn_syn_hold = state_q != SWEEP_IDLE;
  assign learn_lanes_close_start = (state_q == SWEEP_FLUSH) && cache_clean;
  assign learn_seq_done = state_q == SWEEP_DONE;

endmodule
