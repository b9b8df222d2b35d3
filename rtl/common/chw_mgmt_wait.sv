// Management wait: counts the cycles a management request has waited for a shared port, up to
// WAIT_MAX.

module chw_mgmt_wait #(
    parameter int unsigned WAIT_MAX = 8
) (
    input  logic clk,
    input  logic rst_n,
    input  logic mgmt_valid,
    input  logic mgmt_take,
    output logic wait_expired
);

  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 1);

  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (mgmt_take || !mgmt_valid) begin
      wait_q <= '0;
    end else if (wait_q < WAIT_W'(WAIT_MAX)) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  assign wait_expired = wait_q >= WAIT_W'(WAIT_MAX);

endmodule
