// Proof harness: the sweep's row cache with every input free, except that the row buffer grants
// the port only when asked and the flush comes with no batch to merge

module chw_learn_cache_formal
  import chw_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            sweep_cache_start,
    input logic                                            sweep_cache_flush,
    input logic                                            sweep_cache_valid,
    input logic [SYN_ROW_ADDR_W-1:0]                       sweep_cache_row,
    input logic [  UNPACK_WIDTH-1:0]                       sweep_cache_change,
    input logic [  UNPACK_WIDTH-1:0][     SWEEP_POS_W-1:0] sweep_cache_pos,
    input logic [  UNPACK_WIDTH-1:0][    WIDTH_CODE_W-1:0] sweep_cache_width_m1,
    input logic [  UNPACK_WIDTH-1:0][    WEIGHT_MAX_W-1:0] sweep_cache_field,
    input logic [   SWEEP_AHEAD-1:0]                       sweep_cache_ahead_valid,
    input logic [   SWEEP_AHEAD-1:0][  SYN_ROW_ADDR_W-1:0] sweep_cache_ahead_row,
    input logic [   SWEEP_AHEAD-1:0][SWEEP_BATCH_ROWS-1:0] sweep_cache_ahead_need,
    input logic                                            rows_cache_grant,
    input logic [     SYN_ROW_W-1:0]                       rows_cache_rdata
);

  logic cache_clean;
  logic cache_sweep_merge;
  logic cache_rows_req;
  logic cache_rows_write;
  logic [SYN_ROW_ADDR_W-1:0] cache_rows_addr;
  logic [SYN_ROW_W-1:0] cache_rows_wdata;
  logic [ROW_SLOTS-1:0] slot_valid;
  logic [ROW_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] slot_row;
  logic [ROW_SLOTS-1:0][SYN_ROW_W-1:0] slot_data;
  logic [ROW_SLOTS-1:0] slot_changed;

  chw_learn_cache dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .sweep_cache_start      (sweep_cache_start),
      .sweep_cache_flush      (sweep_cache_flush),
      .cache_clean            (cache_clean),
      .sweep_cache_valid      (sweep_cache_valid),
      .sweep_cache_row        (sweep_cache_row),
      .sweep_cache_change     (sweep_cache_change),
      .sweep_cache_pos        (sweep_cache_pos),
      .sweep_cache_width_m1   (sweep_cache_width_m1),
      .sweep_cache_field      (sweep_cache_field),
      .sweep_cache_ahead_valid(sweep_cache_ahead_valid),
      .sweep_cache_ahead_row  (sweep_cache_ahead_row),
      .sweep_cache_ahead_need (sweep_cache_ahead_need),
      .cache_sweep_merge      (cache_sweep_merge),
      .cache_rows_req         (cache_rows_req),
      .cache_rows_write       (cache_rows_write),
      .cache_rows_addr        (cache_rows_addr),
      .cache_rows_wdata       (cache_rows_wdata),
      .rows_cache_grant       (rows_cache_grant),
      .rows_cache_rdata       (rows_cache_rdata),
      .cache_rows_slot_valid  (slot_valid),
      .cache_rows_slot_row    (slot_row),
      .cache_rows_slot_data   (slot_data),
      .cache_rows_slot_changed(slot_changed)
  );

  // Reset at the start
  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  always_comb begin
    if (start_q) assume (!rst_n);
    assume (!rows_cache_grant || cache_rows_req);
    assume (!sweep_cache_flush || !sweep_cache_valid);
  end

  // Properties, each also a concurrent assertion of the cache's checker
  logic [SYN_ROW_ADDR_W-1:0] row_hi;
  logic [ROW_SLOT_SEL_W-1:0] slot_lo;
  logic [ROW_SLOT_SEL_W-1:0] slot_hi;

  assign row_hi  = sweep_cache_row + SYN_ROW_ADDR_W'(1);
  assign slot_lo = sweep_cache_row[ROW_SLOT_SEL_W-1:0];
  assign slot_hi = row_hi[ROW_SLOT_SEL_W-1:0];

`ifndef PRESENT_ONLY
  always_ff @(posedge clk) begin
    if (!start_q && rst_n) begin
      a_merge_present :
      assert (!cache_sweep_merge || ((slot_valid[slot_lo] && (slot_row[slot_lo] == sweep_cache_row)) || !dut.need[0]));
      a_merge_present_hi :
      assert (!cache_sweep_merge || ((slot_valid[slot_hi] && (slot_row[slot_hi] == row_hi)) || !dut.need[1]));
      a_write_dirty :
      assert (!(cache_rows_req && cache_rows_write) || (dut.dirty_q[dut.req_slot_q] && (slot_row[dut.req_slot_q] == cache_rows_addr)));
      a_dirty_valid : assert ((dut.dirty_q & ~slot_valid) == '0);
      a_filling_invalid : assert ((dut.filling_q & slot_valid) == '0);
      a_clean : assert (!cache_clean || (dut.dirty_q == '0));
    end
  end

  for (genvar s = 0; s < ROW_SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (!start_q && rst_n) begin
        a_slot_of_row :
        assert (!slot_valid[s] || (slot_row[s][ROW_SLOT_SEL_W-1:0] == ROW_SLOT_SEL_W'(s)));
        a_row_below :
        assert (!(slot_valid[s] || dut.filling_q[s]) || (dut.row_below_q[s] == slot_row[s] - SYN_ROW_ADDR_W'(1)));
        a_changed_valid : assert (!slot_changed[s] || slot_valid[s]);
      end
    end
  end

`else
  // The candidates' registered match is a word-level invariant that is one step inductive, so
  // its own task proves it by induction, where the bit-level engine of the main task takes minutes.
  for (genvar i = 0; i < 2 + 2 * SWEEP_AHEAD; i++) begin : g_candidate
    always_ff @(posedge clk) begin
      if (!start_q && rst_n) begin
        a_cand_present :
        assert (dut.cand_present_q[i] == (slot_valid[dut.cand_slot[i]] && (slot_row[dut.cand_slot[i]] == dut.cand_row_q[i])));
      end
    end
  end
`endif

endmodule
