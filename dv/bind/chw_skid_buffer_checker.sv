// Two-entry register buffer: entries leave in order and unchanged, the ready shows room, and an
// offered entry holds until it is taken

module chw_skid_buffer_checker #(
    parameter int unsigned WIDTH  = 8,
    parameter bit          BYPASS = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             in_ready,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic             out_ready,
    input logic             head_valid_q,
    input logic             spare_valid_q
);

  // Reference queue
  // An entry is queued before the one leaving is compared, because with the bypass an entry taken
  // into an empty buffer leaves in the same cycle.
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else if (flush) begin
      expected.delete();
    end else begin
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("skid buffer: an entry left that was never taken");
        end else begin
          if (out_data !== expected[0]) begin
            $error("skid buffer: entry left as %h, taken as %h", out_data, expected[0]);
          end
          void'(expected.pop_front());
        end
      end
    end
  end

  offer_from_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (head_valid_q || (BYPASS && in_valid && in_ready)))
  else $error("skid buffer: offer without a held entry or a bypassed one");

  level_matches_reference :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(head_valid_q) + 32'(spare_valid_q)) == expected.size())
  else
    $error(
        "skid buffer: %0d entries held, %0d expected",
        32'(head_valid_q) + 32'(spare_valid_q),
        expected.size()
    );

  spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> head_valid_q)
  else $error("skid buffer: spare entry held without a head");

  ready_shows_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !spare_valid_q)
  else $error("skid buffer: ready while both entries are full");

  ready_after_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !flush && !spare_valid_q ##1 !flush && !spare_valid_q |-> in_ready)
  else $error("skid buffer: ready low with an empty spare entry");

  offer_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !flush |=> out_valid && $stable(
      out_data
  ))
  else $error("skid buffer: offered entry changed before it was taken");

  cover_both_full :
  cover property (@(posedge clk) disable iff (!rst_n) spare_valid_q && out_ready);

  cover_stream :
  cover property (@(posedge clk) disable iff (!rst_n)
      (in_valid && in_ready && out_valid && out_ready) [* 4]);

endmodule

bind chw_skid_buffer chw_skid_buffer_checker #(
    .WIDTH (WIDTH),
    .BYPASS(BYPASS)
) u_chw_skid_buffer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .in_valid     (in_valid),
    .in_data      (in_data),
    .in_ready     (in_ready),
    .out_valid    (out_valid),
    .out_data     (out_data),
    .out_ready    (out_ready),
    .head_valid_q (head_valid_q),
    .spare_valid_q(spare_valid_q)
);
