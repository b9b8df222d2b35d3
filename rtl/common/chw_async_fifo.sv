// Dual-clock FIFO with Gray-coded pointers and a flush handshake that keeps both sides consistent
// across a reset of either one. A side in reset raises a flush request, the other side stops,
// clears its own pointer and acknowledges, and the sides run again when neither sees a request or
// an acknowledgement, so after any reset both restart empty. The request counts three steps that
// the acknowledgement echoes, and a side drops it on the echo of the last step, one step more than
// the answers to an earlier attempt that can still reach it.

module chw_async_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 16
) (
    input  logic             wr_clk,
    input  logic             wr_rst_n,
    input  logic             wr_valid,
    output logic             wr_ready,
    input  logic [WIDTH-1:0] wr_data,
    output logic             wr_in_reset,

    input  logic             rd_clk,
    input  logic             rd_rst_n,
    output logic             rd_valid,
    input  logic             rd_ready,
    output logic [WIDTH-1:0] rd_data,
    output logic             rd_in_reset
);

  localparam int unsigned ADDR_W = unsigned'($clog2((DEPTH > 1) ? DEPTH : 2));
  localparam int unsigned POINTER_W = ADDR_W + 1;
  localparam logic [POINTER_W-1:0] GRAY_FULL = {2'b11, {(POINTER_W - 2) {1'b0}}};

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("chw_async_fifo: DEPTH must be a power of two of at least 2");
  end

  function automatic logic [POINTER_W-1:0] to_gray(logic [POINTER_W-1:0] value);
    return value ^ (value >> 1);
  endfunction

  // Flush request steps 00, 01 and 11, Gray-coded so that each step changes one bit
  localparam int unsigned STEP_W = 2;
  localparam logic [STEP_W-1:0] FIRST_STEP = 2'b00;
  localparam logic [STEP_W-1:0] LAST_STEP = 2'b11;

  function automatic logic [STEP_W-1:0] next_step(logic [STEP_W-1:0] step);
    return {step[0], !step[1]};
  endfunction

  logic [WIDTH-1:0] storage_q[DEPTH];

  // Flush handshake: request and acknowledgement, each with its step
  typedef struct packed {
    logic req;
    logic [STEP_W-1:0] id;
    logic ack;
    logic [STEP_W-1:0] ack_id;
  } flush_t;

  flush_t wr_rd_flush_q;
  flush_t wr_view_q;
  logic [POINTER_W-1:0] wr_pointer_q;
  logic [POINTER_W-1:0] wr_rd_gray_q;
  flush_t rd_wr_flush_q;
  flush_t rd_view_q;
  logic [POINTER_W-1:0] rd_pointer_q;
  logic [POINTER_W-1:0] rd_wr_gray_q;

  // Write side
  flush_t rd_wr_flush_s2;
  logic [POINTER_W-1:0] rd_wr_gray_s2;
  logic wr_settled;
  logic wr_peer_quiet;
  logic wr_step_answered;
  logic wr_flush_answered;
  logic wr_stopped;
  logic wr_pointer_clear;
  logic wr_full;
  logic wr_push;

  chw_sync2 #(
      .WIDTH(POINTER_W + $bits(flush_t))
  ) u_rd_to_wr_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .in_async({rd_wr_gray_q, rd_wr_flush_q}),
      .out_sync({rd_wr_gray_s2, rd_wr_flush_s2})
  );

  // The read side's flush bits can change together, and the synchronizer may then show a mix of old
  // and new bits for one sample. Every decision of the handshake therefore waits for two equal
  // samples in a row. The pointer is cleared only while the read side is known to have stopped (its
  // request or acknowledgement is up), so the read side never samples the jump back to zero.
  assign wr_settled = (rd_wr_flush_s2 == wr_view_q);
  assign wr_peer_quiet = wr_settled && !rd_wr_flush_s2.req && !rd_wr_flush_s2.ack;
  assign wr_stopped = wr_rd_flush_q.req || wr_rd_flush_q.ack || !wr_peer_quiet;
  assign wr_pointer_clear = wr_stopped && (rd_wr_flush_s2.req || rd_wr_flush_s2.ack);
  assign wr_step_answered = wr_rd_flush_q.req && wr_settled && rd_wr_flush_s2.ack &&
      (rd_wr_flush_s2.ack_id == wr_rd_flush_q.id);
  assign wr_flush_answered = wr_step_answered && (wr_rd_flush_q.id == LAST_STEP);
  assign wr_full = ((wr_rd_gray_q ^ rd_wr_gray_s2) == GRAY_FULL);
  assign wr_ready = !wr_stopped && !wr_full;
  assign wr_push = wr_valid && wr_ready;
  assign wr_in_reset = wr_stopped;

  // At most two answers of the read side to words sent before our reset can still be seen after it,
  // in order and ahead of any answer to a later word. Each step needs a different answer that
  // echoes it, so the third step is matched only by an answer to a word sent since the reset. The
  // reset value of the synchronizer reads as neither request nor acknowledgement, which only makes
  // us wait.
  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_rd_flush_q <= '{req: 1'b1, id: FIRST_STEP, ack: 1'b0, ack_id: FIRST_STEP};
      wr_view_q <= '0;
    end else begin
      wr_view_q <= rd_wr_flush_s2;

      // Answer
      if (wr_settled) begin
        wr_rd_flush_q.ack <= rd_wr_flush_s2.req;
        if (rd_wr_flush_s2.req) begin
          wr_rd_flush_q.ack_id <= rd_wr_flush_s2.id;
        end
      end

      // Own request
      if (wr_flush_answered) begin
        wr_rd_flush_q.req <= 1'b0;
      end else if (wr_step_answered) begin
        wr_rd_flush_q.id <= next_step(wr_rd_flush_q.id);
      end
    end
  end

  // Pointers follow the handshake rather than the local reset. An asynchronous clear would change
  // several Gray bits at once under the read side's synchronizer while the read side may still be
  // running.
  always_ff @(posedge wr_clk) begin
    if (wr_pointer_clear) begin
      wr_pointer_q <= '0;
      wr_rd_gray_q <= '0;
    end else if (wr_push) begin
      wr_pointer_q <= wr_pointer_q + POINTER_W'(1);
      wr_rd_gray_q <= to_gray(wr_pointer_q + POINTER_W'(1));
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_push) begin
      storage_q[wr_pointer_q[ADDR_W-1:0]] <= wr_data;
    end
  end

  // Read side
  flush_t wr_rd_flush_s2;
  logic [POINTER_W-1:0] wr_rd_gray_s2;
  logic rd_settled;
  logic rd_peer_quiet;
  logic rd_step_answered;
  logic rd_flush_answered;
  logic rd_stopped;
  logic rd_pointer_clear;
  logic rd_empty;
  logic rd_pop;

  chw_sync2 #(
      .WIDTH(POINTER_W + $bits(flush_t))
  ) u_wr_to_rd_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .in_async({wr_rd_gray_q, wr_rd_flush_q}),
      .out_sync({wr_rd_gray_s2, wr_rd_flush_s2})
  );

  assign rd_settled = (wr_rd_flush_s2 == rd_view_q);
  assign rd_peer_quiet = rd_settled && !wr_rd_flush_s2.req && !wr_rd_flush_s2.ack;
  assign rd_stopped = rd_wr_flush_q.req || rd_wr_flush_q.ack || !rd_peer_quiet;
  assign rd_pointer_clear = rd_stopped && (wr_rd_flush_s2.req || wr_rd_flush_s2.ack);
  assign rd_step_answered = rd_wr_flush_q.req && rd_settled && wr_rd_flush_s2.ack &&
      (wr_rd_flush_s2.ack_id == rd_wr_flush_q.id);
  assign rd_flush_answered = rd_step_answered && (rd_wr_flush_q.id == LAST_STEP);
  assign rd_empty = (rd_wr_gray_q == wr_rd_gray_s2);
  assign rd_valid = !rd_stopped && !rd_empty;
  assign rd_pop = rd_valid && rd_ready;
  assign rd_data = storage_q[rd_pointer_q[ADDR_W-1:0]];
  assign rd_in_reset = rd_stopped;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_wr_flush_q <= '{req: 1'b1, id: FIRST_STEP, ack: 1'b0, ack_id: FIRST_STEP};
      rd_view_q <= '0;
    end else begin
      rd_view_q <= wr_rd_flush_s2;

      // Answer
      if (rd_settled) begin
        rd_wr_flush_q.ack <= wr_rd_flush_s2.req;
        if (wr_rd_flush_s2.req) begin
          rd_wr_flush_q.ack_id <= wr_rd_flush_s2.id;
        end
      end

      // Own request
      if (rd_flush_answered) begin
        rd_wr_flush_q.req <= 1'b0;
      end else if (rd_step_answered) begin
        rd_wr_flush_q.id <= next_step(rd_wr_flush_q.id);
      end
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_pointer_clear) begin
      rd_pointer_q <= '0;
      rd_wr_gray_q <= '0;
    end else if (rd_pop) begin
      rd_pointer_q <= rd_pointer_q + POINTER_W'(1);
      rd_wr_gray_q <= to_gray(rd_pointer_q + POINTER_W'(1));
    end
  end

endmodule
