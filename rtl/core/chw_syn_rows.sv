// Synapse SRAM and the row buffer that feeds the unpacker.
// The buffer holds up to ROW_SLOTS consecutive rows from head_q on, row r in slot r mod ROW_SLOTS,
// and prefetches the next row whenever a slot is free. The unpacker moves the head as its cursor
// advances, or restarts the buffer at another row when a list starts outside it. A management word
// write is a read-modify-write of its row, and the new row is also written into a buffered copy.

module chw_syn_rows
  import chw_pkg::*;
#(
    parameter int unsigned MGMT_WAIT_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // Stream control
    input logic syn_rows_restart,
    input logic syn_rows_active,

    // Unpacker
    input  logic                                     unpack_rows_move,
    input  logic                                     unpack_rows_jump,
    input  logic                                     unpack_rows_jump_wanted,
    input  logic [SYN_ROW_ADDR_W-1:0]                unpack_rows_head,
    input  logic                                     unpack_rows_fresh,
    input  logic                                     unpack_rows_lead_valid,
    input  logic [SYN_ROW_ADDR_W-1:0]                unpack_rows_lead_row,
    output logic [SYN_ROW_ADDR_W-1:0]                rows_unpack_head,
    output logic [   ROW_COUNT_W-1:0]                rows_unpack_count,
    output logic [   ROW_COUNT_W-1:0]                rows_unpack_landed,
    output logic [SYN_ROW_ADDR_W-1:0]                rows_unpack_lead_row,
    output logic [  LEAD_COUNT_W-1:0]                rows_unpack_lead_count,
    output logic                                     rows_unpack_lead_copy,
    output logic [    LEAD_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_lead_data,
    output logic [     ROW_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_data,

    // Management window WIN_SYNAPSE
    input  logic                       mgmt_synapse_valid,
    input  logic                       mgmt_synapse_write,
    input  logic [SYN_WORD_ADDR_W-1:0] mgmt_synapse_addr,
    input  logic [    MGMT_DATA_W-1:0] mgmt_synapse_wdata,
    output logic                       synapse_mgmt_ready,
    output logic                       synapse_mgmt_rvalid,
    output logic [    MGMT_DATA_W-1:0] synapse_mgmt_rdata,

    // Sweep row cache, learning build only
    input  logic                                          syn_rows_sweep,
    input  logic                                          cache_rows_req,
    input  logic                                          cache_rows_write,
    input  logic [SYN_ROW_ADDR_W-1:0]                     cache_rows_addr,
    input  logic [     SYN_ROW_W-1:0]                     cache_rows_wdata,
    output logic                                          rows_cache_grant,
    output logic [     SYN_ROW_W-1:0]                     rows_cache_rdata,
    input  logic [     ROW_SLOTS-1:0]                     cache_rows_slot_valid,
    input  logic [     ROW_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] cache_rows_slot_row,
    input  logic [     ROW_SLOTS-1:0][     SYN_ROW_W-1:0] cache_rows_slot_data,
    input  logic [     ROW_SLOTS-1:0]                     cache_rows_slot_changed
);

  localparam int unsigned SLOT_SEL_W = ROW_SLOT_SEL_W;
  localparam int unsigned WORD_SEL_W = $clog2(SYN_ROW_W / SYN_WORD_W);

  // SRAM port
  logic sram_req;
  logic sram_write;
  logic [SYN_ROW_ADDR_W-1:0] sram_addr;
  logic [SYN_ROW_W-1:0] sram_write_data;
  logic [SYN_ROW_W-1:0] sram_read_data;

  // Buffer state, count includes a read issued last cycle whose row lands now
  logic [SYN_ROW_ADDR_W-1:0] head_q;
  logic [ROW_COUNT_W-1:0] count_q;
  logic [ROW_SLOTS-1:0][SYN_ROW_W-1:0] slot_q;
  logic land_q;
  logic [SLOT_SEL_W-1:0] land_slot_q;
  logic [SYN_ROW_ADDR_W-1:0] land_row_q;

  // Management read-modify-write
  logic mgmt_take;
  logic rmw_q;
  logic mgmt_read_q;
  logic [WORD_SEL_W-1:0] mgmt_word_q;
  logic [MGMT_DATA_W-1:0] mgmt_wdata_q;
  logic mgmt_wait_expired;
  logic [SYN_ROW_W-1:0] merged_row;
  logic [SYN_ROW_ADDR_W-1:0] mgmt_row_q;
  logic [SLOT_SEL_W:0] mgmt_row_offset;
  logic mgmt_row_near;
  logic mgmt_row_buffered;
  logic prefetch_wants;
  logic prefetch;
  logic [SYN_ROW_ADDR_W-1:0] prefetch_row;
  logic jump_read;
  logic jump_landing;

  // Lead slots, count includes a read issued last cycle whose row lands now
  logic [SYN_ROW_ADDR_W-1:0] lead_row_q;
  logic [LEAD_COUNT_W-1:0] lead_count_q;
  logic [LEAD_SLOTS-1:0][SYN_ROW_W-1:0] lead_data_q;
  logic land_lead_q;
  logic land_lead_index_q;
  logic copy_q;
  logic [LEAD_SLOTS-1:0] copy_rows_q;
  logic lead_on;
  logic lead_match;
  logic lead_near;
  logic lead_wants;
  logic lead_first;
  logic lead_read;
  logic [SYN_ROW_ADDR_W-1:0] lead_read_row;
  logic lead_hit;
  logic lead_head_hit;
  logic lead_take;

  assign prefetch_wants = syn_rows_active && (count_q < ROW_COUNT_W'(ROW_SLOTS));
  // No port takes a transfer until the first cycle after reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign synapse_mgmt_ready = live_q && !rmw_q && !syn_rows_sweep &&
      (!prefetch_wants || mgmt_wait_expired);
  assign mgmt_take = mgmt_synapse_valid && synapse_mgmt_ready;

  // The sweep's row cache goes ahead of the unpacker's reads, which wait for it
  logic cache_take;

  assign cache_take = cache_rows_req && !mgmt_take && !rmw_q;
  assign rows_cache_grant = cache_take;
  assign rows_cache_rdata = sram_read_data;

  // A list outside the buffer has its first row read in the cycle the unpacker asks for it,
  // before the pipeline is known to move. The row lands only if the jump is taken.
  assign jump_read = syn_rows_active && unpack_rows_jump_wanted && !lead_head_hit && !mgmt_take &&
      !rmw_q && !cache_take;
  assign jump_landing = jump_read && unpack_rows_jump && !lead_hit;
  assign prefetch = prefetch_wants && !mgmt_take && !rmw_q && !cache_take &&
      !unpack_rows_jump_wanted && !lead_first;
  assign prefetch_row = head_q + SYN_ROW_ADDR_W'(count_q);

  // The lead slots follow the list at the head of the queue and read its first two rows in cycles
  // the buffer leaves free. A list that starts less than four rows past the head needs no lead,
  // because the buffer moves onto it. A management write empties them, and the sweep does not
  // use them.
  assign lead_on = syn_rows_active && !syn_rows_sweep && !syn_rows_restart && !rmw_q;
  assign lead_match = lead_row_q == unpack_rows_lead_row;
  assign lead_near = (unpack_rows_lead_row - head_q) < SYN_ROW_ADDR_W'(ROW_SLOTS);
  assign lead_read_row = lead_match ? lead_row_q + SYN_ROW_ADDR_W'(lead_count_q) :
      unpack_rows_lead_row;

  // A plan moves less than half a row, so three buffered rows last the next two plans, and the
  // lead reads go first then. A short list is often done before the buffer is full.
  assign lead_first = lead_wants && (count_q >= ROW_COUNT_W'(ROW_SLOTS - 1));

  // A restart onto the lead row takes the lead slots, and a lead read in that cycle lands in the
  // buffer as its next row. The port is decided from the lead's match with the head of the queue,
  // which is where a new list restarts, because the restart row itself is known too late for the
  // SRAM address. A restart within a list onto the lead row still takes the lead slots, and the
  // row read for it is dropped. The rows are copied into their slots in the next cycle, when the
  // window stage reads the lead slots instead, which keeps the pipeline's advance off the slots.
  assign lead_hit = lead_on && (lead_count_q != '0) && (lead_row_q == unpack_rows_head);
  assign lead_head_hit = lead_on && (lead_count_q != '0) && lead_match && unpack_rows_fresh;
  assign lead_take = unpack_rows_jump && lead_hit;
  assign lead_wants = lead_on && unpack_rows_lead_valid && !lead_near &&
      (!lead_match || (lead_count_q < LEAD_COUNT_W'(LEAD_SLOTS))) &&
      (lead_match || !unpack_rows_jump_wanted);
  assign lead_read = lead_wants && !mgmt_take && !cache_take && !jump_read && !prefetch;

  always_comb begin
    merged_row = sram_read_data;
    merged_row[mgmt_word_q*SYN_WORD_W+:SYN_WORD_W] = mgmt_wdata_q;
  end

  always_comb begin
    sram_req = 1'b0;
    sram_write = 1'b0;
    sram_addr = prefetch_row;
    sram_write_data = merged_row;
    if (rmw_q) begin
      sram_req   = 1'b1;
      sram_write = 1'b1;
      sram_addr  = mgmt_row_q;
    end else if (mgmt_take) begin
      sram_req  = 1'b1;
      sram_addr = mgmt_synapse_addr[SYN_WORD_ADDR_W-1:WORD_SEL_W];
    end else if (cache_take) begin
      sram_req = 1'b1;
      sram_write = cache_rows_write;
      sram_addr = cache_rows_addr;
      sram_write_data = cache_rows_wdata;
    end else if (jump_read) begin
      sram_req  = 1'b1;
      sram_addr = unpack_rows_head;
    end else if (prefetch) begin
      sram_req = 1'b1;
    end else if (lead_read) begin
      sram_req  = 1'b1;
      sram_addr = lead_read_row;
    end
  end

  chw_ram_sp #(
      .DEPTH(SYN_ROWS),
      .WIDTH(SYN_ROW_W)
  ) u_synapse_sram (
      .clk       (clk),
      .req_en    (sram_req),
      .write_en  (sram_write),
      .addr      (sram_addr),
      .write_data(sram_write_data),
      .read_data (sram_read_data)
  );

  // Head and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (syn_rows_restart) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (lead_take) begin
      head_q  <= unpack_rows_head;
      count_q <= ROW_COUNT_W'(lead_count_q) + ROW_COUNT_W'(lead_read);
    end else if (unpack_rows_jump) begin
      head_q  <= unpack_rows_head;
      count_q <= ROW_COUNT_W'(jump_landing);
    end else if (unpack_rows_move) begin
      head_q  <= unpack_rows_head;
      count_q <= count_q - ROW_COUNT_W'(unpack_rows_head - head_q) + ROW_COUNT_W'(prefetch);
    end else begin
      count_q <= count_q + ROW_COUNT_W'(prefetch);
    end
  end

  // Row landing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_q <= 1'b0;
    end else begin
      land_q <= prefetch || jump_landing || lead_read;
    end
  end

  always_ff @(posedge clk) begin
    if (jump_landing) begin
      land_slot_q <= unpack_rows_head[SLOT_SEL_W-1:0];
      land_row_q  <= unpack_rows_head;
    end else if (prefetch) begin
      land_slot_q <= prefetch_row[SLOT_SEL_W-1:0];
      land_row_q  <= prefetch_row;
    end else if (lead_read) begin
      land_slot_q <= lead_read_row[SLOT_SEL_W-1:0];
      land_row_q  <= lead_read_row;
    end
    land_lead_q <= lead_read && !lead_take;
    land_lead_index_q <= lead_match && (lead_count_q != '0);
  end

  // Lead slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_row_q   <= '0;
      lead_count_q <= '0;
    end else if (!lead_on || lead_take) begin
      lead_count_q <= '0;
    end else if (!lead_match) begin
      lead_row_q   <= unpack_rows_lead_row;
      lead_count_q <= LEAD_COUNT_W'(lead_read);
    end else begin
      lead_count_q <= lead_count_q + LEAD_COUNT_W'(lead_read);
    end
  end

  // A row the sweep has changed and not yet written comes from its cache, and each change is
  // copied into the buffered row, which the cache keeps in the slot of the same number.
  logic land_cached;
  logic [ROW_SLOTS-1:0] cache_row_buffered;

  assign land_cached = cache_rows_slot_valid[land_slot_q] &&
      (cache_rows_slot_row[land_slot_q] == land_row_q);

  always_comb begin
    for (int s = 0; s < ROW_SLOTS; s++) begin
      cache_row_buffered[s] = cache_rows_slot_changed[s] &&
          ((cache_rows_slot_row[s] - head_q) < SYN_ROW_ADDR_W'(count_q));
    end
  end

  // A row written by management is copied into its buffered slot, so a later list in this
  // stream reads the new data. The copy needs no landing check, because the port was busy
  // with the management read in the cycle before.
  // The row is buffered when its offset from the head is below the count. The offset is taken on
  // the low bits only, and the high bits must be equal, or one more than the head's when the low
  // bits wrap, which keeps a 12-bit subtract off the slot enables.
  localparam int unsigned NEAR_W = SLOT_SEL_W + 1;

  assign mgmt_row_offset = mgmt_row_q[NEAR_W-1:0] - head_q[NEAR_W-1:0];
  assign mgmt_row_near = (mgmt_row_q[NEAR_W-1:0] < head_q[NEAR_W-1:0]) ?
      (mgmt_row_q[SYN_ROW_ADDR_W-1:NEAR_W] == head_q[SYN_ROW_ADDR_W-1:NEAR_W] +
       (SYN_ROW_ADDR_W - NEAR_W)'(1)) :
      (mgmt_row_q[SYN_ROW_ADDR_W-1:NEAR_W] == head_q[SYN_ROW_ADDR_W-1:NEAR_W]);
  assign mgmt_row_buffered = mgmt_row_near && (mgmt_row_offset < NEAR_W'(count_q));

  logic [SYN_ROW_W-1:0] land_data;

  assign land_data = land_cached ? cache_rows_slot_data[land_slot_q] : sram_read_data;

  always_ff @(posedge clk) begin
    if (land_q && land_lead_q) begin
      lead_data_q[land_lead_index_q] <= land_data;
    end
  end

  // Taken lead rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q <= 1'b0;
    end else begin
      copy_q <= lead_take;
    end
  end

  always_ff @(posedge clk) begin
    if (lead_take) begin
      copy_rows_q <= {lead_count_q == LEAD_COUNT_W'(LEAD_SLOTS), 1'b1};
    end
  end

  // The copy goes before the landing, which can be the row after the copied ones
  always_ff @(posedge clk) begin
    if (copy_q) begin
      for (int j = 0; j < LEAD_SLOTS; j++) begin
        if (copy_rows_q[j]) begin
          slot_q[lead_row_q[SLOT_SEL_W-1:0]+SLOT_SEL_W'(j)] <= lead_data_q[j];
        end
      end
    end
    if (land_q && !land_lead_q) begin
      slot_q[land_slot_q] <= land_data;
    end
    for (int s = 0; s < ROW_SLOTS; s++) begin
      if (cache_row_buffered[s]) begin
        slot_q[s] <= cache_rows_slot_data[s];
      end
    end
    if (rmw_q && mgmt_row_buffered) begin
      slot_q[mgmt_row_q[SLOT_SEL_W-1:0]] <= merged_row;
    end
  end

  assign rows_unpack_head = head_q;
  assign rows_unpack_count = count_q;
  assign rows_unpack_lead_row = lead_row_q;
  assign rows_unpack_lead_count = lead_on ? lead_count_q : '0;
  assign rows_unpack_lead_copy = copy_q;
  assign rows_unpack_lead_data = lead_data_q;

  // Rows in their slots now, for the unpacker's descriptor look-ahead. A slot that changes in this
  // cycle counts as not landed.
  always_comb begin
    rows_unpack_landed = count_q;
    if (land_q && !land_lead_q && (count_q != '0)) begin
      rows_unpack_landed = count_q - ROW_COUNT_W'(1);
    end
    if (rmw_q || copy_q || (cache_rows_slot_changed != '0)) begin
      rows_unpack_landed = '0;
    end
  end

  assign rows_unpack_data = slot_q;

  // Management
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_q <= 1'b0;
      mgmt_read_q <= 1'b0;
      synapse_mgmt_rvalid <= 1'b0;
    end else begin
      rmw_q <= mgmt_take && mgmt_synapse_write;
      mgmt_read_q <= mgmt_take && !mgmt_synapse_write;
      synapse_mgmt_rvalid <= (mgmt_take && !mgmt_synapse_write) || rmw_q;
    end
  end

  chw_mgmt_wait #(
      .WAIT_MAX(MGMT_WAIT_MAX)
  ) u_mgmt_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .mgmt_valid  (mgmt_synapse_valid),
      .mgmt_take   (mgmt_take),
      .wait_expired(mgmt_wait_expired)
  );

  always_ff @(posedge clk) begin
    if (mgmt_take) begin
      mgmt_word_q  <= mgmt_synapse_addr[WORD_SEL_W-1:0];
      mgmt_wdata_q <= mgmt_synapse_wdata;
      mgmt_row_q   <= mgmt_synapse_addr[SYN_WORD_ADDR_W-1:WORD_SEL_W];
    end
  end

  assign synapse_mgmt_rdata = mgmt_read_q ? sram_read_data[mgmt_word_q*SYN_WORD_W+:SYN_WORD_W] : '0;

endmodule
