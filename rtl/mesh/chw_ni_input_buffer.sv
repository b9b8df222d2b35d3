// Credit-fed flit buffer at the mesh side of a network interface.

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

  logic [WIDTH-1:0] slot_q[DEPTH];
  logic [INDEX_W-1:0] write_index_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [LEVEL_W-1:0] level_q;

  // Storage, not reset
  always_ff @(posedge clk) begin
    if (push_valid) begin
      slot_q[write_index_q] <= push_data;
    end
  end

  // Pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      level_q       <= '0;
    end else begin
      if (push_valid) begin
        write_index_q <= (write_index_q == LAST) ? '0 : write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= (read_index_q == LAST) ? '0 : read_index_q + 1'b1;
      end
      if (push_valid != pop) begin
        level_q <= push_valid ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

  assign head_valid = (level_q != '0);
  assign head_data  = slot_q[read_index_q];

endmodule
