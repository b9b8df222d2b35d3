// Proof properties inside each input FIFO, one expression each

module chw_router_fifo_props #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned TAG_W = 1,
    parameter int unsigned POINTER_W = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_first,
    input logic                       push_second,
    input logic                       pop,
    input logic                       head_valid,
    input logic [          WIDTH-1:0] head_data,
    input logic [          TAG_W-1:0] head_tag,
    input logic [$clog2(DEPTH+1)-1:0] count,
    input logic                       popped_q,
    input logic [          TAG_W-1:0] tag_q,
    input logic [          TAG_W-1:0] next_tag_q,
    input logic [          TAG_W-1:0] stored_tag,
    input logic [          TAG_W-1:0] stored_next_tag
);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      no_push_when_full : assert (32'(count) + 32'(push_first) + 32'(push_second) <= DEPTH);
      no_pop_when_empty : assert (!pop || head_valid);
      count_in_bounds : assert (32'(count) <= DEPTH);
      valid_flag_matches_count : assert (head_valid == (count != '0));
      // The tag registers describe the FIFO as it was before the last pop, whose slot stays intact
      popped_slot_kept : assert (32'(count) + 32'(popped_q) <= DEPTH);
      tag_matches_stored : assert (32'(count) + 32'(popped_q) == 0 || tag_q == stored_tag);
      next_tag_matches_stored :
      assert (32'(count) + 32'(popped_q) < 2 || next_tag_q == stored_next_tag);
      tag_matches_head : assert (!head_valid || head_tag == head_data[WIDTH-1-:TAG_W]);
    end
  end

endmodule

bind chw_router_vc_fifo chw_router_fifo_props #(
    .DEPTH    (DEPTH),
    .WIDTH    (WIDTH),
    .TAG_W    (TAG_W),
    .POINTER_W(POINTER_W)
) fifo_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .push_first     (push_first),
    .push_second    (push_second),
    .pop            (pop),
    .head_valid     (head_valid),
    .head_data      (head_data),
    .head_tag       (head_tag),
    .count          (count),
    .popped_q       (popped_q),
    .tag_q          (tag_q),
    .next_tag_q     (next_tag_q),
    .stored_tag     (storage_q[read_pointer_q[POINTER_W-1:0]][WIDTH-1-:TAG_W]),
    .stored_next_tag(storage_q[read_pointer_q[POINTER_W-1:0]+POINTER_W'(1)][WIDTH-1-:TAG_W])
);
