// Array invariants: every spike flit of a step is received before the step closes, and no flit
// of a closed step moves afterwards.

module chw_top_checker
  import chw_pkg::*;
#(
    parameter  int unsigned MESH_X = 2,
    parameter  int unsigned MESH_Y = 2,
    localparam int unsigned CORES  = MESH_X * MESH_Y
) (
    input logic                           clk_mesh,
    input logic                           rst_mesh_n,
    input logic                           root_node_release,
    input chw_release_kind_e              root_node_kind,
    input logic              [STEP_W-1:0] root_node_step,

    // Counts of the host's network interface
    input logic [COUNT_W-1:0] host_ni_expected,
    input logic [COUNT_W-1:0] host_ni_received,

    // Host link
    input logic                 host_router_valid,
    input logic      [VC_W-1:0] host_router_vc,
    input chw_flit_t            host_router_flit
);

  localparam int unsigned TOTAL_W = COUNT_W + TILE_INDEX_W + 1;

  // Counts and links of every tile
  // The tiles sit in generate blocks of the mesh this checker is bound into, so we reach them
  // by name from here.
  logic [CORES-1:0][COUNT_W-1:0] tile_expected;
  logic [CORES-1:0][COUNT_W-1:0] tile_received;
  logic [CORES-1:0] tile_late_flit;

  function automatic logic spike_of(input logic valid, input logic [VC_W-1:0] vc,
                                    input chw_flit_t flit, input logic parity);
    chw_spike_t spike;
    spike = chw_spike_t'(flit.body[$bits(chw_spike_t)-1:0]);
    return valid && (vc == VC_W'(VC_SPIKE)) && (spike.parity == parity);
  endfunction

  logic closed_valid_q;
  logic closed_parity_q;

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row_tap
    for (genvar x = 0; x < MESH_X; x++) begin : g_column_tap
      localparam int unsigned TILE = y * MESH_X + x;
      logic [PORTS:0] late;

      assign tile_expected[TILE] = g_row[y].g_column[x].u_tile.ni_node_expected;
      assign tile_received[TILE] = g_row[y].g_column[x].u_tile.ni_node_received;

      for (genvar port = 0; port < PORTS; port++) begin : g_port
        assign late[port] = spike_of(
            g_row[y].g_column[x].u_tile.router_out_valid[port],
            g_row[y].g_column[x].u_tile.router_out_vc[port],
            g_row[y].g_column[x].u_tile.router_out_flit[port],
            closed_parity_q
        );
      end
      assign late[PORTS] = spike_of(
          g_row[y].g_column[x].u_tile.ni_router_valid,
          g_row[y].g_column[x].u_tile.ni_router_vc,
          g_row[y].g_column[x].u_tile.ni_router_flit,
          closed_parity_q
      );
      assign tile_late_flit[TILE] = |late;
    end
  end

  // Sums over the array, the host included
  logic [TOTAL_W-1:0] total_expected;
  logic [TOTAL_W-1:0] total_received;

  always_comb begin
    total_expected = TOTAL_W'(host_ni_expected);
    total_received = TOTAL_W'(host_ni_received);
    for (int tile = 0; tile < CORES; tile++) begin
      total_expected = total_expected + TOTAL_W'(tile_expected[tile]);
      total_received = total_received + TOTAL_W'(tile_received[tile]);
    end
  end

  // Parity of the last closed step
  // A release of step s closes s-1, and a stop names the step it closes. The parity stays closed
  // until the root releases the next step of that parity.
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      closed_valid_q  <= 1'b0;
      closed_parity_q <= 1'b0;
    end else if (root_node_release) begin
      closed_valid_q  <= 1'b1;
      closed_parity_q <= (root_node_kind == REL_STOP) ? root_node_step[0] : !root_node_step[0];
    end
  end

  // Every expected delivery has been received when a step closes
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      root_node_release |-> (total_received == total_expected))
  else
    $error(
        "top checker: step closed with %0d flits received of %0d expected",
        total_received,
        total_expected
    );

  // No flit of a closed step moves after it closed
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      closed_valid_q |-> (tile_late_flit == '0))
  else $error("top checker: a spike flit of a closed step is on a link (tiles %b)", tile_late_flit);

  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) closed_valid_q |-> !spike_of(
      host_router_valid, host_router_vc, host_router_flit, closed_parity_q
  ))
  else $error("top checker: the host injected a spike flit of a closed step");

  // The release kind reserved for aborts is never sent
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      root_node_release |-> (root_node_kind inside {REL_RELEASE, REL_STOP}))
  else $error("top checker: the root sent release kind %0d", root_node_kind);

endmodule

bind chw_mesh chw_top_checker #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y)
) u_top_checker (
    .clk_mesh         (clk_mesh),
    .rst_mesh_n       (rst_mesh_n),
    .root_node_release(root_node_release),
    .root_node_kind   (root_node_kind),
    .root_node_step   (root_node_step),
    .host_ni_expected (host_ni_expected),
    .host_ni_received (host_ni_received),
    .host_router_valid(host_router_valid),
    .host_router_vc   (host_router_vc),
    .host_router_flit (host_router_flit)
);
