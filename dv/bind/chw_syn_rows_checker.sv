// Assertions for chw_syn_rows: buffer occupancy, head moves and the lead slots.

module chw_syn_rows_checker
  import chw_pkg::*;
#(
    parameter  int unsigned ROW_SLOTS  = 4,
    parameter  int unsigned LEAD_SLOTS = 2,
    localparam int unsigned COUNT_W    = $clog2(ROW_SLOTS + 1),
    localparam int unsigned LEAD_W     = $clog2(LEAD_SLOTS + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [       COUNT_W-1:0] count_q,
    input logic [SYN_ROW_ADDR_W-1:0] head_q,
    input logic                      unpack_rows_move,
    input logic                      unpack_rows_jump,
    input logic [SYN_ROW_ADDR_W-1:0] unpack_rows_head,
    input logic [        LEAD_W-1:0] lead_count_q,
    input logic [SYN_ROW_ADDR_W-1:0] lead_row_q,
    input logic                      lead_hit,
    input logic                      lead_head_hit,
    input logic                      lead_take
);

  logic [SYN_ROW_ADDR_W-1:0] move_distance;

  assign move_distance = unpack_rows_head - head_q;

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(ROW_SLOTS));

  a_move_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      unpack_rows_move |-> move_distance < SYN_ROW_ADDR_W'(count_q));

  a_move_or_jump :
  assert property (@(posedge clk) disable iff (!rst_n) !(unpack_rows_move && unpack_rows_jump));

  // Lead slots: a take leaves the buffer holding the lead rows from the restart row on
  a_lead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lead_count_q <= LEAD_W'(LEAD_SLOTS));

  logic [SYN_ROW_ADDR_W-1:0] taken_row_q;
  logic [        LEAD_W-1:0] taken_count_q;

  always_ff @(posedge clk) begin
    taken_row_q   <= lead_row_q;
    taken_count_q <= lead_count_q;
  end

  a_lead_take_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_take |=> (head_q == taken_row_q) && (count_q >= COUNT_W'(taken_count_q)) &&
          (taken_count_q != '0));

  // A new list restarts at the head of the queue, so a lead that matches the head matches the
  // restart row
  a_lead_head_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_head_hit && unpack_rows_jump |-> lead_hit);

endmodule

bind chw_syn_rows chw_syn_rows_checker #(
    .ROW_SLOTS (ROW_SLOTS),
    .LEAD_SLOTS(LEAD_SLOTS)
) u_chw_syn_rows_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .count_q         (count_q),
    .head_q          (head_q),
    .unpack_rows_move(unpack_rows_move),
    .unpack_rows_jump(unpack_rows_jump),
    .unpack_rows_head(unpack_rows_head),
    .lead_count_q    (lead_count_q),
    .lead_row_q      (lead_row_q),
    .lead_hit        (lead_hit),
    .lead_head_hit   (lead_head_hit),
    .lead_take       (lead_take)
);
