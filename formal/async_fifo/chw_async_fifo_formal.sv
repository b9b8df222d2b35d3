// Proof harness: a four-deep FIFO between two free clocks, with resets of either side and one marked entry

module chw_async_fifo_formal (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_reset_n,
    input logic rd_reset_n,
    input logic wr_valid,
    input logic wr_mark,
    input logic rd_ready
);

  localparam int unsigned WIDTH = 1;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned POINTER_W = $clog2(DEPTH) + 1;

  // Flops on global_clk take every solver step (see the proof script)
  logic global_clk;

  logic wr_rst_n;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic wr_in_reset;
  logic wr_push;
  logic rd_rst_n;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic rd_in_reset;
  logic rd_pop;

  // Both sides start in reset
  logic start_q = 1'b1;
  logic wr_reset_n_q = 1'b0;
  logic rd_reset_n_q = 1'b0;
  logic reset_again_q = 1'b0;

  always_ff @(posedge global_clk) begin
    start_q <= 1'b0;
    if (!start_q && (!wr_reset_n || !rd_reset_n)) reset_again_q <= 1'b1;
    wr_reset_n_q <= wr_reset_n;
    rd_reset_n_q <= rd_reset_n;
  end

  always_comb begin
    if (start_q) assume (!wr_reset_n && !rd_reset_n);
  end

  // A reset episode lasts from the assertion of a reset until both sides run again
  logic reset_episode_q = 1'b1;

  always_ff @(posedge global_clk) begin
    if (!wr_reset_n || !rd_reset_n) begin
      reset_episode_q <= 1'b1;
    end else if (!wr_in_reset && !rd_in_reset) begin
      reset_episode_q <= 1'b0;
    end
  end

  // Later resets, as the proof task allows them
`ifdef RESETS_AT_START
  always_comb begin
    if (!start_q) assume (wr_reset_n && rd_reset_n);
  end
`elsif RESETS_WHILE_RUNNING
  always_comb begin
    if (!start_q && wr_reset_n_q && !wr_reset_n) assume (!wr_in_reset && !rd_in_reset);
    if (!start_q && rd_reset_n_q && !rd_reset_n) assume (!wr_in_reset && !rd_in_reset);
  end
`endif

  chw_reset_sync u_wr_reset_sync (
      .clk        (wr_clk),
      .rst_n_async(wr_reset_n),
      .rst_n_sync (wr_rst_n)
  );

  chw_reset_sync u_rd_reset_sync (
      .clk        (rd_clk),
      .rst_n_async(rd_reset_n),
      .rst_n_sync (rd_rst_n)
  );

  // FIFO under proof
  chw_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_in_reset(wr_in_reset),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_in_reset(rd_in_reset)
  );

  assign wr_push = wr_valid && wr_ready;
  assign rd_pop  = rd_valid && rd_ready;

  // Reference
  // Each side counts the entries it moved since its own pointer was last flushed. The solver marks one
  // entry of its choice with a 1, all others carry 0. The marked entry must come out once and exactly
  // at its place, unless a flush of the write pointer discarded it, and then never. Since the mark
  // can fall on any entry, this covers every entry.
  logic [POINTER_W-1:0] write_count_q = '0;
  logic [POINTER_W-1:0] read_count_q = '0;
  logic [POINTER_W-1:0] mark_place_q = '0;
  logic marked_q = 1'b0;
  logic mark_flushed_q = 1'b0;
  logic mark_read_q = 1'b0;
  logic mark_pending;
  logic wr_started_q = 1'b0;
  logic rd_started_q = 1'b0;
  logic mark_now;
  logic mark_expected;
  logic [POINTER_W-1:0] unread;

  assign mark_now = wr_mark && !marked_q;
  assign wr_data = WIDTH'(mark_now);
  assign mark_expected = mark_pending && read_count_q == mark_place_q;
  assign unread = write_count_q - read_count_q;

  always_ff @(posedge wr_clk) begin
    if (dut.wr_pointer_clear) begin
      write_count_q <= '0;
      wr_started_q <= 1'b1;
    end else if (wr_push) begin
      write_count_q <= write_count_q + POINTER_W'(1);
    end
  end

  always_ff @(posedge rd_clk) begin
    if (dut.rd_pointer_clear) begin
      read_count_q <= '0;
      rd_started_q <= 1'b1;
    end else if (rd_pop) begin
      read_count_q <= read_count_q + POINTER_W'(1);
    end
  end

  // The mark is pending from its write until it is read or flushed
  assign mark_pending = marked_q && !mark_flushed_q && !mark_read_q;

  always_ff @(posedge wr_clk) begin
    if (wr_push && mark_now) begin
      marked_q <= 1'b1;
      mark_place_q <= write_count_q;
    end
    if (dut.wr_pointer_clear && mark_pending) begin
      mark_flushed_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_pop && mark_expected) begin
      mark_read_q <= 1'b1;
    end
  end

  // Ordering and underflow
  always_ff @(posedge rd_clk) begin
    if (rd_pop) begin
      pop_after_first_flush : assert (rd_started_q && wr_started_q);
      pop_in_order : assert (rd_data == WIDTH'(mark_expected));
      pop_was_written : assert (unread != '0 && unread <= POINTER_W'(DEPTH));
    end
  end

  // Overflow
  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      push_has_room : assert (unread < POINTER_W'(DEPTH));
    end
  end

  // Entries are discarded only in a reset episode
  always_ff @(posedge wr_clk) begin
    write_flush_after_reset : assert (!dut.wr_pointer_clear || reset_episode_q);
  end

  always_ff @(posedge rd_clk) begin
    read_flush_after_reset : assert (!dut.rd_pointer_clear || reset_episode_q);
  end

  // Reachability of the interesting cases, so the proof is not vacuous
  always_ff @(posedge rd_clk) begin
    marked_after_restart : cover (rd_pop && rd_data[0] && reset_again_q);
    marked_past_wrap : cover (rd_pop && rd_data[0] && mark_place_q == POINTER_W'(DEPTH));
  end

  always_ff @(posedge wr_clk) begin
    full_while_running : cover (!wr_in_reset && !wr_ready);
    pushed_while_reader_in_reset : cover (wr_push && !rd_rst_n);
  end

endmodule
