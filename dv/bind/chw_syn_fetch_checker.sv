// Assertions for chw_syn_fetch: the list queue never overflows or underflows, its head pointer is
// one-hot, and the head copy holds the head slot.

module chw_syn_fetch_checker #(
    parameter int unsigned LIST_DEPTH = 4,
    parameter int unsigned LIST_W = 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        push,
    input logic                                        unpack_fetch_pop,
    input logic [$clog2(LIST_DEPTH+1)-1:0]             count_q,
    input logic [          LIST_DEPTH-1:0]             head_q,
    input logic                                        read_valid_q,
    input logic [          LIST_DEPTH-1:0][LIST_W-1:0] queue_q,
    input logic [              LIST_W-1:0]             head_list_q
);

  logic [LIST_W-1:0] head_slot;

  always_comb begin
    head_slot = '0;
    for (int i = 0; i < LIST_DEPTH; i++) begin
      if (head_q[i]) begin
        head_slot = queue_q[i];
      end
    end
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (count_q < LIST_DEPTH) || unpack_fetch_pop);

  a_head_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(head_q));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) unpack_fetch_pop |-> count_q != 0);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q + read_valid_q <= LIST_DEPTH);

  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (count_q != 0) |-> head_list_q == head_slot);

endmodule

bind chw_syn_fetch chw_syn_fetch_checker #(
    .LIST_DEPTH(LIST_DEPTH),
    .LIST_W    ($bits(head_list_q))
) u_chw_syn_fetch_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .push            (push),
    .unpack_fetch_pop(unpack_fetch_pop),
    .count_q         (count_q),
    .head_q          (head_q),
    .read_valid_q    (read_valid_q),
    .queue_q         (queue_q),
    .head_list_q     (head_list_q)
);
