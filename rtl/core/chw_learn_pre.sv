// Pre trace memory of the learning engine: 4,096 trace words in 256 rows of sixteen, axon a in word
// a mod 16 of row a div 16. During integrate we take each 64-axon inbox word the walk loads and set
// history[epoch_pos] of its set axons, a read-modify-write of each row that has one. During the
// sweep we walk every axon for the synapse fetch, keep the old words of the last RING axons for the
// entry pipeline, and write each row back as {history 0, start T(E-1)} from a trace chain. Every
// access is registered before the RAM, so read data comes two cycles after the access is chosen.

module chw_learn_pre
  import chw_pkg::*;
#(
    parameter  int unsigned RING          = 32,
    localparam int unsigned RING_W        = $clog2(RING),
    localparam int unsigned LIST_TAG_W    = PAYLOAD_W,
    localparam int unsigned ENTRIES       = UNPACK_WIDTH,
    localparam int unsigned INBOX_WORD_W  = AXON_WORD_BITS,
    localparam int unsigned INBOX_INDEX_W = AXON_WORD_INDEX_W
) (
    input logic clk,
    input logic rst_n,

    // Epoch and configuration
    input logic [EPOCH_POS_W-1:0] seq_learn_epoch_pos,
    input logic [    EPOCH_W-1:0] seq_learn_epoch_len,
    input logic [    TRACE_W-1:0] learn_decay_pre,
    input logic [    TRACE_W-1:0] learn_bump,

    // Inbox words of the integrate walk
    input  logic                     inbox_learn_word_valid,
    input  logic [INBOX_INDEX_W-1:0] inbox_learn_word_index,
    input  logic [ INBOX_WORD_W-1:0] inbox_learn_word_bits,
    output logic                     learn_inbox_stall,
    output logic                     pre_walk_busy,

    // Sweep walk into the synapse fetch
    input  logic                  sweep_pre_start,
    output logic                  learn_fetch_valid,
    output logic [    AXON_W-1:0] learn_fetch_axon,
    output logic [LIST_TAG_W-1:0] learn_fetch_tag,
    input  logic                  fetch_learn_ready,
    input  logic                  sweep_pre_pipe_idle,
    output logic                  pre_sweep_done,

    // Old trace words of the walked axons, by tag, for the entry pipeline
    input  logic       [   ENTRIES-1:0][LIST_TAG_W-1:0] sweep_pre_tag,
    output chw_trace_t [   ENTRIES-1:0]                 pre_sweep_word,
    input  logic                                        sweep_pre_consumed,
    input  logic       [LIST_TAG_W-1:0]                 sweep_pre_consumed_tag,

    // Management window WIN_PRE_TRACE and the init clear
    input  logic                   mgmt_pre_valid,
    input  logic                   mgmt_pre_write,
    input  logic [     AXON_W-1:0] mgmt_pre_addr,
    input  logic [MGMT_DATA_W-1:0] mgmt_pre_wdata,
    output logic                   pre_mgmt_ready,
    output logic                   pre_mgmt_rvalid,
    output logic [MGMT_DATA_W-1:0] pre_mgmt_rdata,
    input  logic                   mgmt_learn_init,
    output logic                   pre_init_busy
);

  localparam int unsigned ROW_WORDS = 16;
  localparam int unsigned ROWS = AXONS / ROW_WORDS;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned TRACE_WORD_W = $bits(chw_trace_t);
  localparam int unsigned ROW_W = ROW_WORDS * TRACE_WORD_W;
  localparam int unsigned WORD_SEL_W = $clog2(ROW_WORDS);
  localparam int unsigned SUBROWS = INBOX_WORD_W / ROW_WORDS;
  localparam int unsigned SUBROW_W = $clog2(SUBROWS);

  typedef chw_trace_t [ROW_WORDS-1:0] trace_row_t;

  // RAM port
  logic ram_req;
  logic ram_write;
  logic [ROW_ADDR_W-1:0] ram_addr;
  trace_row_t ram_write_data;
  trace_row_t ram_read_data;
  logic [ROW_W-1:0] ram_write_bits;
  logic [ROW_W-1:0] ram_read_bits;

  assign ram_write_bits = ROW_W'(ram_write_data);
  assign ram_read_data  = trace_row_t'(ram_read_bits);

  // Port stage
  logic ram_req_q;
  logic ram_write_q;
  logic [ROW_ADDR_W-1:0] ram_addr_q;
  logic [ROW_W-1:0] ram_write_bits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req_q   <= 1'b0;
      ram_write_q <= 1'b0;
    end else begin
      ram_req_q   <= ram_req;
      ram_write_q <= ram_req && ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_req) begin
      ram_addr_q <= ram_addr;
    end
    if (ram_req && ram_write) begin
      ram_write_bits_q <= ram_write_bits;
    end
  end

  chw_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_pre_ram (
      .clk       (clk),
      .req_en    (ram_req_q),
      .write_en  (ram_write_q),
      .addr      (ram_addr_q),
      .write_data(ram_write_bits_q),
      .read_data (ram_read_bits)
  );

  // Init clear
  logic init_q;
  logic [ROW_ADDR_W-1:0] init_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b0;
      init_row_q <= '0;
    end else if (mgmt_learn_init) begin
      init_q <= 1'b1;
      init_row_q <= '0;
    end else if (init_q) begin
      init_row_q <= init_row_q + ROW_ADDR_W'(1);
      init_q <= (init_row_q != ROW_ADDR_W'(ROWS - 1));
    end
  end

  assign pre_init_busy = init_q || mgmt_learn_init;

  // History walk
  // One inbox word waits while the one before it is served, and the inbox holds its walk while
  // both are taken. Each row with a set axon costs a read and a write. A second row can be read
  // while the first is at the RAM, so the reads and writes of two rows go in pairs.
  logic word_valid_q;
  logic [INBOX_INDEX_W-1:0] word_index_q;
  logic [INBOX_WORD_W-1:0] word_bits_q;
  logic next_valid_q;
  logic [INBOX_INDEX_W-1:0] next_index_q;
  logic [INBOX_WORD_W-1:0] next_bits_q;
  logic [SUBROWS-1:0] subrow_left;
  logic [SUBROW_W-1:0] subrow;
  logic history_read;
  logic history_wait_q;
  logic history_write_q;
  logic [ROW_ADDR_W-1:0] history_wait_row_q;
  logic [ROW_WORDS-1:0] history_wait_mask_q;
  logic [ROW_ADDR_W-1:0] history_row_q;
  logic [ROW_WORDS-1:0] history_mask_q;
  logic word_finish;

  always_comb begin
    for (int j = 0; j < SUBROWS; j++) begin
      subrow_left[j] = word_bits_q[ROW_WORDS*j+:ROW_WORDS] != '0;
    end
    subrow = '0;
    for (int j = SUBROWS - 1; j >= 0; j--) begin
      if (subrow_left[j]) begin
        subrow = SUBROW_W'(j);
      end
    end
  end

  assign history_read = word_valid_q && !history_write_q && !init_q && (subrow_left != '0);
  assign word_finish  = word_valid_q && !history_write_q && !init_q && (subrow_left == '0);
  logic word_in;

  assign word_in = inbox_learn_word_valid && (inbox_learn_word_bits != '0);
  assign learn_inbox_stall = next_valid_q;
  assign pre_walk_busy = word_valid_q || next_valid_q || history_wait_q || history_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
      history_wait_q <= 1'b0;
      history_write_q <= 1'b0;
    end else begin
      history_wait_q  <= history_read;
      history_write_q <= history_wait_q;
      if (word_finish) begin
        word_valid_q <= next_valid_q || word_in;
        next_valid_q <= next_valid_q && word_in;
      end else if (word_in) begin
        word_valid_q <= 1'b1;
        next_valid_q <= word_valid_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_finish) begin
      word_index_q <= next_valid_q ? next_index_q : inbox_learn_word_index;
      word_bits_q  <= next_valid_q ? next_bits_q : inbox_learn_word_bits;
    end else begin
      if (word_in && !word_valid_q) begin
        word_index_q <= inbox_learn_word_index;
        word_bits_q  <= inbox_learn_word_bits;
      end
      if (history_read) begin
        word_bits_q[ROW_WORDS*subrow+:ROW_WORDS] <= '0;
      end
    end
    if (word_in && (word_valid_q && !word_finish || next_valid_q)) begin
      next_index_q <= inbox_learn_word_index;
      next_bits_q  <= inbox_learn_word_bits;
    end
    if (history_read) begin
      history_wait_row_q  <= {word_index_q, subrow};
      history_wait_mask_q <= word_bits_q[ROW_WORDS*subrow+:ROW_WORDS];
    end
    if (history_wait_q) begin
      history_row_q  <= history_wait_row_q;
      history_mask_q <= history_wait_mask_q;
    end
  end

  trace_row_t history_row;

  always_comb begin
    history_row = ram_read_data;
    for (int i = 0; i < ROW_WORDS; i++) begin
      if (history_mask_q[i]) begin
        history_row[i].history[seq_learn_epoch_pos] = 1'b1;
      end
    end
  end

  // Sweep walk
  // The walker holds one row of old words, reads the next one ahead, and hands one axon a cycle
  // to the fetch. A word stays in the ring until the entry pipeline has passed its axon, which we
  // know from the tag of the last entry it took, or from the whole pipe being empty.
  logic sweeping_q;
  logic [AXON_W:0] walk_axon_q;
  logic walk_row_valid_q;
  logic walk_row_wait_q;
  logic walk_row_read_q;
  trace_row_t walk_row_q;
  logic walk_next_valid_q;
  trace_row_t walk_next_q;
  logic [ROW_ADDR_W:0] walk_read_row_q;
  logic walk_vacate;
  logic walk_transfer;
  logic out_valid_q;
  logic [AXON_W-1:0] out_axon_q;
  logic [LIST_TAG_W-1:0] consumed_q;
  logic walk_more;
  logic walk_row_read;
  logic ring_free;
  logic issue_ok;
  logic issue;
  logic pipe_idle;
  logic [LIST_TAG_W-1:0] walk_tag;

  assign walk_more = sweeping_q && !walk_axon_q[AXON_W];
  assign walk_tag = walk_axon_q[LIST_TAG_W-1:0];
  assign pipe_idle = sweep_pre_pipe_idle && !out_valid_q;
  assign ring_free = pipe_idle || ((walk_tag - consumed_q) < LIST_TAG_W'(RING));
  assign issue_ok = !out_valid_q || fetch_learn_ready;
  assign issue = walk_more && walk_row_valid_q && ring_free && issue_ok;
  assign walk_vacate = issue && (walk_axon_q[WORD_SEL_W-1:0] == '1);
  assign walk_transfer = (!walk_row_valid_q || walk_vacate) && walk_next_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping_q <= 1'b0;
      walk_axon_q <= '0;
      walk_row_valid_q <= 1'b0;
      walk_row_wait_q <= 1'b0;
      walk_row_read_q <= 1'b0;
      walk_next_valid_q <= 1'b0;
      walk_read_row_q <= '0;
      out_valid_q <= 1'b0;
      out_axon_q <= '0;
      consumed_q <= '0;
    end else begin
      walk_row_wait_q <= walk_row_read;
      walk_row_read_q <= walk_row_wait_q;
      if (sweep_pre_start) begin
        sweeping_q <= 1'b1;
        walk_axon_q <= '0;
        walk_row_valid_q <= 1'b0;
        walk_next_valid_q <= 1'b0;
        walk_read_row_q <= '0;
        consumed_q <= '0;
      end else begin
        if (pre_sweep_done) begin
          sweeping_q <= 1'b0;
        end
        if (walk_transfer) begin
          walk_row_valid_q <= 1'b1;
        end else if (walk_vacate) begin
          walk_row_valid_q <= 1'b0;
        end
        if (walk_row_read_q) begin
          walk_next_valid_q <= 1'b1;
        end else if (walk_transfer) begin
          walk_next_valid_q <= 1'b0;
        end
        if (walk_row_read) begin
          walk_read_row_q <= walk_read_row_q + (ROW_ADDR_W + 1)'(1);
        end
        if (issue) begin
          walk_axon_q <= walk_axon_q + (AXON_W + 1)'(1);
        end
        if (pipe_idle) begin
          consumed_q <= walk_tag;
        end else if (sweep_pre_consumed) begin
          consumed_q <= sweep_pre_consumed_tag;
        end
      end
      if (issue_ok) begin
        out_valid_q <= issue;
        if (issue) begin
          out_axon_q <= walk_axon_q[AXON_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_row_read_q) begin
      walk_next_q <= ram_read_data;
    end
    if (walk_transfer) begin
      walk_row_q <= walk_next_q;
    end
  end

  assign learn_fetch_valid = out_valid_q;
  assign learn_fetch_axon  = out_axon_q;
  assign learn_fetch_tag   = out_axon_q[LIST_TAG_W-1:0];

  // Ring of old words by tag
  chw_trace_t [RING-1:0] ring_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      ring_q[walk_tag[RING_W-1:0]] <= walk_row_q[walk_axon_q[WORD_SEL_W-1:0]];
    end
  end

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      pre_sweep_word[k] = ring_q[sweep_pre_tag[k][RING_W-1:0]];
    end
  end

  // Trace chain of the write-back
  // Stage k applies step k of the epoch, and steps at or past E leave the trace as it is, so the
  // last stage gives T(E-1). The chain never stalls, and a finished row is written in the cycle
  // its last word comes out, ahead of every other access.
  localparam int unsigned LAST = EPOCH_MAX - 1;

  logic [EPOCH_MAX-1:0] chain_valid_q;
  logic [EPOCH_MAX-1:0][AXON_W-1:0] chain_axon_q;
  chw_trace_t [EPOCH_MAX-1:0] chain_word_q;
  chw_trace_t chain_in;

  assign chain_in = walk_row_q[walk_axon_q[WORD_SEL_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid_q <= '0;
    end else begin
      chain_valid_q <= {chain_valid_q[EPOCH_MAX-2:0], issue} & {EPOCH_MAX{sweeping_q}};
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < EPOCH_MAX; k++) begin
      chw_trace_t word;
      word = (k == 0) ? chain_in : chain_word_q[k-1];
      chain_axon_q[k] <= (k == 0) ? walk_axon_q[AXON_W-1:0] : chain_axon_q[k-1];
      chain_word_q[k].history <= word.history;
      chain_word_q[k].start <= (EPOCH_W'(k) < seq_learn_epoch_len) ? trace_step(
          word.start, learn_decay_pre, learn_bump, word.history[k]
      ) : word.start;
    end
  end

  trace_row_t back_row_q;
  trace_row_t back_row;
  logic back_write;
  logic [ROW_ADDR_W-1:0] back_row_addr;

  always_comb begin
    back_row = back_row_q;
    back_row[chain_axon_q[LAST][WORD_SEL_W-1:0]] = '{
        history: '0,
        start: chain_word_q[LAST].start
    };
  end

  assign back_write = chain_valid_q[LAST] && (chain_axon_q[LAST][WORD_SEL_W-1:0] == '1);
  assign back_row_addr = chain_axon_q[LAST][AXON_W-1:WORD_SEL_W];

  always_ff @(posedge clk) begin
    if (chain_valid_q[LAST]) begin
      back_row_q <= back_row;
    end
  end

  assign pre_sweep_done = sweeping_q && walk_axon_q[AXON_W] && (chain_valid_q == '0) &&
      !out_valid_q && !issue;

  // Management, served between phases only
  logic mgmt_take;
  logic mgmt_read_wait_q;
  logic mgmt_read_q;
  logic mgmt_merge_wait_q;
  logic mgmt_merge_q;
  logic [WORD_SEL_W-1:0] mgmt_word_q;
  logic [ROW_ADDR_W-1:0] mgmt_row_q;
  logic [TRACE_WORD_W-1:0] mgmt_wdata_q;
  trace_row_t mgmt_row;

  assign pre_mgmt_ready = !init_q && !sweeping_q && !pre_walk_busy && !mgmt_read_wait_q &&
      !mgmt_read_q && !mgmt_merge_wait_q && !mgmt_merge_q;
  assign mgmt_take = mgmt_pre_valid && pre_mgmt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_read_wait_q <= 1'b0;
      mgmt_read_q <= 1'b0;
      mgmt_merge_wait_q <= 1'b0;
      mgmt_merge_q <= 1'b0;
      pre_mgmt_rvalid <= 1'b0;
    end else begin
      mgmt_read_wait_q <= mgmt_take && !mgmt_pre_write;
      mgmt_read_q <= mgmt_read_wait_q;
      mgmt_merge_wait_q <= mgmt_take && mgmt_pre_write;
      mgmt_merge_q <= mgmt_merge_wait_q;
      pre_mgmt_rvalid <= mgmt_read_wait_q || mgmt_merge_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mgmt_take) begin
      mgmt_word_q  <= mgmt_pre_addr[WORD_SEL_W-1:0];
      mgmt_row_q   <= mgmt_pre_addr[AXON_W-1:WORD_SEL_W];
      mgmt_wdata_q <= mgmt_pre_wdata[TRACE_WORD_W-1:0];
    end
  end

  always_comb begin
    mgmt_row = ram_read_data;
    mgmt_row[mgmt_word_q] = chw_trace_t'(mgmt_wdata_q);
  end

  assign pre_mgmt_rdata = mgmt_read_q ? MGMT_DATA_W'(ram_read_data[mgmt_word_q]) : '0;

  // Port
  // The sweep's write-back comes first, because its chain cannot wait. The walk and management
  // never meet a sweep, and management waits for the history walk.
  assign walk_row_read = sweeping_q && !walk_read_row_q[ROW_ADDR_W] && !walk_next_valid_q &&
      !walk_row_wait_q && !walk_row_read_q && !back_write;

  always_comb begin
    ram_req = 1'b0;
    ram_write = 1'b0;
    ram_addr = walk_axon_q[AXON_W-1:WORD_SEL_W];
    ram_write_data = '0;
    if (init_q) begin
      ram_req   = 1'b1;
      ram_write = 1'b1;
      ram_addr  = init_row_q;
    end else if (back_write) begin
      ram_req = 1'b1;
      ram_write = 1'b1;
      ram_addr = back_row_addr;
      ram_write_data = back_row;
    end else if (walk_row_read) begin
      ram_req  = 1'b1;
      ram_addr = walk_read_row_q[ROW_ADDR_W-1:0];
    end else if (history_write_q) begin
      ram_req = 1'b1;
      ram_write = 1'b1;
      ram_addr = history_row_q;
      ram_write_data = history_row;
    end else if (history_read) begin
      ram_req  = 1'b1;
      ram_addr = {word_index_q, subrow};
    end else if (mgmt_merge_q) begin
      ram_req = 1'b1;
      ram_write = 1'b1;
      ram_addr = mgmt_row_q;
      ram_write_data = mgmt_row;
    end else if (mgmt_take) begin
      ram_req  = 1'b1;
      ram_addr = mgmt_pre_addr[AXON_W-1:WORD_SEL_W];
    end
  end

  // Bits of a management word past the trace
  logic unused_wdata;
  assign unused_wdata = ^mgmt_pre_wdata[MGMT_DATA_W-1:TRACE_WORD_W];

endmodule
