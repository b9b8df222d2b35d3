// Four-phase bundled-data crossing for low-rate records. The source registers the data with the
// request and holds both until the acknowledgement returns, and the destination captures the held
// data once the synchronized request is up. A reset of either side clears both synchronizers, and
// each side then waits out a settle count longer than the synchronizer's latency before it trusts
// what it sees of the other side. A destination leaving reset acknowledges, without delivering, any
// request it finds up. With FLUSH_ON_SOURCE_RESET the destination also drops a held record when the
// source is reset.

module chw_hs_cross #(
    parameter int unsigned WIDTH = 8,
    parameter bit FLUSH_ON_SOURCE_RESET = 1'b0
) (
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_valid,
    output logic             src_ready,
    input  logic [WIDTH-1:0] src_data,

    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_valid,
    input  logic             dst_ready,
    output logic [WIDTH-1:0] dst_data
);

  logic src_dst_req_q;
  logic [WIDTH-1:0] src_dst_data_q;
  logic dst_src_ack_q;
  logic dst_src_live;

  // Source side
  logic dst_src_ack_s2;
  logic dst_src_live_s2;
  logic src_accept;
  logic src_ack_rst_n;
  logic src_settling;
  logic src_settled_q;

  // The other side's reset is taken without synchronizing its release, because the synchronized
  // bits are low from that reset onward, so these flops hold zero whenever the release lands.
  assign src_ack_rst_n = src_rst_n && dst_rst_n;

  chw_sync2 #(
      .WIDTH(2)
  ) u_dst_to_src_sync (
      .clk     (src_clk),
      .rst_n   (src_ack_rst_n),
      .in_async({dst_src_ack_q, dst_src_live}),
      .out_sync({dst_src_ack_s2, dst_src_live_s2})
  );

  // Settle after either reset
  // The live bit and the acknowledgement can come out of the restarted synchronizer on different
  // edges, so an acknowledgement still up from before a source reset may show after the live bit.
  // We take no record until three edges after the clear, when both bits show samples taken after
  // it.
  chw_reset_sync u_src_settle_sync (
      .clk        (src_clk),
      .rst_n_async(src_ack_rst_n),
      .rst_n_sync (src_settling)
  );

  always_ff @(posedge src_clk or negedge src_ack_rst_n) begin
    if (!src_ack_rst_n) begin
      src_settled_q <= 1'b0;
    end else if (src_settling) begin
      src_settled_q <= 1'b1;
    end
  end

  // The synchronizer is cleared by either reset, so src_ready also takes the source's reset
  // directly rather than rely on that clear having been seen.
  assign src_ready = src_rst_n && src_settled_q && dst_src_live_s2 && !src_dst_req_q
      && !dst_src_ack_s2;
  assign src_accept = src_valid && src_ready;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_dst_req_q <= 1'b0;
    end else if (src_accept) begin
      src_dst_req_q <= 1'b1;
    end else if (dst_src_ack_s2) begin
      src_dst_req_q <= 1'b0;
    end
  end

  // Held data is not reset, so a request caught just before a source reset still carries a whole
  // record
  always_ff @(posedge src_clk) begin
    if (src_accept) begin
      src_dst_data_q <= src_data;
    end
  end

  // Source live flag
  logic src_dst_live;

  if (FLUSH_ON_SOURCE_RESET) begin : g_source_live
    chw_reset_sync u_source_live_sync (
        .clk        (src_clk),
        .rst_n_async(src_rst_n),
        .rst_n_sync (src_dst_live)
    );
  end else begin : g_source_always_live
    assign src_dst_live = 1'b1;
  end

  // Destination side
  logic src_dst_req_s2;
  logic src_dst_live_s2;
  logic dst_source_live;
  logic dst_settling;
  logic dst_settled_q;
  logic dst_settled;
  logic dst_req_rst_n;
  logic dst_discard_q;
  logic dst_valid_q;
  logic [WIDTH-1:0] dst_data_q;
  logic dst_request;
  logic dst_capture;
  logic dst_answer;

  assign dst_req_rst_n = dst_rst_n && src_rst_n;

  chw_sync2 #(
      .WIDTH(2)
  ) u_src_to_dst_sync (
      .clk     (dst_clk),
      .rst_n   (dst_req_rst_n),
      .in_async({src_dst_req_q, src_dst_live}),
      .out_sync({src_dst_req_s2, src_dst_live_s2})
  );

  // Settle after the destination's reset
  // The request can show one edge after the reset synchronizer has released, so the discard ends
  // only on the edge after settled rises, when the request's synchronizer shows a sample taken
  // after the reset.
  chw_reset_sync u_settle_sync (
      .clk        (dst_clk),
      .rst_n_async(dst_rst_n),
      .rst_n_sync (dst_settling)
  );

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_settled_q <= 1'b0;
    end else if (dst_settling) begin
      dst_settled_q <= 1'b1;
    end
  end

  assign dst_settled = dst_settled_q;

  // The source's reset clears this synchronizer, so the source's live flag reads low from that
  // reset on. A held record is dropped at the next destination edge, and no request is taken until
  // the flag is seen again.
  assign dst_source_live = !FLUSH_ON_SOURCE_RESET || src_dst_live_s2;
  assign dst_src_live = dst_settled;
  assign dst_request = dst_settled && dst_source_live && src_dst_req_s2 && !dst_src_ack_q;
  assign dst_answer = dst_request && (dst_discard_q || !dst_valid_q || dst_ready);
  assign dst_capture = dst_answer && !dst_discard_q;

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_src_ack_q <= 1'b0;
      dst_discard_q <= 1'b1;
      dst_valid_q   <= 1'b0;
    end else begin
      if (dst_answer) begin
        dst_src_ack_q <= 1'b1;
      end else if (dst_settled && !src_dst_req_s2) begin
        dst_src_ack_q <= 1'b0;
      end

      if (dst_settled && !src_dst_req_s2) begin
        dst_discard_q <= 1'b0;
      end

      if (dst_capture) begin
        dst_valid_q <= 1'b1;
      end else if (dst_ready || !dst_source_live) begin
        dst_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_capture) begin
      dst_data_q <= src_dst_data_q;
    end
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
