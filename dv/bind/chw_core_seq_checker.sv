// Assertions on the core sequencer: the leaf handshake, phase order, the management hold and the record.

module chw_core_seq_checker
  import chw_pkg::*;
#(
    parameter int unsigned STATE_W = 3,
    parameter logic [STATE_W-1:0] IDLE = '0,
    parameter logic [STATE_W-1:0] INTEGRATE = '0,
    parameter logic [STATE_W-1:0] UPDATE = '0
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic          [STATE_W-1:0] state_q,
    input logic                        leaf_core_release_valid,
    input chw_release_t                leaf_core_release,
    input logic                        core_leaf_release_ready,
    input chw_leaf_rec_t               core_leaf_record,
    input logic                        ni_core_mesh_in_reset,
    input logic                        seq_syn_start,
    input logic          [COUNT_W-1:0] seq_syn_needed,
    input logic                        seq_syn_discard,
    input logic                        syn_seq_done,
    input logic                        seq_lane_start,
    input logic                        lanes_seq_done,
    input logic                        emit_seq_done,
    input logic                        mgmt_seq_hold,
    input logic                        mgmt_seq_init,
    input logic                        seq_mgmt_active,
    input logic                        integrate_end,
    input logic                        update_end
);

  // verilog_format: off
  // Release crossing holds its offer. A mesh reset can withdraw it, which the crossing's own
  // checker allows only then, but never change it into another one.
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      leaf_core_release_valid && !core_leaf_release_ready |=>
      !leaf_core_release_valid || $stable(leaf_core_release))
  else $error("release changed before it was taken");

  c_release_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      leaf_core_release_valid && !core_leaf_release_ready);

  a_release_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_leaf_release_ready |-> (state_q == IDLE) && !ni_core_mesh_in_reset);

  // No release is taken while the mesh side is in reset
  a_no_start_in_mesh_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == IDLE) && ni_core_mesh_in_reset |=> state_q == IDLE)
  else $error("release taken while the mesh side is in reset");

  // Phases start only while management is not holding them
  a_start_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (seq_syn_start || seq_lane_start) |-> !mgmt_seq_hold)
  else $error("phase started while management holds the sequencer");

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_syn_start && seq_lane_start));

  a_update_after_integrate :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_lane_start |-> !seq_syn_discard && !ni_core_mesh_in_reset);

  a_init_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mgmt_seq_init |-> !seq_mgmt_active);

  // Unit completions arrive only in their own phase
  a_syn_done_in_integrate :
  assert property (@(posedge clk) disable iff (!rst_n) syn_seq_done |-> state_q == INTEGRATE)
  else $error("synapse engine done outside integrate");

  a_lanes_done_in_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lanes_seq_done || emit_seq_done) |-> state_q == UPDATE)
  else $error("lanes or emitter done outside update");

  // The needed count stays put while a walk waits for it, except when a mesh reset drops it
  a_needed_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_q == INTEGRATE) && !integrate_end && !ni_core_mesh_in_reset |=>
      $stable(seq_syn_needed) || ni_core_mesh_in_reset);

  // Leaf record, left done by a stop while a disabled core empties its buffer
  a_done_only_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_leaf_record.done |-> (state_q == IDLE) || seq_syn_discard)
  else $error("record shows done while a phase is pending");

  a_record_step_on_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(leaf_core_release_valid && core_leaf_release_ready) |=>
      $stable(core_leaf_record.step))
  else $error("record step changed without a release");

  a_sent_only_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(core_leaf_record.sent) && (core_leaf_record.sent != '0) |-> core_leaf_record.done);

  a_done_cleared_by_mesh_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_core_mesh_in_reset |=> !core_leaf_record.done);

  // Phases end
  c_integrate_end :
  cover property (@(posedge clk) disable iff (!rst_n) integrate_end && !seq_syn_discard);

  c_discard_end :
  cover property (@(posedge clk) disable iff (!rst_n) integrate_end && seq_syn_discard);

  c_update_end :
  cover property (@(posedge clk) disable iff (!rst_n) update_end);
  // verilog_format: on

endmodule

bind chw_core_seq chw_core_seq_checker #(
    .STATE_W  ($bits(seq_state_e)),
    .IDLE     (SEQ_IDLE),
    .INTEGRATE(SEQ_INTEGRATE),
    .UPDATE   (SEQ_UPDATE)
) u_chw_core_seq_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .state_q                (state_q),
    .leaf_core_release_valid(leaf_core_release_valid),
    .leaf_core_release      (leaf_core_release),
    .core_leaf_release_ready(core_leaf_release_ready),
    .core_leaf_record       (core_leaf_record),
    .ni_core_mesh_in_reset  (ni_core_mesh_in_reset),
    .seq_syn_start          (seq_syn_start),
    .seq_syn_needed         (seq_syn_needed),
    .seq_syn_discard        (seq_syn_discard),
    .syn_seq_done           (syn_seq_done),
    .seq_lane_start         (seq_lane_start),
    .lanes_seq_done         (lanes_seq_done),
    .emit_seq_done          (emit_seq_done),
    .mgmt_seq_hold          (mgmt_seq_hold),
    .mgmt_seq_init          (mgmt_seq_init),
    .seq_mgmt_active        (seq_mgmt_active),
    .integrate_end          (integrate_end),
    .update_end             (update_end)
);
