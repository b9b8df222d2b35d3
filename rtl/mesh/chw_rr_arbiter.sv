// Rotating-priority arbiter: the requester after the last winner has the highest priority.

module chw_rr_arbiter #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] request,
    input  logic             advance,
    output logic [WIDTH-1:0] grant
);

  // Bits at and above the current priority position
  logic [WIDTH-1:0] priority_mask_q;
  logic [WIDTH-1:0] masked_request;
  logic [WIDTH-1:0] masked_grant;
  logic [WIDTH-1:0] plain_grant;

  assign masked_request = request & priority_mask_q;
  assign masked_grant = masked_request & (~masked_request + WIDTH'(1));
  assign plain_grant = request & (~request + WIDTH'(1));
  assign grant = (masked_request != '0) ? masked_grant : plain_grant;

  // Winner moves to the lowest priority
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (advance && grant != '0) begin
      priority_mask_q <= ~((grant << 1) - WIDTH'(1));
    end
  end

endmodule
