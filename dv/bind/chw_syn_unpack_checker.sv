// Assertions for chw_syn_unpack: list queue pops, descriptor return, the descriptor look-ahead
// and the extracted lanes.

module chw_syn_unpack_checker
  import chw_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    syn_unpack_advance,
    input logic                    fetch_unpack_valid,
    input logic                    unpack_fetch_pop,
    input logic                    desc_wait_q,
    input logic                    desc_valid_q,
    input logic                    list_active_q,
    input logic [UNPACK_WIDTH-1:0] unpack_weight_valid,
    input logic                    plan,
    input logic                    join_next,
    input logic                    queued_row_same,
    input logic                    origin_buffered,
    input logic                    unpack_rows_jump,
    input logic                    desc_ahead_taken,
    input logic [GROUP_DESC_W-1:0] desc_q,
    input logic [             6:0] plan_desc_offset_q,
    input logic [           127:0] window
);

  localparam int unsigned DESC_WAIT_LIMIT = 1;

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) unpack_fetch_pop |-> fetch_unpack_valid);

  a_pop_on_advance :
  assert property (@(posedge clk) disable iff (!rst_n) unpack_fetch_pop |-> syn_unpack_advance);

  a_desc_expected :
  assert property (@(posedge clk) disable iff (!rst_n) desc_valid_q |-> desc_wait_q);

  a_desc_in_list :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wait_q |-> list_active_q);

  a_lanes_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((unpack_weight_valid + 1'b1) & unpack_weight_valid) == '0);

  // A descriptor comes back after one advancing cycle
  int unsigned desc_wait_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wait_cycles_q <= 0;
    end else if (!desc_wait_q || (desc_valid_q && syn_unpack_advance)) begin
      desc_wait_cycles_q <= 0;
    end else if (syn_unpack_advance) begin
      desc_wait_cycles_q <= desc_wait_cycles_q + 1;
    end
  end

  a_desc_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wait_cycles_q <= DESC_WAIT_LIMIT);

  // A descriptor cut ahead is the one the window stage cuts from the same plan a cycle later
  a_desc_ahead_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan && desc_ahead_taken |=> desc_q == GROUP_DESC_W'(window >> plan_desc_offset_q));

  a_desc_ahead_in_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan && desc_ahead_taken |-> list_active_q && !join_next);

  // A plan from the lead slots restarts the buffer in the same cycle
  a_lead_plan_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) plan && !origin_buffered |-> unpack_rows_jump);

  // List shapes only the unpacker sees: a list that starts in the row where the one before it
  // ended, and two lists planned in one cycle
  logic listed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= 1'b0;
    end else if (unpack_fetch_pop) begin
      listed_q <= 1'b1;
    end
  end

  c_list_sharing_row :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan && !list_active_q && fetch_unpack_valid && listed_q && queued_row_same);

  c_lists_sharing_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) plan && join_next);

endmodule

bind chw_syn_unpack chw_syn_unpack_checker u_chw_syn_unpack_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .syn_unpack_advance (syn_unpack_advance),
    .fetch_unpack_valid (fetch_unpack_valid),
    .unpack_fetch_pop   (unpack_fetch_pop),
    .desc_wait_q        (desc_wait_q),
    .desc_valid_q       (desc_valid_q),
    .list_active_q      (list_active_q),
    .unpack_weight_valid(unpack_weight_valid),
    .plan               (plan),
    .join_next          (join_next),
    .queued_row_same    (queued_row_same),
    .origin_buffered    (origin_buffered),
    .unpack_rows_jump   (unpack_rows_jump),
    .desc_ahead_taken   (desc_ahead_taken),
    .desc_q             (desc_q),
    .plan_desc_offset_q (plan_desc_offset_q),
    .window             (window)
);
