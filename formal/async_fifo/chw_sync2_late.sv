// Synchronizer model for proofs: a bit that changed just before the sampling edge may be taken a cycle late

module chw_sync2 #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_async,
    output logic [WIDTH-1:0] out_sync
);

  // Both are left undriven on purpose. The proof script clocks every flop on global_clk at each solver
  // step, and late becomes a free input.
  logic global_clk;
  logic [WIDTH-1:0] late;

  logic [WIDTH-1:0] previous_q;
  logic [WIDTH-1:0] captured;
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;

  // Input one global step ago
  always_ff @(posedge global_clk) begin
    previous_q <= in_async;
  end

  // Only the bits that moved in the last step are uncertain, so at most one bit of a Gray code
  // that counts can resolve to its old value.
  assign captured = in_async ^ (late & (in_async ^ previous_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= '0;
      sync_q <= '0;
    end else begin
      meta_q <= captured;
      sync_q <= meta_q;
    end
  end

  assign out_sync = sync_q;

endmodule
