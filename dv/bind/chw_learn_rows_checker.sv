// Assertions for the sweep's side of chw_syn_rows: the coherence of the buffered rows with the
// rows the row cache has changed.

module chw_learn_rows_checker
  import chw_pkg::*;
#(
    parameter  int unsigned ROW_SLOTS = 4,
    localparam int unsigned COUNT_W   = $clog2(ROW_SLOTS + 1),
    localparam int unsigned SLOT_W    = $clog2(ROW_SLOTS)
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [       COUNT_W-1:0]                     count_q,
    input logic [SYN_ROW_ADDR_W-1:0]                     head_q,
    input logic                                          fill_q,
    input logic [        SLOT_W-1:0]                     fill_slot_q,
    input logic                                          land_q,
    input logic [        SLOT_W-1:0]                     land_slot_q,
    input logic [     ROW_SLOTS-1:0][     SYN_ROW_W-1:0] slot_q,
    input logic [     ROW_SLOTS-1:0]                     cache_rows_slot_valid,
    input logic [     ROW_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] cache_rows_slot_row,
    input logic [     ROW_SLOTS-1:0][     SYN_ROW_W-1:0] cache_rows_slot_data,
    input logic [     ROW_SLOTS-1:0]                     cache_rows_slot_changed
);

  // A row held by both the cache and the buffer reads the same in both, except in the cycle its
  // change is copied and while a row of its slot is in the SRAM's port stage or lands. The rows
  // are compared with ===, because a word the test never wrote is unknown in both copies.
  for (genvar s = 0; s < ROW_SLOTS; s++) begin : g_slot
    logic buffered;

    assign buffered = (cache_rows_slot_row[s] - head_q) < SYN_ROW_ADDR_W'(count_q);

    a_slot_of_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        cache_rows_slot_valid[s] |-> cache_rows_slot_row[s][SLOT_W-1:0] == SLOT_W'(s));

    a_coherent :
    assert property (@(posedge clk) disable iff (!rst_n)
        cache_rows_slot_valid[s] && buffered && !cache_rows_slot_changed[s] &&
        !(fill_q && (fill_slot_q == SLOT_W'(s))) && !(land_q && (land_slot_q == SLOT_W'(s))) |->
        slot_q[s] === cache_rows_slot_data[s]);

    a_change_copied :
    assert property (@(posedge clk) disable iff (!rst_n)
        cache_rows_slot_changed[s] && buffered |=> slot_q[s] === $past(
        cache_rows_slot_data[s]
    ));
  end

endmodule

bind chw_syn_rows chw_learn_rows_checker #(
    .ROW_SLOTS(ROW_SLOTS)
) u_chw_learn_rows_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .count_q                (count_q),
    .head_q                 (head_q),
    .fill_q                 (fill_q),
    .fill_slot_q            (fill_slot_q),
    .land_q                 (land_q),
    .land_slot_q            (land_slot_q),
    .slot_q                 (slot_q),
    .cache_rows_slot_valid  (cache_rows_slot_valid),
    .cache_rows_slot_row    (cache_rows_slot_row),
    .cache_rows_slot_data   (cache_rows_slot_data),
    .cache_rows_slot_changed(cache_rows_slot_changed)
);
