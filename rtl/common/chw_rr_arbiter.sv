// Rotating-priority arbiter: the requester after the last winner has the highest priority.
// The grant is two gate levels of the requests, because the priority order between every pair is
// decoded from a registered mask ahead of them, and no adder sits on the request path.

module chw_rr_arbiter #(
    parameter int unsigned WIDTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] request,
    input  logic             advance,
    output logic [WIDTH-1:0] grant,
    output logic [WIDTH-1:0] passed
);

  // Bits above the last winner, which come first in the order
  logic [WIDTH-1:0] priority_mask_q;
  logic [WIDTH-1:0] priority_mask_next;

  // Pairwise order from the mask
  // A requester above the last winner passes every one at or below it, and within each of the two
  // groups the lower index goes first.
  logic [WIDTH-1:0][WIDTH-1:0] ahead;

  for (genvar i = 0; i < WIDTH; i++) begin : g_row
    for (genvar j = 0; j < WIDTH; j++) begin : g_column
      if (j < i) begin : g_lower
        assign ahead[i][j] = priority_mask_q[j] || !priority_mask_q[i];
      end else if (j > i) begin : g_higher
        assign ahead[i][j] = priority_mask_q[j] && !priority_mask_q[i];
      end else begin : g_self
        assign ahead[i][j] = 1'b0;
      end
    end
  end

  // Grant, and the requesters passed over for one ahead of them
  logic [WIDTH-1:0] blocked;

  for (genvar i = 0; i < WIDTH; i++) begin : g_grant
    assign blocked[i] = ((request & ahead[i]) != '0);
    assign grant[i] = request[i] && !blocked[i];
    assign passed[i] = request[i] && blocked[i];
  end

  // Winner moves to the lowest priority
  always_comb begin
    priority_mask_next = '0;
    for (int k = 1; k < WIDTH; k++) begin
      priority_mask_next[k] = priority_mask_next[k-1] || grant[k-1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (advance && grant != '0) begin
      priority_mask_q <= priority_mask_next;
    end
  end

endmodule
