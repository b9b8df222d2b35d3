// Barrier leaf of one participant (a core or the host), spanning its clock and the mesh clock.
// The participant's record {step, done, sent} is published without pause across one four-phase
// crossing: a snapshot is offered, and the next is taken in the cycle after the crossing accepts.
// Releases come back from the barrier node across a second crossing, which drops a release it
// still holds when the mesh side is reset.

module chw_barrier_leaf
  import chw_pkg::*;
(
    // Participant clock domain
    input logic clk_core,
    input logic rst_core_n,

    input  chw_leaf_rec_t core_leaf_record,
    output logic          leaf_core_release_valid,
    output chw_release_t  leaf_core_release,
    input  logic          core_leaf_release_ready,

    // Mesh clock domain
    input logic clk_mesh,
    input logic rst_mesh_n,

    output logic          leaf_node_record_valid,
    output chw_leaf_rec_t leaf_node_record,
    input  logic          node_leaf_release_valid,
    input  chw_release_t  node_leaf_release,
    output logic          leaf_node_release_ready
);

  localparam int unsigned RECORD_W = $bits(chw_leaf_rec_t);
  localparam int unsigned RELEASE_W = $bits(chw_release_t);

  // Record snapshot
  logic          offer_q;
  chw_leaf_rec_t offer_record_q;
  logic          offer_ready;

  always_ff @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      offer_q <= 1'b0;
    end else if (offer_q) begin
      offer_q <= !offer_ready;
    end else begin
      offer_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_core) begin
    if (!offer_q) begin
      offer_record_q <= core_leaf_record;
    end
  end

  chw_hs_cross #(
      .WIDTH(RECORD_W)
  ) u_record (
      .src_clk  (clk_core),
      .src_rst_n(rst_core_n),
      .src_valid(offer_q),
      .src_ready(offer_ready),
      .src_data (offer_record_q),
      .dst_clk  (clk_mesh),
      .dst_rst_n(rst_mesh_n),
      .dst_valid(leaf_node_record_valid),
      .dst_ready(1'b1),
      .dst_data (leaf_node_record)
  );

  // Release
  chw_hs_cross #(
      .WIDTH(RELEASE_W),
      .FLUSH_ON_SOURCE_RESET(1'b1)
  ) u_release (
      .src_clk  (clk_mesh),
      .src_rst_n(rst_mesh_n),
      .src_valid(node_leaf_release_valid),
      .src_ready(leaf_node_release_ready),
      .src_data (node_leaf_release),
      .dst_clk  (clk_core),
      .dst_rst_n(rst_core_n),
      .dst_valid(leaf_core_release_valid),
      .dst_ready(core_leaf_release_ready),
      .dst_data (leaf_core_release)
  );

endmodule
