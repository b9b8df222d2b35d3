// Credit-fed flit buffer at the mesh side of a network interface. The head flit is held in a
// register of its own beside the slots, so the consumer sees a flop and no slot multiplexer. A pop
// loads the head from the slot after it, and an empty buffer, or one that holds the head alone,
// loads it from the pushed flit instead, because that slot is only written in the same cycle.

module chw_ni_input_buffer #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam logic [INDEX_W-1:0] LAST = INDEX_W'(DEPTH - 1);
  localparam logic [INDEX_W-1:0] SECOND = INDEX_W'((DEPTH > 1) ? 1 : 0);

  logic [WIDTH-1:0] slot_q[DEPTH];
  logic [WIDTH-1:0] head_q;
  logic [INDEX_W-1:0] write_index_q;
  logic [INDEX_W-1:0] follow_index_q;
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] level_next;
  logic head_from_push_q;
  logic head_load;

  // Storage, not reset
  // The slot at the write index takes the link's flit every cycle, pushed or not, to keep the
  // router's valid off the slot enables. No flit still needed sits there, because the head of a
  // full buffer is already in its register.
  always_ff @(posedge clk) begin
    slot_q[write_index_q] <= push_data;
  end

  // Head register, not reset
  // An empty buffer loads the head every cycle, pushed or not, so the enable stays off the push
  // path. The head is not valid until a push has made it so.
  assign head_load = pop || (level_q == '0);

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= head_from_push_q ? push_data : slot_q[follow_index_q];
    end
  end

  // Pointers and level
  assign level_next = push_valid ? level_q + 1'b1 : level_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q    <= '0;
      follow_index_q   <= SECOND;
      level_q          <= '0;
      head_from_push_q <= 1'b1;
    end else begin
      if (push_valid) begin
        write_index_q <= (write_index_q == LAST) ? '0 : write_index_q + 1'b1;
      end
      if (pop) begin
        follow_index_q <= (follow_index_q == LAST) ? '0 : follow_index_q + 1'b1;
      end
      if (push_valid != pop) begin
        level_q          <= level_next;
        head_from_push_q <= (level_next <= LEVEL_W'(1));
      end
    end
  end

  assign head_valid = (level_q != '0);
  assign head_data  = head_q;

endmodule
