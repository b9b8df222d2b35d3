// Synapse SRAM and the row buffer that feeds the unpacker.
// The buffer holds up to ROW_SLOTS consecutive rows from head_q on, row r in slot r mod ROW_SLOTS,
// and prefetches the next row whenever a slot is free. The unpacker moves the head as its cursor
// advances, or restarts the buffer at another row when a list starts outside it. A management word
// write is a read-modify-write of its row, and the new row is also written into a buffered copy.
// Every SRAM access is registered before it reaches the macros, so a row lands two cycles after its
// read is issued, and the counts given to the unpacker leave out the row still in the port stage.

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
    output logic [   ROW_COUNT_W-1:0]                rows_unpack_ready,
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

  // SRAM port, with the access of the cycle before at the macros
  logic sram_req;
  logic sram_write;
  logic [SYN_ROW_ADDR_W-1:0] sram_addr;
  logic [SYN_ROW_W-1:0] sram_write_data;
  logic [SYN_ROW_W-1:0] sram_read_data;
  logic sram_req_q;
  logic sram_write_q;
  logic [SYN_ROW_ADDR_W-1:0] sram_addr_q;
  logic [SYN_ROW_W-1:0] sram_write_data_q;

  // Buffer state, count includes the reads of the last two cycles, whose rows have not landed
  logic [SYN_ROW_ADDR_W-1:0] head_q;
  logic [ROW_COUNT_W-1:0] count_q;
  logic [ROW_SLOTS-1:0][SYN_ROW_W-1:0] slot_q;
  logic fill;
  logic fill_q;
  logic [SLOT_SEL_W-1:0] fill_slot_q;
  logic [SYN_ROW_ADDR_W-1:0] fill_row_q;
  logic fill_lead_q;
  logic fill_lead_index_q;
  logic land_q;
  logic [SLOT_SEL_W-1:0] land_slot_q;
  logic [SYN_ROW_ADDR_W-1:0] land_row_q;

  // Management read-modify-write
  logic mgmt_take;
  logic rmw_wait_q;
  logic rmw_q;
  logic rmw_busy;
  logic mgmt_read_wait_q;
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

  // Lead slots, count includes the reads of the last two cycles
  logic [SYN_ROW_ADDR_W-1:0] lead_row_q;
  logic [LEAD_COUNT_W-1:0] lead_count_q;
  logic [LEAD_SLOTS-1:0][SYN_ROW_W-1:0] lead_data_q;
  logic land_lead_q;
  logic land_lead_index_q;
  logic [LEAD_COUNT_W-1:0] lead_ready;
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
  logic tail_read;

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

  // The port stays idle in the cycle between the read and the write of a read-modify-write, so
  // no later read can pass the write on its way to the macros.
  assign rmw_busy = rmw_wait_q || rmw_q;
  assign synapse_mgmt_ready = live_q && !rmw_busy && !mgmt_read_wait_q && !syn_rows_sweep &&
      (!prefetch_wants || mgmt_wait_expired);
  assign mgmt_take = mgmt_synapse_valid && synapse_mgmt_ready;

  // The sweep's row cache goes ahead of the unpacker's reads, which wait for it
  logic cache_take;

  assign cache_take = cache_rows_req && !mgmt_take && !rmw_busy;
  assign rows_cache_grant = cache_take;
  assign rows_cache_rdata = sram_read_data;

  // A list outside the buffer has its first row read in the cycle the unpacker asks for it,
  // before the pipeline is known to move. The row lands only if the jump is taken.
  assign jump_read = syn_rows_active && unpack_rows_jump_wanted && !lead_head_hit && !mgmt_take &&
      !rmw_busy && !cache_take;
  assign jump_landing = jump_read && unpack_rows_jump && !lead_hit;
  assign prefetch = prefetch_wants && !mgmt_take && !rmw_busy && !cache_take &&
      !unpack_rows_jump_wanted && !lead_first;
  assign prefetch_row = head_q + SYN_ROW_ADDR_W'(count_q);

  // The lead slots follow the list at the head of the queue and read its first two rows in cycles
  // the buffer leaves free. A list that starts less than four rows past the head needs no lead,
  // because the buffer moves onto it. A management write empties them, and the sweep does not
  // use them.
  assign lead_on = syn_rows_active && !syn_rows_sweep && !syn_rows_restart && !rmw_busy;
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

  // A restart onto a full lead finds the port free, so it reads the row after the lead rows,
  // which lands in the buffer as its third row.
  assign tail_read = lead_take && (lead_count_q == LEAD_COUNT_W'(LEAD_SLOTS)) && !mgmt_take &&
      !rmw_busy && !cache_take && !jump_read;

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
    end else if (tail_read) begin
      sram_req  = 1'b1;
      sram_addr = lead_row_q + SYN_ROW_ADDR_W'(LEAD_SLOTS);
    end
  end

  // Port stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sram_req_q   <= 1'b0;
      sram_write_q <= 1'b0;
    end else begin
      sram_req_q   <= sram_req;
      sram_write_q <= sram_req && sram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (sram_req) begin
      sram_addr_q <= sram_addr;
    end
    if (sram_req && sram_write) begin
      sram_write_data_q <= sram_write_data;
    end
  end

  chw_ram_sp #(
      .DEPTH(SYN_ROWS),
      .WIDTH(SYN_ROW_W)
  ) u_synapse_sram (
      .clk       (clk),
      .req_en    (sram_req_q),
      .write_en  (sram_write_q),
      .addr      (sram_addr_q),
      .write_data(sram_write_data_q),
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
      count_q <= ROW_COUNT_W'(lead_count_q) + ROW_COUNT_W'(lead_read) + ROW_COUNT_W'(tail_read);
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

  // Row landing, one cycle in the port stage and one in the macros
  // A buffer row in the port stage when the buffer jumps or restarts has left the count, so it
  // is dropped rather than landed, where it could overwrite a lead row copied in that cycle. A
  // lead row in the port stage when the lead is taken lands in the buffer instead.
  logic fill_dropped;

  assign fill = prefetch || jump_landing || lead_read || tail_read;
  assign fill_dropped = !fill_lead_q && (unpack_rows_jump || syn_rows_restart);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      land_q <= 1'b0;
    end else begin
      fill_q <= fill;
      land_q <= fill_q && !fill_dropped;
    end
  end

  always_ff @(posedge clk) begin
    if (jump_landing) begin
      fill_slot_q <= unpack_rows_head[SLOT_SEL_W-1:0];
      fill_row_q  <= unpack_rows_head;
    end else if (prefetch) begin
      fill_slot_q <= prefetch_row[SLOT_SEL_W-1:0];
      fill_row_q  <= prefetch_row;
    end else if (lead_read) begin
      fill_slot_q <= lead_read_row[SLOT_SEL_W-1:0];
      fill_row_q  <= lead_read_row;
    end else if (tail_read) begin
      fill_slot_q <= SLOT_SEL_W'(lead_row_q) + SLOT_SEL_W'(LEAD_SLOTS);
      fill_row_q  <= lead_row_q + SYN_ROW_ADDR_W'(LEAD_SLOTS);
    end
    if (fill) begin
      fill_lead_q <= lead_read && !lead_take;
      fill_lead_index_q <= lead_match && (lead_count_q != '0);
    end
    if (fill_q) begin
      land_slot_q <= fill_slot_q;
      land_row_q <= fill_row_q;
      land_lead_q <= fill_lead_q && !lead_take;
      land_lead_index_q <= fill_lead_index_q;
    end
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
  // A cached row that the cache writes back while our read is at the macros is still taken from
  // the cache, because the SRAM gives the row from before the write. Its slot keeps the data
  // until the row lands, since a fill of that slot lands two cycles after it is granted.
  logic fill_cached;
  logic land_cached_q;
  logic land_cached;
  logic [ROW_SLOTS-1:0] cache_row_buffered;

  assign fill_cached = cache_rows_slot_valid[fill_slot_q] &&
      (cache_rows_slot_row[fill_slot_q] == fill_row_q);

  always_ff @(posedge clk) begin
    if (fill_q) begin
      land_cached_q <= fill_cached;
    end
  end

  assign land_cached = land_cached_q || (cache_rows_slot_valid[land_slot_q] &&
      (cache_rows_slot_row[land_slot_q] == land_row_q));

  always_comb begin
    for (int s = 0; s < ROW_SLOTS; s++) begin
      cache_row_buffered[s] = cache_rows_slot_changed[s] &&
          ((cache_rows_slot_row[s] - head_q) < SYN_ROW_ADDR_W'(count_q));
    end
  end

  // A row written by management is copied into its buffered slot, so a later list in this
  // stream reads the new data. The copy needs no landing check, because the port was busy
  // with the management read or idle in the two cycles before.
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
  // Lead rows in their slots by the next cycle
  always_comb begin
    lead_ready = '0;
    if (lead_count_q > LEAD_COUNT_W'(fill_q && fill_lead_q)) begin
      lead_ready = lead_count_q - LEAD_COUNT_W'(fill_q && fill_lead_q);
    end
  end

  assign rows_unpack_lead_count = lead_on ? lead_ready : '0;
  assign rows_unpack_lead_copy  = copy_q;
  assign rows_unpack_lead_data  = lead_data_q;

  // Rows in their slots by the next cycle, for the window stage, and rows in their slots now, for
  // the unpacker's descriptor look-ahead. The row in the port stage is the last one counted, and
  // the landing row the one before it. A slot that changes in this cycle counts as not landed.
  logic fill_pending;
  logic land_pending;

  assign fill_pending = fill_q && !fill_lead_q;
  assign land_pending = land_q && !land_lead_q;

  always_comb begin
    rows_unpack_ready = '0;
    if (count_q > ROW_COUNT_W'(fill_pending)) begin
      rows_unpack_ready = count_q - ROW_COUNT_W'(fill_pending);
    end
    rows_unpack_landed = '0;
    if (rows_unpack_ready > ROW_COUNT_W'(land_pending)) begin
      rows_unpack_landed = rows_unpack_ready - ROW_COUNT_W'(land_pending);
    end
    if (rmw_q || copy_q || (cache_rows_slot_changed != '0)) begin
      rows_unpack_landed = '0;
    end
  end

  assign rows_unpack_data = slot_q;

  // Management
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_wait_q <= 1'b0;
      rmw_q <= 1'b0;
      mgmt_read_wait_q <= 1'b0;
      mgmt_read_q <= 1'b0;
      synapse_mgmt_rvalid <= 1'b0;
    end else begin
      rmw_wait_q <= mgmt_take && mgmt_synapse_write;
      rmw_q <= rmw_wait_q;
      mgmt_read_wait_q <= mgmt_take && !mgmt_synapse_write;
      mgmt_read_q <= mgmt_read_wait_q;
      synapse_mgmt_rvalid <= mgmt_read_wait_q || rmw_q;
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
