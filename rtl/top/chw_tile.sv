// One tile of the mesh: the router, the core's network interface with its tile management agent,
// the barrier node and the core with its barrier leaf. The router, the mesh side of the interface
// and the node run in the mesh clock, the core and the core side of the interface and leaf in the
// tile's own core clock. The core reset is synchronized here. The mesh reset is synchronized once
// for the array, and its release passes two more flops here, as it does at every other mesh
// consumer, so every router of the mesh leaves reset in the same cycle. Where the tile sits
// comes in on straps (its coordinates and which barrier children it has), so one netlist of the
// tile serves every place of the array.

module chw_tile
  import chw_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2,
    parameter bit LEARNING = 1'b0,
    parameter int unsigned WEST_SPIKE_CREDITS = SPIKE_FIFO_DEPTH,
    parameter int unsigned WEST_MGMT_CREDITS = MGMT_FIFO_DEPTH,
    parameter int unsigned SUM_W = BARRIER_SUM_W,
    localparam int unsigned LINKS = PORTS - 1,
    localparam int unsigned ERROR_INC_W = TILE_ERROR_W
) (
    // Mesh clock domain, with the mesh reset before its synchronizer and the release from the
    // first flop of the tile's reset stage
    input logic clk_mesh,
    input logic rst_mesh_n,
    input logic rst_mesh_stage_n,

    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    // Links toward the neighbours, index port - 1 (N, E, S, W)
    input  logic      [LINKS-1:0]           link_in_valid,
    input  logic      [LINKS-1:0][VC_W-1:0] link_in_vc,
    input  chw_flit_t [LINKS-1:0]           link_in_flit,
    output logic      [LINKS-1:0][ VCS-1:0] link_in_credit,
    output logic      [LINKS-1:0]           link_out_valid,
    output logic      [LINKS-1:0][VC_W-1:0] link_out_vc,
    output chw_flit_t [LINKS-1:0]           link_out_flit,
    input  logic      [LINKS-1:0][ VCS-1:0] link_out_credit,

    // Barrier tree, from the parent
    input logic                           parent_node_sample,
    input logic                           parent_node_release,
    input chw_release_kind_e              parent_node_kind,
    input logic              [STEP_W-1:0] parent_node_step,

    // Barrier tree, epoch length and reward from the parent
    input logic [ EPOCH_W-1:0] parent_node_epoch,
    input logic [REWARD_W-1:0] parent_node_reward,

    // Barrier tree, to the parent
    output logic             node_parent_valid,
    output logic             node_parent_done,
    output logic [SUM_W-1:0] node_parent_expected,
    output logic [SUM_W-1:0] node_parent_received,

    // Barrier tree, to the children
    output logic                           node_child_sample,
    output logic                           node_child_release,
    output chw_release_kind_e              node_child_kind,
    output logic              [STEP_W-1:0] node_child_step,

    // Barrier tree, epoch length and reward to the children
    output logic [ EPOCH_W-1:0] node_child_epoch,
    output logic [REWARD_W-1:0] node_child_reward,

    // Barrier tree, from the east and north children, each there only if its strap is set
    input logic             tree_has_east,
    input logic             east_node_valid,
    input logic             east_node_done,
    input logic [SUM_W-1:0] east_node_expected,
    input logic [SUM_W-1:0] east_node_received,
    input logic             tree_has_north,
    input logic             north_node_valid,
    input logic             north_node_done,
    input logic [SUM_W-1:0] north_node_expected,
    input logic [SUM_W-1:0] north_node_received,

    // Router drops in this mesh cycle
    output logic [ERROR_INC_W-1:0] tile_mesh_errors,

    // Core's crossings closed, as the barrier node sees them
    output logic tile_mesh_closed,

    // Core clock domain, with the core reset before its synchronizer
    input  logic clk_core,
    input  logic rst_core_n,
    output logic tile_core_in_reset
);

  // The router's credits toward the interface count its mesh-side input buffers, not the
  // crossing behind them, so both modules take the buffers' depths.
  localparam int unsigned ROUTER_COUNTERS = RCNT_COUNTERS;
  localparam int unsigned NI_SPIKE_DEPTH = NI_INPUT_SPIKE_DEPTH;
  localparam int unsigned NI_MGMT_DEPTH = NI_INPUT_MGMT_DEPTH;

  // Core reset
  logic core_rst_n;

  chw_reset_sync u_core_reset (
      .clk        (clk_core),
      .rst_n_async(rst_core_n),
      .rst_n_sync (core_rst_n)
  );

  // Mesh reset stage
  // The first flop of the tile's stage sits beside the tile in the array, and this is the second,
  // so the tile's own reset tree starts from a flop of its own. The mesh reset clears both at
  // once, so the assertion is not delayed, and they enter reset with it whatever state they
  // power up in.
  logic mesh_rst_n;

  chw_reset_stage u_mesh_reset (
      .clk        (clk_mesh),
      .rst_n      (rst_mesh_n),
      .in_release (rst_mesh_stage_n),
      .out_release(mesh_rst_n)
  );

  // Reset state for the array-reset handshake
  chw_reset_flag u_core_in_reset (
      .clk  (clk_core),
      .rst_n(core_rst_n),
      .flag (tile_core_in_reset)
  );

  // Router ports: L to the network interface, the others to the links
  logic      [PORTS-1:0]           router_in_valid;
  logic      [PORTS-1:0][VC_W-1:0] router_in_vc;
  chw_flit_t [PORTS-1:0]           router_in_flit;
  logic      [PORTS-1:0][ VCS-1:0] router_in_credit;
  logic      [PORTS-1:0]           router_out_valid;
  logic      [PORTS-1:0][VC_W-1:0] router_out_vc;
  chw_flit_t [PORTS-1:0]           router_out_flit;
  logic      [PORTS-1:0][ VCS-1:0] router_out_credit;

  logic                            ni_router_valid;
  logic      [ VC_W-1:0]           ni_router_vc;
  chw_flit_t                       ni_router_flit;
  logic      [  VCS-1:0]           ni_router_credit;

  assign router_in_valid[PORT_L]   = ni_router_valid;
  assign router_in_vc[PORT_L]      = ni_router_vc;
  assign router_in_flit[PORT_L]    = ni_router_flit;
  assign router_out_credit[PORT_L] = ni_router_credit;

  for (genvar link = 0; link < LINKS; link++) begin : g_link
    assign router_in_valid[link+1]   = link_in_valid[link];
    assign router_in_vc[link+1]      = link_in_vc[link];
    assign router_in_flit[link+1]    = link_in_flit[link];
    assign router_out_credit[link+1] = link_out_credit[link];
    assign link_in_credit[link]      = router_in_credit[link+1];
    assign link_out_valid[link]      = router_out_valid[link+1];
    assign link_out_vc[link]         = router_out_vc[link+1];
    assign link_out_flit[link]       = router_out_flit[link+1];
  end

  // Router
  logic                                               table_write_en;
  logic           [MCAST_ROW_ADDR_W-1:0]              table_write_row;
  chw_mcast_row_t                                     table_write_data;
  logic                                               table_read_en;
  logic           [MCAST_ROW_ADDR_W-1:0]              table_read_row;
  chw_mcast_row_t                                     table_read_data;
  logic           [ ROUTER_COUNTERS-1:0][COUNT_W-1:0] router_count;
  logic           [    TILE_ERROR_W-1:0]              router_drops;
  logic                                               table_read_ready;
  logic                                               table_read_valid;

  chw_router #(
      .MESH_X             (MESH_X),
      .MESH_Y             (MESH_Y),
      .LOCAL_SPIKE_CREDITS(NI_SPIKE_DEPTH),
      .LOCAL_MGMT_CREDITS (NI_MGMT_DEPTH),
      .WEST_SPIKE_CREDITS (WEST_SPIKE_CREDITS),
      .WEST_MGMT_CREDITS  (WEST_MGMT_CREDITS)
  ) u_router (
      .clk               (clk_mesh),
      .rst_n             (mesh_rst_n),
      .my_x              (tile_x),
      .my_y              (tile_y),
      .in_valid          (router_in_valid),
      .in_vc             (router_in_vc),
      .in_flit           (router_in_flit),
      .in_credit         (router_in_credit),
      .out_valid         (router_out_valid),
      .out_vc            (router_out_vc),
      .out_flit          (router_out_flit),
      .out_credit        (router_out_credit),
      .table_write_en    (table_write_en),
      .table_write_row   (table_write_row),
      .table_write_data  (table_write_data),
      .table_read_en     (table_read_en),
      .table_read_row    (table_read_row),
      .table_read_ready  (table_read_ready),
      .table_read_valid  (table_read_valid),
      .table_read_data   (table_read_data),
      .router_count      (router_count),
      .router_drops      (router_drops)
  );

  // Drop count of this cycle
  // The router's drops are registered twice, so a drop leaves the tile one cycle after the
  // router's counters have taken it.
  logic [ERROR_INC_W-1:0] router_drops_q;

  always_ff @(posedge clk_mesh or negedge mesh_rst_n) begin
    if (!mesh_rst_n) begin
      router_drops_q   <= '0;
      tile_mesh_errors <= '0;
    end else begin
      router_drops_q   <= router_drops;
      tile_mesh_errors <= router_drops_q;
    end
  end

  // Network interface and tile management agent
  logic                         node_ni_parity;
  logic                         node_ni_clear;
  logic                         node_ni_enable;
  logic           [ STEP_W-1:0] node_ni_step;
  logic                         node_ni_running;
  logic           [COUNT_W-1:0] ni_node_expected;
  logic           [COUNT_W-1:0] ni_node_drained;
  logic           [COUNT_W-1:0] ni_node_received;
  logic           [COUNT_W-1:0] ni_node_delivered;
  logic                         ni_node_drain_pending;
  logic                         ni_node_part_in_reset;
  logic                         ni_node_enable;

  logic                         ni_core_spike_valid;
  chw_spike_t                   ni_core_spike;
  logic                         core_ni_spike_ready;
  logic                         core_ni_spike_valid;
  chw_out_spike_t               core_ni_spike;
  logic                         ni_core_spike_ready;
  logic                         ni_core_req_valid;
  chw_mgmt_req_t                ni_core_req;
  logic                         core_ni_req_ready;
  logic                         core_ni_rsp_valid;
  chw_mgmt_rsp_t                core_ni_rsp;
  logic                         ni_core_rsp_ready;
  logic                         ni_core_mesh_in_reset;
  logic                         ni_host_draining;
  logic                         ni_host_req_ready;
  logic                         ni_host_rsp_valid;
  chw_mgmt_rsp_t                ni_host_rsp;

  chw_ni #(
      .HOST_ROLE         (1'b0),
      .ROUTER_SPIKE_DEPTH(SPIKE_FIFO_DEPTH),
      .ROUTER_MGMT_DEPTH (MGMT_FIFO_DEPTH),
      .INPUT_SPIKE_DEPTH (NI_SPIKE_DEPTH),
      .INPUT_MGMT_DEPTH  (NI_MGMT_DEPTH),
      .ROUTER_COUNTERS   (ROUTER_COUNTERS)
  ) u_ni (
      .clk_mesh             (clk_mesh),
      .rst_mesh_n           (mesh_rst_n),
      .tile_x               (tile_x),
      .tile_y               (tile_y),
      .router_ni_valid      (router_out_valid[PORT_L]),
      .router_ni_vc         (router_out_vc[PORT_L]),
      .router_ni_flit       (router_out_flit[PORT_L]),
      .ni_router_credit     (ni_router_credit),
      .ni_router_valid      (ni_router_valid),
      .ni_router_vc         (ni_router_vc),
      .ni_router_flit       (ni_router_flit),
      .router_ni_credit     (router_in_credit[PORT_L]),
      .node_ni_parity       (node_ni_parity),
      .node_ni_clear        (node_ni_clear),
      .node_ni_enable       (node_ni_enable),
      .node_ni_step         (node_ni_step),
      .node_ni_running      (node_ni_running),
      .ni_node_expected     (ni_node_expected),
      .ni_node_drained      (ni_node_drained),
      .ni_node_received     (ni_node_received),
      .ni_node_delivered    (ni_node_delivered),
      .ni_node_drain_pending(ni_node_drain_pending),
      .ni_node_part_in_reset(ni_node_part_in_reset),
      .ni_node_enable       (ni_node_enable),
      .table_write_en       (table_write_en),
      .table_write_row      (table_write_row),
      .table_write_data     (table_write_data),
      .table_read_en        (table_read_en),
      .table_read_row       (table_read_row),
      .table_read_ready     (table_read_ready),
      .table_read_valid     (table_read_valid),
      .table_read_data      (table_read_data),
      .router_mgmt_count    (router_count),
      .clk_core             (clk_core),
      .rst_core_n           (core_rst_n),
      .ni_core_spike_valid  (ni_core_spike_valid),
      .ni_core_spike        (ni_core_spike),
      .core_ni_spike_ready  (core_ni_spike_ready),
      .core_ni_spike_valid  (core_ni_spike_valid),
      .core_ni_spike        (core_ni_spike),
      .ni_core_spike_ready  (ni_core_spike_ready),
      .ni_core_req_valid    (ni_core_req_valid),
      .ni_core_req          (ni_core_req),
      .core_ni_req_ready    (core_ni_req_ready),
      .core_ni_rsp_valid    (core_ni_rsp_valid),
      .core_ni_rsp          (core_ni_rsp),
      .ni_core_rsp_ready    (ni_core_rsp_ready),
      .host_ni_req_valid    (1'b0),
      .host_ni_req_dest     ('0),
      .host_ni_req          ('0),
      .ni_host_req_ready    (ni_host_req_ready),
      .ni_host_rsp_valid    (ni_host_rsp_valid),
      .ni_host_rsp          (ni_host_rsp),
      .host_ni_rsp_ready    (1'b0),
      .ni_core_mesh_in_reset(ni_core_mesh_in_reset),
      .ni_host_draining     (ni_host_draining)
  );

  // Host ports of the interface are unused in the core role
  logic unused_tile;
  assign unused_tile = ^{ni_host_req_ready, ni_host_rsp_valid, ni_host_rsp, ni_host_draining};

  // Crossings closed, for the run start
  // The flag leaves the tile from a flop, and it reads closed while the mesh is in reset.
  always_ff @(posedge clk_mesh or negedge mesh_rst_n) begin
    if (!mesh_rst_n) begin
      tile_mesh_closed <= 1'b1;
    end else begin
      tile_mesh_closed <= ni_node_part_in_reset;
    end
  end

  // Barrier node
  logic          leaf_node_record_valid;
  chw_leaf_rec_t leaf_node_record;
  logic          node_leaf_release_valid;
  chw_release_t  node_leaf_release;
  logic          leaf_node_release_ready;

  chw_barrier_node #(
      .HAS_EAST (1'b1),
      .HAS_NORTH(1'b1),
      .SUM_W    (SUM_W)
  ) u_node (
      .clk_mesh               (clk_mesh),
      .rst_mesh_n             (mesh_rst_n),
      .parent_node_sample     (parent_node_sample),
      .parent_node_release    (parent_node_release),
      .parent_node_kind       (parent_node_kind),
      .parent_node_step       (parent_node_step),
      .parent_node_epoch      (parent_node_epoch),
      .parent_node_reward     (parent_node_reward),
      .node_parent_valid      (node_parent_valid),
      .node_parent_done       (node_parent_done),
      .node_parent_expected   (node_parent_expected),
      .node_parent_received   (node_parent_received),
      .node_child_sample      (node_child_sample),
      .node_child_release     (node_child_release),
      .node_child_kind        (node_child_kind),
      .node_child_step        (node_child_step),
      .east_node_present      (tree_has_east),
      .node_child_epoch       (node_child_epoch),
      .node_child_reward      (node_child_reward),
      .east_node_valid        (east_node_valid),
      .east_node_done         (east_node_done),
      .east_node_expected     (east_node_expected),
      .east_node_received     (east_node_received),
      .north_node_present     (tree_has_north),
      .north_node_valid       (north_node_valid),
      .north_node_done        (north_node_done),
      .north_node_expected    (north_node_expected),
      .north_node_received    (north_node_received),
      .ni_node_expected       (ni_node_expected),
      .ni_node_drained        (ni_node_drained),
      .ni_node_received       (ni_node_received),
      .ni_node_delivered      (ni_node_delivered),
      .ni_node_drain_pending  (ni_node_drain_pending),
      .ni_node_part_in_reset  (ni_node_part_in_reset),
      .ni_node_enable         (ni_node_enable),
      .node_ni_parity         (node_ni_parity),
      .node_ni_clear          (node_ni_clear),
      .node_ni_enable         (node_ni_enable),
      .node_ni_step           (node_ni_step),
      .node_ni_running        (node_ni_running),
      .leaf_node_record_valid (leaf_node_record_valid),
      .leaf_node_record       (leaf_node_record),
      .node_leaf_release_valid(node_leaf_release_valid),
      .node_leaf_release      (node_leaf_release),
      .leaf_node_release_ready(leaf_node_release_ready)
  );

  // Barrier leaf
  chw_leaf_rec_t core_leaf_record;
  logic          leaf_core_release_valid;
  chw_release_t  leaf_core_release;
  logic          core_leaf_release_ready;

  chw_barrier_leaf u_leaf (
      .clk_core               (clk_core),
      .rst_core_n             (core_rst_n),
      .core_leaf_record       (core_leaf_record),
      .leaf_core_release_valid(leaf_core_release_valid),
      .leaf_core_release      (leaf_core_release),
      .core_leaf_release_ready(core_leaf_release_ready),
      .clk_mesh               (clk_mesh),
      .rst_mesh_n             (mesh_rst_n),
      .leaf_node_record_valid (leaf_node_record_valid),
      .leaf_node_record       (leaf_node_record),
      .node_leaf_release_valid(node_leaf_release_valid),
      .node_leaf_release      (node_leaf_release),
      .leaf_node_release_ready(leaf_node_release_ready)
  );

  // Core
  chw_core #(
      .LEARNING(LEARNING)
  ) u_core (
      .clk                    (clk_core),
      .rst_n                  (core_rst_n),
      .ni_core_spike_valid    (ni_core_spike_valid),
      .ni_core_spike          (ni_core_spike),
      .core_ni_spike_ready    (core_ni_spike_ready),
      .core_ni_spike_valid    (core_ni_spike_valid),
      .core_ni_spike          (core_ni_spike),
      .ni_core_spike_ready    (ni_core_spike_ready),
      .ni_core_req_valid      (ni_core_req_valid),
      .ni_core_req            (ni_core_req),
      .core_ni_req_ready      (core_ni_req_ready),
      .core_ni_rsp_valid      (core_ni_rsp_valid),
      .core_ni_rsp            (core_ni_rsp),
      .ni_core_rsp_ready      (ni_core_rsp_ready),
      .ni_core_mesh_in_reset  (ni_core_mesh_in_reset),
      .core_leaf_record       (core_leaf_record),
      .leaf_core_release_valid(leaf_core_release_valid),
      .leaf_core_release      (leaf_core_release),
      .core_leaf_release_ready(core_leaf_release_ready)
  );

endmodule
