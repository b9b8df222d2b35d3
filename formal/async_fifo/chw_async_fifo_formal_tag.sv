// Ghost flop of the FIFO proof that takes its input on a clock edge and can be cleared in any step

module chw_async_fifo_formal_tag (
    input  logic global_clk,
    input  logic edge_now,
    input  logic clear,
    input  logic d,
    output logic q
);

  logic held_q;
  logic d_q;

  // An asynchronous clear from the other clock domain would also block the capture on the next edge in the
  // proof's flop model, so the clear acts here only in the step it is raised.
  always_ff @(posedge global_clk) begin
    held_q <= q;
    d_q <= d;
  end

  assign q = !clear && (edge_now ? d_q : held_q);

endmodule
