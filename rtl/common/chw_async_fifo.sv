// Dual-clock FIFO with Gray-coded pointers and a flush handshake that keeps both sides consistent across a
// reset of either one. A side in reset raises a flush request, the other side stops, clears its own pointer
// and acknowledges, and the request drops only once the acknowledgement is seen; the sides run again when
// neither sees a request or an acknowledgement, so after any reset both restart empty.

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

  logic [WIDTH-1:0] storage_q[DEPTH];

  logic wr_rd_flush_req_q;
  logic wr_rd_flush_ack_q;
  logic [POINTER_W-1:0] wr_pointer_q;
  logic [POINTER_W-1:0] wr_rd_gray_q;
  logic rd_wr_flush_req_q;
  logic rd_wr_flush_ack_q;
  logic [POINTER_W-1:0] rd_pointer_q;
  logic [POINTER_W-1:0] rd_wr_gray_q;

  // Write side
  logic rd_wr_flush_req_s2;
  logic rd_wr_flush_ack_s2;
  logic [POINTER_W-1:0] rd_wr_gray_s2;
  logic wr_stopped;
  logic wr_pointer_clear;
  logic wr_full;
  logic wr_push;

  chw_sync2 #(
      .WIDTH(POINTER_W + 2)
  ) u_rd_to_wr_sync (
      .clk     (wr_clk),
      .rst_n   (wr_rst_n),
      .in_async({rd_wr_gray_q, rd_wr_flush_req_q, rd_wr_flush_ack_q}),
      .out_sync({rd_wr_gray_s2, rd_wr_flush_req_s2, rd_wr_flush_ack_s2})
  );

  // The pointer is cleared only while the read side is known to have stopped (its request or
  // acknowledgement is up), so the read side never samples the jump back to zero.
  assign wr_stopped = wr_rd_flush_req_q || wr_rd_flush_ack_q || rd_wr_flush_req_s2 ||
      rd_wr_flush_ack_s2;
  assign wr_pointer_clear = wr_stopped && (rd_wr_flush_req_s2 || rd_wr_flush_ack_s2);
  assign wr_full = ((wr_rd_gray_q ^ rd_wr_gray_s2) == GRAY_FULL);
  assign wr_ready = !wr_stopped && !wr_full;
  assign wr_push = wr_valid && wr_ready;
  assign wr_in_reset = wr_stopped;

  always_ff @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_rd_flush_req_q <= 1'b1;
      wr_rd_flush_ack_q <= 1'b0;
    end else begin
      if (rd_wr_flush_ack_s2) begin
        wr_rd_flush_req_q <= 1'b0;
      end
      wr_rd_flush_ack_q <= rd_wr_flush_req_s2;
    end
  end

  // Pointers follow the handshake rather than the local reset. An asynchronous clear would change several
  // Gray bits at once under the read side's synchronizer while the read side may still be running.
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
  logic wr_rd_flush_req_s2;
  logic wr_rd_flush_ack_s2;
  logic [POINTER_W-1:0] wr_rd_gray_s2;
  logic rd_stopped;
  logic rd_pointer_clear;
  logic rd_empty;
  logic rd_pop;

  chw_sync2 #(
      .WIDTH(POINTER_W + 2)
  ) u_wr_to_rd_sync (
      .clk     (rd_clk),
      .rst_n   (rd_rst_n),
      .in_async({wr_rd_gray_q, wr_rd_flush_req_q, wr_rd_flush_ack_q}),
      .out_sync({wr_rd_gray_s2, wr_rd_flush_req_s2, wr_rd_flush_ack_s2})
  );

  assign rd_stopped = rd_wr_flush_req_q || rd_wr_flush_ack_q || wr_rd_flush_req_s2 ||
      wr_rd_flush_ack_s2;
  assign rd_pointer_clear = rd_stopped && (wr_rd_flush_req_s2 || wr_rd_flush_ack_s2);
  assign rd_empty = (rd_wr_gray_q == wr_rd_gray_s2);
  assign rd_valid = !rd_stopped && !rd_empty;
  assign rd_pop = rd_valid && rd_ready;
  assign rd_data = storage_q[rd_pointer_q[ADDR_W-1:0]];
  assign rd_in_reset = rd_stopped;

  always_ff @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_wr_flush_req_q <= 1'b1;
      rd_wr_flush_ack_q <= 1'b0;
    end else begin
      if (wr_rd_flush_ack_s2) begin
        rd_wr_flush_req_q <= 1'b0;
      end
      rd_wr_flush_ack_q <= wr_rd_flush_req_s2;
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
