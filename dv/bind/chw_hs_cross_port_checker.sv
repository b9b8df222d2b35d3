// Handshake crossing ports: no record is taken or offered by a side in reset, and the source stops
// taking records within the synchronizer latency after the destination's reset

module chw_hs_cross_port_checker (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_ready,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_valid
);

  // Checks start once each side has left its first reset. Before that a flop whose reset level
  // was there from time zero has seen no reset edge, so its output is still the random start value.
  bit src_seen_low = 1'b0;
  bit src_was_reset = 1'b0;
  bit dst_seen_low = 1'b0;
  bit dst_was_reset = 1'b0;
  logic checks_off;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) src_seen_low <= 1'b1;
    else if (src_seen_low) src_was_reset <= 1'b1;
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) dst_seen_low <= 1'b1;
    else if (dst_seen_low) dst_was_reset <= 1'b1;
  end

`ifdef CHW_PORT_CHECKS_FROM_POWER_ON
  // The top-level testbench lowers every reset before the first clock edge, so there the checks run
  // from power-on. The first two edges of each clock are skipped, because a flop behind an internal
  // reset that started low at time zero is only reset by its first clock edge.
  int src_edges = 0;
  int dst_edges = 0;

  always @(posedge src_clk) if (src_edges < 2) src_edges <= src_edges + 1;
  always @(posedge dst_clk) if (dst_edges < 2) dst_edges <= dst_edges + 1;

  assign checks_off = src_edges < 2 || dst_edges < 2;
`else
  assign checks_off = !src_was_reset || !dst_was_reset;
`endif

  src_closed_in_own_reset :
  assert property (@(posedge src_clk) disable iff (checks_off) !src_rst_n |-> !src_ready)
  else $error("chw_hs_cross ports: src_ready high in the source's reset");

  dst_closed_in_own_reset :
  assert property (@(posedge dst_clk) disable iff (checks_off) !dst_rst_n |-> !dst_valid)
  else $error("chw_hs_cross ports: dst_valid high in the destination's reset");

  // The destination's live flag takes at most 3 source edges to fall
  src_closed_in_destination_reset :
  assert property (@(posedge src_clk) disable iff (checks_off) (!dst_rst_n) [* 4] |-> !src_ready)
  else $error("chw_hs_cross ports: src_ready high 4 source edges into the destination's reset");

endmodule

bind chw_hs_cross chw_hs_cross_port_checker u_chw_hs_cross_port_checker (
    .src_clk  (src_clk),
    .src_rst_n(src_rst_n),
    .src_ready(src_ready),
    .dst_clk  (dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_valid(dst_valid)
);
