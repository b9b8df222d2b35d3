// Reset state of a clock domain as a flop: IN_RESET while rst_n is low, the opposite from the
// first clock edge after it rises. Taking the state from a flop keeps the reset net a reset.

module chw_reset_flag #(
    parameter bit IN_RESET = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic flag
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag <= IN_RESET;
    end else begin
      flag <= !IN_RESET;
    end
  end

endmodule
