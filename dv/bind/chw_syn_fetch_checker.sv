// Assertions for chw_syn_fetch: the list queue never overflows or underflows, and its head pointer
// is one-hot.

module chw_syn_fetch_checker #(
    parameter int unsigned LIST_DEPTH = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            push,
    input logic                            unpack_fetch_pop,
    input logic [$clog2(LIST_DEPTH+1)-1:0] count_q,
    input logic [          LIST_DEPTH-1:0] head_q,
    input logic                            read_valid_q
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (count_q < LIST_DEPTH) || unpack_fetch_pop);

  a_head_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(head_q));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) unpack_fetch_pop |-> count_q != 0);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q + read_valid_q <= LIST_DEPTH);

endmodule

bind chw_syn_fetch chw_syn_fetch_checker #(
    .LIST_DEPTH(LIST_DEPTH)
) u_chw_syn_fetch_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .push            (push),
    .unpack_fetch_pop(unpack_fetch_pop),
    .count_q         (count_q),
    .head_q          (head_q),
    .read_valid_q    (read_valid_q)
);
