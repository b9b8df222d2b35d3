// Latch-based clock gate; synthesis replaces it with the PDK's integrated clock gate cell.

module chw_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic clk_gated
);

  logic enable_latch;

  // Transparent while the clock is low, so the enable cannot change under a high phase
  always_latch begin
    if (!clk) begin
      enable_latch = enable | test_enable;
    end
  end

  assign clk_gated = clk & enable_latch;

endmodule
