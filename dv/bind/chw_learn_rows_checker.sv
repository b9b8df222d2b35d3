// Assertions for the sweep's side of chw_syn_rows: the row cache's port and the coherence of the
// buffered rows with the rows the cache has changed.

module chw_learn_rows_checker
  import chw_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          cache_rows_req,
    input logic                                          rows_cache_grant,
    input logic                                          mgmt_take,
    input logic                                          rmw_q,
    input logic                                          prefetch,
    input logic                                          jump_read,
    input logic                                          syn_rows_sweep,
    input logic [               2:0]                     count_q,
    input logic [SYN_ROW_ADDR_W-1:0]                     head_q,
    input logic                                          land_q,
    input logic [               1:0]                     land_slot_q,
    input logic [               3:0][     SYN_ROW_W-1:0] slot_q,
    input logic [               3:0]                     cache_rows_slot_valid,
    input logic [               3:0][SYN_ROW_ADDR_W-1:0] cache_rows_slot_row,
    input logic [               3:0][     SYN_ROW_W-1:0] cache_rows_slot_data,
    input logic [               3:0]                     cache_rows_slot_changed
);

  localparam int unsigned ROW_SLOTS = 4;

  // The cache takes the port only when it asks, and then nothing else uses it
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rows_cache_grant |-> cache_rows_req);

  a_grant_owns_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      rows_cache_grant |-> !mgmt_take && !rmw_q && !prefetch && !jump_read);

  // No management access lands in the synapse memory while a sweep holds it
  a_no_management_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) syn_rows_sweep |-> !mgmt_take);

  // A row held by both the cache and the buffer reads the same in both, except in the cycle its
  // change is copied and the cycle a row lands. The rows are compared with ===, because a word the
  // test never wrote is unknown in both copies.
  for (genvar s = 0; s < ROW_SLOTS; s++) begin : g_slot
    logic buffered;

    assign buffered = (cache_rows_slot_row[s] - head_q) < SYN_ROW_ADDR_W'(count_q);

    a_slot_of_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        cache_rows_slot_valid[s] |-> cache_rows_slot_row[s][1:0] == 2'(s));

    a_coherent :
    assert property (@(posedge clk) disable iff (!rst_n)
        cache_rows_slot_valid[s] && buffered && !cache_rows_slot_changed[s] &&
        !(land_q && (land_slot_q == 2'(s))) |-> slot_q[s] === cache_rows_slot_data[s]);

    a_change_copied :
    assert property (@(posedge clk) disable iff (!rst_n)
        cache_rows_slot_changed[s] && buffered |=> slot_q[s] === $past(
        cache_rows_slot_data[s]
    ));
  end

endmodule

bind chw_syn_rows chw_learn_rows_checker u_chw_learn_rows_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .cache_rows_req         (cache_rows_req),
    .rows_cache_grant       (rows_cache_grant),
    .mgmt_take              (mgmt_take),
    .rmw_q                  (rmw_q),
    .prefetch               (prefetch),
    .jump_read              (jump_read),
    .syn_rows_sweep         (syn_rows_sweep),
    .count_q                (count_q),
    .head_q                 (head_q),
    .land_q                 (land_q),
    .land_slot_q            (land_slot_q),
    .slot_q                 (slot_q),
    .cache_rows_slot_valid  (cache_rows_slot_valid),
    .cache_rows_slot_row    (cache_rows_slot_row),
    .cache_rows_slot_data   (cache_rows_slot_data),
    .cache_rows_slot_changed(cache_rows_slot_changed)
);
