// Assertions for chw_async_fifo, bound into every instance.

module chw_async_fifo_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) (
    input logic                   wr_clk,
    input logic                   wr_rst_n,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic                   wr_in_reset,
    input logic                   wr_pointer_clear,
    input logic [$clog2(DEPTH):0] wr_pointer_q,
    input logic                   wr_rd_flush_req_q,
    input logic [            1:0] wr_rd_flush_id_q,
    input logic                   wr_rd_flush_ack_q,
    input logic                   wr_step_answered,
    input logic                   wr_flush_answered,
    input logic [$clog2(DEPTH):0] wr_rd_gray_q,
    input logic                   rd_clk,
    input logic                   rd_rst_n,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [      WIDTH-1:0] rd_data,
    input logic                   rd_in_reset,
    input logic                   rd_pointer_clear,
    input logic [$clog2(DEPTH):0] rd_pointer_q,
    input logic                   rd_wr_flush_req_q,
    input logic [            1:0] rd_wr_flush_id_q,
    input logic                   rd_wr_flush_ack_q,
    input logic                   rd_step_answered,
    input logic                   rd_flush_answered,
    input logic [$clog2(DEPTH):0] rd_wr_gray_q,

    // Flush words {req, id[1:0], ack, ack_id[1:0]} at each stage of both crossings
    input logic [5:0] wr_flush,
    input logic [5:0] wr_flush_meta,
    input logic [5:0] wr_flush_sync,
    input logic [5:0] wr_flush_view,
    input logic [5:0] rd_flush,
    input logic [5:0] rd_flush_meta,
    input logic [5:0] rd_flush_sync,
    input logic [5:0] rd_flush_view
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = ADDR_W + 1;
  localparam logic [1:0] LAST_STEP = 2'b11;

  function automatic logic [1:0] next_step(logic [1:0] step);
    return {step[0], !step[1]};
  endfunction

  logic wr_push;
  logic rd_pop;

  // Checks start once each side has been through a reset, since the state before that is arbitrary
  bit   wr_was_reset = 1'b0;
  bit   rd_was_reset = 1'b0;
  logic wr_off;
  logic rd_off;

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) wr_was_reset <= 1'b1;
  end

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) rd_was_reset <= 1'b1;
  end

  assign wr_off = !wr_was_reset || !rd_was_reset;
  assign rd_off = !wr_was_reset || !rd_was_reset;
  logic [POINTER_W-1:0] occupancy;

  assign wr_push = wr_valid && wr_ready;
  assign rd_pop = rd_valid && rd_ready;

  // Occupancy from the true pointers of both sides, for simulation only
  assign occupancy = wr_pointer_q - rd_pointer_q;

  // Shadow tags
  // Every push writes a tag that never repeats beside the entry. Pops must see the tags rise, without a
  // gap unless either pointer was cleared since the last pop, and never see a tag older than the last
  // clear of the write pointer, which would be an entry of a flushed episode.
  int unsigned tag_mem[DEPTH];
  int unsigned push_tag = 0;
  int unsigned wr_clear_tag = 0;
  int unsigned wr_clears = 0;
  int unsigned rd_clears = 0;
  int unsigned last_pop_tag = 0;
  int unsigned last_pop_wr_clears = 0;
  int unsigned last_pop_rd_clears = 0;
  bit popped = 1'b0;
  int unsigned pop_tag;

  assign pop_tag = tag_mem[rd_pointer_q[ADDR_W-1:0]];

  always @(posedge wr_clk) begin
    if (wr_rst_n && wr_push) begin
      tag_mem[wr_pointer_q[ADDR_W-1:0]] <= push_tag + 1;
      push_tag <= push_tag + 1;
    end
    if (wr_pointer_clear) begin
      wr_clear_tag <= push_tag;
      wr_clears <= wr_clears + 1;
    end
  end

  always @(posedge rd_clk) begin
    if (rd_rst_n && rd_pop) begin
      last_pop_tag <= pop_tag;
      last_pop_wr_clears <= wr_clears;
      last_pop_rd_clears <= rd_clears;
      popped <= 1'b1;
    end
    if (rd_pointer_clear) begin
      rd_clears <= rd_clears + 1;
    end
  end

  // Ordering
  pop_tag_rises :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_pop && popped |-> pop_tag > last_pop_tag)
  else $error("chw_async_fifo: popped tag %0d after %0d", pop_tag, last_pop_tag);

  pop_tag_no_gap :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off)
      rd_pop && popped && wr_clears == last_pop_wr_clears && rd_clears == last_pop_rd_clears
      |-> pop_tag == last_pop_tag + 1)
  else $error("chw_async_fifo: tag %0d follows %0d with no flush between", pop_tag, last_pop_tag);

  pop_tag_after_flush :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_pop |-> pop_tag > wr_clear_tag)
  else $error("chw_async_fifo: tag %0d is older than the flush at %0d", pop_tag, wr_clear_tag);

  pop_tag_pushed :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_pop |-> pop_tag <= push_tag && pop_tag != 0)
  else $error("chw_async_fifo: tag %0d was never pushed", pop_tag);

  // Overflow and underflow
  no_overflow :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) wr_push |-> occupancy < POINTER_W'(DEPTH))
  else $error("chw_async_fifo: push into a full FIFO");

  occupancy_bound :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off || wr_in_reset || rd_in_reset) occupancy <= POINTER_W'(DEPTH))
  else $error("chw_async_fifo: occupancy %0d", occupancy);

  no_underflow :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_valid |-> occupancy != '0)
  else $error("chw_async_fifo: valid on an empty FIFO");

  // Gray pointers
  // A jump of more than one bit is safe only while the sampling side is stopped and ignores it.
  wr_gray_single_steps :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) $countones(
      wr_rd_gray_q ^ $past(wr_rd_gray_q)
  ) > 1 |-> $past(
      rd_in_reset
  ))
  else $error("chw_async_fifo: write pointer jumped while the read side ran");

  rd_gray_single_steps :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) $countones(
      rd_wr_gray_q ^ $past(rd_wr_gray_q)
  ) > 1 |-> $past(
      wr_in_reset
  ))
  else $error("chw_async_fifo: read pointer jumped while the write side ran");

  // Reset and flush
  no_push_while_stopped :
  assert property (@(posedge wr_clk) disable iff (wr_off) wr_in_reset |-> !wr_ready);

  no_pop_while_stopped :
  assert property (@(posedge rd_clk) disable iff (rd_off) rd_in_reset |-> !rd_valid);

  wr_in_reset_during_reset :
  assert property (@(posedge wr_clk) disable iff (wr_off) !wr_rst_n |-> wr_in_reset && !wr_ready);

  rd_in_reset_during_reset :
  assert property (@(posedge rd_clk) disable iff (rd_off) !rd_rst_n |-> rd_in_reset && !rd_valid);

  wr_request_until_acknowledged :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) wr_rd_flush_req_q && !wr_flush_answered |=> wr_rd_flush_req_q);

  // The step moves one Gray step on each matching answer and the request drops on the last one
  wr_request_steps :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off)
      wr_step_answered && !wr_flush_answered |=> wr_rd_flush_id_q == next_step($past(wr_rd_flush_id_q)))
  else $error("chw_async_fifo: step %0b does not follow %0b", wr_rd_flush_id_q, $past(wr_rd_flush_id_q));

  wr_request_step_holds :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) !wr_step_answered |=> $stable(
      wr_rd_flush_id_q
  ));

  wr_drop_on_last_step :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off)
      wr_flush_answered |-> wr_step_answered && wr_rd_flush_id_q == LAST_STEP);

  rd_request_until_acknowledged :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_wr_flush_req_q && !rd_flush_answered |=> rd_wr_flush_req_q);

  // The step moves one Gray step on each matching answer and the request drops on the last one
  rd_request_steps :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off)
      rd_step_answered && !rd_flush_answered |=> rd_wr_flush_id_q == next_step($past(rd_wr_flush_id_q)))
  else $error("chw_async_fifo: step %0b does not follow %0b", rd_wr_flush_id_q, $past(rd_wr_flush_id_q));

  rd_request_step_holds :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) !rd_step_answered |=> $stable(
      rd_wr_flush_id_q
  ));

  rd_drop_on_last_step :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off)
      rd_flush_answered |-> rd_step_answered && rd_wr_flush_id_q == LAST_STEP);

  wr_request_drops_with_clear :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) $fell(
      wr_rd_flush_req_q
  ) |-> $past(
      wr_pointer_clear
  ));

  rd_request_drops_with_clear :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) $fell(
      rd_wr_flush_req_q
  ) |-> $past(
      rd_pointer_clear
  ));

  // Valid and data hold on the read side until taken, unless a flush stops it
  rd_valid_holds :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_valid && !rd_ready |=> rd_in_reset || (rd_valid && $stable(
      rd_data
  )));

  wr_ack_follows_request :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) $rose(
      wr_rd_flush_ack_q
  ) |-> $past(
      wr_pointer_clear
  ));

  rd_ack_follows_request :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) $rose(
      rd_wr_flush_ack_q
  ) |-> $past(
      rd_pointer_clear
  ));

  // Pointers
  function automatic logic [POINTER_W-1:0] to_gray(logic [POINTER_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  wr_gray_follows_pointer :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off)
      wr_clears != 0 |-> wr_rd_gray_q == to_gray(wr_pointer_q))
  else $error("chw_async_fifo: write Gray pointer disagrees with the binary one");

  rd_gray_follows_pointer :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off)
      rd_clears != 0 |-> rd_wr_gray_q == to_gray(rd_pointer_q))
  else $error("chw_async_fifo: read Gray pointer disagrees with the binary one");

  pop_after_flush :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off)
      rd_pop |-> wr_clears != 0 && rd_clears != 0)
  else $error("chw_async_fifo: pop before both pointers were first flushed");

  // Flushes only in a reset episode, from the assertion of a reset until both sides run again
  bit reset_episode = 1'b1;

  always @(posedge wr_clk or posedge rd_clk or negedge wr_rst_n or negedge rd_rst_n) begin
    if (!wr_rst_n || !rd_rst_n) reset_episode <= 1'b1;
    else if (!wr_in_reset && !rd_in_reset) reset_episode <= 1'b0;
  end

  wr_flush_in_reset_episode :
  assert property (@(posedge wr_clk) disable iff (wr_off) wr_pointer_clear |-> reset_episode)
  else $error("chw_async_fifo: write pointer flushed while both sides ran");

  rd_flush_in_reset_episode :
  assert property (@(posedge rd_clk) disable iff (rd_off) rd_pointer_clear |-> reset_episode)
  else $error("chw_async_fifo: read pointer flushed while both sides ran");

  // Flush handshake
  // In the first episode, from the release of the first resets to the next reset of either side,
  // each part of a flush word only moves forward: the request (levels 1 to 3 for steps 0 to 2,
  // 4 dropped) and the answer (0 idle, 1 to 3 acknowledging steps 0 to 2, 4 dropped). Along a
  // crossing the levels never rise from the sender to the receiver's view, and each side moves only
  // on what its view shows of the other. A synchronizer's reset value is request level 0.
  localparam int unsigned REQ = 5;
  localparam int unsigned ID = 3;
  localparam int unsigned ACK = 2;
  localparam int unsigned ACK_ID = 0;
  localparam logic [2:0] LEVEL_DONE = 3'd4;
  localparam logic [5:0] DONE = {1'b0, LAST_STEP, 1'b0, LAST_STEP};

  // The unused code 10 has no level
  function automatic logic [2:0] step_level(logic [1:0] step);
    return step == 2'b10 ? 3'd0 : 3'({step[1], step[1] ^ step[0]}) + 3'd1;
  endfunction

  function automatic logic [2:0] request_level(logic [5:0] flush);
    return flush[REQ] ? step_level(flush[ID+:2]) : (flush[ID+:2] == LAST_STEP ? LEVEL_DONE : 3'd0);
  endfunction

  function automatic logic [2:0] answer_level(logic [5:0] flush);
    return flush[ACK] ? step_level(flush[ACK_ID+:2]) : (flush[ACK_ID+:2] == LAST_STEP ? LEVEL_DONE : 3'd0);
  endfunction

  function automatic logic in_order(logic [5:0] earlier, logic [5:0] later);
    return request_level(earlier) <= request_level(later)
        && answer_level(earlier) <= answer_level(later);
  endfunction

  function automatic logic sent_or_reset(logic [5:0] flush);
    return request_level(flush) != 0 || flush == '0;
  endfunction

  function automatic logic mix_of(logic [5:0] word, logic [5:0] newer, logic [5:0] older);
    return ((word ^ newer) & (word ^ older)) == '0;
  endfunction

  bit released = 1'b0;
  bit reset_again = 1'b0;
  logic first_off;

  always @(posedge wr_clk) begin
    if (wr_was_reset && rd_was_reset && wr_rst_n && rd_rst_n) released <= 1'b1;
  end

  always @(negedge wr_rst_n or negedge rd_rst_n) begin
    if (released) reset_again <= 1'b1;
  end

  assign first_off = !released || reset_again || !wr_rst_n || !rd_rst_n;

  for (genvar side = 0; side < 2; side++) begin : g_side
    logic clk;
    logic rst_n;
    logic in_reset;
    logic peer_clk;
    logic peer_rst_n;
    logic [5:0] own;
    logic dropped;
    logic [5:0] peer_meta;
    logic [5:0] peer_sync;
    logic [5:0] peer_view;
    logic [5:0] peer;
    logic [5:0] own_meta;
    logic [5:0] own_sync;
    logic [5:0] own_view;
    logic cleared;
    logic [POINTER_W-1:0] pointer;

    if (side == 0) begin : g_write
      assign clk = wr_clk;
      assign rst_n = wr_rst_n;
      assign in_reset = wr_in_reset;
      assign peer_clk = rd_clk;
      assign peer_rst_n = rd_rst_n;
      assign own = wr_flush;
      assign dropped = wr_flush_answered;
      assign peer = rd_flush;
      assign peer_meta = rd_flush_meta;
      assign peer_sync = rd_flush_sync;
      assign peer_view = rd_flush_view;
      assign own_meta = wr_flush_meta;
      assign own_sync = wr_flush_sync;
      assign own_view = wr_flush_view;
      assign cleared = (wr_clears != 0);
      assign pointer = wr_pointer_q;
    end else begin : g_read
      assign clk = rd_clk;
      assign rst_n = rd_rst_n;
      assign in_reset = rd_in_reset;
      assign peer_clk = wr_clk;
      assign peer_rst_n = wr_rst_n;
      assign own = rd_flush;
      assign dropped = rd_flush_answered;
      assign peer = wr_flush;
      assign peer_meta = wr_flush_meta;
      assign peer_sync = wr_flush_sync;
      assign peer_view = wr_flush_view;
      assign own_meta = rd_flush_meta;
      assign own_sync = rd_flush_sync;
      assign own_view = rd_flush_view;
      assign cleared = (rd_clears != 0);
      assign pointer = rd_pointer_q;
    end


    crossing_in_order :
    assert property (@(posedge clk) disable iff (first_off)
        in_order(own_meta, own) && in_order(own_sync, own_meta) && in_order(own_view, own_sync))
    else $error("chw_async_fifo: side %0d flush word seen ahead of what it sent", side);

    // First flop words at the last three edges of the other side
    logic [5:0] meta_last;
    logic [5:0] meta_older;
    logic [5:0] meta_oldest;

    always @(posedge peer_clk or negedge peer_rst_n) begin
      if (!peer_rst_n) begin
        meta_last   <= '0;
        meta_older  <= '0;
        meta_oldest <= '0;
      end else begin
        meta_last   <= own_meta;
        meta_older  <= meta_last;
        meta_oldest <= meta_older;
      end
    end

    // The first flop holds words that were sent, or its reset value. A bit reaches the second flop
    // on the second or third edge, so that flop and the view may hold a mix of two words that the
    // first flop held at consecutive edges, and nothing else.
    words_sent :
    assert property (@(posedge clk) disable iff (first_off)
        request_level(own) != 0 && sent_or_reset(own_meta) && sent_or_reset(meta_last)
        && sent_or_reset(meta_older) && sent_or_reset(meta_oldest)
        && mix_of(own_sync, meta_last, meta_older) && mix_of(own_view, meta_older, meta_oldest))
    else $error("chw_async_fifo: side %0d flush word with no request", side);

    steps_after_ack :
    assert property (@(posedge clk) disable iff (first_off)
        request_level(own) <= answer_level(peer_view) + 3'd1)
    else $error("chw_async_fifo: side %0d stepped its request with no acknowledgement", side);

    ack_after_request :
    assert property (@(posedge clk) disable iff (first_off)
        answer_level(own) <= request_level(peer_view))
    else $error("chw_async_fifo: side %0d acknowledged a step it did not see", side);

    cleared_when_stepped :
    assert property (@(posedge clk) disable iff (first_off)
        request_level(own) >= 2 |-> cleared)
    else $error("chw_async_fifo: side %0d stepped its request before flushing its pointer", side);

    idle_until_done :
    assert property (@(posedge clk) disable iff (first_off)
        cleared && !(own == DONE && peer_view == DONE && (side == 0 || (peer == DONE && own_view == DONE)))
        |-> pointer == '0)
    else $error("chw_async_fifo: side %0d moved its pointer before the handshake ended", side);

    // After any reset, once both sides run again every stage holds its sender's quiet word
    running_words_settled :
    assert property (@(posedge clk) disable iff (wr_off || !wr_rst_n || !rd_rst_n)
        !reset_episode |-> !own[REQ] && !own[ACK] && own_meta == own && own_sync == own && own_view == own)
    else $error("chw_async_fifo: side %0d flush word still in flight while both sides run", side);

    // Attempts
    // Each reset of this side starts a new attempt, and every stage of the other side's synchronizer
    // and view keeps the attempt of the word it holds. A side drops its request only on an answer to
    // a word of its present attempt, and it runs only once the other side has settled on a word of
    // the present attempt or holds nothing older.
    int unsigned attempt = 0;
    int unsigned meta_attempt = 0;
    int unsigned sync_attempt = 0;
    int unsigned view_attempt = 0;
    int unsigned settled_attempt = 0;
    bit meta_zero = 1'b1;
    bit sync_zero = 1'b1;
    bit view_zero = 1'b1;
    bit settled_any = 1'b0;
    logic peer_saw_attempt;
    logic peer_holds_attempt;

    always @(negedge rst_n) attempt <= attempt + 1;

    always @(posedge peer_clk or negedge peer_rst_n) begin
      if (!peer_rst_n) begin
        meta_zero <= 1'b1;
        sync_zero <= 1'b1;
        view_zero <= 1'b1;
      end else begin
        if (own_sync == own_view && !sync_zero) begin
          settled_any <= 1'b1;
          settled_attempt <= sync_attempt;
        end
        meta_zero <= 1'b0;
        sync_zero <= meta_zero;
        view_zero <= sync_zero;
        meta_attempt <= attempt;
        sync_attempt <= meta_attempt;
        view_attempt <= sync_attempt;
      end
    end

    assign peer_saw_attempt = settled_any && settled_attempt == attempt;
    assign peer_holds_attempt = (meta_zero || meta_attempt == attempt) && (sync_zero || sync_attempt == attempt)
        && (view_zero || view_attempt == attempt);

    // Attempt of the word that the other side's answer was computed from, as the answer crosses back
    int unsigned answer_meta_attempt = 0;
    int unsigned answer_sync_attempt = 0;
    bit answer_meta_zero = 1'b1;
    bit answer_sync_zero = 1'b1;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        answer_meta_zero <= 1'b1;
        answer_sync_zero <= 1'b1;
      end else begin
        answer_meta_zero <= !settled_any;
        answer_sync_zero <= answer_meta_zero;
        answer_meta_attempt <= settled_attempt;
        answer_sync_attempt <= answer_meta_attempt;
      end
    end

    drops_on_fresh_answer :
    assert property (@(posedge clk) disable iff (wr_off || !rst_n)
        dropped |-> !answer_sync_zero && answer_sync_attempt == attempt)
    else $error("chw_async_fifo: side %0d dropped its request on an answer to an earlier attempt", side);

    runs_after_answer :
    assert property (@(posedge clk) disable iff (wr_off || !rst_n)
        !in_reset |-> peer_saw_attempt || peer_holds_attempt)
    else $error("chw_async_fifo: side %0d runs before the other side has seen its reset", side);

    handshake_done_when_running :
    assert property (@(posedge clk) disable iff (first_off)
        !reset_episode |-> {own, own_meta, own_sync, own_view, peer, peer_meta, peer_sync, peer_view}
        == {8{DONE}})
    else $error("chw_async_fifo: a flush word is still moving while both sides run");
  end

endmodule

bind chw_async_fifo chw_async_fifo_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chw_async_fifo_checker (
    .wr_clk           (wr_clk),
    .wr_rst_n         (wr_rst_n),
    .wr_valid         (wr_valid),
    .wr_ready         (wr_ready),
    .wr_in_reset      (wr_in_reset),
    .wr_pointer_clear (wr_pointer_clear),
    .wr_pointer_q     (wr_pointer_q),
    .wr_rd_flush_req_q(wr_rd_flush_q.req),
    .wr_rd_flush_id_q (wr_rd_flush_q.id),
    .wr_rd_flush_ack_q(wr_rd_flush_q.ack),
    .wr_step_answered (wr_step_answered),
    .wr_flush_answered(wr_flush_answered),
    .wr_rd_gray_q     (wr_rd_gray_q),
    .rd_clk           (rd_clk),
    .rd_rst_n         (rd_rst_n),
    .rd_valid         (rd_valid),
    .rd_ready         (rd_ready),
    .rd_data          (rd_data),
    .rd_in_reset      (rd_in_reset),
    .rd_pointer_clear (rd_pointer_clear),
    .rd_pointer_q     (rd_pointer_q),
    .rd_wr_flush_req_q(rd_wr_flush_q.req),
    .rd_wr_flush_id_q (rd_wr_flush_q.id),
    .rd_wr_flush_ack_q(rd_wr_flush_q.ack),
    .rd_step_answered (rd_step_answered),
    .rd_flush_answered(rd_flush_answered),
    .rd_wr_gray_q     (rd_wr_gray_q),
    .wr_flush         (wr_rd_flush_q),
    .wr_flush_meta    (u_wr_to_rd_sync.meta_q[5:0]),
    .wr_flush_sync    (u_wr_to_rd_sync.sync_q[5:0]),
    .wr_flush_view    (rd_view_q),
    .rd_flush         (rd_wr_flush_q),
    .rd_flush_meta    (u_rd_to_wr_sync.meta_q[5:0]),
    .rd_flush_sync    (u_rd_to_wr_sync.sync_q[5:0]),
    .rd_flush_view    (wr_view_q)
);
