// Assertions for chw_inbox: the walk order, its output handshake and the phase rules of its users.

module chw_inbox_checker
  import chw_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 walking_q,
    input logic                 walk_parity_q,
    input logic                 walk_start,
    input logic                 collide_q,
    input logic                 collide_parity_q,
    input logic                 arrive_take,
    input logic                 arrive_parity,
    input logic                 inbox_syn_busy,
    input logic                 inbox_fetch_valid,
    input logic [   AXON_W-1:0] inbox_fetch_axon,
    input logic [PAYLOAD_W-1:0] inbox_fetch_payload,
    input logic                 fetch_inbox_ready,
    input logic                 mgmt_inbox_valid,
    input logic                 inbox_mgmt_ready,
    input logic                 mgmt_inbox_clear,
    input logic                 walk_wait_q,
    input logic                 walk_ready,
    input logic [  COUNT_W-1:0] accepted_walked,
    input logic [  COUNT_W-1:0] seq_syn_needed
);

  // Walk output
  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbox_fetch_valid && !fetch_inbox_ready |=> inbox_fetch_valid &&
      $stable(
      inbox_fetch_axon
  ) && $stable(
      inbox_fetch_payload
  ));

  logic last_valid_q;
  logic [AXON_W-1:0] last_axon_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_axon_q  <= '0;
    end else if (walk_start) begin
      last_valid_q <= 1'b0;
    end else if (inbox_fetch_valid && fetch_inbox_ready) begin
      last_valid_q <= 1'b1;
      last_axon_q  <= inbox_fetch_axon;
    end
  end

  a_ascending :
  assert property (@(posedge clk) disable iff (!rst_n)
      inbox_fetch_valid && last_valid_q |-> inbox_fetch_axon > last_axon_q)
  else $error("inbox walk out of order: axon %0d after %0d", inbox_fetch_axon, last_axon_q);

  a_output_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n) inbox_fetch_valid |-> inbox_syn_busy);

  // The registered needed-count test agrees with the compare it stands for
  a_walk_ready_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_wait_q |-> walk_ready == (accepted_walked >= seq_syn_needed));

  // Nothing reaches the walked buffer while it is walked
  a_walked_buffer_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      walking_q |-> !(arrive_take && arrive_parity == walk_parity_q) &&
      !(collide_q && collide_parity_q == walk_parity_q));

  // Management and init only between phases
  a_mgmt_between_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgmt_inbox_valid && inbox_mgmt_ready |-> !inbox_syn_busy);

  a_clear_between_phases :
  assert property (@(posedge clk) disable iff (!rst_n) mgmt_inbox_clear |-> !inbox_syn_busy);

endmodule

bind chw_inbox chw_inbox_checker u_chw_inbox_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .walking_q          (walking_q),
    .walk_parity_q      (walk_parity_q),
    .walk_start         (walk_start),
    .collide_q          (collide_q),
    .collide_parity_q   (collide_parity_q),
    .arrive_take        (arrive_take),
    .arrive_parity      (arrive_parity),
    .inbox_syn_busy     (inbox_syn_busy),
    .inbox_fetch_valid  (inbox_fetch_valid),
    .inbox_fetch_axon   (inbox_fetch_axon),
    .inbox_fetch_payload(inbox_fetch_payload),
    .fetch_inbox_ready  (fetch_inbox_ready),
    .mgmt_inbox_valid   (mgmt_inbox_valid),
    .inbox_mgmt_ready   (inbox_mgmt_ready),
    .mgmt_inbox_clear   (mgmt_inbox_clear),
    .walk_wait_q        (walk_wait_q),
    .walk_ready         (walk_ready),
    .accepted_walked    (accepted_q[walk_parity_q]),
    .seq_syn_needed     (seq_syn_needed)
);
