// Row cache of the sweep: four synapse rows, row r in slot r mod 4, that take the new weight fields
// and go back to the SRAM when their slot is wanted or at the end of the sweep. A batch of entries
// spans at most two rows, which must both sit in the cache before it merges. We use free port cycles
// to evict and fill the rows of the six batches behind it. The slots are shown to the row buffer,
// which takes a cached row in place of the SRAM's and copies every change into a buffered row.

module chw_learn_cache
  import chw_pkg::*;
#(
    localparam int unsigned ENTRIES = UNPACK_WIDTH,
    localparam int unsigned CACHE_SLOTS = 4,
    localparam int unsigned POS_W = 9,
    localparam int unsigned AHEAD = 6
) (
    input logic clk,
    input logic rst_n,

    // Sweep control
    input  logic sweep_cache_start,
    input  logic sweep_cache_flush,
    output logic cache_clean,

    // Batch to merge and the rows of the batches behind it
    input  logic                                          sweep_cache_valid,
    input  logic [SYN_ROW_ADDR_W-1:0]                     sweep_cache_row,
    input  logic [       ENTRIES-1:0]                     sweep_cache_change,
    input  logic [       ENTRIES-1:0][         POS_W-1:0] sweep_cache_pos,
    input  logic [       ENTRIES-1:0][               2:0] sweep_cache_width_m1,
    input  logic [       ENTRIES-1:0][       TRACE_W-1:0] sweep_cache_field,
    input  logic [         AHEAD-1:0]                     sweep_cache_ahead_valid,
    input  logic [         AHEAD-1:0][SYN_ROW_ADDR_W-1:0] sweep_cache_ahead_row,
    input  logic [         AHEAD-1:0][               1:0] sweep_cache_ahead_need,
    output logic                                          cache_sweep_merge,

    // Synapse SRAM port
    output logic                      cache_rows_req,
    output logic                      cache_rows_write,
    output logic [SYN_ROW_ADDR_W-1:0] cache_rows_addr,
    output logic [     SYN_ROW_W-1:0] cache_rows_wdata,
    input  logic                      rows_cache_grant,
    input  logic [     SYN_ROW_W-1:0] rows_cache_rdata,

    // Slots, shown to the row buffer
    output logic [CACHE_SLOTS-1:0]                     cache_rows_slot_valid,
    output logic [CACHE_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] cache_rows_slot_row,
    output logic [CACHE_SLOTS-1:0][     SYN_ROW_W-1:0] cache_rows_slot_data,
    output logic [CACHE_SLOTS-1:0]                     cache_rows_slot_changed
);

  localparam int unsigned CACHE_SLOT_W = $clog2(CACHE_SLOTS);
  localparam int unsigned BYTES = 2 * SYN_ROW_W / 8;
  localparam int unsigned BYTE_W = $clog2(BYTES) + 1;
  localparam int unsigned CANDIDATES = 2 + 2 * AHEAD;

  // Slots
  logic [CACHE_SLOTS-1:0] valid_q;
  logic [CACHE_SLOTS-1:0] dirty_q;
  logic [CACHE_SLOTS-1:0] filling_q;
  logic [CACHE_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] row_q;
  logic [CACHE_SLOTS-1:0][SYN_ROW_W-1:0] data_q;
  logic [CACHE_SLOTS-1:0] changed_q;
  logic fill_q;
  logic [CACHE_SLOT_W-1:0] fill_slot_q;

  // Rows the merging batch changes
  logic [1:0] need;
  logic [SYN_ROW_ADDR_W-1:0] row_hi;

  always_comb begin
    need = '0;
    for (int k = 0; k < ENTRIES; k++) begin
      if (sweep_cache_change[k]) begin
        need[0] = need[0] || !sweep_cache_pos[k][POS_W-1];
        need[1] = need[1] || (({1'b0, sweep_cache_pos[k]} + (POS_W + 1)'(sweep_cache_width_m1[k])) >=
                              (POS_W + 1)'(SYN_ROW_W));
      end
    end
  end

  assign row_hi = sweep_cache_row + SYN_ROW_ADDR_W'(1);

  // Rows of the batches behind, a cycle late
  // The sweep's row flops fan out widely, so we take the rows behind a cycle late, each with the
  // row after it. They only steer fills ahead of need, and the merging batch's rows stay current.
  logic [AHEAD-1:0] ahead_want_lo_q;
  logic [AHEAD-1:0] ahead_want_hi_q;
  logic [AHEAD-1:0][SYN_ROW_ADDR_W-1:0] ahead_row_lo_q;
  logic [AHEAD-1:0][SYN_ROW_ADDR_W-1:0] ahead_row_hi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_want_lo_q <= '0;
      ahead_want_hi_q <= '0;
    end else begin
      for (int b = 0; b < AHEAD; b++) begin
        ahead_want_lo_q[b] <= sweep_cache_ahead_valid[b] && sweep_cache_ahead_need[b][0];
        ahead_want_hi_q[b] <= sweep_cache_ahead_valid[b] && sweep_cache_ahead_need[b][1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < AHEAD; b++) begin
      ahead_row_lo_q[b] <= sweep_cache_ahead_row[b];
      ahead_row_hi_q[b] <= sweep_cache_ahead_row[b] + SYN_ROW_ADDR_W'(1);
    end
  end

  // Candidates in order: the merging batch's rows, then those of the batches behind it
  logic [CANDIDATES-1:0] cand_want;
  logic [CANDIDATES-1:0][SYN_ROW_ADDR_W-1:0] cand_row;

  always_comb begin
    cand_want[0] = sweep_cache_valid && need[0];
    cand_want[1] = sweep_cache_valid && need[1];
    cand_row[0]  = sweep_cache_row;
    cand_row[1]  = row_hi;
    for (int b = 0; b < AHEAD; b++) begin
      cand_want[2+2*b] = ahead_want_lo_q[b];
      cand_want[3+2*b] = ahead_want_hi_q[b];
      cand_row[2+2*b]  = ahead_row_lo_q[b];
      cand_row[3+2*b]  = ahead_row_hi_q[b];
    end
  end

  // Port action
  // We decide one access a cycle ahead and hold it in a register until the port takes it, which
  // keeps the choice off the SRAM's inputs. The slot of a held access is left alone meanwhile,
  // and a row a batch ahead wants never pushes out a row that an earlier candidate wants.
  logic pick;
  logic pick_write;
  logic [CACHE_SLOT_W-1:0] pick_slot;
  logic [SYN_ROW_ADDR_W-1:0] pick_row;
  logic req_q;
  logic req_write_q;
  logic [CACHE_SLOT_W-1:0] req_slot_q;
  logic [SYN_ROW_ADDR_W-1:0] req_row_q;
  logic take;
  logic [CACHE_SLOTS-1:0] held;

  assign take = req_q && rows_cache_grant;

  always_comb begin
    held = filling_q;
    if (req_q) begin
      held[req_slot_q] = 1'b1;
    end
  end

  always_comb begin
    pick = 1'b0;
    pick_write = 1'b0;
    pick_slot = '0;
    pick_row = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      logic [CACHE_SLOT_W-1:0] slot;
      logic present;
      logic kept;
      slot = cand_row[i][CACHE_SLOT_W-1:0];
      present = valid_q[slot] && (row_q[slot] == cand_row[i]);
      kept = held[slot];
      for (int j = 0; j < i; j++) begin
        if (i >= 2 && cand_want[j] && valid_q[slot] && (row_q[slot] == cand_row[j])) begin
          kept = 1'b1;
        end
      end
      if (!pick && cand_want[i] && !present && !kept) begin
        pick = 1'b1;
        pick_slot = slot;
        pick_write = valid_q[slot] && dirty_q[slot];
        pick_row = pick_write ? row_q[slot] : cand_row[i];
      end
    end
    if (!pick && sweep_cache_flush) begin
      for (int s = CACHE_SLOTS - 1; s >= 0; s--) begin
        if (valid_q[s] && dirty_q[s] && !held[s]) begin
          pick = 1'b1;
          pick_write = 1'b1;
          pick_slot = CACHE_SLOT_W'(s);
          pick_row = row_q[s];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
    end else if (sweep_cache_start) begin
      req_q <= 1'b0;
    end else if (!req_q || take) begin
      req_q <= pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!req_q || take) begin
      req_write_q <= pick_write;
      req_slot_q  <= pick_slot;
      req_row_q   <= pick_row;
    end
  end

  assign cache_rows_req   = req_q;
  assign cache_rows_write = req_write_q;
  assign cache_rows_addr  = req_row_q;
  assign cache_rows_wdata = data_q[req_slot_q];

  // Merge
  logic [CACHE_SLOT_W-1:0] slot_lo;
  logic [CACHE_SLOT_W-1:0] slot_hi;
  logic ready_lo;
  logic ready_hi;
  logic [2*SYN_ROW_W-1:0] pair;

  assign slot_lo = sweep_cache_row[CACHE_SLOT_W-1:0];
  assign slot_hi = row_hi[CACHE_SLOT_W-1:0];
  assign ready_lo = !need[0] ||
      (valid_q[slot_lo] && (row_q[slot_lo] == sweep_cache_row) && !(req_q && (req_slot_q == slot_lo)));
  assign ready_hi = !need[1] ||
      (valid_q[slot_hi] && (row_q[slot_hi] == row_hi) && !(req_q && (req_slot_q == slot_hi)));
  assign cache_sweep_merge = sweep_cache_valid && ready_lo && ready_hi;

  // Each field is at most eight bits, so it touches two bytes of the row pair
  always_comb begin
    pair = {data_q[slot_hi], data_q[slot_lo]};
    for (int k = 0; k < ENTRIES; k++) begin
      logic [15:0] mask;
      logic [15:0] bits;
      logic [BYTE_W-1:0] first;
      mask  = 16'(8'hFF >> (3'd7 - sweep_cache_width_m1[k])) << sweep_cache_pos[k][2:0];
      bits  = 16'(sweep_cache_field[k]) << sweep_cache_pos[k][2:0];
      first = BYTE_W'(sweep_cache_pos[k][POS_W-1:3]);
      for (int j = 0; j < BYTES; j++) begin
        if (sweep_cache_change[k] && (first == BYTE_W'(j))) begin
          pair[8*j+:8] = (pair[8*j+:8] & ~mask[7:0]) | (bits[7:0] & mask[7:0]);
        end
        if (sweep_cache_change[k] && (first + BYTE_W'(1) == BYTE_W'(j))) begin
          pair[8*j+:8] = (pair[8*j+:8] & ~mask[15:8]) | (bits[15:8] & mask[15:8]);
        end
      end
    end
  end

  // Slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      dirty_q <= '0;
      filling_q <= '0;
      changed_q <= '0;
      fill_q <= 1'b0;
    end else if (sweep_cache_start) begin
      valid_q <= '0;
      dirty_q <= '0;
      filling_q <= '0;
      changed_q <= '0;
      fill_q <= 1'b0;
    end else begin
      changed_q <= '0;
      fill_q <= take && !req_write_q;
      if (fill_q) begin
        valid_q[fill_slot_q]   <= 1'b1;
        filling_q[fill_slot_q] <= 1'b0;
      end
      if (take) begin
        valid_q[req_slot_q]   <= 1'b0;
        dirty_q[req_slot_q]   <= 1'b0;
        filling_q[req_slot_q] <= !req_write_q;
      end
      if (cache_sweep_merge) begin
        if (need[0]) begin
          dirty_q[slot_lo]   <= 1'b1;
          changed_q[slot_lo] <= 1'b1;
        end
        if (need[1]) begin
          dirty_q[slot_hi]   <= 1'b1;
          changed_q[slot_hi] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && !req_write_q) begin
      fill_slot_q <= req_slot_q;
      row_q[req_slot_q] <= req_row_q;
    end
    if (fill_q) begin
      data_q[fill_slot_q] <= rows_cache_rdata;
    end
    if (cache_sweep_merge) begin
      if (need[0]) begin
        data_q[slot_lo] <= pair[SYN_ROW_W-1:0];
      end
      if (need[1]) begin
        data_q[slot_hi] <= pair[2*SYN_ROW_W-1:SYN_ROW_W];
      end
    end
  end

  assign cache_clean = (dirty_q == '0) && (filling_q == '0) && !fill_q && !req_q;
  assign cache_rows_slot_valid = valid_q;
  assign cache_rows_slot_row = row_q;
  assign cache_rows_slot_data = data_q;
  assign cache_rows_slot_changed = changed_q;

endmodule
