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
    input logic                   wr_rd_flush_id_q,
    input logic                   wr_rd_flush_ack_q,
    input logic                   wr_chosen_q,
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
    input logic                   rd_wr_flush_id_q,
    input logic                   rd_wr_flush_ack_q,
    input logic                   rd_chosen_q,
    input logic                   rd_flush_answered,
    input logic [$clog2(DEPTH):0] rd_wr_gray_q,

    // Flush words {req, id, ack, ack_id} at each stage of both crossings
    input logic [3:0] wr_flush,
    input logic [3:0] wr_flush_meta,
    input logic [3:0] wr_flush_sync,
    input logic [3:0] wr_flush_view,
    input logic [3:0] rd_flush,
    input logic [3:0] rd_flush_meta,
    input logic [3:0] rd_flush_sync,
    input logic [3:0] rd_flush_view
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = ADDR_W + 1;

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

  // The identifier is fixed from its choice until the next reset
  wr_request_id_holds :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) wr_chosen_q |=> wr_chosen_q && $stable(
      wr_rd_flush_id_q
  ));

  wr_answer_after_choice :
  assert property (@(posedge wr_clk) disable iff (!wr_rst_n || wr_off) wr_flush_answered |-> wr_chosen_q);

  rd_request_until_acknowledged :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_wr_flush_req_q && !rd_flush_answered |=> rd_wr_flush_req_q);

  // The identifier is fixed from its choice until the next reset
  rd_request_id_holds :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_chosen_q |=> rd_chosen_q && $stable(
      rd_wr_flush_id_q
  ));

  rd_answer_after_choice :
  assert property (@(posedge rd_clk) disable iff (!rd_rst_n || rd_off) rd_flush_answered |-> rd_chosen_q);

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
  // A side that has not chosen its identifier still requests with identifier 0. In the first
  // episode, from the release of the first resets to the next reset of either side, each part of a
  // flush word only moves forward: the request (level 1 raised, 2 identifier chosen, 3 dropped) and
  // the answer (0 idle, 1 acknowledging identifier 0, 2 identifier 1, 3 dropped). Along a crossing
  // the levels never rise from the sender to the receiver's view, and each side moves only on what
  // its view shows of the other. A synchronizer's reset value is request level 0.
  localparam int unsigned REQ = 3;
  localparam int unsigned ID = 2;
  localparam int unsigned ACK = 1;
  localparam int unsigned ACK_ID = 0;
  localparam logic [3:0] DONE = 4'b0101;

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

  function automatic logic sent_or_reset(logic [3:0] flush);
    return request_level(flush) != 0 || flush == '0;
  endfunction

  wr_unchosen_request :
  assert property (@(posedge wr_clk) disable iff (wr_off)
      !wr_chosen_q |-> wr_flush[REQ] && !wr_flush[ID])
  else $error("chw_async_fifo: write side requests with an identifier it has not chosen");

  rd_unchosen_request :
  assert property (@(posedge rd_clk) disable iff (rd_off)
      !rd_chosen_q |-> rd_flush[REQ] && !rd_flush[ID])
  else $error("chw_async_fifo: read side requests with an identifier it has not chosen");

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
    logic [3:0] own;
    logic chosen;
    logic [3:0] peer_meta;
    logic [3:0] peer_sync;
    logic [3:0] peer_view;
    logic [3:0] peer;
    logic [3:0] own_meta;
    logic [3:0] own_sync;
    logic [3:0] own_view;
    logic cleared;
    logic [POINTER_W-1:0] pointer;

    if (side == 0) begin : g_write
      assign clk = wr_clk;
      assign own = wr_flush;
      assign chosen = wr_chosen_q;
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
      assign own = rd_flush;
      assign chosen = rd_chosen_q;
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

    id_chosen_once :
    assert property (@(posedge clk) disable iff (first_off) own[ID] == chosen)
    else $error("chw_async_fifo: side %0d identifier is not its first choice", side);

    crossing_in_order :
    assert property (@(posedge clk) disable iff (first_off)
        in_order(own_meta, own) && in_order(own_sync, own_meta) && in_order(own_view, own_sync))
    else $error("chw_async_fifo: side %0d flush word seen ahead of what it sent", side);

    words_sent :
    assert property (@(posedge clk) disable iff (first_off)
        request_level(own) != 0 && sent_or_reset(own_meta) && sent_or_reset(own_sync)
        && sent_or_reset(own_view))
    else $error("chw_async_fifo: side %0d flush word with no request", side);

    chose_after_ack :
    assert property (@(posedge clk) disable iff (first_off)
        request_level(own) >= 2 |-> answer_level(peer_view) >= 1)
    else $error("chw_async_fifo: side %0d chose its identifier with no acknowledgement", side);

    dropped_after_ack :
    assert property (@(posedge clk) disable iff (first_off)
        request_level(own) == 3 |-> answer_level(peer_view) >= 2)
    else $error("chw_async_fifo: side %0d dropped its request before its acknowledgement", side);

    ack_after_request :
    assert property (@(posedge clk) disable iff (first_off)
        answer_level(own) >= 1 |-> request_level(peer_view) >= 1)
    else $error("chw_async_fifo: side %0d acknowledged no request", side);

    ack_id_seen :
    assert property (@(posedge clk) disable iff (first_off)
        answer_level(own) >= 2 |-> request_level(peer_view) >= 2)
    else $error("chw_async_fifo: side %0d acknowledged an identifier it did not see", side);

    ack_dropped_seen :
    assert property (@(posedge clk) disable iff (first_off)
        answer_level(own) == 3 |-> request_level(peer_view) == 3)
    else $error("chw_async_fifo: side %0d dropped its acknowledgement too early", side);

    cleared_when_chosen :
    assert property (@(posedge clk) disable iff (first_off)
        request_level(own) >= 2 |-> cleared)
    else $error("chw_async_fifo: side %0d chose its identifier before flushing its pointer", side);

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
    .wr_chosen_q      (wr_chosen_q),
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
    .rd_chosen_q      (rd_chosen_q),
    .rd_flush_answered(rd_flush_answered),
    .rd_wr_gray_q     (rd_wr_gray_q),
    .wr_flush         (wr_rd_flush_q),
    .wr_flush_meta    (u_wr_to_rd_sync.meta_q[3:0]),
    .wr_flush_sync    (u_wr_to_rd_sync.sync_q[3:0]),
    .wr_flush_view    (rd_view_q),
    .rd_flush         (rd_wr_flush_q),
    .rd_flush_meta    (u_rd_to_wr_sync.meta_q[3:0]),
    .rd_flush_sync    (u_rd_to_wr_sync.sync_q[3:0]),
    .rd_flush_view    (wr_view_q)
);
