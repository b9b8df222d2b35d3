// Rotating-priority arbiter: one grant among the requests, and no requester passed over WIDTH times

module chw_rr_arbiter_checker #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] request,
    input logic             advance,
    input logic [WIDTH-1:0] grant
);

  grant_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("arbiter granted more than one requester");

  grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (request != '0) == (grant != '0))
  else $error("arbiter left every request waiting");

  // Reference order: the first requester after the last winner, counting up and wrapping, with
  // requester 0 first after reset
  int unsigned last_winner_q;
  logic [WIDTH-1:0] expected_grant;

  always_comb begin
    expected_grant = '0;
    for (int unsigned step = WIDTH; step >= 1; step--) begin
      if (request[(last_winner_q+step)%WIDTH]) begin
        expected_grant = '0;
        expected_grant[(last_winner_q+step)%WIDTH] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_winner_q <= WIDTH - 1;
    end else if (advance) begin
      for (int unsigned index = 0; index < WIDTH; index++) begin
        if (expected_grant[index]) begin
          last_winner_q <= index;
        end
      end
    end
  end

  grant_in_rotating_order :
  assert property (@(posedge clk) disable iff (!rst_n) grant == expected_grant)
  else $error("arbiter granted %b where the rotating order gives %b", grant, expected_grant);

  // Grants that went to others while a requester kept asking
  for (genvar index = 0; index < WIDTH; index++) begin : g_requester
    int unsigned passed_over_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over_q <= 0;
      end else if (!request[index] || grant[index]) begin
        passed_over_q <= 0;
      end else if (advance && grant != '0) begin
        passed_over_q <= passed_over_q + 1;
      end
    end

    no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over_q < WIDTH)
    else $error("arbiter passed over requester %0d %0d times", index, passed_over_q);
  end

endmodule

bind chw_rr_arbiter chw_rr_arbiter_checker #(
    .WIDTH(WIDTH)
) arbiter_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .request(request),
    .advance(advance),
    .grant  (grant)
);
