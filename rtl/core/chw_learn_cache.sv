// Row cache of the sweep: four synapse rows, row r in slot r mod 4, that take the new weight
// fields and go back to the SRAM when their slot is wanted or at the end of the sweep. A batch of
// entries spans at most two rows, which must both sit in the cache before it merges. We use free
// port cycles to evict and fill the rows of the six batches behind it. The slots are shown to the
// row buffer, which takes a cached row in place of the SRAM's and copies every change into a
// buffered row.

module chw_learn_cache
  import chw_pkg::*;
#(
    localparam int unsigned ENTRIES = UNPACK_WIDTH,
    localparam int unsigned CACHE_SLOTS = ROW_SLOTS,
    localparam int unsigned POS_W = SWEEP_POS_W,
    localparam int unsigned AHEAD = SWEEP_AHEAD
) (
    input logic clk,
    input logic rst_n,

    // Sweep control
    input  logic sweep_cache_start,
    input  logic sweep_cache_flush,
    output logic cache_clean,

    // Batch to merge and the rows of the batches behind it
    input  logic                                            sweep_cache_valid,
    input  logic [SYN_ROW_ADDR_W-1:0]                       sweep_cache_row,
    input  logic [       ENTRIES-1:0]                       sweep_cache_change,
    input  logic [       ENTRIES-1:0][           POS_W-1:0] sweep_cache_pos,
    input  logic [       ENTRIES-1:0][    WIDTH_CODE_W-1:0] sweep_cache_width_m1,
    input  logic [       ENTRIES-1:0][    WEIGHT_MAX_W-1:0] sweep_cache_field,
    input  logic [         AHEAD-1:0]                       sweep_cache_ahead_valid,
    input  logic [         AHEAD-1:0][  SYN_ROW_ADDR_W-1:0] sweep_cache_ahead_row,
    input  logic [         AHEAD-1:0][SWEEP_BATCH_ROWS-1:0] sweep_cache_ahead_need,
    output logic                                            cache_sweep_merge,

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
  logic [CACHE_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] row_below_q;
  logic [CACHE_SLOTS-1:0][SYN_ROW_W-1:0] data_q;
  logic [CACHE_SLOTS-1:0] changed_q;
  logic fill_wait_q;
  logic [CACHE_SLOT_W-1:0] fill_wait_slot_q;
  logic fill_q;
  logic [CACHE_SLOT_W-1:0] fill_slot_q;

  // Rows the merging batch changes
  logic [SWEEP_BATCH_ROWS-1:0] need;
  logic [SYN_ROW_ADDR_W-1:0] row_hi;

  assign need   = sweep_batch_need(sweep_cache_change, sweep_cache_pos, sweep_cache_width_m1);

  assign row_hi = sweep_cache_row + SYN_ROW_ADDR_W'(1);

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

  // Candidates in order: the merging batch's rows, then those of the batches behind it
  // The sweep's row flops fan out widely, so the pick takes every candidate a cycle late, with
  // its match against the slots as they will then stand. A slot's row changes only in a cycle
  // that also takes the slot out of service, so the next valid bits and the current rows tell
  // what will be present. A batch that merges drops out at once, and one that has just reached
  // the merge is still covered, because its rows were the first rows behind in the cycle before.
  logic [CACHE_SLOTS-1:0] valid_next;
  logic [CANDIDATES-1:0] next_want;
  logic [CANDIDATES-1:0][SYN_ROW_ADDR_W-1:0] next_row;
  logic [CANDIDATES-1:0] next_present;
  logic [CANDIDATES-1:0] cand_want_q;
  logic [CANDIDATES-1:0][SYN_ROW_ADDR_W-1:0] cand_row_q;
  logic [CANDIDATES-1:0] cand_present_q;
  logic [CANDIDATES-1:0][CACHE_SLOT_W-1:0] cand_slot;

  always_comb begin
    valid_next = valid_q;
    if (fill_q) begin
      valid_next[fill_slot_q] = 1'b1;
    end
    if (take) begin
      valid_next[req_slot_q] = 1'b0;
    end
    next_want[0] = sweep_cache_valid && need[0] && !cache_sweep_merge;
    next_want[1] = sweep_cache_valid && need[1] && !cache_sweep_merge;
    next_row[0]  = sweep_cache_row;
    next_row[1]  = row_hi;
    for (int b = 0; b < AHEAD; b++) begin
      next_want[2+2*b] = sweep_cache_ahead_valid[b] && sweep_cache_ahead_need[b][0];
      next_want[3+2*b] = sweep_cache_ahead_valid[b] && sweep_cache_ahead_need[b][1];
      next_row[2+2*b]  = sweep_cache_ahead_row[b];
      next_row[3+2*b]  = sweep_cache_ahead_row[b] + SYN_ROW_ADDR_W'(1);
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      next_present[i] = !sweep_cache_start && valid_next[next_row[i][CACHE_SLOT_W-1:0]] &&
          (row_q[next_row[i][CACHE_SLOT_W-1:0]] == next_row[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_want_q <= '0;
      cand_present_q <= '0;
    end else begin
      cand_want_q <= next_want;
      cand_present_q <= next_present;
    end
  end

  always_ff @(posedge clk) begin
    cand_row_q <= next_row;
  end

  always_comb begin
    for (int i = 0; i < CANDIDATES; i++) begin
      cand_slot[i] = cand_row_q[i][CACHE_SLOT_W-1:0];
    end
  end

  always_comb begin
    held = filling_q;
    if (req_q) begin
      held[req_slot_q] = 1'b1;
    end
  end

  // Candidates that may go
  // A valid slot holds a row of its own slot number, so an earlier candidate holds slot s exactly
  // when it is present and its slot is s, and we compare slot numbers rather than rows. Every
  // candidate's access is formed side by side, and a one-hot pick of the first that may go
  // selects it, because a chain of priority multiplexers does not meet the core clock.
  logic [CANDIDATES-1:0][CACHE_SLOTS-1:0] cand_slot_hot;
  logic [CANDIDATES-1:0][CACHE_SLOTS-1:0] claimed_before;
  logic [CANDIDATES-1:0] cand_go;
  logic [CANDIDATES-1:0] cand_first;
  logic [CANDIDATES-1:0] cand_write;
  logic [CANDIDATES-1:0][SYN_ROW_ADDR_W-1:0] cand_access_row;

  always_comb begin
    logic [CACHE_SLOTS-1:0] claimed;
    claimed = '0;
    for (int i = 0; i < CANDIDATES; i++) begin
      cand_slot_hot[i] = CACHE_SLOTS'(1) << cand_slot[i];
      claimed_before[i] = claimed;
      claimed = claimed | (cand_slot_hot[i] & {CACHE_SLOTS{cand_want_q[i] && cand_present_q[i]}});
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      logic [CACHE_SLOTS-1:0] blocked;
      blocked = (i >= 2) ? (held | claimed_before[i]) : held;
      cand_go[i] = cand_want_q[i] && !cand_present_q[i] && ((cand_slot_hot[i] & blocked) == '0);
      cand_write[i] = valid_q[cand_slot[i]] && dirty_q[cand_slot[i]];
      cand_access_row[i] = cand_write[i] ? row_q[cand_slot[i]] : cand_row_q[i];
    end
    for (int i = 0; i < CANDIDATES; i++) begin
      cand_first[i] = cand_go[i] && ((cand_go & ((CANDIDATES'(1) << i) - CANDIDATES'(1))) == '0);
    end
  end

  // Write-back of the lowest changed slot at the end of the sweep
  logic [CACHE_SLOTS-1:0] flush_go;
  logic [CACHE_SLOTS-1:0] flush_first;

  always_comb begin
    flush_go = valid_q & dirty_q & ~held & {CACHE_SLOTS{sweep_cache_flush}};
    flush_first = flush_go & (~flush_go + CACHE_SLOTS'(1));
  end

  always_comb begin
    pick = cand_go != '0;
    pick_write = 1'b0;
    pick_slot = '0;
    pick_row = '0;
    if (pick) begin
      for (int i = 0; i < CANDIDATES; i++) begin
        pick_write = pick_write | (cand_first[i] && cand_write[i]);
        pick_slot  = pick_slot | (cand_slot[i] & {CACHE_SLOT_W{cand_first[i]}});
        pick_row   = pick_row | (cand_access_row[i] & {SYN_ROW_ADDR_W{cand_first[i]}});
      end
    end else if (flush_go != '0) begin
      pick = 1'b1;
      pick_write = 1'b1;
      for (int s = 0; s < CACHE_SLOTS; s++) begin
        pick_slot = pick_slot | (CACHE_SLOT_W'(s) & {CACHE_SLOT_W{flush_first[s]}});
        pick_row  = pick_row | (row_q[s] & {SYN_ROW_ADDR_W{flush_first[s]}});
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

  // The upper row is matched against its slot's row less one, which keeps the increment of the
  // sweep's row off the merge and so off the pipe's enable.
  assign slot_lo = sweep_cache_row[CACHE_SLOT_W-1:0];
  assign slot_hi = slot_lo + CACHE_SLOT_W'(1);
  assign ready_lo = !need[0] || (valid_q[slot_lo] && (row_q[slot_lo] == sweep_cache_row) &&
      !(req_q && (req_slot_q == slot_lo)));
  assign ready_hi = !need[1] || (valid_q[slot_hi] && (row_below_q[slot_hi] == sweep_cache_row) &&
      !(req_q && (req_slot_q == slot_hi)));
  assign cache_sweep_merge = sweep_cache_valid && ready_lo && ready_hi;

  // Each field is at most eight bits, so it touches two bytes of the row pair
  always_comb begin
    pair = {data_q[slot_hi], data_q[slot_lo]};
    for (int k = 0; k < ENTRIES; k++) begin
      logic [15:0] mask;
      logic [15:0] bits;
      logic [BYTE_W-1:0] first;
      mask  = 16'(weight_field_mask(sweep_cache_width_m1[k])) << sweep_cache_pos[k][2:0];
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
      fill_wait_q <= 1'b0;
      fill_q <= 1'b0;
    end else if (sweep_cache_start) begin
      valid_q <= '0;
      dirty_q <= '0;
      filling_q <= '0;
      changed_q <= '0;
      fill_wait_q <= 1'b0;
      fill_q <= 1'b0;
    end else begin
      changed_q <= '0;
      fill_wait_q <= take && !req_write_q;
      fill_q <= fill_wait_q;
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

  // A granted read reaches the SRAM a cycle later, so its row lands two cycles after the grant
  always_ff @(posedge clk) begin
    if (take && !req_write_q) begin
      fill_wait_slot_q <= req_slot_q;
      row_q[req_slot_q] <= req_row_q;
      row_below_q[req_slot_q] <= req_row_q - SYN_ROW_ADDR_W'(1);
    end
    if (fill_wait_q) begin
      fill_slot_q <= fill_wait_slot_q;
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

  assign cache_clean = (dirty_q == '0) && (filling_q == '0) && !fill_wait_q && !fill_q && !req_q;
  assign cache_rows_slot_valid = valid_q;
  assign cache_rows_slot_row = row_q;
  assign cache_rows_slot_data = data_q;
  assign cache_rows_slot_changed = changed_q;

endmodule
