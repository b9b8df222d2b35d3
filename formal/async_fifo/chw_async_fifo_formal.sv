// Proof harness: a four-deep FIFO between two free clocks, with resets of either side and one marked entry

// Tasks whose later resets come only while both sides run, so that nothing stale is in flight
`ifdef RESETS_AT_START
`define RESETS_FROM_CLEAN_STATE
`elsif RESETS_WHILE_RUNNING
`define RESETS_FROM_CLEAN_STATE
`endif

module chw_async_fifo_formal (
    input logic wr_clk,
    input logic rd_clk,
    input logic wr_reset_n,
    input logic rd_reset_n,
    input logic wr_valid,
    input logic wr_mark,
    input logic rd_ready
);

  localparam int unsigned WIDTH = 1;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned POINTER_W = $clog2(DEPTH) + 1;

  // Flush word {req, id, ack, ack_id}, with two-bit Gray-coded steps
  localparam int unsigned ID_W = 2;
  localparam int unsigned FLUSH_W = 2 * ID_W + 2;
  localparam int unsigned ANSWER_W = ID_W + 1;
  localparam int unsigned REQ = 2 * ID_W + 1;
  localparam int unsigned ID = ID_W + 1;
  localparam int unsigned ACK = ID_W;
  localparam int unsigned ACK_ID = 0;
  localparam logic [ID_W-1:0] LAST_STEP = 2'b11;
  localparam logic [ANSWER_W-1:0] ANSWER_IDLE = '0;
  localparam int unsigned LEVEL_W = 3;
  localparam logic [LEVEL_W-1:0] LEVEL_DONE = 3'd4;

  // Flops on global_clk take every solver step (see the proof script)
  logic global_clk;

  logic wr_rst_n;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic wr_in_reset;
  logic wr_push;
  logic rd_rst_n;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic rd_in_reset;
  logic rd_pop;

  // Both sides start in reset
  logic start_q = 1'b1;
  logic wr_reset_n_q = 1'b0;
  logic rd_reset_n_q = 1'b0;
  logic reset_again_q = 1'b0;

  always_ff @(posedge global_clk) begin
    start_q <= 1'b0;
    if (!start_q && (!wr_reset_n || !rd_reset_n)) reset_again_q <= 1'b1;
    wr_reset_n_q <= wr_reset_n;
    rd_reset_n_q <= rd_reset_n;
  end

  always_comb begin
    if (start_q) assume (!wr_reset_n && !rd_reset_n);
  end

  // A reset episode lasts from the assertion of a reset until both sides run again
  logic reset_episode_q = 1'b1;

  always_ff @(posedge global_clk) begin
    if (!wr_reset_n || !rd_reset_n) begin
      reset_episode_q <= 1'b1;
    end else if (!wr_in_reset && !rd_in_reset) begin
      reset_episode_q <= 1'b0;
    end
  end

  // Later resets, as the proof task allows them
`ifdef RESETS_AT_START
  always_comb begin
    if (!start_q) assume (wr_reset_n && rd_reset_n);
  end

  always_comb begin
    one_reset_episode : assert (!reset_again_q);
  end
`elsif RESETS_WHILE_RUNNING
  // A reset clears the flush word in the step it is asserted, so the condition is taken from the step before
  logic wr_in_reset_q = 1'b1;
  logic rd_in_reset_q = 1'b1;

  always_ff @(posedge global_clk) begin
    wr_in_reset_q <= wr_in_reset;
    rd_in_reset_q <= rd_in_reset;
  end

  always_comb begin
    if (!start_q && wr_reset_n_q && !wr_reset_n) assume (!wr_in_reset_q && !rd_in_reset_q);
    if (!start_q && rd_reset_n_q && !rd_reset_n) assume (!wr_in_reset_q && !rd_in_reset_q);
  end
`endif

  chw_reset_sync u_wr_reset_sync (
      .clk        (wr_clk),
      .rst_n_async(wr_reset_n),
      .rst_n_sync (wr_rst_n)
  );

  chw_reset_sync u_rd_reset_sync (
      .clk        (rd_clk),
      .rst_n_async(rd_reset_n),
      .rst_n_sync (rd_rst_n)
  );

  // FIFO under proof
  chw_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_in_reset(wr_in_reset),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_in_reset(rd_in_reset)
  );

  assign wr_push = wr_valid && wr_ready;
  assign rd_pop  = rd_valid && rd_ready;

  // Reference
  // Each side counts the entries it moved since its own pointer was last flushed. The solver marks one
  // entry of its choice with a 1, all others carry 0. The marked entry must come out once and exactly
  // at its place, unless a flush of the write pointer discarded it, and then never. Since the mark
  // can fall on any entry, this covers every entry.
  logic [POINTER_W-1:0] write_count_q = '0;
  logic [POINTER_W-1:0] read_count_q = '0;
  logic [POINTER_W-1:0] mark_place_q = '0;
  logic marked_q = 1'b0;
  logic mark_flushed_q = 1'b0;
  logic mark_read_q = 1'b0;
  logic mark_pending;
  logic wr_started_q = 1'b0;
  logic rd_started_q = 1'b0;
  logic mark_now;
  logic mark_expected;
  logic [POINTER_W-1:0] unread;

  assign mark_now = wr_mark && !marked_q;
  assign wr_data = WIDTH'(mark_now);
  assign mark_expected = mark_pending && read_count_q == mark_place_q;
  assign unread = write_count_q - read_count_q;

  always_ff @(posedge wr_clk) begin
    if (dut.wr_pointer_clear) begin
      write_count_q <= '0;
      wr_started_q <= 1'b1;
    end else if (wr_push) begin
      write_count_q <= write_count_q + POINTER_W'(1);
    end
  end

  always_ff @(posedge rd_clk) begin
    if (dut.rd_pointer_clear) begin
      read_count_q <= '0;
      rd_started_q <= 1'b1;
    end else if (rd_pop) begin
      read_count_q <= read_count_q + POINTER_W'(1);
    end
  end

  // The mark is pending from its write until it is read or flushed
  assign mark_pending = marked_q && !mark_flushed_q && !mark_read_q;

  always_ff @(posedge wr_clk) begin
    if (wr_push && mark_now) begin
      marked_q <= 1'b1;
      mark_place_q <= write_count_q;
    end
    if (dut.wr_pointer_clear && mark_pending) begin
      mark_flushed_q <= 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_pop && mark_expected) begin
      mark_read_q <= 1'b1;
    end
  end

  // The restart task proves only the lemma at the end, so it leaves out the FIFO properties
