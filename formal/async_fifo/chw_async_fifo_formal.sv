// Proof harness: a four-deep FIFO between two free clocks, with resets of either side and one marked entry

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

  // The first episode ends as soon as a later reset is asserted, since a reset acts at once
  logic first_episode;

  assign first_episode = !reset_again_q && (start_q || (wr_reset_n && rd_reset_n));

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
  always_comb begin
    if (!start_q && wr_reset_n_q && !wr_reset_n) assume (!wr_in_reset && !rd_in_reset);
    if (!start_q && rd_reset_n_q && !rd_reset_n) assume (!wr_in_reset && !rd_in_reset);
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

  // Flush handshake in the first reset episode
  // Each side's flush word has two parts that only move forward until the next reset: its own
  // request (raised with identifier 0, identifier chosen, dropped) and its answer to the other side
  // (idle, acknowledging identifier 0, acknowledging identifier 1, dropped). Each part changes one
  // bit at a time, so a synchronizer sample that mixes two words still shows a level of each part
  // that the sender has passed. Along a crossing the levels never rise from the sender to the
  // receiver's view, and each side moves only on what its view shows of the other. The reset value
  // of a synchronizer is request level 0, below every request a side sends.
  localparam int unsigned REQ = 3;
  localparam int unsigned ID = 2;
  localparam int unsigned ACK = 1;
  localparam int unsigned ACK_ID = 0;

  function automatic logic [1:0] request_level(logic [3:0] flush);
    return flush[REQ] ? (flush[ID] ? 2'd2 : 2'd1) : (flush[ID] ? 2'd3 : 2'd0);
  endfunction

  function automatic logic [1:0] answer_level(logic [3:0] flush);
    return flush[ACK] ? (flush[ACK_ID] ? 2'd2 : 2'd1) : (flush[ACK_ID] ? 2'd3 : 2'd0);
  endfunction

  function automatic logic in_order(logic [3:0] earlier, logic [3:0] later);
    return request_level(earlier) <= request_level(later)
        && answer_level(earlier) <= answer_level(later);
  endfunction

  // Stages of each crossing, from the sender to the receiver's view
  logic [3:0] wr_flush;
  logic [3:0] wr_flush_previous;
  logic [3:0] wr_flush_meta;
  logic [3:0] wr_flush_sync;
  logic [3:0] wr_flush_view;
  logic [3:0] rd_flush;
  logic [3:0] rd_flush_previous;
  logic [3:0] rd_flush_meta;
  logic [3:0] rd_flush_sync;
  logic [3:0] rd_flush_view;

  assign wr_flush = dut.wr_rd_flush_q;
  assign wr_flush_previous = dut.u_wr_to_rd_sync.previous_q[3:0];
  assign wr_flush_meta = dut.u_wr_to_rd_sync.meta_q[3:0];
  assign wr_flush_sync = dut.u_wr_to_rd_sync.sync_q[3:0];
  assign wr_flush_view = dut.rd_view_q;
  assign rd_flush = dut.rd_wr_flush_q;
  assign rd_flush_previous = dut.u_rd_to_wr_sync.previous_q[3:0];
  assign rd_flush_meta = dut.u_rd_to_wr_sync.meta_q[3:0];
  assign rd_flush_sync = dut.u_rd_to_wr_sync.sync_q[3:0];
  assign rd_flush_view = dut.wr_view_q;

  always_comb begin
    if (!start_q && first_episode) begin
      write_id_chosen : assert (wr_flush[ID] == dut.wr_chosen_q && (dut.wr_chosen_q || wr_flush[REQ]));
      read_id_chosen : assert (rd_flush[ID] == dut.rd_chosen_q && (dut.rd_chosen_q || rd_flush[REQ]));

      write_crossing_in_order :
      assert (in_order(wr_flush_previous, wr_flush) && in_order(wr_flush_meta, wr_flush_previous)
          && in_order(wr_flush_sync, wr_flush_meta) && in_order(wr_flush_view, wr_flush_sync));
      read_crossing_in_order :
      assert (in_order(rd_flush_previous, rd_flush) && in_order(rd_flush_meta, rd_flush_previous)
          && in_order(rd_flush_sync, rd_flush_meta) && in_order(rd_flush_view, rd_flush_sync));

      // A word with no request is the reset value of the receiver's stages
      write_words_sent :
      assert (request_level(wr_flush) != 0 && request_level(wr_flush_previous) != 0
          && (request_level(wr_flush_meta) != 0 || wr_flush_meta == '0)
          && (request_level(wr_flush_sync) != 0 || wr_flush_sync == '0)
          && (request_level(wr_flush_view) != 0 || wr_flush_view == '0));
      read_words_sent :
      assert (request_level(rd_flush) != 0 && request_level(rd_flush_previous) != 0
          && (request_level(rd_flush_meta) != 0 || rd_flush_meta == '0)
          && (request_level(rd_flush_sync) != 0 || rd_flush_sync == '0)
          && (request_level(rd_flush_view) != 0 || rd_flush_view == '0));

      // Once both sides run, every stage holds the last word of the handshake
      handshake_done_when_running :
      assert (reset_episode_q || {wr_flush, wr_flush_previous, wr_flush_meta, wr_flush_sync, wr_flush_view,
          rd_flush, rd_flush_previous, rd_flush_meta, rd_flush_sync, rd_flush_view} == {10{4'b0101}});

      // Each step of a side follows what its view shows of the other
      write_chose_after_ack : assert (request_level(wr_flush) < 2 || answer_level(rd_flush_view) >= 1);
      write_dropped_after_ack : assert (request_level(wr_flush) < 3 || answer_level(rd_flush_view) >= 2);
      write_ack_after_request : assert (answer_level(wr_flush) < 1 || request_level(rd_flush_view) >= 1);
      write_ack_id_seen : assert (answer_level(wr_flush) < 2 || request_level(rd_flush_view) >= 2);
      write_ack_dropped_seen : assert (answer_level(wr_flush) < 3 || request_level(rd_flush_view) == 3);
      read_chose_after_ack : assert (request_level(rd_flush) < 2 || answer_level(wr_flush_view) >= 1);
      read_dropped_after_ack : assert (request_level(rd_flush) < 3 || answer_level(wr_flush_view) >= 2);
      read_ack_after_request : assert (answer_level(rd_flush) < 1 || request_level(wr_flush_view) >= 1);
      read_ack_id_seen : assert (answer_level(rd_flush) < 2 || request_level(wr_flush_view) >= 2);
      read_ack_dropped_seen : assert (answer_level(rd_flush) < 3 || request_level(wr_flush_view) == 3);
    end
  end

  // Pointers and entries in the first reset episode
  // A side may run once its own word and its view of the other side's word are the last word of the
  // handshake. Until then it has neither moved nor kept an entry. A synchronizer stage whose flush
  // word is the last one was sampled after the sender's pointer was cleared, and the pointers in the
  // stages lie in order between the read and the write count.
  localparam logic [3:0] DONE = 4'b0101;

  function automatic logic [POINTER_W-1:0] to_binary(logic [POINTER_W-1:0] gray);
    logic [POINTER_W-1:0] value;
    value[POINTER_W-1] = gray[POINTER_W-1];
    for (int bit_index = POINTER_W - 2; bit_index >= 0; bit_index--) begin
      value[bit_index] = value[bit_index+1] ^ gray[bit_index];
    end
    return value;
  endfunction

  logic wr_may_run;
  logic rd_may_run;
  logic [POINTER_W-1:0] wr_count_previous;
  logic [POINTER_W-1:0] wr_count_meta;
  logic [POINTER_W-1:0] wr_count_sync;
  logic [POINTER_W-1:0] rd_count_previous;
  logic [POINTER_W-1:0] rd_count_meta;
  logic [POINTER_W-1:0] rd_count_sync;

  assign wr_may_run = (wr_flush == DONE) && (rd_flush_view == DONE);
  assign rd_may_run = (rd_flush == DONE) && (wr_flush_view == DONE);
  assign wr_count_previous = to_binary(dut.u_wr_to_rd_sync.previous_q[4+:POINTER_W]);
  assign wr_count_meta = to_binary(dut.u_wr_to_rd_sync.meta_q[4+:POINTER_W]);
  assign wr_count_sync = to_binary(dut.u_wr_to_rd_sync.sync_q[4+:POINTER_W]);
  assign rd_count_previous = to_binary(dut.u_rd_to_wr_sync.previous_q[4+:POINTER_W]);
  assign rd_count_meta = to_binary(dut.u_rd_to_wr_sync.meta_q[4+:POINTER_W]);
  assign rd_count_sync = to_binary(dut.u_rd_to_wr_sync.sync_q[4+:POINTER_W]);

  always_comb begin
    if (!start_q && first_episode) begin
      write_started_when_chosen : assert (request_level(wr_flush) < 2 || wr_started_q);
      read_started_when_chosen : assert (request_level(rd_flush) < 2 || rd_started_q);
      write_idle_until_done : assert (wr_may_run || write_count_q == '0);
      read_idle_until_done : assert ((rd_may_run && wr_may_run) || read_count_q == '0);
      unread_in_bounds : assert (unread <= POINTER_W'(DEPTH));

      // Write count as the read side samples it
      write_previous_in_order :
      assert (wr_flush_previous != DONE || wr_count_previous - read_count_q <= unread);
      write_meta_in_order :
      assert (wr_flush_meta != DONE
          || wr_count_meta - read_count_q <= wr_count_previous - read_count_q);
      write_sync_in_order :
      assert (wr_flush_sync != DONE || wr_count_sync - read_count_q <= wr_count_meta - read_count_q);

      // Read count as the write side samples it
      read_previous_in_order :
      assert (rd_flush_previous != DONE || (read_count_q - rd_count_previous
          <= write_count_q - rd_count_previous && write_count_q - rd_count_previous <= POINTER_W'(DEPTH)));
      read_meta_in_order :
      assert (rd_flush_meta != DONE || (rd_count_previous - rd_count_meta
          <= write_count_q - rd_count_meta && write_count_q - rd_count_meta <= POINTER_W'(DEPTH)));
      read_sync_in_order :
      assert (rd_flush_sync != DONE || (rd_count_meta - rd_count_sync
          <= write_count_q - rd_count_sync && write_count_q - rd_count_sync <= POINTER_W'(DEPTH)));
    end
  end

  // Every unread entry carries the mark exactly when it is the marked one
  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    logic [POINTER_W-1:0] place;

    assign place = read_count_q + POINTER_W'((slot - read_count_q) % DEPTH);

    always_comb begin
      if (first_episode && wr_started_q && rd_started_q && place - read_count_q < unread) begin
        entry_marked_in_place :
        assert (dut.storage_q[slot] == WIDTH'(mark_pending && mark_place_q == place));
      end
    end
  end

  always_comb begin
    mark_gone_once : assert (!(mark_read_q || mark_flushed_q) || (marked_q && !(mark_read_q && mark_flushed_q)));
    if (first_episode && mark_pending) begin
      mark_unread : assert (wr_started_q && rd_started_q && mark_place_q - read_count_q < unread);
    end
  end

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
