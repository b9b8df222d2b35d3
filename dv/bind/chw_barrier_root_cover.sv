// Barrier cover points from the root's ports: rounds whose sums differ, and sums that change

module chw_barrier_root_cover
  import chw_pkg::*;
#(
    parameter int unsigned SUM_W = 8
) (
    input logic             clk_mesh,
    input logic             rst_mesh_n,
    input logic             root_node_sample,
    input logic             root_node_release,
    input logic             tile_root_valid,
    input logic [SUM_W-1:0] tile_root_expected,
    input logic [SUM_W-1:0] tile_root_received,
    input logic             host_root_valid,
    input logic [SUM_W-1:0] host_root_expected,
    input logic [SUM_W-1:0] host_root_received
);

  // Answers of the round in progress
  logic tile_answered_q;
  logic host_answered_q;
  logic [SUM_W:0] expected_q;
  logic [SUM_W:0] received_q;

  // Totals of the last complete round of the step
  logic last_valid_q;
  logic [SUM_W:0] last_expected_q;
  logic [SUM_W:0] last_received_q;

  logic tile_answered;
  logic host_answered;
  logic [SUM_W:0] expected;
  logic [SUM_W:0] received;
  logic round_complete;

  assign tile_answered = tile_answered_q || tile_root_valid;
  assign host_answered = host_answered_q || host_root_valid;
  // An answer holds the partial sums of the four bytes of the counts
  localparam int unsigned PART_W = SUM_W / BARRIER_SUM_PARTS;
  localparam int unsigned CHUNK_W = COUNT_W / BARRIER_SUM_PARTS;

  function automatic logic [SUM_W:0] total(input logic [SUM_W-1:0] answer);
    logic [SUM_W:0] value;
    value = '0;
    for (int k = 0; k < BARRIER_SUM_PARTS; k++) begin
      value = value + ((SUM_W + 1)'(answer[k*PART_W+:PART_W]) << (k * CHUNK_W));
    end
    return value;
  endfunction

  assign expected = expected_q + (tile_root_valid ? total(
      tile_root_expected
  ) : '0) + (host_root_valid ? total(
      host_root_expected
  ) : '0);
  assign received = received_q + (tile_root_valid ? total(
      tile_root_received
  ) : '0) + (host_root_valid ? total(
      host_root_received
  ) : '0);
  assign round_complete = tile_answered && host_answered && (tile_root_valid || host_root_valid);

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      tile_answered_q <= 1'b0;
      host_answered_q <= 1'b0;
      expected_q <= '0;
      received_q <= '0;
      last_valid_q <= 1'b0;
      last_expected_q <= '0;
      last_received_q <= '0;
    end else begin
      if (root_node_sample || round_complete) begin
        tile_answered_q <= 1'b0;
        host_answered_q <= 1'b0;
        expected_q <= '0;
        received_q <= '0;
      end else begin
        tile_answered_q <= tile_answered;
        host_answered_q <= host_answered;
        expected_q <= expected;
        received_q <= received;
      end
      if (root_node_release) begin
        last_valid_q <= 1'b0;
      end else if (round_complete) begin
        last_valid_q <= 1'b1;
        last_expected_q <= expected;
        last_received_q <= received;
      end
    end
  end

  barrier_round_unequal_sums :
  cover property (@(posedge clk_mesh) disable iff (!rst_mesh_n) round_complete && expected != received);

  barrier_round_changed_sums :
  cover property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      round_complete && last_valid_q && (expected != last_expected_q || received != last_received_q));

endmodule

bind chw_barrier_root chw_barrier_root_cover #(
    .SUM_W(SUM_W)
) u_root_cover (
    .clk_mesh          (clk_mesh),
    .rst_mesh_n        (rst_mesh_n),
    .root_node_sample  (root_node_sample),
    .root_node_release (root_node_release),
    .tile_root_valid   (tile_root_valid),
    .tile_root_expected(tile_root_expected),
    .tile_root_received(tile_root_received),
    .host_root_valid   (host_root_valid),
    .host_root_expected(host_root_expected),
    .host_root_received(host_root_received)
);
