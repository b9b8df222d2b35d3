// Neuron update: eight LIF lanes sweep the 1,024 neurons in lockstep, lane i taking neuron
// 8j + i in the cycle of index j. Each lane has its own state bank, reads and clears the
// current slot in its accumulator bank, and has the new state nine cycles after the issue,
// along with its fired bit, payload and compartment errors. Every port of the state and payload
// memories is registered in front of the macros. The lanes never stall: the fired bitmap and the
// payload memory hold every spike of the step for the emitter. The learning build adds the
// post traces beside the lanes, and the reverse pass of the trees reads the state banks.

module chw_neuron_lanes
  import chw_pkg::*;
#(
    parameter bit LEARNING = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic               seq_lane_start,
    input  logic [ STEP_W-1:0] seq_lane_step,
    output logic               lanes_seq_done,
    output logic [COUNT_W-1:0] lanes_seq_fired,
    output logic [COUNT_W-1:0] lanes_seq_comp_errors,

    // Accumulator read-and-clear
    output logic                                lanes_acc_read_valid,
    output logic [LANE_NEURON_W-1:0]            lanes_acc_read_index,
    output logic [       SLOT_W-1:0]            lanes_acc_read_slot,
    input  logic [        LANES-1:0][ACC_W-1:0] acc_lanes_read_value,

    // Fired rows to the emitter
    output logic                                    lanes_emit_valid,
    output logic [LANE_NEURON_W-1:0]                lanes_emit_row,
    output logic [        LANES-1:0]                lanes_emit_fired,
    output logic                                    lanes_emit_done,
    input  logic                                    emit_lanes_payload_read_en,
    input  logic [LANE_NEURON_W-1:0]                emit_lanes_payload_read_row,
    output logic [        LANES-1:0][PAYLOAD_W-1:0] lanes_emit_payload_row,
    input  logic                                    emit_lanes_busy,

    // Management window WIN_STATE
    input  logic                               mgmt_state_valid,
    input  logic                               mgmt_state_write,
    input  logic [$clog2(WIN_STATE_WORDS)-1:0] mgmt_state_addr,
    input  logic [            MGMT_DATA_W-1:0] mgmt_state_wdata,
    output logic                               state_mgmt_ready,
    output logic                               state_mgmt_rvalid,
    output logic [            MGMT_DATA_W-1:0] state_mgmt_rdata,

    // Management window WIN_PROFILE
    input  logic                                 mgmt_profile_valid,
    input  logic                                 mgmt_profile_write,
    input  logic [$clog2(WIN_PROFILE_WORDS)-1:0] mgmt_profile_addr,
    input  logic [              MGMT_DATA_W-1:0] mgmt_profile_wdata,
    output logic                                 profile_mgmt_ready,
    output logic                                 profile_mgmt_rvalid,
    output logic [              MGMT_DATA_W-1:0] profile_mgmt_rdata,

    // Management window WIN_FIRED
    input  logic                               mgmt_fired_valid,
    input  logic                               mgmt_fired_write,
    input  logic [$clog2(WIN_FIRED_WORDS)-1:0] mgmt_fired_addr,
    input  logic [            MGMT_DATA_W-1:0] mgmt_fired_wdata,
    output logic                               fired_mgmt_ready,
    output logic                               fired_mgmt_rvalid,
    output logic [            MGMT_DATA_W-1:0] fired_mgmt_rdata,

    // Management window WIN_FIRED_PAYLOAD
    input  logic                                       mgmt_payload_valid,
    input  logic                                       mgmt_payload_write,
    input  logic [$clog2(WIN_FIRED_PAYLOAD_WORDS)-1:0] mgmt_payload_addr,
    input  logic [                    MGMT_DATA_W-1:0] mgmt_payload_wdata,
    output logic                                       payload_mgmt_ready,
    output logic                                       payload_mgmt_rvalid,
    output logic [                    MGMT_DATA_W-1:0] payload_mgmt_rdata,

    // Init command: fired bitmap, payloads and post traces cleared
    input  logic mgmt_lanes_init,
    output logic lanes_mgmt_init_busy,

    // Learning build: epoch position and length from the sequencer
    input logic [EPOCH_POS_W-1:0] seq_lanes_epoch_pos,
    input logic                   seq_lanes_learn_active,
    input logic [    EPOCH_W-1:0] seq_lanes_epoch_len,

    // Learning build: sweep reads of the post traces, data registered
    input  logic       [LANES-1:0]                    learn_lanes_post_read_valid,
    input  logic       [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index,
    output chw_trace_t [LANES-1:0]                    lanes_learn_post_read_data,

    // Learning build: close pass of the post traces
    input  logic              learn_lanes_close_start,
    input  chw_learn_config_t mgmt_learn_config,
    output logic              lanes_learn_close_done,

    // Learning build: reverse pass of the trees
    output logic lanes_learn_any_from_root,
    input  logic learn_lanes_reverse_start,
    output logic lanes_learn_reverse_done,

    // Learning build: management window WIN_POST_TRACE
    input  logic                                    mgmt_post_valid,
    input  logic                                    mgmt_post_write,
    input  logic [$clog2(WIN_POST_TRACE_WORDS)-1:0] mgmt_post_addr,
    input  logic [                 MGMT_DATA_W-1:0] mgmt_post_wdata,
    output logic                                    post_mgmt_ready,
    output logic                                    post_mgmt_rvalid,
    output logic [                 MGMT_DATA_W-1:0] post_mgmt_rdata
);

  localparam int unsigned LATENCY = 2 + LIF_LANE_LATENCY;
  localparam int unsigned ROW_W = LANES * PAYLOAD_W;
  localparam int unsigned STATE_WORD_W = $bits(chw_neuron_state_t);
  localparam int unsigned FIRED_WORD_W = MGMT_DATA_W;

  typedef logic [LANES-1:0][PAYLOAD_W-1:0] payload_row_t;

  // Sweep
  logic update_busy_q;
  logic issuing_q;
  logic [LANE_NEURON_W-1:0] issue_index_q;
  logic [SLOT_W-1:0] slot_q;
  logic start_accept;
  logic issue_valid;
  logic [LANE_NEURON_W-1:0] issue_index;

  assign start_accept = seq_lane_start && !update_busy_q;
  assign issue_valid  = start_accept || issuing_q;
  assign issue_index  = issuing_q ? issue_index_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      issue_index_q <= '0;
      slot_q <= '0;
    end else if (start_accept) begin
      issuing_q <= 1'b1;
      issue_index_q <= LANE_NEURON_W'(1);
      slot_q <= seq_lane_step[SLOT_W-1:0];
    end else if (issuing_q) begin
      issue_index_q <= issue_index_q + 1'b1;
      if (issue_index_q == '1) begin
        issuing_q <= 1'b0;
      end
    end
  end

  assign lanes_acc_read_valid = issue_valid;
  assign lanes_acc_read_index = issue_index;
  assign lanes_acc_read_slot  = issuing_q ? slot_q : seq_lane_step[SLOT_W-1:0];

  // Row index alongside the lanes
  logic [LATENCY:1] valid_pipe_q;
  logic [LATENCY:1][LANE_NEURON_W-1:0] index_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe_q <= '0;
    end else begin
      valid_pipe_q <= {valid_pipe_q[LATENCY-1:1], issue_valid};
    end
  end

  always_ff @(posedge clk) begin
    index_pipe_q[1] <= issue_index;
    for (int k = 2; k <= LATENCY; k++) begin
      index_pipe_q[k] <= index_pipe_q[k-1];
    end
  end

  // Profiles
  chw_profile_t [PROFILES-1:0] profile_q;

  // Lanes with their state banks
  logic [LANES-1:0][STATE_WORD_W-1:0] state_read_data;
  logic state_read_en;
  logic [LANE_NEURON_W-1:0] state_read_addr;
  logic [LANES-1:0] state_write_en;
  logic [LANES-1:0][LANE_NEURON_W-1:0] state_write_addr;
  logic [LANES-1:0][STATE_WORD_W-1:0] state_write_data;
  logic [LANES-1:0] lane_valid;
  chw_neuron_state_t [LANES-1:0] lane_state;
  logic [LANES-1:0] lane_fire;
  logic [LANES-1:0][PAYLOAD_W-1:0] lane_payload;
  logic [LANES-1:0][LANE_ERRORS_W-1:0] lane_errors;
  logic lane_first;
  logic lane_last;

  // Tree bits for the reverse pass, read on the state read port
  // The pass runs between updates, so its reads never meet the issue, and management access to
  // the state window waits while the pass is busy.
  logic post_lanes_tree_read_en;
  logic [LANE_NEURON_W-1:0] post_lanes_tree_read_index;
  logic post_lanes_tree_busy;

  logic state_accept;
  logic [LANE_W-1:0] state_lane;
  logic [LANE_NEURON_W-1:0] state_index;

  assign state_lane  = mgmt_state_addr[LANE_W-1:0];
  assign state_index = mgmt_state_addr[$clog2(WIN_STATE_WORDS)-1:LANE_W];
  // State read stage, one copy of the address for each pair of lanes
  localparam int unsigned STATE_COPIES = LANES / 2;

  logic [STATE_COPIES-1:0] state_read_en_q;
  logic [STATE_COPIES-1:0][LANE_NEURON_W-1:0] state_read_addr_q;

  assign state_read_en = issue_valid || post_lanes_tree_read_en ||
      (state_accept && !mgmt_state_write);

  always_comb begin
    if (issue_valid) begin
      state_read_addr = issue_index;
    end else if (post_lanes_tree_read_en) begin
      state_read_addr = post_lanes_tree_read_index;
    end else begin
      state_read_addr = state_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_read_en_q <= '0;
    end else begin
      state_read_en_q <= {STATE_COPIES{state_read_en}};
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < STATE_COPIES; c++) begin
      if (state_read_en) begin
        state_read_addr_q[c] <= state_read_addr;
      end
    end
  end

  // The lane empties its stack before the first row and counts what is left after the last
  assign lane_first = (index_pipe_q[2] == '0);
  assign lane_last  = (index_pipe_q[2] == '1);

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    logic state_write_en_q;
    logic [LANE_NEURON_W-1:0] state_write_addr_q;
    logic [STATE_WORD_W-1:0] state_write_data_q;

    assign state_write_en[i] = lane_valid[i] ||
        (state_accept && mgmt_state_write && (state_lane == LANE_W'(i)));
    assign state_write_addr[i] = lane_valid[i] ? index_pipe_q[LATENCY] : state_index;
    assign state_write_data[i] = lane_valid[i] ? lane_state[i] : mgmt_state_wdata;

    // State write stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_write_en_q <= 1'b0;
      end else begin
        state_write_en_q <= state_write_en[i];
      end
    end

    always_ff @(posedge clk) begin
      if (state_write_en[i]) begin
        state_write_addr_q <= state_write_addr[i];
        state_write_data_q <= state_write_data[i];
      end
    end

    chw_ram_1r1w #(
        .DEPTH(LANE_NEURONS),
        .WIDTH(STATE_WORD_W)
    ) u_state (
        .clk(clk),
        .read_en(state_read_en_q[i/2]),
        .read_addr(state_read_addr_q[i/2]),
        .read_data(state_read_data[i]),
        .write_en(state_write_en_q),
        .write_addr(state_write_addr_q),
        .write_data(state_write_data_q)
    );

    chw_lif_lane u_lane (
        .clk(clk),
        .rst_n(rst_n),
        .lanes_lane_valid(valid_pipe_q[2]),
        .lanes_lane_first(lane_first),
        .lanes_lane_last(lane_last),
        .lanes_lane_state(chw_neuron_state_t'(state_read_data[i])),
        .lanes_lane_profiles(profile_q),
        .acc_lane_value(acc_lanes_read_value[i]),
        .lane_lanes_valid(lane_valid[i]),
        .lane_lanes_state(lane_state[i]),
        .lane_lanes_fire(lane_fire[i]),
        .lane_lanes_payload(lane_payload[i]),
        .lane_lanes_errors(lane_errors[i])
    );
  end

  // Completion, fired count and compartment errors
  localparam int unsigned ROW_ERRORS_W = LANE_ERRORS_W + $clog2(LANES);

  logic row_valid;
  logic last_row;
  logic [COUNT_W-1:0] fired_count_q;
  logic [COUNT_W-1:0] comp_errors_q;
  logic done_q;
  logic [$clog2(LANES+1)-1:0] row_fired_count;
  logic [ROW_ERRORS_W-1:0] row_errors;

  assign row_valid = valid_pipe_q[LATENCY];
  assign last_row  = row_valid && (index_pipe_q[LATENCY] == '1);

  always_comb begin
    row_fired_count = '0;
    for (int i = 0; i < LANES; i++) begin
      row_fired_count = row_fired_count + $bits(row_fired_count)'(lane_fire[i]);
    end
  end

  always_comb begin
    row_errors = '0;
    for (int i = 0; i < LANES; i++) begin
      row_errors = row_errors + ROW_ERRORS_W'(lane_errors[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_busy_q <= 1'b0;
      fired_count_q <= '0;
      comp_errors_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= last_row;
      if (start_accept) begin
        update_busy_q <= 1'b1;
        fired_count_q <= '0;
        comp_errors_q <= '0;
      end else begin
        if (last_row) begin
          update_busy_q <= 1'b0;
        end
        if (row_valid) begin
          fired_count_q <= fired_count_q + COUNT_W'(row_fired_count);
          comp_errors_q <= comp_errors_q + COUNT_W'(row_errors);
        end
      end
    end
  end

  assign lanes_seq_done = done_q;
  assign lanes_seq_fired = fired_count_q;
  assign lanes_seq_comp_errors = comp_errors_q;
  assign lanes_emit_valid = row_valid;
  assign lanes_emit_row = index_pipe_q[LATENCY];
  assign lanes_emit_fired = lane_fire;
  assign lanes_emit_done = done_q;

  // Init sweep of the payload rows
  logic init_busy;
  logic [LANE_NEURON_W-1:0] init_row;

  chw_sweep_count #(
      .COUNT(LANE_NEURONS)
  ) u_init_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_start(mgmt_lanes_init && !init_busy),
      .sweep_busy (init_busy),
      .sweep_index(init_row)
  );

  assign lanes_mgmt_init_busy = init_busy;

  // Management of state and profiles, only outside update
  logic state_pending_q;
  logic state_landing_q;
  logic [LANE_W-1:0] state_lane_q;
  logic state_read_q;

  assign state_mgmt_ready = !update_busy_q && !seq_lane_start && !post_lanes_tree_busy &&
      !state_pending_q && !state_landing_q && !state_mgmt_rvalid;
  assign state_accept = mgmt_state_valid && state_mgmt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_pending_q   <= 1'b0;
      state_landing_q   <= 1'b0;
      state_mgmt_rvalid <= 1'b0;
    end else begin
      state_pending_q   <= state_accept;
      state_landing_q   <= state_pending_q;
      state_mgmt_rvalid <= state_landing_q;
    end
  end

  always_ff @(posedge clk) begin
    if (state_accept) begin
      state_lane_q <= state_lane;
      state_read_q <= !mgmt_state_write;
    end
    if (state_landing_q) begin
      state_mgmt_rdata <= state_read_q ? MGMT_DATA_W'(state_read_data[state_lane_q]) : '0;
    end
  end

  logic profile_accept;
  logic [PROFILE_W-1:0] profile_index;

  chw_profile_hi_t profile_hi_wdata;
  chw_profile_hi_t profile_hi_rdata;

  assign profile_index = mgmt_profile_addr[$clog2(WIN_PROFILE_WORDS)-1:1];
  assign profile_hi_wdata = chw_profile_hi_t'(mgmt_profile_wdata);

  // The profiles have no reset, so the spare bits are cleared on the read as well as on the write
  always_comb begin
    profile_hi_rdata = profile_q[profile_index].hi;
    profile_hi_rdata.spare = '0;
  end

  logic unused_profile_spare;
  assign unused_profile_spare = ^profile_hi_wdata.spare;
  assign profile_mgmt_ready = !update_busy_q && !seq_lane_start && !post_lanes_tree_busy;
  assign profile_accept = mgmt_profile_valid && profile_mgmt_ready;

  // Profiles are configuration and keep their contents through a reset, like the memories
  always_ff @(posedge clk) begin
    if (profile_accept && mgmt_profile_write && mgmt_profile_addr[0]) begin
      profile_q[profile_index].hi <= '{
          spare: '0,
          learn_from_root: profile_hi_wdata.learn_from_root,
          fire_join: profile_hi_wdata.fire_join,
          voltage_join: profile_hi_wdata.voltage_join,
          join_shift: profile_hi_wdata.join_shift,
          threshold: profile_hi_wdata.threshold
      };
    end
    if (profile_accept && mgmt_profile_write && !mgmt_profile_addr[0]) begin
      profile_q[profile_index].lo <= chw_profile_lo_t'(mgmt_profile_wdata);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      profile_mgmt_rvalid <= 1'b0;
      profile_mgmt_rdata  <= '0;
    end else begin
      profile_mgmt_rvalid <= profile_accept;
      if (profile_accept) begin
        if (mgmt_profile_write) begin
          profile_mgmt_rdata <= '0;
        end else if (mgmt_profile_addr[0]) begin
          profile_mgmt_rdata <= MGMT_DATA_W'(profile_hi_rdata);
        end else begin
          profile_mgmt_rdata <= MGMT_DATA_W'(profile_q[profile_index].lo);
        end
      end
    end
  end

  // Fired bitmap
  // Management of the fired state and payloads also waits for the emitter, which reads
  // the payloads until every fired neuron is out.
  logic [NEURONS-1:0] fired_q;
  logic fired_accept;
  logic outputs_quiet;

  assign outputs_quiet = !update_busy_q && !seq_lane_start && !emit_lanes_busy && !init_busy;
  assign fired_mgmt_ready = outputs_quiet;
  assign fired_accept = mgmt_fired_valid && fired_mgmt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fired_q <= '0;
      fired_mgmt_rvalid <= 1'b0;
      fired_mgmt_rdata <= '0;
    end else begin
      fired_mgmt_rvalid <= fired_accept;
      if (mgmt_lanes_init && !init_busy) begin
        fired_q <= '0;
      end else if (row_valid) begin
        for (int i = 0; i < LANES; i++) begin
          fired_q[LANES*index_pipe_q[LATENCY]+i] <= lane_fire[i];
        end
      end else if (fired_accept && mgmt_fired_write) begin
        fired_q[FIRED_WORD_W*mgmt_fired_addr+:FIRED_WORD_W] <= mgmt_fired_wdata;
      end
      if (fired_accept) begin
        fired_mgmt_rdata <= mgmt_fired_write ? '0 :
            MGMT_DATA_W'(fired_q[FIRED_WORD_W*mgmt_fired_addr+:FIRED_WORD_W]);
      end
    end
  end

  // Payload memory, one row of eight 9-bit payloads per update cycle
  // A management write is a read-modify-write of its row, so the port takes one access
  // at a time. Reads and writes reach the macros a cycle after they are chosen.
  logic [ROW_W-1:0] payload_read_data;
  logic payload_read_en;
  logic [LANE_NEURON_W-1:0] payload_read_addr;
  logic payload_write_en;
  logic [LANE_NEURON_W-1:0] payload_write_addr;
  logic [ROW_W-1:0] payload_write_data;
  logic [ROW_W-1:0] payload_row_new;

  logic payload_read_en_q;
  logic [LANE_NEURON_W-1:0] payload_read_addr_q;
  logic payload_write_en_q;
  logic [LANE_NEURON_W-1:0] payload_write_addr_q;
  logic [ROW_W-1:0] payload_write_data_q;

  logic payload_accept;
  logic payload_pending_q;
  logic payload_landing_q;
  logic payload_write_q;
  logic [LANE_W-1:0] payload_lane_q;
  logic [LANE_NEURON_W-1:0] payload_row_q;
  logic [PAYLOAD_W-1:0] payload_wdata_q;

  // Upper bits of a payload word and of the step are not kept
  logic unused_bits;
  assign unused_bits = ^{
    mgmt_payload_wdata[MGMT_DATA_W-1:PAYLOAD_W], seq_lane_step[STEP_W-1:SLOT_W]
  };

  assign payload_mgmt_ready = outputs_quiet && !payload_pending_q && !payload_landing_q &&
      !payload_mgmt_rvalid;
  assign payload_accept = mgmt_payload_valid && payload_mgmt_ready;

  assign payload_read_en = emit_lanes_payload_read_en || payload_accept;
  assign payload_read_addr = emit_lanes_payload_read_en ? emit_lanes_payload_read_row :
      mgmt_payload_addr[$clog2(
      WIN_FIRED_PAYLOAD_WORDS
  )-1:LANE_W];

  always_comb begin
    payload_row_new = payload_read_data;
    payload_row_new[PAYLOAD_W*payload_lane_q+:PAYLOAD_W] = payload_wdata_q;
  end

  always_comb begin
    payload_write_en   = 1'b0;
    payload_write_addr = index_pipe_q[LATENCY];
    payload_write_data = ROW_W'(lane_payload);
    if (row_valid) begin
      payload_write_en = 1'b1;
    end else if (init_busy) begin
      payload_write_en   = 1'b1;
      payload_write_addr = init_row;
      payload_write_data = '0;
    end else if (payload_landing_q && payload_write_q) begin
      payload_write_en   = 1'b1;
      payload_write_addr = payload_row_q;
      payload_write_data = payload_row_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_read_en_q  <= 1'b0;
      payload_write_en_q <= 1'b0;
    end else begin
      payload_read_en_q  <= payload_read_en;
      payload_write_en_q <= payload_write_en;
    end
  end

  always_ff @(posedge clk) begin
    if (payload_read_en) begin
      payload_read_addr_q <= payload_read_addr;
    end
    if (payload_write_en) begin
      payload_write_addr_q <= payload_write_addr;
      payload_write_data_q <= payload_write_data;
    end
  end

  chw_ram_1r1w #(
      .DEPTH(LANE_NEURONS),
      .WIDTH(ROW_W)
  ) u_payload (
      .clk(clk),
      .read_en(payload_read_en_q),
      .read_addr(payload_read_addr_q),
      .read_data(payload_read_data),
      .write_en(payload_write_en_q),
      .write_addr(payload_write_addr_q),
      .write_data(payload_write_data_q)
  );

  assign lanes_emit_payload_row = payload_row_t'(payload_read_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_pending_q   <= 1'b0;
      payload_landing_q   <= 1'b0;
      payload_mgmt_rvalid <= 1'b0;
    end else begin
      payload_pending_q   <= payload_accept;
      payload_landing_q   <= payload_pending_q;
      payload_mgmt_rvalid <= payload_landing_q;
    end
  end

  always_ff @(posedge clk) begin
    if (payload_accept) begin
      payload_write_q <= mgmt_payload_write;
      payload_lane_q  <= mgmt_payload_addr[LANE_W-1:0];
      payload_row_q   <= mgmt_payload_addr[$clog2(WIN_FIRED_PAYLOAD_WORDS)-1:LANE_W];
      payload_wdata_q <= mgmt_payload_wdata[PAYLOAD_W-1:0];
    end
    if (payload_landing_q) begin
      payload_mgmt_rdata <= payload_write_q ? '0 :
          MGMT_DATA_W'(payload_read_data[PAYLOAD_W*payload_lane_q+:PAYLOAD_W]);
    end
  end

  // Post traces and the reverse pass
  if (LEARNING) begin : g_post
    logic tree_pending_q;
    logic tree_landing_q;
    logic lanes_post_tree_valid;
    chw_tree_bits_t [LANES-1:0] lanes_post_tree;
    chw_neuron_state_t [LANES-1:0] tree_state;

    for (genvar i = 0; i < LANES; i++) begin : g_tree_state
      assign tree_state[i] = chw_neuron_state_t'(state_read_data[i]);
    end

    always_comb begin
      lanes_learn_any_from_root = 1'b0;
      for (int p = 0; p < PROFILES; p++) begin
        lanes_learn_any_from_root = lanes_learn_any_from_root || profile_q[p].hi.learn_from_root;
      end
    end

    // A tree read answers three cycles after its request: port register, bank, output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_pending_q <= 1'b0;
        tree_landing_q <= 1'b0;
        lanes_post_tree_valid <= 1'b0;
      end else begin
        tree_pending_q <= post_lanes_tree_read_en;
        tree_landing_q <= tree_pending_q;
        lanes_post_tree_valid <= tree_landing_q;
      end
    end

    always_ff @(posedge clk) begin
      if (tree_landing_q) begin
        for (int i = 0; i < LANES; i++) begin
          lanes_post_tree[i] <= '{
              learn_from_root: profile_q[tree_state[i].profile].hi.learn_from_root,
              pop: tree_state[i].pop,
              push: tree_state[i].push
          };
        end
      end
    end

    chw_post_traces u_post (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .lanes_post_start           (start_accept),
        .lanes_post_busy            (update_busy_q || seq_lane_start),
        .seq_lanes_epoch_pos        (seq_lanes_epoch_pos),
        .seq_lanes_learn_active     (seq_lanes_learn_active),
        .lanes_post_read_en         (valid_pipe_q[LATENCY-1]),
        .lanes_post_read_row        (index_pipe_q[LATENCY-1]),
        .lanes_post_write_en        (row_valid),
        .lanes_post_write_row       (index_pipe_q[LATENCY]),
        .lanes_post_fired           (lane_fire),
        .lanes_post_init_en         (init_busy),
        .lanes_post_init_row        (init_row),
        .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
        .learn_lanes_post_read_index(learn_lanes_post_read_index),
        .lanes_learn_post_read_data (lanes_learn_post_read_data),
        .learn_lanes_close_start    (learn_lanes_close_start),
        .mgmt_learn_config          (mgmt_learn_config),
        .seq_lanes_epoch_len        (seq_lanes_epoch_len),
        .lanes_learn_close_done     (lanes_learn_close_done),
        .learn_lanes_reverse_start  (learn_lanes_reverse_start),
        .lanes_learn_reverse_done   (lanes_learn_reverse_done),
        .post_lanes_tree_read_en    (post_lanes_tree_read_en),
        .post_lanes_tree_read_index (post_lanes_tree_read_index),
        .post_lanes_tree_busy       (post_lanes_tree_busy),
        .lanes_post_tree_valid      (lanes_post_tree_valid),
        .lanes_post_tree            (lanes_post_tree),
        .mgmt_post_valid            (mgmt_post_valid),
        .mgmt_post_write            (mgmt_post_write),
        .mgmt_post_addr             (mgmt_post_addr),
        .mgmt_post_wdata            (mgmt_post_wdata),
        .post_mgmt_ready            (post_mgmt_ready),
        .post_mgmt_rvalid           (post_mgmt_rvalid),
        .post_mgmt_rdata            (post_mgmt_rdata)
    );
  end else begin : g_no_post
    assign lanes_learn_post_read_data = '0;
    assign lanes_learn_close_done = 1'b0;
    assign lanes_learn_any_from_root = 1'b0;
    assign lanes_learn_reverse_done = 1'b0;
    assign post_lanes_tree_read_en = 1'b0;
    assign post_lanes_tree_read_index = '0;
    assign post_lanes_tree_busy = 1'b0;
    assign post_mgmt_ready = 1'b0;
    assign post_mgmt_rvalid = 1'b0;
    assign post_mgmt_rdata = '0;

    logic unused_learning;
    assign unused_learning = ^{seq_lanes_epoch_pos, seq_lanes_learn_active, seq_lanes_epoch_len,
                               learn_lanes_post_read_valid, learn_lanes_post_read_index,
                               learn_lanes_close_start, mgmt_learn_config, mgmt_post_valid,
                               mgmt_post_write, mgmt_post_addr, mgmt_post_wdata,
                               learn_lanes_reverse_start};
  end

endmodule
