// Asynchronous FIFO ports: no side accepts or offers an entry in its own reset, and each side stops
// within the synchronizer latency after the other side's reset

module chw_async_fifo_port_checker (
    input logic wr_clk,
    input logic wr_rst_n,
    input logic wr_ready,
    input logic rd_clk,
    input logic rd_rst_n,
    input logic rd_valid
);

  // Checks start once each side has left its first reset. Before that a flop whose reset level
  // was there from time zero has seen no reset edge, so its output is still the random start value.
  bit wr_seen_low = 1'b0;
  bit wr_was_reset = 1'b0;
  bit rd_seen_low = 1'b0;
  bit rd_was_reset = 1'b0;
  logic checks_off;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) wr_seen_low <= 1'b1;
    else if (wr_seen_low) wr_was_reset <= 1'b1;
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) rd_seen_low <= 1'b1;
    else if (rd_seen_low) rd_was_reset <= 1'b1;
  end

`ifdef CHW_PORT_CHECKS_FROM_POWER_ON
  // The top-level testbench lowers every reset before the first clock edge, so there the checks run
  // from power-on. The first two edges of each clock are skipped, because a flop behind an internal
  // reset that started low at time zero is only reset by its first clock edge.
  int wr_edges = 0;
  int rd_edges = 0;

  always @(posedge wr_clk) if (wr_edges < 2) wr_edges <= wr_edges + 1;
  always @(posedge rd_clk) if (rd_edges < 2) rd_edges <= rd_edges + 1;

  assign checks_off = wr_edges < 2 || rd_edges < 2;
`else
  assign checks_off = !wr_was_reset || !rd_was_reset;
`endif

  wr_closed_in_own_reset :
  assert property (@(posedge wr_clk) disable iff (checks_off) !wr_rst_n |-> !wr_ready)
  else $error("chw_async_fifo ports: wr_ready high in the write side's reset");

  rd_closed_in_own_reset :
  assert property (@(posedge rd_clk) disable iff (checks_off) !rd_rst_n |-> !rd_valid)
  else $error("chw_async_fifo ports: rd_valid high in the read side's reset");

  // At most 3 edges of the other side's clock pass before it stops
  wr_closed_in_read_reset :
  assert property (@(posedge wr_clk) disable iff (checks_off) (!rd_rst_n) [* 4] |-> !wr_ready)
  else $error("chw_async_fifo ports: wr_ready high 4 write edges into the read side's reset");

  rd_closed_in_write_reset :
  assert property (@(posedge rd_clk) disable iff (checks_off) (!wr_rst_n) [* 4] |-> !rd_valid)
  else $error("chw_async_fifo ports: rd_valid high 4 read edges into the write side's reset");

endmodule

bind chw_async_fifo chw_async_fifo_port_checker u_chw_async_fifo_port_checker (
    .wr_clk  (wr_clk),
    .wr_rst_n(wr_rst_n),
    .wr_ready(wr_ready),
    .rd_clk  (rd_clk),
    .rd_rst_n(rd_rst_n),
    .rd_valid(rd_valid)
);
