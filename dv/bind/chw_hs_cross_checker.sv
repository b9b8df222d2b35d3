// Assertions for chw_hs_cross, bound into every instance.

module chw_hs_cross_checker #(
    parameter int unsigned WIDTH = 8,
    parameter bit FLUSH_ON_SOURCE_RESET = 1'b0
) (
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic             src_dst_req_q,
    input logic [WIDTH-1:0] src_dst_data_q,
    input logic             dst_src_ack_s2,
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic             dst_ready,
    input logic [WIDTH-1:0] dst_data,
    input logic             dst_src_ack_q,
    input logic             src_dst_req_s2,
    input logic             dst_settled,
    input logic             dst_source_live,
    input logic             dst_capture
);

  logic src_accept;
  logic dst_take;

  // Checks start once each side has been through a reset, since the state before that is arbitrary
  bit   src_was_reset = 1'b0;
  bit   dst_was_reset = 1'b0;
  logic checks_off;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) src_was_reset <= 1'b1;
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_was_reset <= 1'b1;
  end

  assign checks_off = !src_was_reset || !dst_was_reset;

  assign src_accept = src_valid && src_ready;
  assign dst_take   = dst_valid && dst_ready;

  // Counts from the first reset of both sides on, never reset, for simulation only. A start from
  // random values can show a transfer before that reset.
  int unsigned accepted = 0;
  int unsigned delivered = 0;

  always @(posedge src_clk) begin
    if (src_rst_n && src_accept && !checks_off) begin
      accepted <= accepted + 1;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_take && !checks_off) begin
      delivered <= delivered + 1;
    end
  end

  // Four-phase protocol
  req_holds_until_ack :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || checks_off) src_dst_req_q && !dst_src_ack_s2 |=> src_dst_req_q);

  req_rises_on_accept :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || checks_off) $rose(
      src_dst_req_q
  ) |-> $past(
      src_accept
  ));

  data_stable_while_req :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || checks_off) src_dst_req_q |=> !src_dst_req_q || $stable(
      src_dst_data_q
  ));

  no_accept_during_handshake :
  assert property (@(posedge src_clk) disable iff (checks_off) src_dst_req_q || dst_src_ack_s2 || !src_rst_n |-> !src_ready);

  ack_rises_on_req :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off) $rose(
      dst_src_ack_q
  ) |-> $past(
      src_dst_req_s2 && dst_settled
  ));

  ack_holds_until_req_drops :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off) dst_src_ack_q && src_dst_req_s2 |=> dst_src_ack_q);

  // Destination output
  // A held record stays until it is taken, unless the source's reset flushes it
  dst_valid_holds :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off)
      dst_valid && !dst_ready && dst_source_live |=> dst_valid && $stable(
      dst_data
  ));

  dst_flush_only_when_asked :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off)
      !FLUSH_ON_SOURCE_RESET |-> dst_source_live);

  never_more_delivered :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off) dst_take |-> delivered < accepted)
  else $error("chw_hs_cross: delivery %0d with only %0d accepted", delivered + 1, accepted);

  // Record tags
  // Every accepted record gets the next tag, which rides with the held data and is captured with it.
  // Captured tags must rise, so no record is delivered twice. Unless either side was reset after a
  // record was accepted, the source sees its acknowledgement only once that record was captured.
  int unsigned held_tag = 0;
  int unsigned captured_tag = 0;
  bit reset_since_accept = 1'b0;

  always @(posedge src_clk) begin
    if (src_rst_n && src_accept) held_tag <= accepted + 1;
  end

  always @(posedge src_clk or negedge src_rst_n or negedge dst_rst_n) begin
    if (!src_rst_n || !dst_rst_n) reset_since_accept <= 1'b1;
    else if (src_accept) reset_since_accept <= 1'b0;
  end

  capture_once :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off)
      dst_capture |-> held_tag > captured_tag)
  else $error("chw_hs_cross: record %0d captured again after record %0d", held_tag, captured_tag);

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_capture) captured_tag <= held_tag;
  end

  // Nothing taken before a reset of either side is captured after it
  int unsigned accepted_at_reset = 0;

  always @(negedge src_rst_n or negedge dst_rst_n) accepted_at_reset <= accepted;

  capture_after_reset_is_new :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off)
      dst_capture |-> held_tag > accepted_at_reset)
  else
    $error(
        "chw_hs_cross: record %0d captured after a reset that came when %0d were accepted",
        held_tag,
        accepted_at_reset
    );

  // Flush on a source reset
  // We number the source's resets. A record is delivered only if the destination has seen no
  // source reset, by its live flag, since the reset count at which it was captured.
  int unsigned source_resets = 0;
  int unsigned capture_source_resets = 0;
  int unsigned seen_source_resets = 0;

  always @(negedge src_rst_n) source_resets <= source_resets + 1;

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_capture) capture_source_resets <= source_resets;
    if (dst_rst_n && !dst_source_live) seen_source_resets <= source_resets;
  end

  no_delivery_after_source_reset :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off)
      FLUSH_ON_SOURCE_RESET && dst_take |-> capture_source_resets >= seen_source_resets)
  else
    $error(
        "chw_hs_cross: record captured before source reset %0d delivered after it",
        seen_source_resets
    );

  c_flushed :
  cover property (@(posedge dst_clk) disable iff (!dst_rst_n || checks_off)
      FLUSH_ON_SOURCE_RESET && dst_valid && !dst_source_live);

  captured_before_ack :
  assert property (@(posedge src_clk) disable iff (!src_rst_n || checks_off)
      src_dst_req_q && dst_src_ack_s2 && !reset_since_accept |-> captured_tag == held_tag)
  else $error("chw_hs_cross: record %0d acknowledged but not captured", held_tag);

endmodule

bind chw_hs_cross chw_hs_cross_checker #(
    .WIDTH(WIDTH),
    .FLUSH_ON_SOURCE_RESET(FLUSH_ON_SOURCE_RESET)
) u_chw_hs_cross_checker (
    .src_clk        (src_clk),
    .src_rst_n      (src_rst_n),
    .src_valid      (src_valid),
    .src_ready      (src_ready),
    .src_dst_req_q  (src_dst_req_q),
    .src_dst_data_q (src_dst_data_q),
    .dst_src_ack_s2 (dst_src_ack_s2),
    .dst_clk        (dst_clk),
    .dst_rst_n      (dst_rst_n),
    .dst_valid      (dst_valid),
    .dst_ready      (dst_ready),
    .dst_data       (dst_data),
    .dst_src_ack_q  (dst_src_ack_q),
    .src_dst_req_s2 (src_dst_req_s2),
    .dst_settled    (dst_settled),
    .dst_source_live(dst_source_live),
    .dst_capture    (dst_capture)
);
