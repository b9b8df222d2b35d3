// Assertions on a barrier node: message order, release handshake and the core-enable boundary.

module chw_barrier_checker
  import chw_pkg::*;
(
    input logic              clk_mesh,
    input logic              rst_mesh_n,
    input logic              parent_node_sample,
    input logic              parent_node_release,
    input chw_release_kind_e parent_node_kind,
    input logic              own_wait_q,
    input logic              enable_q,
    input logic              running_q,
    input logic              ni_node_part_in_reset,
    input logic              node_leaf_release_valid,
    input chw_release_t      node_leaf_release,
    input logic              leaf_node_release_ready,
    input logic              leaf_node_record_valid,
    input chw_leaf_rec_t     leaf_node_record,
    input logic              tile_done,
    input logic              east_node_valid,
    input logic              east_wait_q,
    input logic              north_node_valid,
    input logic              north_wait_q
);

  // Tree messages
  a_sample_or_release :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      !(parent_node_sample && parent_node_release))
  else $error("barrier checker: sample and release in one cycle");

  a_sample_with_round_closed :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) parent_node_sample |-> !own_wait_q)
  else $error("barrier checker: sample arrived while a round is open at this node");

  a_release_kind :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      parent_node_release |-> (parent_node_kind == REL_RELEASE) || (parent_node_kind == REL_STOP))
  else $error("barrier checker: release of an unknown kind");

  a_east_in_round :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) east_node_valid |-> east_wait_q)
  else $error("barrier checker: east answer without a round");

  a_north_in_round :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) north_node_valid |-> north_wait_q)
  else $error("barrier checker: north answer without a round");

  // Core enable changes only at a release, a stop, a reset of the participant, or while no run
  // is active at the node
  a_enable_at_boundary :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) (enable_q != $past(
      enable_q
  )) |-> $past(
      parent_node_release || ni_node_part_in_reset || !running_q
  ))
  else $error("barrier checker: core enable changed inside a step");

  // Release handshake toward the leaf
  a_release_held :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      node_leaf_release_valid && !leaf_node_release_ready && !ni_node_part_in_reset |=>
          node_leaf_release_valid && $stable(
      node_leaf_release
  ))
  else $error("barrier checker: release withdrawn or changed before it was taken");

  a_release_after_taken :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      parent_node_release |-> !node_leaf_release_valid || leaf_node_release_ready ||
          ni_node_part_in_reset)
  else $error("barrier checker: a release arrived while the previous one waits for the leaf");

  // Walk of the last release handed to the leaf
  // Open from the handshake of a release until a record of its step with done set arrives. A
  // participant in reset takes no release, so its reset closes the walk.
  logic walk_open_q;
  logic [STEP_W-1:0] walk_step_q;
  logic release_handed;

  assign release_handed = node_leaf_release_valid && leaf_node_release_ready;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      walk_open_q <= 1'b0;
      walk_step_q <= '0;
    end else if (ni_node_part_in_reset) begin
      walk_open_q <= 1'b0;
    end else if (release_handed) begin
      walk_open_q <= (node_leaf_release.kind == REL_RELEASE);
      walk_step_q <= node_leaf_release.step;
    end else if (leaf_node_record_valid && leaf_node_record.done &&
                 (leaf_node_record.step == walk_step_q)) begin
      walk_open_q <= 1'b0;
    end
  end

  a_done_after_walk :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      parent_node_sample && tile_done |-> !walk_open_q || ni_node_part_in_reset)
  else $error("barrier checker: tile counted done before its core ended the walk of its release");

  a_release_after_walk :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      release_handed |-> !walk_open_q || ni_node_part_in_reset)
  else $error("barrier checker: leaf handed a release or stop before the last walk ended");

endmodule

bind chw_barrier_node chw_barrier_checker u_barrier_checker (.*);
