// Assertions for chw_learn_pre: the ring of old words and the trace memory's port.

module chw_learn_pre_checker
  import chw_pkg::*;
#(
    parameter int unsigned RING = 32
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 issue,
    input logic [PAYLOAD_W-1:0] walk_tag,
    input logic                 sweep_pre_consumed,
    input logic [PAYLOAD_W-1:0] sweep_pre_consumed_tag,
    input logic                 back_write,
    input logic                 history_read,
    input logic                 history_write_q,
    input logic                 mgmt_take,
    input logic                 walk_row_read,
    input logic                 init_q,
    input logic                 sweeping_q
);

  // Shadow of the axon whose word each ring slot holds
  logic [RING-1:0][PAYLOAD_W-1:0] ring_tag_q;

  always_ff @(posedge clk) begin
    if (issue) begin
      ring_tag_q[walk_tag[$clog2(RING)-1:0]] <= walk_tag;
    end
  end

  // The entry pipe reads the word of its own axon, never one written over it
  a_ring_own_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_pre_consumed |->
      ring_tag_q[sweep_pre_consumed_tag[$clog2(
      RING
  )-1:0]] == sweep_pre_consumed_tag);

  // The write-back never waits, and each access gets the port alone
  a_back_write_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      back_write |-> !init_q && !history_write_q && !history_read && !mgmt_take);

  a_history_outside_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_read || history_write_q |-> !sweeping_q && !init_q);

  a_port_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {back_write, walk_row_read, history_write_q, history_read && !history_write_q, mgmt_take}
  ));

endmodule

bind chw_learn_pre chw_learn_pre_checker #(
    .RING(RING)
) u_chw_learn_pre_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .issue                 (issue),
    .walk_tag              (walk_tag),
    .sweep_pre_consumed    (sweep_pre_consumed),
    .sweep_pre_consumed_tag(sweep_pre_consumed_tag),
    .back_write            (back_write),
    .history_read          (history_read),
    .history_write_q       (history_write_q),
    .mgmt_take             (mgmt_take),
    .walk_row_read         (walk_row_read),
    .init_q                (init_q),
    .sweeping_q            (sweeping_q)
);
