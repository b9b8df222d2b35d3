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
    input logic [$clog2(DEPTH):0] rd_wr_gray_q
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
    .rd_wr_gray_q     (rd_wr_gray_q)
);
