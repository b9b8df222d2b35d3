// Assertions for chw_learn_cache: slot state, the port actions and the merge.

module chw_learn_cache_checker
  import chw_pkg::*;
#(
    parameter  int unsigned CACHE_SLOTS = 4,
    parameter  int unsigned CANDIDATES  = 1,
    localparam int unsigned SLOT_W      = $clog2(CACHE_SLOTS)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [   CACHE_SLOTS-1:0]                     valid_q,
    input logic [   CACHE_SLOTS-1:0]                     dirty_q,
    input logic [   CACHE_SLOTS-1:0]                     filling_q,
    input logic [   CACHE_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] row_q,
    input logic [   CACHE_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] row_below_q,
    input logic                                          req_q,
    input logic                                          req_write_q,
    input logic [        SLOT_W-1:0]                     req_slot_q,
    input logic [SYN_ROW_ADDR_W-1:0]                     req_row_q,
    input logic                                          rows_cache_grant,
    input logic                                          cache_sweep_merge,
    input logic [               1:0]                     need,
    input logic [SYN_ROW_ADDR_W-1:0]                     sweep_cache_row,
    input logic                                          sweep_cache_flush,
    input logic                                          sweep_cache_valid,
    input logic [    CANDIDATES-1:0]                     cand_present_q,
    input logic [    CANDIDATES-1:0][SYN_ROW_ADDR_W-1:0] cand_row_q
);

  for (genvar s = 0; s < CACHE_SLOTS; s++) begin : g_slot
    a_dirty_valid :
    assert property (@(posedge clk) disable iff (!rst_n) dirty_q[s] |-> valid_q[s]);

    a_filling_invalid :
    assert property (@(posedge clk) disable iff (!rst_n) filling_q[s] |-> !valid_q[s]);

    a_slot_of_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_q[s] || filling_q[s]) |-> row_q[s][SLOT_W-1:0] == SLOT_W'(s));

    // The pick matches the upper row of a batch against the slot's row less one
    a_row_below :
    assert property (@(posedge clk) disable iff (!rst_n)
        (valid_q[s] || filling_q[s]) |-> row_below_q[s] == row_q[s] - SYN_ROW_ADDR_W'(1));
  end

  // Only a changed row goes back, and a fill never replaces a changed row
  a_write_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_q && req_write_q |-> dirty_q[req_slot_q] && (row_q[req_slot_q] == req_row_q));

  a_fill_clean :
  assert property (@(posedge clk) disable iff (!rst_n) req_q && !req_write_q |-> !dirty_q[req_slot_q]);

  a_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rows_cache_grant |-> req_q);

  // A merge finds every row it changes in its slot
  logic [SLOT_W-1:0] lower_slot;
  logic [SLOT_W-1:0] upper_slot;

  assign lower_slot = sweep_cache_row[SLOT_W-1:0];
  assign upper_slot = lower_slot + 1'b1;

  a_merge_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_sweep_merge |->
      (!need[0] || (valid_q[lower_slot] && row_q[lower_slot] == sweep_cache_row)) &&
      (!need[1] ||
       (valid_q[upper_slot] && row_q[upper_slot] == sweep_cache_row + SYN_ROW_ADDR_W'(1))));

  // The pick's registered match stands for the slots as they are. A candidate's row is unknown
  // only until the sweep's first batch, so that case is left out.
  for (genvar i = 0; i < CANDIDATES; i++) begin : g_candidate
    a_cand_present :
    assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(cand_row_q[i]) |->
        cand_present_q[i] == (valid_q[cand_row_q[i][SLOT_W-1:0]] &&
                              (row_q[cand_row_q[i][SLOT_W-1:0]] == cand_row_q[i])));
  end

  a_flush_drained :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_cache_flush |-> !sweep_cache_valid);

endmodule

bind chw_learn_cache chw_learn_cache_checker #(
    .CACHE_SLOTS(CACHE_SLOTS),
    .CANDIDATES (CANDIDATES)
) u_chw_learn_cache_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .valid_q          (valid_q),
    .dirty_q          (dirty_q),
    .filling_q        (filling_q),
    .row_q            (row_q),
    .row_below_q      (row_below_q),
    .req_q            (req_q),
    .req_write_q      (req_write_q),
    .req_slot_q       (req_slot_q),
    .req_row_q        (req_row_q),
    .rows_cache_grant (rows_cache_grant),
    .cache_sweep_merge(cache_sweep_merge),
    .need             (need),
    .sweep_cache_row  (sweep_cache_row),
    .sweep_cache_flush(sweep_cache_flush),
    .sweep_cache_valid(sweep_cache_valid),
    .cand_present_q   (cand_present_q),
    .cand_row_q       (cand_row_q)
);
