// Sweep counter: from a start pulse, walks an index from 0 to COUNT - 1, one step a cycle. A start
// during a sweep begins it again from 0.

module chw_sweep_count #(
    parameter int unsigned COUNT = 128
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     sweep_start,
    output logic                     sweep_busy,
    output logic [$clog2(COUNT)-1:0] sweep_index
);

  localparam int unsigned INDEX_W = $clog2(COUNT);

  logic busy_q;
  logic [INDEX_W-1:0] index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      index_q <= '0;
    end else if (sweep_start) begin
      busy_q  <= 1'b1;
      index_q <= '0;
    end else if (busy_q) begin
      index_q <= index_q + INDEX_W'(1);
      if (index_q == INDEX_W'(COUNT - 1)) begin
        busy_q <= 1'b0;
      end
    end
  end

  assign sweep_busy  = busy_q;
  assign sweep_index = index_q;

endmodule