`ifndef RESTART_ONLY
  // Ordering and underflow
  always_ff @(posedge rd_clk) begin
    if (rd_pop) begin
      pop_after_first_flush : assert (rd_started_q && wr_started_q);
      pop_in_order : assert (rd_data == WIDTH'(mark_expected));
      pop_was_written : assert (unread != '0 && unread <= POINTER_W'(DEPTH));
    end
  end

  // Overflow
  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      push_has_room : assert (unread < POINTER_W'(DEPTH));
    end
  end

  // Entries are discarded only in a reset episode
  always_ff @(posedge wr_clk) begin
    write_flush_after_reset : assert (!dut.wr_pointer_clear || reset_episode_q);
  end

  always_ff @(posedge rd_clk) begin
    read_flush_after_reset : assert (!dut.rd_pointer_clear || reset_episode_q);
  end

  // A reset synchronizer releases its first flop before its second
  always_comb begin
    write_reset_release_in_order : assert (!u_wr_reset_sync.sync_q || u_wr_reset_sync.meta_q);
    read_reset_release_in_order : assert (!u_rd_reset_sync.sync_q || u_rd_reset_sync.meta_q);
  end

  // Pointers
  // Each side's Gray copy follows its binary pointer, and from its first flush the pointer counts
  // exactly the entries that side moved.
  function automatic logic [POINTER_W-1:0] to_gray(logic [POINTER_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  always_comb begin
    if (wr_started_q) begin
      write_gray_follows_pointer : assert (dut.wr_rd_gray_q == to_gray(dut.wr_pointer_q));
      write_pointer_counts : assert (dut.wr_pointer_q == write_count_q);
    end
    if (rd_started_q) begin
      read_gray_follows_pointer : assert (dut.rd_wr_gray_q == to_gray(dut.rd_pointer_q));
      read_pointer_counts : assert (dut.rd_pointer_q == read_count_q);
    end
  end
`endif

  // Flush handshake
  // Each side's flush word has two parts: its own request (raised at step 0, then steps 1 and 2,
  // dropped) and its answer to the other side (idle, acknowledging step 0, 1 or 2, dropped). After
  // a reset of the sender the request only moves forward, and after a reset of the other side so does
  // the answer. Each part changes one bit at a time, so a sample that
  // mixes two words of one reset still shows a level that the sender has passed.
  //
  // Words sent before a later reset are still in flight after it, so we tag every stage of both
  // crossings with ghost bits that travel with the word:
  //   new      sent after the sender's last reset
  //   current  pointer sampled after the sender's last flush that moved it
  //   fresh    answer computed from a word of the other side's present reset
  //   zero     the receiver's reset value
  //   split    a sample that mixes the last word before a reset with the first one after it
  // A request level counts only in a new stage and an answer level only in a new, fresh stage, so
  // what is left over sits at level 0. Leftovers are the sender's last quiet word, and a stale answer
  // is the one the sender had when the other side was reset, since these tasks reset a side only
  // while both run.
  // The unused code 10 has no level, like a word left over from before a reset
  function automatic logic [LEVEL_W-1:0] step_level(logic [ID_W-1:0] step);
    return step == 2'b10 ? '0 : LEVEL_W'({step[1], step[1] ^ step[0]}) + LEVEL_W'(1);
  endfunction

  function automatic logic [LEVEL_W-1:0] request_level(logic [FLUSH_W-1:0] flush);
    return flush[REQ] ? step_level(flush[ID+:ID_W]) : (flush[ID+:ID_W] == LAST_STEP ? LEVEL_DONE : '0);
  endfunction

  function automatic logic [LEVEL_W-1:0] answer_level(logic [FLUSH_W-1:0] flush);
    return flush[ACK] ? step_level(flush[ACK_ID+:ID_W]) : (flush[ACK_ID+:ID_W] == LAST_STEP ? LEVEL_DONE : '0);
  endfunction

  function automatic logic quiet(logic [FLUSH_W-1:0] flush);
    return !flush[REQ] && !flush[ACK];
  endfunction

  function automatic logic [POINTER_W-1:0] to_binary(logic [POINTER_W-1:0] gray);
    logic [POINTER_W-1:0] value;
    value[POINTER_W-1] = gray[POINTER_W-1];
    for (int bit_index = POINTER_W - 2; bit_index >= 0; bit_index--) begin
      value[bit_index] = value[bit_index+1] ^ gray[bit_index];
    end
    return value;
  endfunction

  // Episodes
  // An episode starts when a reset is asserted. A side is live if it was reset in the present
  // episode, and flushed once it cleared its pointer in it.
  logic episode_start;
  logic wr_live_q = 1'b1;
  logic rd_live_q = 1'b1;
  logic wr_live;
  logic rd_live;
  logic wr_flushed_q;
  logic rd_flushed_q;
  logic same_epoch;

  logic reset_fall;
  logic fallen_q = 1'b0;
  logic initial_episode;

  assign reset_fall = !start_q && ((wr_reset_n_q && !wr_reset_n) || (rd_reset_n_q && !rd_reset_n));
  assign episode_start = start_q || reset_fall;
  assign initial_episode = !fallen_q && !reset_fall;

  always_ff @(posedge global_clk) begin
    if (reset_fall) fallen_q <= 1'b1;
  end
  assign wr_live = !wr_reset_n || (wr_live_q && !(rd_reset_n_q && !rd_reset_n));
  assign rd_live = !rd_reset_n || (rd_live_q && !(wr_reset_n_q && !wr_reset_n));

  always_ff @(posedge global_clk) begin
    wr_live_q <= wr_live;
    rd_live_q <= rd_live;
  end

  // Flushes as they move a pointer
  logic wr_clk_q;
  logic rd_clk_q;
  logic wr_clear_q;
  logic rd_clear_q;
  logic wr_edge;
  logic rd_edge;
  logic wr_clear_now;
  logic rd_clear_now;

  always_ff @(posedge global_clk) begin
    wr_clk_q <= wr_clk;
    rd_clk_q <= rd_clk;
    wr_clear_q <= dut.wr_pointer_clear && dut.wr_rd_gray_q != '0;
    rd_clear_q <= dut.rd_pointer_clear && dut.rd_wr_gray_q != '0;
  end

  assign wr_edge = wr_clk && !wr_clk_q;
  assign rd_edge = rd_clk && !rd_clk_q;
  assign wr_clear_now = wr_edge && wr_clear_q;
  assign rd_clear_now = rd_edge && rd_clear_q;

  chw_async_fifo_formal_tag u_wr_flushed (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (episode_start),
      .d         (wr_flushed_q || dut.wr_pointer_clear),
      .q         (wr_flushed_q)
  );

  chw_async_fifo_formal_tag u_rd_flushed (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (episode_start),
      .d         (rd_flushed_q || dut.rd_pointer_clear),
      .q         (rd_flushed_q)
  );

  assign same_epoch = (wr_flushed_q == rd_flushed_q);

  // Resets as they start, since a side held in reset keeps sending its first word
  logic wr_rst_n_q = 1'b1;
  logic rd_rst_n_q = 1'b1;
  logic wr_reset_start;
  logic rd_reset_start;

  always_ff @(posedge global_clk) begin
    wr_rst_n_q <= wr_rst_n;
    rd_rst_n_q <= rd_rst_n;
  end

  assign wr_reset_start = !wr_rst_n && wr_rst_n_q;
  assign rd_reset_start = !rd_rst_n && rd_rst_n_q;

  // Answers computed from the other side's present reset
  logic wr_fresh_q;
  logic rd_fresh_q;
  logic wr_fresh_previous_q;
  logic rd_fresh_previous_q;

  // Stages of each crossing, from the sender to the receiver's view
  logic [FLUSH_W-1:0] wr_flush;
  logic [FLUSH_W-1:0] wr_flush_previous;
  logic [FLUSH_W-1:0] wr_flush_meta;
  logic [FLUSH_W-1:0] wr_flush_sync;
  logic [FLUSH_W-1:0] wr_flush_view;
  logic [FLUSH_W-1:0] rd_flush;
  logic [FLUSH_W-1:0] rd_flush_previous;
  logic [FLUSH_W-1:0] rd_flush_meta;
  logic [FLUSH_W-1:0] rd_flush_sync;
  logic [FLUSH_W-1:0] rd_flush_view;

  assign wr_flush = dut.wr_rd_flush_q;
  assign wr_flush_previous = dut.u_wr_to_rd_sync.previous_q[FLUSH_W-1:0];
  assign wr_flush_meta = dut.u_wr_to_rd_sync.meta_q[FLUSH_W-1:0];
  assign wr_flush_sync = dut.u_wr_to_rd_sync.sync_q[FLUSH_W-1:0];
  assign wr_flush_view = dut.rd_view_q;
  assign rd_flush = dut.rd_wr_flush_q;
  assign rd_flush_previous = dut.u_rd_to_wr_sync.previous_q[FLUSH_W-1:0];
  assign rd_flush_meta = dut.u_rd_to_wr_sync.meta_q[FLUSH_W-1:0];
  assign rd_flush_sync = dut.u_rd_to_wr_sync.sync_q[FLUSH_W-1:0];
  assign rd_flush_view = dut.wr_view_q;

  // Ghost tags of the write side's crossing
  logic wr_word_mixed;
  logic wr_gray_mixed;
  logic wr_answer_mixed;
  logic wr_new_previous;
  logic wr_current_previous;
  logic wr_fresh_previous;
  logic wr_new_meta_q;
  logic wr_new_sync_q;
  logic wr_new_view_q;
  logic wr_split;
  logic wr_split_meta_q;
  logic wr_split_sync_q;
  logic wr_split_view_q;
  logic wr_answer_split;
  logic wr_answer_split_meta_q;
  logic wr_answer_split_sync_q;
  logic wr_answer_split_view_q;
  logic [ANSWER_W-1:0] wr_stale_answer_q;
  logic [ANSWER_W-1:0] wr_stale_answer;
  logic wr_current_meta_q;
  logic wr_current_sync_q;
  logic wr_fresh_meta_q;
  logic wr_fresh_sync_q;
  logic wr_fresh_view_q;
  logic wr_zero_meta_q;
  logic wr_zero_sync_q;
  logic wr_zero_view_q;

  assign wr_word_mixed = dut.u_wr_to_rd_sync.captured[FLUSH_W-1:0] != dut.u_wr_to_rd_sync.in_async[FLUSH_W-1:0];
  assign wr_answer_mixed = dut.u_wr_to_rd_sync.captured[ANSWER_W-1:0] != dut.u_wr_to_rd_sync.in_async[ANSWER_W-1:0];
  assign wr_gray_mixed = dut.u_wr_to_rd_sync.captured[FLUSH_W+:POINTER_W] != dut.u_wr_to_rd_sync.in_async[FLUSH_W+:POINTER_W];
  assign wr_split = dut.u_wr_to_rd_sync.captured[FLUSH_W-1:0] != dut.u_wr_to_rd_sync.in_async[FLUSH_W-1:0]
      && dut.u_wr_to_rd_sync.captured[FLUSH_W-1:0] != dut.u_wr_to_rd_sync.previous_q[FLUSH_W-1:0] && !wr_new_previous;
  assign wr_new_previous = !wr_reset_start;
  assign wr_current_previous = !wr_clear_now;
  assign wr_fresh_previous = wr_fresh_previous_q && !rd_reset_start;

  chw_async_fifo_formal_tag u_wr_new_meta (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (wr_reset_start),
      .d         (!wr_word_mixed || wr_new_previous),
      .q         (wr_new_meta_q)
  );

  chw_async_fifo_formal_tag u_wr_new_sync (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (wr_reset_start),
      .d         (wr_new_meta_q),
      .q         (wr_new_sync_q)
  );

  chw_async_fifo_formal_tag u_wr_new_view (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (wr_reset_start),
      .d         (wr_new_sync_q),
      .q         (wr_new_view_q)
  );

  chw_async_fifo_formal_tag u_wr_current_meta (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (wr_clear_now),
      .d         (!wr_gray_mixed || wr_current_previous),
      .q         (wr_current_meta_q)
  );

  chw_async_fifo_formal_tag u_wr_current_sync (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (wr_clear_now),
      .d         (wr_current_meta_q),
      .q         (wr_current_sync_q)
  );

  chw_async_fifo_formal_tag u_wr_fresh_meta (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_fresh_q && (!wr_answer_mixed || wr_fresh_previous)),
      .q         (wr_fresh_meta_q)
  );

  chw_async_fifo_formal_tag u_wr_fresh_sync (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_fresh_meta_q),
      .q         (wr_fresh_sync_q)
  );

  chw_async_fifo_formal_tag u_wr_fresh_view (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_fresh_sync_q),
      .q         (wr_fresh_view_q)
  );

  // Last word before the sender's reset
  logic [FLUSH_W-1:0] wr_last_q;
  logic [FLUSH_W-1:0] wr_last;

  assign wr_last = wr_reset_start ? dut.u_wr_to_rd_sync.previous_q[FLUSH_W-1:0] : wr_last_q;

  always_ff @(posedge global_clk) begin
    wr_last_q <= wr_last;
  end

  // A sample that mixes the last word before a reset with the first one after it
  chw_async_fifo_formal_tag u_wr_split_meta (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_split),
      .q         (wr_split_meta_q)
  );

  chw_async_fifo_formal_tag u_wr_split_sync (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_split_meta_q),
      .q         (wr_split_sync_q)
  );

  chw_async_fifo_formal_tag u_wr_split_view (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_split_sync_q),
      .q         (wr_split_view_q)
  );

  // A sample that mixes a stale answer with the first fresh one
  assign wr_answer_split = dut.u_wr_to_rd_sync.captured[ANSWER_W-1:0] != dut.u_wr_to_rd_sync.in_async[ANSWER_W-1:0]
      && dut.u_wr_to_rd_sync.captured[ANSWER_W-1:0] != dut.u_wr_to_rd_sync.previous_q[ANSWER_W-1:0] && wr_fresh_q && !wr_fresh_previous;

  chw_async_fifo_formal_tag u_wr_answer_split_meta (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_answer_split),
      .q         (wr_answer_split_meta_q)
  );

  chw_async_fifo_formal_tag u_wr_answer_split_sync (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_answer_split_meta_q),
      .q         (wr_answer_split_sync_q)
  );

  chw_async_fifo_formal_tag u_wr_answer_split_view (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (1'b0),
      .d         (wr_answer_split_sync_q),
      .q         (wr_answer_split_view_q)
  );

  // Answer when the other side's reset made it stale
  assign wr_stale_answer = rd_reset_start ? wr_flush[ANSWER_W-1:0] : wr_stale_answer_q;

  always_ff @(posedge global_clk) begin
    wr_stale_answer_q <= wr_stale_answer;
  end

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      wr_zero_meta_q <= 1'b1;
      wr_zero_sync_q <= 1'b1;
      wr_zero_view_q <= 1'b1;
    end else begin
      wr_zero_meta_q <= 1'b0;
      wr_zero_sync_q <= wr_zero_meta_q;
      wr_zero_view_q <= wr_zero_sync_q;
    end
  end

  // Ghost tags of the read side's crossing
  logic rd_word_mixed;
  logic rd_gray_mixed;
  logic rd_answer_mixed;
  logic rd_new_previous;
  logic rd_current_previous;
  logic rd_fresh_previous;
  logic rd_new_meta_q;
  logic rd_new_sync_q;
  logic rd_new_view_q;
  logic rd_split;
  logic rd_split_meta_q;
  logic rd_split_sync_q;
  logic rd_split_view_q;
  logic rd_answer_split;
  logic rd_answer_split_meta_q;
  logic rd_answer_split_sync_q;
  logic rd_answer_split_view_q;
  logic [ANSWER_W-1:0] rd_stale_answer_q;
  logic [ANSWER_W-1:0] rd_stale_answer;
  logic rd_current_meta_q;
  logic rd_current_sync_q;
  logic rd_fresh_meta_q;
  logic rd_fresh_sync_q;
  logic rd_fresh_view_q;
  logic rd_zero_meta_q;
  logic rd_zero_sync_q;
  logic rd_zero_view_q;

  assign rd_word_mixed = dut.u_rd_to_wr_sync.captured[FLUSH_W-1:0] != dut.u_rd_to_wr_sync.in_async[FLUSH_W-1:0];
  assign rd_answer_mixed = dut.u_rd_to_wr_sync.captured[ANSWER_W-1:0] != dut.u_rd_to_wr_sync.in_async[ANSWER_W-1:0];
  assign rd_gray_mixed = dut.u_rd_to_wr_sync.captured[FLUSH_W+:POINTER_W] != dut.u_rd_to_wr_sync.in_async[FLUSH_W+:POINTER_W];
  assign rd_split = dut.u_rd_to_wr_sync.captured[FLUSH_W-1:0] != dut.u_rd_to_wr_sync.in_async[FLUSH_W-1:0]
      && dut.u_rd_to_wr_sync.captured[FLUSH_W-1:0] != dut.u_rd_to_wr_sync.previous_q[FLUSH_W-1:0] && !rd_new_previous;
  assign rd_new_previous = !rd_reset_start;
  assign rd_current_previous = !rd_clear_now;
  assign rd_fresh_previous = rd_fresh_previous_q && !wr_reset_start;

  chw_async_fifo_formal_tag u_rd_new_meta (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (rd_reset_start),
      .d         (!rd_word_mixed || rd_new_previous),
      .q         (rd_new_meta_q)
  );

  chw_async_fifo_formal_tag u_rd_new_sync (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (rd_reset_start),
      .d         (rd_new_meta_q),
      .q         (rd_new_sync_q)
  );

  chw_async_fifo_formal_tag u_rd_new_view (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (rd_reset_start),
      .d         (rd_new_sync_q),
      .q         (rd_new_view_q)
  );

  chw_async_fifo_formal_tag u_rd_current_meta (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (rd_clear_now),
      .d         (!rd_gray_mixed || rd_current_previous),
      .q         (rd_current_meta_q)
  );

  chw_async_fifo_formal_tag u_rd_current_sync (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (rd_clear_now),
      .d         (rd_current_meta_q),
      .q         (rd_current_sync_q)
  );

  chw_async_fifo_formal_tag u_rd_fresh_meta (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_fresh_q && (!rd_answer_mixed || rd_fresh_previous)),
      .q         (rd_fresh_meta_q)
  );

  chw_async_fifo_formal_tag u_rd_fresh_sync (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_fresh_meta_q),
      .q         (rd_fresh_sync_q)
  );

  chw_async_fifo_formal_tag u_rd_fresh_view (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_fresh_sync_q),
      .q         (rd_fresh_view_q)
  );

  // Last word before the sender's reset
  logic [FLUSH_W-1:0] rd_last_q;
  logic [FLUSH_W-1:0] rd_last;

  assign rd_last = rd_reset_start ? dut.u_rd_to_wr_sync.previous_q[FLUSH_W-1:0] : rd_last_q;

  always_ff @(posedge global_clk) begin
    rd_last_q <= rd_last;
  end

  // A sample that mixes the last word before a reset with the first one after it
  chw_async_fifo_formal_tag u_rd_split_meta (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_split),
      .q         (rd_split_meta_q)
  );

  chw_async_fifo_formal_tag u_rd_split_sync (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_split_meta_q),
      .q         (rd_split_sync_q)
  );

  chw_async_fifo_formal_tag u_rd_split_view (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_split_sync_q),
      .q         (rd_split_view_q)
  );

  // A sample that mixes a stale answer with the first fresh one
  assign rd_answer_split = dut.u_rd_to_wr_sync.captured[ANSWER_W-1:0] != dut.u_rd_to_wr_sync.in_async[ANSWER_W-1:0]
      && dut.u_rd_to_wr_sync.captured[ANSWER_W-1:0] != dut.u_rd_to_wr_sync.previous_q[ANSWER_W-1:0] && rd_fresh_q && !rd_fresh_previous;

  chw_async_fifo_formal_tag u_rd_answer_split_meta (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_answer_split),
      .q         (rd_answer_split_meta_q)
  );

  chw_async_fifo_formal_tag u_rd_answer_split_sync (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_answer_split_meta_q),
      .q         (rd_answer_split_sync_q)
  );

  chw_async_fifo_formal_tag u_rd_answer_split_view (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (1'b0),
      .d         (rd_answer_split_sync_q),
      .q         (rd_answer_split_view_q)
  );

  // Answer when the other side's reset made it stale
  assign rd_stale_answer = wr_reset_start ? rd_flush[ANSWER_W-1:0] : rd_stale_answer_q;

  always_ff @(posedge global_clk) begin
    rd_stale_answer_q <= rd_stale_answer;
  end

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      rd_zero_meta_q <= 1'b1;
      rd_zero_sync_q <= 1'b1;
      rd_zero_view_q <= 1'b1;
    end else begin
      rd_zero_meta_q <= 1'b0;
      rd_zero_sync_q <= rd_zero_meta_q;
      rd_zero_view_q <= rd_zero_sync_q;
    end
  end

  chw_async_fifo_formal_tag u_wr_fresh (
      .global_clk(global_clk),
      .edge_now  (wr_edge),
      .clear     (rd_reset_start),
      .d         (wr_fresh_q || (dut.wr_settled && rd_new_sync_q && !rd_zero_sync_q)),
      .q         (wr_fresh_q)
  );

  always_ff @(posedge global_clk) begin
    wr_fresh_previous_q <= wr_fresh_q;
  end

  chw_async_fifo_formal_tag u_rd_fresh (
      .global_clk(global_clk),
      .edge_now  (rd_edge),
      .clear     (wr_reset_start),
      .d         (rd_fresh_q || (dut.rd_settled && wr_new_sync_q && !wr_zero_sync_q)),
      .q         (rd_fresh_q)
  );

  always_ff @(posedge global_clk) begin
    rd_fresh_previous_q <= rd_fresh_q;
  end

  // Levels as they count
  logic [LEVEL_W-1:0] wr_request;
  logic [LEVEL_W-1:0] wr_request_previous;
  logic [LEVEL_W-1:0] wr_request_meta;
  logic [LEVEL_W-1:0] wr_request_sync;
  logic [LEVEL_W-1:0] wr_request_view;
  logic [LEVEL_W-1:0] wr_answer;
  logic [LEVEL_W-1:0] wr_answer_previous;
  logic [LEVEL_W-1:0] wr_answer_meta;
  logic [LEVEL_W-1:0] wr_answer_sync;
  logic [LEVEL_W-1:0] wr_answer_view;
  logic [LEVEL_W-1:0] rd_request;
  logic [LEVEL_W-1:0] rd_request_previous;
  logic [LEVEL_W-1:0] rd_request_meta;
  logic [LEVEL_W-1:0] rd_request_sync;
  logic [LEVEL_W-1:0] rd_request_view;
  logic [LEVEL_W-1:0] rd_answer;
  logic [LEVEL_W-1:0] rd_answer_previous;
  logic [LEVEL_W-1:0] rd_answer_meta;
  logic [LEVEL_W-1:0] rd_answer_sync;
  logic [LEVEL_W-1:0] rd_answer_view;

  assign wr_request = request_level(wr_flush);
  assign wr_request_previous = wr_new_previous ? request_level(wr_flush_previous) : '0;
  assign wr_request_meta = (wr_new_meta_q && !wr_zero_meta_q) ? request_level(wr_flush_meta) : '0;
  assign wr_request_sync = (wr_new_sync_q && !wr_zero_sync_q) ? request_level(wr_flush_sync) : '0;
  assign wr_request_view = (wr_new_view_q && !wr_zero_view_q) ? request_level(wr_flush_view) : '0;
  assign wr_answer = wr_fresh_q ? answer_level(wr_flush) : '0;
  assign wr_answer_previous = (wr_new_previous && wr_fresh_previous) ? answer_level(wr_flush_previous) : '0;
  assign wr_answer_meta = (wr_new_meta_q && wr_fresh_meta_q && !wr_zero_meta_q) ? answer_level(wr_flush_meta) : '0;
  assign wr_answer_sync = (wr_new_sync_q && wr_fresh_sync_q && !wr_zero_sync_q) ? answer_level(wr_flush_sync) : '0;
  assign wr_answer_view = (wr_new_view_q && wr_fresh_view_q && !wr_zero_view_q) ? answer_level(wr_flush_view) : '0;
  assign rd_request = request_level(rd_flush);
  assign rd_request_previous = rd_new_previous ? request_level(rd_flush_previous) : '0;
  assign rd_request_meta = (rd_new_meta_q && !rd_zero_meta_q) ? request_level(rd_flush_meta) : '0;
  assign rd_request_sync = (rd_new_sync_q && !rd_zero_sync_q) ? request_level(rd_flush_sync) : '0;
  assign rd_request_view = (rd_new_view_q && !rd_zero_view_q) ? request_level(rd_flush_view) : '0;
  assign rd_answer = rd_fresh_q ? answer_level(rd_flush) : '0;
  assign rd_answer_previous = (rd_new_previous && rd_fresh_previous) ? answer_level(rd_flush_previous) : '0;
  assign rd_answer_meta = (rd_new_meta_q && rd_fresh_meta_q && !rd_zero_meta_q) ? answer_level(rd_flush_meta) : '0;
  assign rd_answer_sync = (rd_new_sync_q && rd_fresh_sync_q && !rd_zero_sync_q) ? answer_level(rd_flush_sync) : '0;
  assign rd_answer_view = (rd_new_view_q && rd_fresh_view_q && !rd_zero_view_q) ? answer_level(rd_flush_view) : '0;

  // The invariants of a reset episode hold only in the tasks whose resets come from a clean state
`ifdef RESETS_FROM_CLEAN_STATE
  always_comb begin
    if (!start_q) begin
      // Tags only age along a crossing, and a receiver's reset value is its oldest word
      write_tags_in_order :
      assert ((!wr_zero_meta_q || (wr_zero_sync_q && wr_zero_view_q)) && (!wr_zero_sync_q || wr_zero_view_q)
          && (wr_zero_meta_q || ((!wr_new_meta_q || wr_new_previous) && (!wr_fresh_meta_q || wr_fresh_previous)
              && (!wr_current_meta_q || wr_current_previous)))
          && (wr_zero_sync_q || ((!wr_new_sync_q || wr_new_meta_q) && (!wr_fresh_sync_q || wr_fresh_meta_q)
              && (!wr_current_sync_q || wr_current_meta_q)))
          && (wr_zero_view_q || ((!wr_new_view_q || wr_new_sync_q) && (!wr_fresh_view_q || wr_fresh_sync_q)))
          && (!wr_fresh_previous || wr_fresh_q));
      read_tags_in_order :
      assert ((!rd_zero_meta_q || (rd_zero_sync_q && rd_zero_view_q)) && (!rd_zero_sync_q || rd_zero_view_q)
          && (rd_zero_meta_q || ((!rd_new_meta_q || rd_new_previous) && (!rd_fresh_meta_q || rd_fresh_previous)
              && (!rd_current_meta_q || rd_current_previous)))
          && (rd_zero_sync_q || ((!rd_new_sync_q || rd_new_meta_q) && (!rd_fresh_sync_q || rd_fresh_meta_q)
              && (!rd_current_sync_q || rd_current_meta_q)))
          && (rd_zero_view_q || ((!rd_new_view_q || rd_new_sync_q) && (!rd_fresh_view_q || rd_fresh_sync_q)))
          && (!rd_fresh_previous || rd_fresh_q));

      // Along each crossing the levels never rise
      write_crossing_in_order :
      assert (wr_request_previous <= wr_request && wr_request_meta <= wr_request_previous
          && wr_request_sync <= wr_request_meta && wr_request_view <= wr_request_sync
          && wr_answer_previous <= wr_answer && wr_answer_meta <= wr_answer_previous
          && wr_answer_sync <= wr_answer_meta && wr_answer_view <= wr_answer_sync);
      read_crossing_in_order :
      assert (rd_request_previous <= rd_request && rd_request_meta <= rd_request_previous
          && rd_request_sync <= rd_request_meta && rd_request_view <= rd_request_sync
          && rd_answer_previous <= rd_answer && rd_answer_meta <= rd_answer_previous
          && rd_answer_sync <= rd_answer_meta && rd_answer_view <= rd_answer_sync);

      // A receiver's reset value is all zero, a new word has a request level and an old one is quiet
      write_words_sent :
      assert (wr_request != 0 && request_level(wr_flush_previous) != 0
          && (!wr_zero_meta_q || dut.u_wr_to_rd_sync.meta_q == '0)
          && (!wr_zero_sync_q || dut.u_wr_to_rd_sync.sync_q == '0)
          && (!wr_zero_view_q || wr_flush_view == '0)
          && (wr_zero_meta_q || (wr_new_meta_q ? request_level(wr_flush_meta) != 0
              : (wr_split_meta_q || quiet(wr_flush_meta))))
          && (wr_zero_sync_q || (wr_new_sync_q ? request_level(wr_flush_sync) != 0
              : (wr_split_sync_q || quiet(wr_flush_sync))))
          && (wr_zero_view_q || (wr_new_view_q ? request_level(wr_flush_view) != 0
              : (wr_split_view_q || quiet(wr_flush_view)))));
      read_words_sent :
      assert (rd_request != 0 && request_level(rd_flush_previous) != 0
          && (!rd_zero_meta_q || dut.u_rd_to_wr_sync.meta_q == '0)
          && (!rd_zero_sync_q || dut.u_rd_to_wr_sync.sync_q == '0)
          && (!rd_zero_view_q || rd_flush_view == '0)
          && (rd_zero_meta_q || (rd_new_meta_q ? request_level(rd_flush_meta) != 0
              : (rd_split_meta_q || quiet(rd_flush_meta))))
          && (rd_zero_sync_q || (rd_new_sync_q ? request_level(rd_flush_sync) != 0
              : (rd_split_sync_q || quiet(rd_flush_sync))))
          && (rd_zero_view_q || (rd_new_view_q ? request_level(rd_flush_view) != 0
              : (rd_split_view_q || quiet(rd_flush_view)))));

      // Once both sides run, every stage holds its sender's last word
      if (!reset_episode_q && wr_reset_n && rd_reset_n) begin
        handshake_done_when_running :
        assert (quiet(wr_flush) && wr_flush[ID+:ID_W] == LAST_STEP && quiet(rd_flush) && rd_flush[ID+:ID_W] == LAST_STEP
            && wr_flush_previous == wr_flush && wr_flush_meta == wr_flush && wr_flush_sync == wr_flush
            && wr_flush_view == wr_flush && rd_flush_previous == rd_flush && rd_flush_meta == rd_flush
            && rd_flush_sync == rd_flush && rd_flush_view == rd_flush
            && !wr_zero_view_q && wr_new_view_q && wr_fresh_view_q && wr_current_sync_q && wr_fresh_q
            && !rd_zero_view_q && rd_new_view_q && rd_fresh_view_q && rd_current_sync_q && rd_fresh_q
            && wr_flushed_q && rd_flushed_q);
      end

      // Each step of a side follows what its view shows of the other
      write_steps_after_ack : assert (!wr_live || wr_request <= rd_answer_view + LEVEL_W'(1));
      write_answer_seen : assert (wr_answer <= rd_request_view);
      read_steps_after_ack : assert (!rd_live || rd_request <= wr_answer_view + LEVEL_W'(1));
      read_answer_seen : assert (rd_answer <= wr_request_view);

      // A stale answer acknowledges nothing
      write_answer_split_between :
      assert ((wr_zero_meta_q || !wr_new_meta_q || !wr_answer_split_meta_q || (!wr_fresh_meta_q && wr_fresh_previous
              && (wr_zero_sync_q || (!wr_fresh_sync_q && !wr_answer_split_sync_q))))
          && (wr_zero_sync_q || !wr_new_sync_q || !wr_answer_split_sync_q || (!wr_fresh_sync_q && wr_fresh_meta_q
              && !wr_zero_meta_q && (wr_zero_view_q || (!wr_fresh_view_q && !wr_answer_split_view_q))))
          && (wr_zero_view_q || !wr_new_view_q || !wr_answer_split_view_q || (!wr_fresh_view_q && wr_fresh_sync_q
              && !wr_zero_sync_q)));
      read_answer_split_between :
      assert ((rd_zero_meta_q || !rd_new_meta_q || !rd_answer_split_meta_q || (!rd_fresh_meta_q && rd_fresh_previous
              && (rd_zero_sync_q || (!rd_fresh_sync_q && !rd_answer_split_sync_q))))
          && (rd_zero_sync_q || !rd_new_sync_q || !rd_answer_split_sync_q || (!rd_fresh_sync_q && rd_fresh_meta_q
              && !rd_zero_meta_q && (rd_zero_view_q || (!rd_fresh_view_q && !rd_answer_split_view_q))))
          && (rd_zero_view_q || !rd_new_view_q || !rd_answer_split_view_q || (!rd_fresh_view_q && rd_fresh_sync_q
              && !rd_zero_sync_q)));
      write_stale_answers :
      assert ((!wr_stale_answer[ACK] && (!(wr_live && rd_live) || wr_stale_answer == ANSWER_IDLE)
          && (wr_fresh_q || wr_flush[ANSWER_W-1:0] == wr_stale_answer)
          && (!wr_new_previous || wr_fresh_previous || wr_flush_previous[ANSWER_W-1:0] == wr_stale_answer)
          && (wr_zero_meta_q || !wr_new_meta_q || wr_fresh_meta_q
          || (wr_answer_split_meta_q ? wr_flush_meta[ANSWER_W-1:0] != wr_stale_answer
              : wr_flush_meta[ANSWER_W-1:0] == wr_stale_answer))
          && (wr_zero_sync_q || !wr_new_sync_q || wr_fresh_sync_q
          || (wr_answer_split_sync_q ? wr_flush_sync[ANSWER_W-1:0] != wr_stale_answer
              : wr_flush_sync[ANSWER_W-1:0] == wr_stale_answer))
          && (wr_zero_view_q || !wr_new_view_q || wr_fresh_view_q
          || (wr_answer_split_view_q ? wr_flush_view[ANSWER_W-1:0] != wr_stale_answer
              : wr_flush_view[ANSWER_W-1:0] == wr_stale_answer))));
      write_answer_split_unsettled :
      assert (wr_zero_sync_q || !wr_new_sync_q || !wr_answer_split_sync_q || wr_fresh_sync_q
          || wr_flush_sync != wr_flush_view);
      read_stale_answers :
      assert ((!rd_stale_answer[ACK] && (!(rd_live && wr_live) || rd_stale_answer == ANSWER_IDLE)
          && (rd_fresh_q || rd_flush[ANSWER_W-1:0] == rd_stale_answer)
          && (!rd_new_previous || rd_fresh_previous || rd_flush_previous[ANSWER_W-1:0] == rd_stale_answer)
          && (rd_zero_meta_q || !rd_new_meta_q || rd_fresh_meta_q
          || (rd_answer_split_meta_q ? rd_flush_meta[ANSWER_W-1:0] != rd_stale_answer
              : rd_flush_meta[ANSWER_W-1:0] == rd_stale_answer))
          && (rd_zero_sync_q || !rd_new_sync_q || rd_fresh_sync_q
          || (rd_answer_split_sync_q ? rd_flush_sync[ANSWER_W-1:0] != rd_stale_answer
              : rd_flush_sync[ANSWER_W-1:0] == rd_stale_answer))
          && (rd_zero_view_q || !rd_new_view_q || rd_fresh_view_q
          || (rd_answer_split_view_q ? rd_flush_view[ANSWER_W-1:0] != rd_stale_answer
              : rd_flush_view[ANSWER_W-1:0] == rd_stale_answer))));
      read_answer_split_unsettled :
      assert (rd_zero_sync_q || !rd_new_sync_q || !rd_answer_split_sync_q || rd_fresh_sync_q
          || rd_flush_sync != rd_flush_view);

      // A side reset in this episode answers nothing until it sees a word of the other side's reset
      write_live_answer :
      assert (!wr_live || ((wr_fresh_q || wr_flush[ANSWER_W-1:0] == ANSWER_IDLE)
          && (!wr_new_previous || wr_fresh_previous || wr_flush_previous[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_meta_q || !wr_new_meta_q || wr_fresh_meta_q || wr_flush_meta[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_sync_q || !wr_new_sync_q || wr_fresh_sync_q || wr_flush_sync[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_view_q || !wr_new_view_q || wr_fresh_view_q || wr_flush_view[ANSWER_W-1:0] == ANSWER_IDLE)));
      read_live_answer :
      assert (!rd_live || ((rd_fresh_q || rd_flush[ANSWER_W-1:0] == ANSWER_IDLE)
          && (!rd_new_previous || rd_fresh_previous || rd_flush_previous[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_meta_q || !rd_new_meta_q || rd_fresh_meta_q || rd_flush_meta[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_sync_q || !rd_new_sync_q || rd_fresh_sync_q || rd_flush_sync[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_view_q || !rd_new_view_q || rd_fresh_view_q || rd_flush_view[ANSWER_W-1:0] == ANSWER_IDLE)));

      // A fresh answer to a side reset in this episode has acknowledged its request
      write_fresh_answers_acknowledge :
      assert (!rd_live || ((!wr_fresh_q || wr_answer != 0)
          && (!(wr_new_previous && wr_fresh_previous) || wr_answer_previous != 0)
          && (!(wr_new_meta_q && wr_fresh_meta_q && !wr_zero_meta_q) || wr_answer_meta != 0)
          && (!(wr_new_sync_q && wr_fresh_sync_q && !wr_zero_sync_q) || wr_answer_sync != 0)
          && (!(wr_new_view_q && wr_fresh_view_q && !wr_zero_view_q) || wr_answer_view != 0)));
      read_fresh_answers_acknowledge :
      assert (!wr_live || ((!rd_fresh_q || rd_answer != 0)
          && (!(rd_new_previous && rd_fresh_previous) || rd_answer_previous != 0)
          && (!(rd_new_meta_q && rd_fresh_meta_q && !rd_zero_meta_q) || rd_answer_meta != 0)
          && (!(rd_new_sync_q && rd_fresh_sync_q && !rd_zero_sync_q) || rd_answer_sync != 0)
          && (!(rd_new_view_q && rd_fresh_view_q && !rd_zero_view_q) || rd_answer_view != 0)));

      // In an episode that reset one side only, the other side's request is long done and every
      // word of the reset side carries an idle answer
      one_side_live : assert (wr_live || rd_live);
      first_episode_live : assert (!initial_episode || (wr_live && rd_live));

      // Before a later reset every word is new, and an answer not yet fresh is idle
      first_episode_words :
      assert (!initial_episode || (wr_new_previous && (wr_zero_meta_q || wr_new_meta_q)
          && (wr_zero_sync_q || wr_new_sync_q) && (wr_zero_view_q || wr_new_view_q)
          && rd_new_previous && (rd_zero_meta_q || rd_new_meta_q)
          && (rd_zero_sync_q || rd_new_sync_q) && (rd_zero_view_q || rd_new_view_q)
          && (wr_fresh_q || wr_flush[ANSWER_W-1:0] == ANSWER_IDLE) && (wr_fresh_previous || wr_flush_previous[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_meta_q || wr_fresh_meta_q || wr_flush_meta[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_sync_q || wr_fresh_sync_q || wr_flush_sync[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_view_q || wr_fresh_view_q || wr_flush_view[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_fresh_q || rd_flush[ANSWER_W-1:0] == ANSWER_IDLE) && (rd_fresh_previous || rd_flush_previous[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_meta_q || rd_fresh_meta_q || rd_flush_meta[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_sync_q || rd_fresh_sync_q || rd_flush_sync[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_view_q || rd_fresh_view_q || rd_flush_view[ANSWER_W-1:0] == ANSWER_IDLE)));
      write_done_before : assert (wr_live || wr_started_q);
      read_done_before : assert (rd_live || rd_started_q);
      later_episode_started : assert (initial_episode || (wr_started_q && rd_started_q));
      write_live_or_done :
      assert (wr_live || (wr_request == LEVEL_DONE && wr_request_previous == LEVEL_DONE
          && (wr_zero_meta_q || wr_request_meta == LEVEL_DONE) && (wr_zero_sync_q || wr_request_sync == LEVEL_DONE)
          && (wr_zero_view_q || wr_request_view == LEVEL_DONE)));
      read_live_or_done :
      assert (rd_live || (rd_request == LEVEL_DONE && rd_request_previous == LEVEL_DONE
          && (rd_zero_meta_q || rd_request_meta == LEVEL_DONE) && (rd_zero_sync_q || rd_request_sync == LEVEL_DONE)
          && (rd_zero_view_q || rd_request_view == LEVEL_DONE)));
      write_idle_answer :
      assert (rd_live || (wr_fresh_q && wr_fresh_previous && (!wr_new_meta_q || wr_zero_meta_q || wr_fresh_meta_q)
          && (!wr_new_sync_q || wr_zero_sync_q || wr_fresh_sync_q)
          && (!wr_new_view_q || wr_zero_view_q || wr_fresh_view_q)
          && wr_flush[ANSWER_W-1:0] == ANSWER_IDLE && (!wr_new_previous || wr_flush_previous[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_meta_q || !wr_new_meta_q || wr_flush_meta[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_sync_q || !wr_new_sync_q || wr_flush_sync[ANSWER_W-1:0] == ANSWER_IDLE)
          && (wr_zero_view_q || !wr_new_view_q || wr_flush_view[ANSWER_W-1:0] == ANSWER_IDLE)));
      read_idle_answer :
      assert (wr_live || (rd_fresh_q && rd_fresh_previous && (!rd_new_meta_q || rd_zero_meta_q || rd_fresh_meta_q)
          && (!rd_new_sync_q || rd_zero_sync_q || rd_fresh_sync_q)
          && (!rd_new_view_q || rd_zero_view_q || rd_fresh_view_q)
          && rd_flush[ANSWER_W-1:0] == ANSWER_IDLE && (!rd_new_previous || rd_flush_previous[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_meta_q || !rd_new_meta_q || rd_flush_meta[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_sync_q || !rd_new_sync_q || rd_flush_sync[ANSWER_W-1:0] == ANSWER_IDLE)
          && (rd_zero_view_q || !rd_new_view_q || rd_flush_view[ANSWER_W-1:0] == ANSWER_IDLE)));

      // Zero and stale pointers reach only a receiver that still waits for its own request
      write_stale_words_unused :
      assert ((!wr_zero_view_q && (wr_zero_sync_q || !quiet(wr_flush_sync) || wr_current_sync_q)
          && (wr_zero_meta_q || !quiet(wr_flush_meta) || wr_current_meta_q)
          && (!quiet(wr_flush_previous) || wr_current_previous)) || (rd_live && rd_flush[REQ]));
      read_stale_words_unused :
      assert ((!rd_zero_view_q && (rd_zero_sync_q || !quiet(rd_flush_sync) || rd_current_sync_q)
          && (rd_zero_meta_q || !quiet(rd_flush_meta) || rd_current_meta_q)
          && (!quiet(rd_flush_previous) || rd_current_previous)) || (wr_live && wr_flush[REQ]));
    end
  end

  // Pointers and entries
  // A side clears its pointer before it leaves step 0 or acknowledges, and keeps it at
  // zero until its own word and its view of the other side are quiet (for the read side, also until
  // the write side may run). A side that has not flushed yet while the other has still waits for an
  // acknowledgement. While both or neither have flushed in the episode, each quiet, current stage's
  // pointer lies between the read and the write count, in order along the crossing.
  logic wr_may_run;
  logic rd_may_run;
  logic wr_usable_previous;
  logic wr_usable_meta;
  logic wr_usable_sync;
  logic rd_usable_previous;
  logic rd_usable_meta;
  logic rd_usable_sync;
  logic [POINTER_W-1:0] wr_count_previous;
  logic [POINTER_W-1:0] wr_count_meta;
  logic [POINTER_W-1:0] wr_count_sync;
  logic [POINTER_W-1:0] rd_count_previous;
  logic [POINTER_W-1:0] rd_count_meta;
  logic [POINTER_W-1:0] rd_count_sync;

  assign wr_may_run = !dut.wr_stopped && !rd_zero_view_q;
  assign rd_may_run = !dut.rd_stopped && !wr_zero_view_q;
  assign wr_usable_previous = quiet(wr_flush_previous) && wr_current_previous;
  assign wr_usable_meta = !wr_zero_meta_q && quiet(wr_flush_meta) && wr_current_meta_q;
  assign wr_usable_sync = !wr_zero_sync_q && quiet(wr_flush_sync) && wr_current_sync_q;
  assign rd_usable_previous = quiet(rd_flush_previous) && rd_current_previous;
  assign rd_usable_meta = !rd_zero_meta_q && quiet(rd_flush_meta) && rd_current_meta_q;
  assign rd_usable_sync = !rd_zero_sync_q && quiet(rd_flush_sync) && rd_current_sync_q;
  assign wr_count_previous = to_binary(dut.u_wr_to_rd_sync.previous_q[FLUSH_W+:POINTER_W]);
  assign wr_count_meta = to_binary(dut.u_wr_to_rd_sync.meta_q[FLUSH_W+:POINTER_W]);
  assign wr_count_sync = to_binary(dut.u_wr_to_rd_sync.sync_q[FLUSH_W+:POINTER_W]);
  assign rd_count_previous = to_binary(dut.u_rd_to_wr_sync.previous_q[FLUSH_W+:POINTER_W]);
  assign rd_count_meta = to_binary(dut.u_rd_to_wr_sync.meta_q[FLUSH_W+:POINTER_W]);
  assign rd_count_sync = to_binary(dut.u_rd_to_wr_sync.sync_q[FLUSH_W+:POINTER_W]);

  always_comb begin
    if (!start_q) begin
      write_flushed_started : assert (!wr_flushed_q || wr_started_q);
      read_flushed_started : assert (!rd_flushed_q || rd_started_q);
      write_flushed_when_stepped : assert (!wr_live || wr_request < 2 || wr_flushed_q);
      read_flushed_when_stepped : assert (!rd_live || rd_request < 2 || rd_flushed_q);
      write_flushed_when_acked : assert (wr_answer < 1 || wr_flushed_q);
      read_flushed_when_acked : assert (rd_answer < 1 || rd_flushed_q);
      write_flushed_sees_new :
      assert (!wr_flushed_q || (!rd_zero_sync_q && rd_new_sync_q && !rd_zero_view_q
          && (rd_new_view_q || rd_split_view_q)));
      read_flushed_sees_new :
      assert (!rd_flushed_q || (!wr_zero_sync_q && wr_new_sync_q && !wr_zero_view_q
          && (wr_new_view_q || wr_split_view_q)));

      // A mixed sample is old and followed only by new ones
      write_split_followed :
      assert ((wr_zero_meta_q || !wr_split_meta_q || (!wr_new_meta_q && wr_new_previous))
          && (wr_zero_sync_q || !wr_split_sync_q || (!wr_new_sync_q && wr_new_meta_q && !wr_zero_meta_q))
          && (wr_zero_view_q || !wr_split_view_q || (!wr_new_view_q && wr_new_sync_q && !wr_zero_sync_q)));
      read_split_followed :
      assert ((rd_zero_meta_q || !rd_split_meta_q || (!rd_new_meta_q && rd_new_previous))
          && (rd_zero_sync_q || !rd_split_sync_q || (!rd_new_sync_q && rd_new_meta_q && !rd_zero_meta_q))
          && (rd_zero_view_q || !rd_split_view_q || (!rd_new_view_q && rd_new_sync_q && !rd_zero_sync_q)));

      // A mixed sample is never settled on, unless it is quiet
      write_split_unsettled :
      assert (wr_zero_sync_q || !wr_split_sync_q || wr_flush_sync != wr_flush_view || quiet(wr_flush_sync));
      read_split_unsettled :
      assert (rd_zero_sync_q || !rd_split_sync_q || rd_flush_sync != rd_flush_view || quiet(rd_flush_sync));

      // Every word left over from before a reset is the sender's last one, which was quiet
      write_leftovers_last :
      assert (((wr_new_previous && (wr_zero_meta_q || wr_new_meta_q) && (wr_zero_sync_q || wr_new_sync_q)
          && (wr_zero_view_q || wr_new_view_q)) || (quiet(wr_last) && wr_last[ID+:ID_W] == LAST_STEP))
          && (wr_new_previous || wr_flush_previous == wr_last)
          && (wr_zero_meta_q || wr_new_meta_q
              || (wr_split_meta_q ? wr_flush_meta != wr_last : wr_flush_meta == wr_last))
          && (wr_zero_sync_q || wr_new_sync_q
              || (wr_split_sync_q ? wr_flush_sync != wr_last : wr_flush_sync == wr_last))
          && (wr_zero_view_q || wr_new_view_q
              || (wr_split_view_q ? wr_flush_view != wr_last : wr_flush_view == wr_last)));
      read_leftovers_last :
      assert (((rd_new_previous && (rd_zero_meta_q || rd_new_meta_q) && (rd_zero_sync_q || rd_new_sync_q)
          && (rd_zero_view_q || rd_new_view_q)) || (quiet(rd_last) && rd_last[ID+:ID_W] == LAST_STEP))
          && (rd_new_previous || rd_flush_previous == rd_last)
          && (rd_zero_meta_q || rd_new_meta_q
              || (rd_split_meta_q ? rd_flush_meta != rd_last : rd_flush_meta == rd_last))
          && (rd_zero_sync_q || rd_new_sync_q
              || (rd_split_sync_q ? rd_flush_sync != rd_last : rd_flush_sync == rd_last))
          && (rd_zero_view_q || rd_new_view_q
              || (rd_split_view_q ? rd_flush_view != rd_last : rd_flush_view == rd_last)));
      write_flush_waits : assert (wr_flushed_q || !rd_flushed_q || (wr_live && wr_request < 2));
      read_flush_waits : assert (rd_flushed_q || !wr_flushed_q || (rd_live && rd_request < 2));
      write_idle_until_done : assert (!wr_flushed_q || wr_may_run || write_count_q == '0);
      read_idle_until_done : assert (!rd_flushed_q || (rd_may_run && wr_may_run) || read_count_q == '0);

      if (same_epoch) begin
        unread_in_bounds : assert (unread <= POINTER_W'(DEPTH));

        // Write count as the read side samples it
        write_previous_in_order :
        assert (!wr_usable_previous || wr_count_previous - read_count_q <= unread);
        write_meta_in_order :
        assert (!wr_usable_meta || (wr_count_meta - read_count_q <= unread
            && (!wr_usable_previous || wr_count_meta - read_count_q <= wr_count_previous - read_count_q)));
        write_sync_in_order :
        assert (!wr_usable_sync || (wr_count_sync - read_count_q <= unread
            && (!wr_usable_meta || wr_count_sync - read_count_q <= wr_count_meta - read_count_q)));

        // Read count as the write side samples it
        read_previous_in_order :
        assert (!rd_usable_previous || (read_count_q - rd_count_previous
            <= write_count_q - rd_count_previous && write_count_q - rd_count_previous <= POINTER_W'(DEPTH)));
        read_meta_in_order :
        assert (!rd_usable_meta || (read_count_q - rd_count_meta <= write_count_q - rd_count_meta
            && write_count_q - rd_count_meta <= POINTER_W'(DEPTH)
            && (!rd_usable_previous || rd_count_previous - rd_count_meta <= write_count_q - rd_count_meta)));
        read_sync_in_order :
        assert (!rd_usable_sync || (read_count_q - rd_count_sync <= write_count_q - rd_count_sync
            && write_count_q - rd_count_sync <= POINTER_W'(DEPTH)
            && (!rd_usable_meta || rd_count_meta - rd_count_sync <= write_count_q - rd_count_sync)));
      end
    end
  end

  // Every unread entry carries the mark exactly when it is the marked one
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [POINTER_W-1:0] place;

    assign place = read_count_q + POINTER_W'((slot - read_count_q) % DEPTH);

    always_comb begin
      if (same_epoch && wr_started_q && rd_started_q && place - read_count_q < unread) begin
        entry_marked_in_place :
        assert (dut.storage_q[slot] == WIDTH'(mark_pending && mark_place_q == place));
      end
    end
  end

  always_comb begin
    mark_recent : assert (!mark_pending || write_count_q - mark_place_q - POINTER_W'(1) < POINTER_W'(DEPTH));
    mark_before_write_flush : assert (!mark_pending || rd_flushed_q || !wr_flushed_q);
    if (same_epoch && mark_pending) begin
      mark_unread : assert (wr_started_q && rd_started_q && mark_place_q - read_count_q < unread);
    end
  end
`endif

`ifndef RESTART_ONLY
  // Once both sides run again after any reset, every stage holds its sender's quiet word
  always_comb begin
    if (!start_q && !reset_episode_q && wr_reset_n && rd_reset_n) begin
      running_words_settled :
      assert (!dut.wr_rd_flush_q.req && !dut.wr_rd_flush_q.ack && !dut.rd_wr_flush_q.req && !dut.rd_wr_flush_q.ack
          && dut.u_wr_to_rd_sync.previous_q[FLUSH_W-1:0] == dut.wr_rd_flush_q
          && dut.u_wr_to_rd_sync.meta_q[FLUSH_W-1:0] == dut.wr_rd_flush_q
          && dut.u_wr_to_rd_sync.sync_q[FLUSH_W-1:0] == dut.wr_rd_flush_q && dut.rd_view_q == dut.wr_rd_flush_q
          && dut.u_rd_to_wr_sync.previous_q[FLUSH_W-1:0] == dut.rd_wr_flush_q
          && dut.u_rd_to_wr_sync.meta_q[FLUSH_W-1:0] == dut.rd_wr_flush_q
          && dut.u_rd_to_wr_sync.sync_q[FLUSH_W-1:0] == dut.rd_wr_flush_q && dut.wr_view_q == dut.rd_wr_flush_q);
    end
  end

  always_comb begin
    mark_gone_once : assert (!(mark_read_q || mark_flushed_q) || (marked_q && !(mark_read_q && mark_flushed_q)));
  end
`endif

`ifdef RESTART_ONLY
  // A side runs only once the other side has settled on a word of its present attempt, or holds nothing
  // older.
  logic write_attempt_in_reader;
  logic read_attempt_in_writer;

  assign write_attempt_in_reader = wr_new_previous && (wr_zero_meta_q || wr_new_meta_q)
      && (wr_zero_sync_q || wr_new_sync_q) && (wr_zero_view_q || wr_new_view_q);
  assign read_attempt_in_writer = rd_new_previous && (rd_zero_meta_q || rd_new_meta_q)
      && (rd_zero_sync_q || rd_new_sync_q) && (rd_zero_view_q || rd_new_view_q);

  always_comb begin
    if (!start_q) begin
      write_runs_after_answer : assert (wr_in_reset || !wr_rst_n || rd_fresh_q || write_attempt_in_reader);
      read_runs_after_answer : assert (rd_in_reset || !rd_rst_n || wr_fresh_q || read_attempt_in_writer);
    end
  end
`endif

`ifndef RESETS_ANY_TIME
  // A side drops its request only on an answer to a word of its present attempt. The task with
  // resets at any time and the FIFO properties leaves it to the restart task, which has no data.
  always_ff @(posedge wr_clk) begin
    if (!start_q) begin
      write_drops_on_fresh_answer : assert (!wr_rst_n || !dut.wr_flush_answered || rd_fresh_sync_q);
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!start_q) begin
      read_drops_on_fresh_answer : assert (!rd_rst_n || !dut.rd_flush_answered || wr_fresh_sync_q);
    end
  end
`endif

  // Reachability of the interesting cases, so the proof is not vacuous
  always_ff @(posedge rd_clk) begin
    marked_after_restart : cover (rd_pop && rd_data[0] && reset_again_q);
    marked_past_wrap : cover (rd_pop && rd_data[0] && mark_place_q == POINTER_W'(DEPTH));
  end

  always_ff @(posedge wr_clk) begin
    full_while_running : cover (!wr_in_reset && !wr_ready);
    pushed_while_reader_in_reset : cover (wr_push && !rd_rst_n);
  end

endmodule
