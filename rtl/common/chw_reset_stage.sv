// One flop of a reset release stage. The stage's clear asserts the reset at once, and the release
// arrives as data on the same clock, so it leaves the stage on a clock edge.

module chw_reset_stage (
    input  logic clk,
    input  logic rst_n,
    input  logic in_release,
    output logic out_release
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_release <= 1'b0;
    end else begin
      out_release <= in_release;
    end
  end

endmodule
