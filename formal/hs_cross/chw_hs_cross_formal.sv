// Proof harness: the four-phase crossing between two free clocks, with resets of either side and one marked record

module chw_hs_cross_formal #(
    parameter bit FLUSH = 1'b0
) (
    input logic src_clk,
    input logic dst_clk,
    input logic src_reset_n,
    input logic dst_reset_n,
    input logic src_valid,
    input logic src_mark,
    input logic dst_ready
);

  localparam int unsigned WIDTH = 1;

  // Flops on global_clk take every solver step (see the proof script)
  logic global_clk;

  logic src_rst_n;
  logic src_ready;
  logic [WIDTH-1:0] src_data;
  logic src_accept;
  logic dst_rst_n;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;
  logic dst_take;

  // Both sides start in reset
  logic start_q = 1'b1;

  always_ff @(posedge global_clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) assume (!src_reset_n && !dst_reset_n);
  end

  chw_reset_sync u_src_reset_sync (
      .clk        (src_clk),
      .rst_n_async(src_reset_n),
      .rst_n_sync (src_rst_n)
  );

  chw_reset_sync u_dst_reset_sync (
      .clk        (dst_clk),
      .rst_n_async(dst_reset_n),
      .rst_n_sync (dst_rst_n)
  );

  // Crossing under proof
  chw_hs_cross #(
      .WIDTH(WIDTH),
      .FLUSH_ON_SOURCE_RESET(FLUSH)
  ) dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_ready(dst_ready),
      .dst_data (dst_data)
  );

  assign src_accept = src_valid && src_ready;
  assign dst_take = dst_valid && dst_ready;

  // Reference
  // The solver marks one accepted record of its choice with a 1, all others carry 0. The marked
  // record must be delivered at most once, and exactly once unless a reset of either side came
  // after it was accepted. Since the mark can fall on any record, this covers every record.
  logic marked_q = 1'b0;
  logic mark_in_flight_q = 1'b0;
  logic mark_captured_q = 1'b0;
  logic mark_delivered_q = 1'b0;
  logic mark_reset_q = 1'b0;
  logic mark_now;
  logic mark_capture;

  assign mark_now = src_mark && !marked_q;
  assign src_data = WIDTH'(mark_now);
  assign mark_capture = dut.dst_capture && dut.src_dst_data_q[0];

  always_ff @(posedge src_clk) begin
    if (src_rst_n && src_accept && mark_now) begin
      marked_q <= 1'b1;
      mark_in_flight_q <= 1'b1;
    end else if (!src_rst_n || (dut.src_dst_req_q && dut.dst_src_ack_s2)) begin
      mark_in_flight_q <= 1'b0;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst_n && mark_capture) begin
      mark_captured_q <= 1'b1;
    end
    if (dst_rst_n && dst_take && dst_data[0]) begin
      mark_delivered_q <= 1'b1;
    end
  end

  always_ff @(posedge global_clk) begin
    if (marked_q && (!src_reset_n || !dst_reset_n)) begin
      mark_reset_q <= 1'b1;
    end
  end

  // Nothing delivered twice, and nothing delivered that was not sent
  always_ff @(posedge dst_clk) begin
    if (dst_rst_n && dst_take) begin
      delivered_once : assert (!dst_data[0] || (marked_q && !mark_delivered_q));
    end
    if (dst_rst_n && mark_capture) begin
      captured_once : assert (!mark_captured_q);
    end
  end

  // Nothing lost: with no reset since it was accepted, the mark is captured before the source sees
  // its acknowledgement, and is then held until it is taken
  always_ff @(posedge src_clk) begin
    if (src_rst_n && mark_in_flight_q && dut.src_dst_req_q && dut.dst_src_ack_s2 && !mark_reset_q) begin
      captured_before_ack : assert (mark_captured_q);
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst_n && mark_captured_q && !mark_delivered_q && !mark_reset_q) begin
      held_until_taken : assert (dst_valid && dst_data[0]);
    end
  end

  // Nothing from before a reset delivered after it: a mark held at the source when the destination
  // is reset is never delivered, nor one that the source's reset caught before it was captured
  logic mark_dst_reset_q = 1'b0;
  logic mark_src_reset_q = 1'b0;

  always_ff @(posedge global_clk) begin
    if (marked_q && !mark_delivered_q && !dst_rst_n) begin
      mark_dst_reset_q <= 1'b1;
    end
    if (marked_q && !mark_captured_q && !src_rst_n) begin
      mark_src_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_rst_n && dst_take && dst_data[0]) begin
      not_after_dst_reset : assert (!mark_dst_reset_q);
    end
    if (dst_rst_n && mark_capture) begin
      not_after_src_reset : assert (!mark_src_reset_q);
    end
  end

  // Flush on a source reset: once a destination edge has passed after the source's reset was
  // asserted with the mark held, the mark is never delivered
  logic mark_source_reset_q = 1'b0;
  logic mark_flushed_q = 1'b0;

  always_ff @(posedge global_clk) begin
    if (mark_captured_q && !mark_delivered_q && !src_rst_n) begin
      mark_source_reset_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (mark_source_reset_q) begin
      mark_flushed_q <= 1'b1;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (FLUSH && dst_rst_n && dst_take && dst_data[0]) begin
      flushed_not_delivered : assert (!mark_flushed_q);
    end
  end

  // Reachability of the interesting cases, so the proof is not vacuous
  always_ff @(posedge dst_clk) begin
    marked_delivered : cover (dst_rst_n && dst_take && dst_data[0]);
    marked_after_reset : cover (dst_rst_n && dst_take && dst_data[0] && mark_reset_q);
    marked_held_at_source_reset : cover (dst_rst_n && mark_flushed_q && !mark_delivered_q);
    marked_discarded :
    cover (dst_rst_n && dut.dst_answer && dut.dst_discard_q && dut.src_dst_data_q[0]);
  end

endmodule
