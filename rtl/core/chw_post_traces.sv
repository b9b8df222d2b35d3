// Post traces of the learning build: one 128 x 16 bank per lane, word j of lane i for neuron
// 8j + i. Update sets the history bit of the epoch position for every neuron that fires, as a
// read one cycle ahead of the lane's write-back and a write beside it, so the lanes keep full
// rate. At the end of an epoch the close pass rebuilds each trace to the last step of the epoch
// through eight trace steps in a pipeline, one word per lane a cycle, and clears the history.
// Before the sweep of an epoch in which a profile learns from the root, the reverse pass walks
// each lane's neurons from the last to the first with a stack of post words, so that every
// flagged compartment takes its root's word.

module chw_post_traces
  import chw_pkg::*;
#(
    localparam int unsigned POST_ADDR_W = $clog2(WIN_POST_TRACE_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Update, from the lanes' pipeline
    input logic                     lanes_post_start,
    input logic                     lanes_post_busy,
    input logic [  EPOCH_POS_W-1:0] seq_lanes_epoch_pos,
    input logic                     seq_lanes_learn_active,
    input logic                     lanes_post_read_en,
    input logic [LANE_NEURON_W-1:0] lanes_post_read_row,
    input logic                     lanes_post_write_en,
    input logic [LANE_NEURON_W-1:0] lanes_post_write_row,
    input logic [        LANES-1:0] lanes_post_fired,

    // Init sweep, one row of every lane a cycle
    input logic                     lanes_post_init_en,
    input logic [LANE_NEURON_W-1:0] lanes_post_init_row,

    // Sweep reads, data registered
    input  logic       [LANES-1:0]                    learn_lanes_post_read_valid,
    input  logic       [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index,
    output chw_trace_t [LANES-1:0]                    lanes_learn_post_read_data,

    // Reverse pass, with the tree bits of neuron 8j + i read from the lanes for row j
    input  logic                               learn_lanes_reverse_start,
    output logic                               lanes_learn_reverse_done,
    output logic                               post_lanes_tree_read_en,
    output logic           [LANE_NEURON_W-1:0] post_lanes_tree_read_index,
    output logic                               post_lanes_tree_busy,
    input  logic                               lanes_post_tree_valid,
    input  chw_tree_bits_t [        LANES-1:0] lanes_post_tree,

    // Close pass
    input  logic                            learn_lanes_close_start,
    input  chw_learn_config_t               mgmt_learn_config,
    input  logic              [EPOCH_W-1:0] seq_lanes_epoch_len,
    output logic                            lanes_learn_close_done,

    // Management window WIN_POST_TRACE
    input  logic                   mgmt_post_valid,
    input  logic                   mgmt_post_write,
    input  logic [POST_ADDR_W-1:0] mgmt_post_addr,
    input  logic [MGMT_DATA_W-1:0] mgmt_post_wdata,
    output logic                   post_mgmt_ready,
    output logic                   post_mgmt_rvalid,
    output logic [MGMT_DATA_W-1:0] post_mgmt_rdata
);

  localparam int unsigned TRACE_WORD_W = $bits(chw_trace_t);
  localparam int unsigned CLOSE_STAGES = EPOCH_MAX;

  // History bit of this update, zero while learning is off
  logic [TRACE_W-1:0] history_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_bit_q <= '0;
    end else if (lanes_post_start) begin
      history_bit_q <= seq_lanes_learn_active ? TRACE_W'(1) << seq_lanes_epoch_pos : '0;
    end
  end

  // Close pass control
  // The configuration and epoch length are taken at the start, so a pass never mixes two.
  logic close_issue_q;
  logic [LANE_NEURON_W-1:0] close_row_q;
  logic [CLOSE_STAGES:1] close_valid_q;
  logic [CLOSE_STAGES:1][LANE_NEURON_W-1:0] close_row_pipe_q;
  logic [TRACE_W-1:0] close_decay_q;
  logic [TRACE_W-1:0] close_bump_q;
  logic [EPOCH_W-1:0] close_epoch_q;
  logic close_busy;
  logic close_write;
  logic [LANE_NEURON_W-1:0] close_write_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_issue_q <= 1'b0;
      close_row_q   <= '0;
    end else if (learn_lanes_close_start && !close_busy) begin
      close_issue_q <= 1'b1;
      close_row_q   <= '0;
    end else if (close_issue_q) begin
      close_row_q <= close_row_q + 1'b1;
      if (close_row_q == '1) begin
        close_issue_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (learn_lanes_close_start && !close_busy) begin
      close_decay_q <= mgmt_learn_config.decay_post;
      close_bump_q  <= mgmt_learn_config.bump;
      close_epoch_q <= seq_lanes_epoch_len;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= '0;
    end else begin
      close_valid_q <= {close_valid_q[CLOSE_STAGES-1:1], close_issue_q};
    end
  end

  always_ff @(posedge clk) begin
    close_row_pipe_q[1] <= close_row_q;
    for (int k = 2; k <= CLOSE_STAGES; k++) begin
      close_row_pipe_q[k] <= close_row_pipe_q[k-1];
    end
  end

  assign close_busy = close_issue_q || (|close_valid_q);
  assign close_write = close_valid_q[CLOSE_STAGES];
  assign close_write_row = close_row_pipe_q[CLOSE_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_learn_close_done <= 1'b0;
    end else begin
      lanes_learn_close_done <= close_write && (close_write_row == '1);
    end
  end

  // Reverse pass control
  // Rows are asked for one a cycle from 127 down, and each row's bank read goes out when its tree
  // bits arrive, so the lanes' read latency does not matter here. The join and the bank write
  // follow in the next two cycles. No row is read again after its write.
  localparam int unsigned STACK_COUNT_W = $clog2(TREE_STACK_DEPTH + 1);

  logic reverse_busy_q;
  logic request_active_q;
  logic [LANE_NEURON_W-1:0] request_row_q;
  logic [LANE_NEURON_W-1:0] answer_row_q;
  logic tree_read;
  logic join_valid_q;
  logic [LANE_NEURON_W-1:0] join_row_q;
  chw_tree_bits_t [LANES-1:0] join_tree_q;
  logic store_valid_q;
  logic [LANE_NEURON_W-1:0] store_row_q;
  logic [LANES-1:0] store_enable;

  assign tree_read = lanes_post_tree_valid && reverse_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reverse_busy_q <= 1'b0;
      request_active_q <= 1'b0;
      request_row_q <= '0;
      answer_row_q <= '0;
      join_valid_q <= 1'b0;
      store_valid_q <= 1'b0;
      lanes_learn_reverse_done <= 1'b0;
    end else begin
      if (learn_lanes_reverse_start && !reverse_busy_q) begin
        reverse_busy_q <= 1'b1;
        request_active_q <= 1'b1;
        request_row_q <= '1;
        answer_row_q <= '1;
      end else begin
        if (request_active_q) begin
          request_row_q <= request_row_q - 1'b1;
          if (request_row_q == '0) begin
            request_active_q <= 1'b0;
          end
        end
        if (tree_read) begin
          answer_row_q <= answer_row_q - 1'b1;
        end
        if (store_valid_q && (store_row_q == '0)) begin
          reverse_busy_q <= 1'b0;
        end
      end
      join_valid_q <= tree_read;
      store_valid_q <= join_valid_q;
      lanes_learn_reverse_done <= store_valid_q && (store_row_q == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (tree_read) begin
      join_row_q  <= answer_row_q;
      join_tree_q <= lanes_post_tree;
    end
    if (join_valid_q) begin
      store_row_q <= join_row_q;
    end
  end

  assign post_lanes_tree_read_en = request_active_q;
  assign post_lanes_tree_read_index = request_row_q;
  assign post_lanes_tree_busy = reverse_busy_q;

  // Management access, only while no phase, pass or init uses the banks
  logic post_accept;
  logic post_pending_q;
  logic post_read_q;
  logic [LANE_W-1:0] post_lane_q;
  logic [LANE_W-1:0] post_lane;
  logic [LANE_NEURON_W-1:0] post_row;

  assign post_lane = mgmt_post_addr[LANE_W-1:0];
  assign post_row = mgmt_post_addr[POST_ADDR_W-1:LANE_W];
  assign post_mgmt_ready = !lanes_post_busy && !close_busy && !lanes_post_init_en &&
      !reverse_busy_q && !learn_lanes_reverse_start &&
      !(|learn_lanes_post_read_valid) && !post_pending_q && !post_mgmt_rvalid;
  assign post_accept = mgmt_post_valid && post_mgmt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_pending_q   <= 1'b0;
      post_mgmt_rvalid <= 1'b0;
    end else begin
      post_pending_q   <= post_accept;
      post_mgmt_rvalid <= post_pending_q;
    end
  end

  // Banks with the close pipeline of each lane
  chw_trace_t [LANES-1:0] read_data;

  for (genvar i = 0; i < LANES; i++) begin : g_lane
    logic read_en;
    logic [LANE_NEURON_W-1:0] read_addr;
    logic write_en;
    logic [LANE_NEURON_W-1:0] write_addr;
    chw_trace_t write_data;
    logic mgmt_here;
    chw_trace_t marked;
    chw_trace_t [CLOSE_STAGES-1:0] stage_in;
    chw_trace_t [CLOSE_STAGES-1:1] stage_q;
    chw_trace_t [TREE_STACK_DEPTH-1:0] stack_q;
    logic [STACK_COUNT_W-1:0] stack_count_q;
    logic [STACK_COUNT_W-1:0] stack_top;
    logic [STACK_COUNT_W-1:0] stack_kept;
    logic [STACK_COUNT_W:0] stack_filled;
    logic popping;
    chw_trace_t tree_word;
    logic tree_write;
    logic store_en_q;
    chw_trace_t store_word_q;

    assign mgmt_here = post_accept && (post_lane == LANE_W'(i));

    // One read a cycle: update, close pass, reverse pass, sweep or management, which never meet
    always_comb begin
      read_en   = 1'b1;
      read_addr = post_row;
      if (lanes_post_read_en) begin
        read_en   = history_bit_q != '0;
        read_addr = lanes_post_read_row;
      end else if (close_issue_q) begin
        read_addr = close_row_q;
      end else if (tree_read) begin
        read_addr = answer_row_q;
      end else if (learn_lanes_post_read_valid[i]) begin
        read_addr = learn_lanes_post_read_index[i];
      end else begin
        read_en = mgmt_here && !mgmt_post_write;
      end
    end

    // Trace steps 0 to 7 of the close pass, step k applied only below the epoch length
    assign stage_in[0] = read_data[i];
    for (genvar k = 1; k < CLOSE_STAGES; k++) begin : g_stage_in
      assign stage_in[k] = stage_q[k];
    end

    for (genvar k = 0; k < CLOSE_STAGES; k++) begin : g_step
      chw_trace_t stepped;

      always_comb begin
        stepped = stage_in[k];
        if (EPOCH_W'(k) < close_epoch_q) begin
          stepped.start =
              trace_step(stage_in[k].start, close_decay_q, close_bump_q, stage_in[k].history[k]);
        end
      end

      if (k + 1 < CLOSE_STAGES) begin : g_register
        always_ff @(posedge clk) begin
          if (close_valid_q[k+1]) begin
            stage_q[k+1] <= stepped;
          end
        end
      end else begin : g_last
        logic unused_history;
        assign marked = '{history: '0, start: stepped.start};
        assign unused_history = ^stepped.history;
      end
    end

    // Reverse pass join
    // A pop from an empty stack gives the neuron's own word, and a push onto a full stack is
    // dropped. Every push of one neuron writes the same word W.
    assign popping = join_tree_q[i].push && (stack_count_q != '0);
    assign stack_top = stack_count_q - 1'b1;
    assign tree_word = popping ? stack_q[stack_top] : read_data[i];
    assign tree_write = join_valid_q && join_tree_q[i].push && join_tree_q[i].learn_from_root;
    assign stack_kept = stack_count_q - STACK_COUNT_W'(popping);
    assign stack_filled = (STACK_COUNT_W + 1)'(stack_kept) +
        (STACK_COUNT_W + 1)'(join_tree_q[i].pop);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stack_count_q <= '0;
        store_en_q <= 1'b0;
      end else begin
        if (learn_lanes_reverse_start && !reverse_busy_q) begin
          stack_count_q <= '0;
        end else if (join_valid_q) begin
          stack_count_q <= (stack_filled > (STACK_COUNT_W + 1)'(TREE_STACK_DEPTH)) ?
              STACK_COUNT_W'(TREE_STACK_DEPTH) : stack_filled[STACK_COUNT_W-1:0];
        end
        store_en_q <= tree_write;
      end
    end

    assign store_enable[i] = store_en_q;

    always_ff @(posedge clk) begin
      for (int k = 0; k < TREE_STACK_DEPTH; k++) begin
        if (join_valid_q && (STACK_COUNT_W'(k) >= stack_kept) &&
            ((STACK_COUNT_W + 1)'(k) < stack_filled)) begin
          stack_q[k] <= tree_word;
        end
      end
      if (tree_write) begin
        store_word_q <= tree_word;
      end
    end

    // One write a cycle: update, close pass, reverse pass, init or management
    logic [TRACE_W-1:0] history_set;

    assign history_set = lanes_post_fired[i] ? history_bit_q : '0;

    always_comb begin
      write_en   = 1'b0;
      write_addr = lanes_post_write_row;
      write_data = '{history: read_data[i].history | history_set, start: read_data[i].start};
      if (lanes_post_write_en) begin
        write_en = history_bit_q != '0;
      end else if (close_write) begin
        write_en   = 1'b1;
        write_addr = close_write_row;
        write_data = marked;
      end else if (store_enable[i]) begin
        write_en   = 1'b1;
        write_addr = store_row_q;
        write_data = store_word_q;
      end else if (lanes_post_init_en) begin
        write_en   = 1'b1;
        write_addr = lanes_post_init_row;
        write_data = '0;
      end else if (mgmt_here && mgmt_post_write) begin
        write_en   = 1'b1;
        write_addr = post_row;
        write_data = chw_trace_t'(mgmt_post_wdata[TRACE_WORD_W-1:0]);
      end
    end

    chw_ram_1r1w #(
        .DEPTH(LANE_NEURONS),
        .WIDTH(TRACE_WORD_W)
    ) u_bank (
        .clk       (clk),
        .read_en   (read_en),
        .read_addr (read_addr),
        .read_data (read_data[i]),
        .write_en  (write_en),
        .write_addr(write_addr),
        .write_data(write_data)
    );
  end

  assign lanes_learn_post_read_data = read_data;

  // Management read data, taken from the bank output in the cycle after the read
  always_ff @(posedge clk) begin
    if (post_accept) begin
      post_lane_q <= post_lane;
      post_read_q <= !mgmt_post_write;
    end
    if (post_pending_q) begin
      post_mgmt_rdata <= post_read_q ? MGMT_DATA_W'(read_data[post_lane_q]) : '0;
    end
  end

  // Bits above the trace word of a management write are not kept, and the pre traces have their
  // own decay and shift
  logic unused_bits;
  assign unused_bits = ^{mgmt_post_wdata[MGMT_DATA_W-1:TRACE_WORD_W], mgmt_learn_config.shift,
                         mgmt_learn_config.decay_pre};

endmodule
