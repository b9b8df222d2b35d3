// Assertions for chw_syn_rows: buffer occupancy, head moves, the lead slots and the management
// read-modify-write.

module chw_syn_rows_checker
  import chw_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [               2:0] count_q,
    input logic [SYN_ROW_ADDR_W-1:0] head_q,
    input logic                      unpack_rows_move,
    input logic                      unpack_rows_jump,
    input logic [SYN_ROW_ADDR_W-1:0] unpack_rows_head,
    input logic                      prefetch,
    input logic                      rmw_q,
    input logic                      mgmt_take,
    input logic                      jump_read,
    input logic                      jump_landing,
    input logic                      rows_cache_grant,
    input logic                      syn_rows_sweep,
    input logic [               1:0] lead_count_q,
    input logic [SYN_ROW_ADDR_W-1:0] lead_row_q,
    input logic                      lead_read,
    input logic                      lead_hit,
    input logic                      lead_head_hit,
    input logic                      lead_take
);

  localparam int unsigned ROW_SLOTS = 4;

  logic [SYN_ROW_ADDR_W-1:0] move_distance;

  assign move_distance = unpack_rows_head - head_q;

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= ROW_SLOTS);

  a_prefetch_room :
  assert property (@(posedge clk) disable iff (!rst_n) prefetch |-> count_q < ROW_SLOTS);

  a_move_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      unpack_rows_move |-> move_distance < SYN_ROW_ADDR_W'(count_q));

  a_move_or_jump :
  assert property (@(posedge clk) disable iff (!rst_n) !(unpack_rows_move && unpack_rows_jump));

  // The write half of a read-modify-write owns the port
  a_rmw_owns_port :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_q |-> !prefetch && !mgmt_take);

  a_rmw_single :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_q |=> !rmw_q);

  // Lead slots: a read only in a cycle the port is otherwise idle, and a take only on a restart at
  // the lead row, which leaves the buffer holding that row
  localparam int unsigned LEAD_SLOTS = 2;

  a_lead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lead_count_q <= LEAD_SLOTS);

  a_lead_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_read |-> !prefetch && !jump_read && !mgmt_take && !rmw_q && !rows_cache_grant);

  a_lead_not_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) syn_rows_sweep |-> !lead_read && !lead_take);

  a_lead_take_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_take |-> unpack_rows_jump && (unpack_rows_head == lead_row_q) && (lead_count_q != '0));

  logic [SYN_ROW_ADDR_W-1:0] taken_row_q;
  logic [               1:0] taken_count_q;

  always_ff @(posedge clk) begin
    taken_row_q   <= lead_row_q;
    taken_count_q <= lead_count_q;
  end

  a_lead_take_fills :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_take |=> (head_q == taken_row_q) && (count_q >= 3'(taken_count_q)));

  // A new list restarts at the head of the queue, so a lead that matches the head matches the
  // restart row
  a_lead_head_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      lead_head_hit && unpack_rows_jump |-> lead_hit);

  a_lead_take_no_landing :
  assert property (@(posedge clk) disable iff (!rst_n) lead_take |-> !jump_landing);

endmodule

bind chw_syn_rows chw_syn_rows_checker u_chw_syn_rows_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .count_q         (count_q),
    .head_q          (head_q),
    .unpack_rows_move(unpack_rows_move),
    .unpack_rows_jump(unpack_rows_jump),
    .unpack_rows_head(unpack_rows_head),
    .prefetch        (prefetch),
    .rmw_q           (rmw_q),
    .mgmt_take       (mgmt_take),
    .jump_read       (jump_read),
    .jump_landing    (jump_landing),
    .rows_cache_grant(rows_cache_grant),
    .syn_rows_sweep  (syn_rows_sweep),
    .lead_count_q    (lead_count_q),
    .lead_row_q      (lead_row_q),
    .lead_read       (lead_read),
    .lead_hit        (lead_hit),
    .lead_head_hit   (lead_head_hit),
    .lead_take       (lead_take)
);
