// Router VC FIFO: no enqueue into a full FIFO, no dequeue when empty, and FIFO order

module chw_router_fifo_checker #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned TAG_W = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_first,
    input logic [          WIDTH-1:0] push_first_data,
    input logic                       push_second,
    input logic [          WIDTH-1:0] push_second_data,
    input logic                       pop,
    input logic                       head_valid,
    input logic [          WIDTH-1:0] head_data,
    input logic [          TAG_W-1:0] head_tag,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned SHADOW = 2 * DEPTH;

  // Shadow copy of the contents, in arrival order
  logic [WIDTH-1:0] shadow_q[SHADOW];
  int unsigned shadow_read_q;
  int unsigned shadow_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_q  <= 0;
      shadow_write_q <= 0;
    end else begin
      if (push_first && push_second) begin
        shadow_q[shadow_write_q%SHADOW]     <= push_first_data;
        shadow_q[(shadow_write_q+1)%SHADOW] <= push_second_data;
        shadow_write_q                      <= shadow_write_q + 2;
      end else if (push_first || push_second) begin
        shadow_q[shadow_write_q%SHADOW] <= push_first ? push_first_data : push_second_data;
        shadow_write_q <= shadow_write_q + 1;
      end
      if (pop) begin
        shadow_read_q <= shadow_read_q + 1;
      end
    end
  end

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(count) + 32'(push_first) + 32'(push_second) <= DEPTH)
  else $error("router FIFO written while full");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("router FIFO read while empty");

  count_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == shadow_write_q - shadow_read_q)
  else $error("router FIFO count disagrees with its contents");

  valid_flag_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == (count != '0))
  else $error("router FIFO head valid flag disagrees with its count");

  count_in_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("router FIFO pointers are further apart than its depth");

  fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_data === shadow_q[shadow_read_q%SHADOW])
  else $error("router FIFO delivered out of order");

  tag_matches_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_tag === head_data[WIDTH-1-:TAG_W])
  else $error("router FIFO head tag disagrees with the head entry");

endmodule

bind chw_router_vc_fifo chw_router_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .TAG_W(TAG_W)
) fifo_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .push_first      (push_first),
    .push_first_data (push_first_data),
    .push_second     (push_second),
    .push_second_data(push_second_data),
    .pop             (pop),
    .head_valid      (head_valid),
    .head_data       (head_data),
    .head_tag        (head_tag),
    .count           (count)
);
