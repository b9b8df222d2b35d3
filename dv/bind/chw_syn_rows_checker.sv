// Assertions for chw_syn_rows: buffer occupancy, head moves and the management read-modify-write.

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
    input logic                      mgmt_take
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
    .mgmt_take       (mgmt_take)
);
