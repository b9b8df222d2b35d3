// NI input buffer: flits reach the head in order and unchanged, with no overflow or empty pop

module chw_ni_input_buffer_checker #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             head_valid,
    input logic [WIDTH-1:0] head_data,
    input logic             pop
);

  // Reference queue
  // The head is compared before the cycle's push and pop are applied, so it reflects only the
  // flits taken in earlier cycles.
  logic [WIDTH-1:0] expected[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (head_valid != (expected.size() != 0)) begin
        $error("ni input buffer: head valid is %0b with %0d flits held", head_valid,
               expected.size());
      end else if (head_valid && (head_data !== expected[0])) begin
        $error("ni input buffer: head is %h, %h was pushed", head_data, expected[0]);
      end

      if (pop) begin
        if (expected.size() == 0) begin
          $error("ni input buffer: pop while empty");
        end else begin
          void'(expected.pop_front());
        end
      end
      if (push_valid) begin
        if (expected.size() >= DEPTH) begin
          $error("ni input buffer: push into a full buffer");
        end
        expected.push_back(push_data);
      end
    end
  end

endmodule

bind chw_ni_input_buffer chw_ni_input_buffer_checker #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_chw_ni_input_buffer_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_data (push_data),
    .head_valid(head_valid),
    .head_data (head_data),
    .pop       (pop)
);
