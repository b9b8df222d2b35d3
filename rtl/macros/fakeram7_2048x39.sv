// Behavioural model of the ASAP7 fakeram7_2048x39 single-port macro, for simulation and lint only.
// The read data changes only on a read (ce_in high, we_in low) and holds through writes and idle cycles.

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  logic [38:0] mem[2048];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
