// Assertions for chw_syn_unpack: list queue pops, descriptor return, the descriptor look-ahead
// and the extracted lanes. Cover points of the plan's lead slot and group descriptor groups.

module chw_syn_unpack_checker
  import chw_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            syn_unpack_advance,
    input logic                            fetch_unpack_valid,
    input logic                            unpack_fetch_pop,
    input logic                            desc_wait_q,
    input logic                            desc_back,
    input logic                            list_active_q,
    input logic [   UNPACK_WIDTH-1:0]      unpack_weight_valid,
    input logic                            plan,
    input logic                            join_next,
    input logic                            queued_row_same,
    input logic                            origin_buffered,
    input logic                            unpack_rows_jump,
    input logic                            desc_ahead_taken,
    input logic                            desc_two_rows,
    input logic                            first_desc,
    input logic                            fresh,
    input logic                            have_first,
    input logic                            need_next_row,
    input logic                            lead_resident,
    input logic [   GROUP_DESC_W-1:0]      format_q,
    input logic [GROUP_ENTRIES_W-1:0]      group_left_q,
    input logic [  GROUP_COUNT_W-1:0]      groups_left_q,
    input logic [                7:0][6:0] group_offsets_q,
    input logic                            group_ends_q,
    input logic                            group_desc_q,
    input logic [                2:0]      group_entries_q,
    input logic [                6:0]      group_end_offset_q,
    input logic [                7:0]      group_step_q,
    input logic [                7:0]      plan_bit_q,
    input logic [                8:0]      plan_desc_bit_q,
    input logic [              127:0]      window,
    input logic [   GROUP_DESC_W-1:0]      window_desc
);

  localparam int unsigned DESC_WAIT_LIMIT = 0;

  a_desc_expected :
  assert property (@(posedge clk) disable iff (!rst_n) desc_back |-> desc_wait_q);

  a_desc_in_list :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wait_q |-> list_active_q);

  a_lanes_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((unpack_weight_valid + 1'b1) & unpack_weight_valid) == '0);

  // A descriptor comes back in the first advancing cycle of the wait
  int unsigned desc_wait_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_wait_cycles_q <= 0;
    end else if (!desc_wait_q || (desc_back && syn_unpack_advance)) begin
      desc_wait_cycles_q <= 0;
    end else if (syn_unpack_advance) begin
      desc_wait_cycles_q <= desc_wait_cycles_q + 1;
    end
  end

  a_desc_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) desc_wait_cycles_q <= DESC_WAIT_LIMIT);

  // The registered decode of a group in progress matches its format and counts. Entry k starts
  // k entry lengths after the first, and a reserved delay width acts as 4.
  chw_group_desc_t group_format;
  logic [4:0] group_entry_length;
  logic [2:0] group_entries;
  logic [7:0][6:0] group_offsets;

  assign group_format = chw_group_desc_t'(format_q);
  assign group_entry_length = 5'(NEURON_W) + 5'(group_format.weight_w_m1) + 5'd1 +
      ((group_format.delay_w > 3'd4) ? 5'd4 : 5'(group_format.delay_w));
  assign group_entries = (group_left_q > GROUP_ENTRIES_W'(UNPACK_WIDTH)) ? 3'(UNPACK_WIDTH) :
      3'(group_left_q);

  always_comb begin
    for (int k = 0; k < 8; k++) begin
      group_offsets[k] = 7'(k * int'(group_entry_length));
    end
  end

  a_group_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_active_q && !desc_wait_q |->
      (group_offsets_q == group_offsets) && (group_entries_q == group_entries) &&
      (group_ends_q == (group_left_q <= GROUP_ENTRIES_W'(UNPACK_WIDTH))) &&
      (group_desc_q == (group_ends_q && (groups_left_q != '0))) &&
      (group_end_offset_q == group_offsets[group_entries]) &&
      (group_step_q == 8'(group_end_offset_q) + (group_desc_q ? 8'(GROUP_DESC_W) : 8'd0)));

  // A descriptor cut ahead is the one the window stage cuts from the same plan a cycle later, and
  // the window stage's cut from the row pair is the one at the descriptor's offset in the window
  logic [6:0] plan_desc_offset;

  assign plan_desc_offset = 7'(plan_desc_bit_q - {1'b0, plan_bit_q});

  a_desc_ahead_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan && desc_ahead_taken |=> format_q == GROUP_DESC_W'(window >> plan_desc_offset));

  a_desc_cut_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_back |-> window_desc == GROUP_DESC_W'(window >> plan_desc_offset));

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

  // Lead slots: a new list planned from them in its restart cycle, with a window in one row or
  // across both, and a new list whose lead rows are not all read yet, which waits
  c_lead_slots_plan_one_row :
  cover property (@(posedge clk) disable iff (!rst_n) plan && !origin_buffered && !need_next_row);

  c_lead_slots_plan_two_rows :
  cover property (@(posedge clk) disable iff (!rst_n) plan && !origin_buffered && need_next_row);

  c_lead_slots_row_missing :
  cover property (@(posedge clk) disable iff (!rst_n)
      syn_unpack_advance && have_first && fresh && !origin_buffered && !lead_resident);

  // Group descriptors: cut ahead from one row or across two, one cut ahead right after another
  // (a group of four entries or fewer), and from the window stage in the first plan of a list or
  // while the rows that hold it are still read
  logic ahead_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= 1'b0;
    end else if (plan) begin
      ahead_q <= desc_ahead_taken;
    end
  end

  c_group_descriptor_ahead_one_row :
  cover property (@(posedge clk) disable iff (!rst_n) plan && desc_ahead_taken && !desc_two_rows);

  c_group_descriptor_ahead_two_rows :
  cover property (@(posedge clk) disable iff (!rst_n) plan && desc_ahead_taken && desc_two_rows);

  c_group_descriptor_ahead_twice :
  cover property (@(posedge clk) disable iff (!rst_n) plan && desc_ahead_taken && ahead_q);

  c_group_descriptor_window_first_plan :
  cover property (@(posedge clk) disable iff (!rst_n) plan && !join_next && fresh && first_desc);

  c_group_descriptor_window_rows_unread :
  cover property (@(posedge clk) disable iff (!rst_n)
      plan && !join_next && !fresh && first_desc && !desc_ahead_taken);

endmodule

bind chw_syn_unpack chw_syn_unpack_checker u_chw_syn_unpack_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .syn_unpack_advance (syn_unpack_advance),
    .fetch_unpack_valid (fetch_unpack_valid),
    .unpack_fetch_pop   (unpack_fetch_pop),
    .desc_wait_q        (desc_wait_q),
    .desc_back          (desc_back),
    .list_active_q      (list_active_q),
    .unpack_weight_valid(unpack_weight_valid),
    .plan               (plan),
    .join_next          (join_next),
    .queued_row_same    (queued_row_same),
    .origin_buffered    (origin_buffered),
    .unpack_rows_jump   (unpack_rows_jump),
    .desc_ahead_taken   (desc_ahead_taken),
    .desc_two_rows      (desc_two_rows),
    .first_desc         (first_desc),
    .fresh              (fresh),
    .have_first         (have_first),
    .need_next_row      (need_next_row),
    .lead_resident      (lead_resident),
    .format_q           (format_q),
    .group_left_q       (group_left_q),
    .groups_left_q      (groups_left_q),
    .group_offsets_q    (group_q.offsets),
    .group_ends_q       (group_q.ends),
    .group_desc_q       (group_q.desc),
    .group_entries_q    (group_q.entries),
    .group_end_offset_q (group_q.end_offset),
    .group_step_q       (group_q.step),
    .plan_bit_q         (plan_bit_q),
    .plan_desc_bit_q    (plan_desc_bit_q),
    .window             (u_extract.window),
    .window_desc        (window_desc)
);
