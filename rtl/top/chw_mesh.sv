// The MESH_X by MESH_Y array of tiles with its links and barrier tree, the barrier root at (0,0)
// and the host's attachment on the west port of router (0,0): the host network interface, the
// host's barrier node and its leaf. Tile i = y * MESH_X + x is clocked by clk_core[i]. The tree
// runs west along each row to column 0 and then south to the root.

module chw_mesh
  import chw_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2,
    parameter bit LEARNING = 1'b0,
    localparam int unsigned CORES = MESH_X * MESH_Y,
    localparam int unsigned ERROR_INC_W = array_error_w(CORES)
) (
    // Mesh clock domain, with the mesh reset before its synchronizer and the synchronizer's
    // release
    input logic clk_mesh,
    input logic rst_mesh_n,
    input logic rst_mesh_sync_n,

    // Core clock domains, resets before their synchronizers
    input  logic [CORES-1:0] clk_core,
    input  logic [CORES-1:0] rst_core_n,
    output logic [CORES-1:0] mesh_core_in_reset,

    // Core reset pins alone, without the array reset (asynchronous)
    input logic [CORES-1:0] core_reset_pin_n,

    // Host clock domain, reset already synchronized
    input logic clk_host,
    input logic rst_host_n,

    // Host network interface, host side
    input  logic           host_ni_spike_valid,
    input  chw_out_spike_t host_ni_spike,
    output logic           ni_host_spike_ready,
    output logic           ni_host_spike_valid,
    output chw_spike_t     ni_host_spike,
    input  logic           host_ni_spike_ready,
    input  logic           host_ni_req_valid,
    input  chw_dest_t      host_ni_req_dest,
    input  chw_mgmt_req_t  host_ni_req,
    output logic           ni_host_req_ready,
    output logic           ni_host_rsp_valid,
    output chw_mgmt_rsp_t  ni_host_rsp,
    input  logic           host_ni_rsp_ready,
    output logic           mesh_host_draining,

    // Host barrier leaf, host side
    input  chw_leaf_rec_t host_leaf_record,
    output logic          leaf_host_release_valid,
    output chw_release_t  leaf_host_release,
    input  logic          host_leaf_release_ready,

    // Barrier root run control, mesh clock
    input  logic                          host_root_cmd_valid,
    input  logic [   ROOT_CMD_KIND_W-1:0] host_root_cmd_kind,
    input  logic [            STEP_W-1:0] host_root_cmd_value,
    output logic                          root_host_cmd_ready,
    output logic                          root_host_status_valid,
    output logic                          root_host_status_running,
    output logic [            STEP_W-1:0] root_host_status_step,
    output logic [            STEP_W-1:0] root_host_status_steps_left,
    output logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_runs,
    output logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_timeouts,
    output logic                          root_host_status_answer,
    input  logic                          host_root_status_ready,
    input  logic                          host_root_status_request,
    output logic                          root_host_timeout,

    // Router drops across the array in one mesh cycle
    output logic [ERROR_INC_W-1:0] mesh_host_errors,

    // Some participant's crossings still reopening after a reset
    output logic mesh_host_reopening
);

  localparam int unsigned LINKS = PORTS - 1;
  localparam int unsigned LINK_N = int'(PORT_N) - 1;
  localparam int unsigned LINK_E = int'(PORT_E) - 1;
  localparam int unsigned LINK_S = int'(PORT_S) - 1;
  localparam int unsigned LINK_W = int'(PORT_W) - 1;
  localparam int unsigned SUM_W = BARRIER_SUM_W;
  localparam int unsigned HOST_SPIKE_DEPTH = NI_INPUT_SPIKE_DEPTH;
  localparam int unsigned HOST_MGMT_DEPTH = NI_INPUT_MGMT_DEPTH;

  // One tile netlist serves every place, so every tile takes the host's buffer depths as its west
  // credits, and they must equal the depths of a router input that a west link faces elsewhere.
  if (HOST_SPIKE_DEPTH != SPIKE_FIFO_DEPTH || HOST_MGMT_DEPTH != MGMT_FIFO_DEPTH)
  begin : g_west_depth_check
    $error("chw_mesh: the host's input buffers must be as deep as a router's input FIFOs");
  end

  // Mesh reset stages
  // Each tile stages the release in two flops of its own, so the root, the host's network
  // interface, node and leaf and the drop sums take it through two stages as well, to leave reset
  // with them. A tile's first flop is here, one for each tile, because the synchronizer's output
  // cannot reach every tile of the array and pass a tile's own input logic in one cycle. Each
  // such flop gets a full cycle from the synchronizer and then drives only its own tile.
  logic mesh_rst_n;
  logic [CORES-1:0] tile_stage_rst_n;

  chw_sync2 u_mesh_reset (
      .clk     (clk_mesh),
      .rst_n   (rst_mesh_n),
      .in_async(rst_mesh_sync_n),
      .out_sync(mesh_rst_n)
  );

  for (genvar tile = 0; tile < CORES; tile++) begin : g_tile_reset
    chw_reset_stage u_stage (
        .clk        (clk_mesh),
        .rst_n      (rst_mesh_n),
        .in_release (rst_mesh_sync_n),
        .out_release(tile_stage_rst_n[tile])
    );
  end

  // Links, index port - 1
  logic              [ CORES-1:0][       LINKS-1:0]           link_in_valid;
  logic              [ CORES-1:0][       LINKS-1:0][VC_W-1:0] link_in_vc;
  chw_flit_t         [ CORES-1:0][       LINKS-1:0]           link_in_flit;
  logic              [ CORES-1:0][       LINKS-1:0][ VCS-1:0] link_in_credit;
  logic              [ CORES-1:0][       LINKS-1:0]           link_out_valid;
  logic              [ CORES-1:0][       LINKS-1:0][VC_W-1:0] link_out_vc;
  chw_flit_t         [ CORES-1:0][       LINKS-1:0]           link_out_flit;
  logic              [ CORES-1:0][       LINKS-1:0][ VCS-1:0] link_out_credit;

  // Host link on the west port of router (0,0)
  logic                                                       host_router_valid;
  logic              [  VC_W-1:0]                             host_router_vc;
  chw_flit_t                                                  host_router_flit;
  logic              [   VCS-1:0]                             host_router_credit;

  // Barrier tree
  logic              [ CORES-1:0]                             down_sample;
  logic              [ CORES-1:0]                             down_release;
  chw_release_kind_e [ CORES-1:0]                             down_kind;
  logic              [ CORES-1:0][      STEP_W-1:0]           down_step;
  logic              [ CORES-1:0]                             child_sample;
  logic              [ CORES-1:0]                             child_release;
  chw_release_kind_e [ CORES-1:0]                             child_kind;
  logic              [ CORES-1:0][      STEP_W-1:0]           child_step;
  logic              [ CORES-1:0]                             up_valid;
  logic              [ CORES-1:0]                             up_done;
  logic              [ CORES-1:0][       SUM_W-1:0]           up_expected;
  logic              [ CORES-1:0][       SUM_W-1:0]           up_received;

  logic                                                       root_node_sample;
  logic                                                       root_node_release;
  chw_release_kind_e                                          root_node_kind;
  logic              [STEP_W-1:0]                             root_node_step;

  logic              [ CORES-1:0][TILE_ERROR_W-1:0]           tile_errors;
  logic              [ CORES-1:0]                             tile_closed;

  // Epoch length and reward down the tree, entry 0 from the root
  logic              [ CORES-1:0][     EPOCH_W-1:0]           down_epoch;
  logic              [ CORES-1:0][    REWARD_W-1:0]           down_reward;
  logic              [ CORES-1:0][     EPOCH_W-1:0]           child_epoch;
  logic              [ CORES-1:0][    REWARD_W-1:0]           child_reward;

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row
    for (genvar x = 0; x < MESH_X; x++) begin : g_column
      localparam int unsigned TILE = y * MESH_X + x;
      localparam bit HAS_N = (y + 1 < MESH_Y);
      localparam bit HAS_E = (x + 1 < MESH_X);
      localparam bit HAS_S = (y > 0);
      localparam bit HAS_W = (x > 0);
      localparam int unsigned NORTH = HAS_N ? TILE + MESH_X : TILE;
      localparam int unsigned EAST = HAS_E ? TILE + 1 : TILE;
      localparam int unsigned SOUTH = HAS_S ? TILE - MESH_X : TILE;
      localparam int unsigned WEST = HAS_W ? TILE - 1 : TILE;
      localparam bit TREE_EAST = HAS_E;
      localparam bit TREE_NORTH = (x == 0) && HAS_N;

      // Links to the neighbours, the host on the west of tile (0,0) and nothing at the edges
      for (genvar link = 0; link < LINKS; link++) begin : g_link
        localparam bit PRESENT = (link == LINK_N) ? HAS_N : (link == LINK_E) ? HAS_E
            : (link == LINK_S) ? HAS_S : HAS_W;
        localparam int unsigned NEIGHBOUR = (link == LINK_N) ? NORTH : (link == LINK_E) ? EAST
            : (link == LINK_S) ? SOUTH : WEST;
        localparam int unsigned FACING = (link == LINK_N) ? LINK_S : (link == LINK_E) ? LINK_W
            : (link == LINK_S) ? LINK_N : LINK_E;

        if (PRESENT) begin : g_neighbour
          assign link_in_valid[TILE][link]   = link_out_valid[NEIGHBOUR][FACING];
          assign link_in_vc[TILE][link]      = link_out_vc[NEIGHBOUR][FACING];
          assign link_in_flit[TILE][link]    = link_out_flit[NEIGHBOUR][FACING];
          assign link_out_credit[TILE][link] = link_in_credit[NEIGHBOUR][FACING];
        end else if ((link == LINK_W) && (TILE == 0)) begin : g_host
          assign link_in_valid[TILE][link]   = host_router_valid;
          assign link_in_vc[TILE][link]      = host_router_vc;
          assign link_in_flit[TILE][link]    = host_router_flit;
          assign link_out_credit[TILE][link] = host_router_credit;
        end else begin : g_edge
          assign link_in_valid[TILE][link]   = 1'b0;
          assign link_in_vc[TILE][link]      = '0;
          assign link_in_flit[TILE][link]    = '0;
          assign link_out_credit[TILE][link] = '0;
        end
      end

      // Parent in the barrier tree
      if (TILE == 0) begin : g_from_root
        assign down_sample[TILE]  = root_node_sample;
        assign down_release[TILE] = root_node_release;
        assign down_kind[TILE]    = root_node_kind;
        assign down_step[TILE]    = root_node_step;
      end else if (x > 0) begin : g_from_west
        assign down_sample[TILE]  = child_sample[TILE-1];
        assign down_release[TILE] = child_release[TILE-1];
        assign down_kind[TILE]    = child_kind[TILE-1];
        assign down_step[TILE]    = child_step[TILE-1];
        assign down_epoch[TILE]   = child_epoch[TILE-1];
        assign down_reward[TILE]  = child_reward[TILE-1];
      end else begin : g_from_south
        assign down_sample[TILE]  = child_sample[TILE-MESH_X];
        assign down_release[TILE] = child_release[TILE-MESH_X];
        assign down_kind[TILE]    = child_kind[TILE-MESH_X];
        assign down_step[TILE]    = child_step[TILE-MESH_X];
        assign down_epoch[TILE]   = child_epoch[TILE-MESH_X];
        assign down_reward[TILE]  = child_reward[TILE-MESH_X];
      end

      chw_tile #(
          .MESH_X            (MESH_X),
          .MESH_Y            (MESH_Y),
          .LEARNING          (LEARNING),
          .WEST_SPIKE_CREDITS(HOST_SPIKE_DEPTH),
          .WEST_MGMT_CREDITS (HOST_MGMT_DEPTH),
          .SUM_W             (SUM_W)
      ) u_tile (
          .clk_mesh            (clk_mesh),
          .rst_mesh_n          (rst_mesh_n),
          .rst_mesh_stage_n    (tile_stage_rst_n[TILE]),
          .tile_x              (COORD_W'(x)),
          .tile_y              (COORD_W'(y)),
          .link_in_valid       (link_in_valid[TILE]),
          .link_in_vc          (link_in_vc[TILE]),
          .link_in_flit        (link_in_flit[TILE]),
          .link_in_credit      (link_in_credit[TILE]),
          .link_out_valid      (link_out_valid[TILE]),
          .link_out_vc         (link_out_vc[TILE]),
          .link_out_flit       (link_out_flit[TILE]),
          .link_out_credit     (link_out_credit[TILE]),
          .parent_node_sample  (down_sample[TILE]),
          .parent_node_release (down_release[TILE]),
          .parent_node_kind    (down_kind[TILE]),
          .parent_node_step    (down_step[TILE]),
          .parent_node_epoch   (down_epoch[TILE]),
          .parent_node_reward  (down_reward[TILE]),
          .node_parent_valid   (up_valid[TILE]),
          .node_parent_done    (up_done[TILE]),
          .node_parent_expected(up_expected[TILE]),
          .node_parent_received(up_received[TILE]),
          .node_child_sample   (child_sample[TILE]),
          .node_child_release  (child_release[TILE]),
          .node_child_kind     (child_kind[TILE]),
          .node_child_step     (child_step[TILE]),
          .tree_has_east       (TREE_EAST),
          .node_child_epoch    (child_epoch[TILE]),
          .node_child_reward   (child_reward[TILE]),
          .east_node_valid     (TREE_EAST ? up_valid[EAST] : 1'b0),
          .east_node_done      (TREE_EAST ? up_done[EAST] : 1'b0),
          .east_node_expected  (TREE_EAST ? up_expected[EAST] : '0),
          .east_node_received  (TREE_EAST ? up_received[EAST] : '0),
          .tree_has_north      (TREE_NORTH),
          .north_node_valid    (TREE_NORTH ? up_valid[NORTH] : 1'b0),
          .north_node_done     (TREE_NORTH ? up_done[NORTH] : 1'b0),
          .north_node_expected (TREE_NORTH ? up_expected[NORTH] : '0),
          .north_node_received (TREE_NORTH ? up_received[NORTH] : '0),
          .tile_mesh_errors    (tile_errors[TILE]),
          .tile_mesh_closed    (tile_closed[TILE]),
          .clk_core            (clk_core[TILE]),
          .rst_core_n          (rst_core_n[TILE]),
          .tile_core_in_reset  (mesh_core_in_reset[TILE])
      );
    end
  end

  // Host network interface on the west port of router (0,0)
  logic                                  host_node_parity;
  logic                                  host_node_clear;
  logic                                  host_node_enable;
  logic           [          STEP_W-1:0] host_node_step;
  logic                                  host_node_running;
  logic           [         COUNT_W-1:0] host_ni_expected;
  logic           [         COUNT_W-1:0] host_ni_drained;
  logic           [         COUNT_W-1:0] host_ni_received;
  logic           [         COUNT_W-1:0] host_ni_delivered;
  logic                                  host_ni_drain_pending;
  logic                                  host_ni_part_in_reset;
  logic                                  host_ni_enable;
  logic                                  host_table_write_en;
  logic           [MCAST_ROW_ADDR_W-1:0] host_table_write_row;
  chw_mcast_row_t                        host_table_write_data;
  logic                                  host_table_read_en;
  logic           [MCAST_ROW_ADDR_W-1:0] host_table_read_row;
  logic                                  host_ni_core_req_valid;
  chw_mgmt_req_t                         host_ni_core_req;
  logic                                  host_ni_core_rsp_ready;
  logic                                  host_ni_mesh_in_reset;

  chw_ni #(
      .HOST_ROLE         (1'b1),
      .ROUTER_SPIKE_DEPTH(SPIKE_FIFO_DEPTH),
      .ROUTER_MGMT_DEPTH (MGMT_FIFO_DEPTH),
      .INPUT_SPIKE_DEPTH (HOST_SPIKE_DEPTH),
      .INPUT_MGMT_DEPTH  (HOST_MGMT_DEPTH)
  ) u_host_ni (
      .clk_mesh             (clk_mesh),
      .rst_mesh_n           (mesh_rst_n),
      .tile_x               ('0),
      .tile_y               ('0),
      .router_ni_valid      (link_out_valid[0][LINK_W]),
      .router_ni_vc         (link_out_vc[0][LINK_W]),
      .router_ni_flit       (link_out_flit[0][LINK_W]),
      .ni_router_credit     (host_router_credit),
      .ni_router_valid      (host_router_valid),
      .ni_router_vc         (host_router_vc),
      .ni_router_flit       (host_router_flit),
      .router_ni_credit     (link_in_credit[0][LINK_W]),
      .node_ni_parity       (host_node_parity),
      .node_ni_clear        (host_node_clear),
      .node_ni_enable       (host_node_enable),
      .node_ni_step         (host_node_step),
      .node_ni_running      (host_node_running),
      .ni_node_expected     (host_ni_expected),
      .ni_node_drained      (host_ni_drained),
      .ni_node_received     (host_ni_received),
      .ni_node_delivered    (host_ni_delivered),
      .ni_node_drain_pending(host_ni_drain_pending),
      .ni_node_part_in_reset(host_ni_part_in_reset),
      .ni_node_enable       (host_ni_enable),
      .table_write_en       (host_table_write_en),
      .table_write_row      (host_table_write_row),
      .table_write_data     (host_table_write_data),
      .table_read_en        (host_table_read_en),
      .table_read_row       (host_table_read_row),
      .table_read_ready     (1'b0),
      .table_read_valid     (1'b0),
      .table_read_data      ('0),
      .router_mgmt_count    ('0),
      .clk_core             (clk_host),
      .rst_core_n           (rst_host_n),
      .ni_core_spike_valid  (ni_host_spike_valid),
      .ni_core_spike        (ni_host_spike),
      .core_ni_spike_ready  (host_ni_spike_ready),
      .core_ni_spike_valid  (host_ni_spike_valid),
      .core_ni_spike        (host_ni_spike),
      .ni_core_spike_ready  (ni_host_spike_ready),
      .ni_core_req_valid    (host_ni_core_req_valid),
      .ni_core_req          (host_ni_core_req),
      .core_ni_req_ready    (1'b0),
      .core_ni_rsp_valid    (1'b0),
      .core_ni_rsp          ('0),
      .ni_core_rsp_ready    (host_ni_core_rsp_ready),
      .host_ni_req_valid    (host_ni_req_valid),
      .host_ni_req_dest     (host_ni_req_dest),
      .host_ni_req          (host_ni_req),
      .ni_host_req_ready    (ni_host_req_ready),
      .ni_host_rsp_valid    (ni_host_rsp_valid),
      .ni_host_rsp          (ni_host_rsp),
      .host_ni_rsp_ready    (host_ni_rsp_ready),
      .ni_core_mesh_in_reset(host_ni_mesh_in_reset),
      .ni_host_draining     (mesh_host_draining)
  );

  // The host's node has no children to pass the epoch length and reward to
  logic [ EPOCH_W-1:0] host_child_epoch;
  logic [REWARD_W-1:0] host_child_reward;

  // The host role has no table, no requests toward a core and no core responses
  logic                unused_host_ni;
  assign unused_host_ni = ^{host_table_write_en, host_table_write_row, host_table_write_data,
                            host_table_read_en, host_table_read_row, host_ni_core_req_valid,
                            host_ni_core_req, host_ni_core_rsp_ready, host_ni_mesh_in_reset,
                            host_node_step};

  // Host barrier node and leaf
  logic                           host_root_valid;
  logic                           host_root_done;
  logic              [ SUM_W-1:0] host_root_expected;
  logic              [ SUM_W-1:0] host_root_received;
  logic                           host_child_sample;
  logic                           host_child_release;
  chw_release_kind_e              host_child_kind;
  logic              [STEP_W-1:0] host_child_step;
  logic                           host_record_valid;
  chw_leaf_rec_t                  host_record;
  logic                           host_release_valid;
  chw_release_t                   host_release;
  logic                           host_release_ready;

  chw_barrier_node #(
      .HAS_EAST (1'b0),
      .HAS_NORTH(1'b0),
      .SUM_W    (SUM_W)
  ) u_host_node (
      .clk_mesh               (clk_mesh),
      .rst_mesh_n             (mesh_rst_n),
      .parent_node_sample     (root_node_sample),
      .parent_node_release    (root_node_release),
      .parent_node_kind       (root_node_kind),
      .parent_node_step       (root_node_step),
      .parent_node_epoch      (down_epoch[0]),
      .parent_node_reward     (down_reward[0]),
      .node_parent_valid      (host_root_valid),
      .node_parent_done       (host_root_done),
      .node_parent_expected   (host_root_expected),
      .node_parent_received   (host_root_received),
      .node_child_sample      (host_child_sample),
      .node_child_release     (host_child_release),
      .node_child_kind        (host_child_kind),
      .node_child_step        (host_child_step),
      .east_node_present      (1'b0),
      .node_child_epoch       (host_child_epoch),
      .node_child_reward      (host_child_reward),
      .east_node_valid        (1'b0),
      .east_node_done         (1'b0),
      .east_node_expected     ('0),
      .east_node_received     ('0),
      .north_node_present     (1'b0),
      .north_node_valid       (1'b0),
      .north_node_done        (1'b0),
      .north_node_expected    ('0),
      .north_node_received    ('0),
      .ni_node_expected       (host_ni_expected),
      .ni_node_drained        (host_ni_drained),
      .ni_node_received       (host_ni_received),
      .ni_node_delivered      (host_ni_delivered),
      .ni_node_drain_pending  (host_ni_drain_pending),
      .ni_node_part_in_reset  (host_ni_part_in_reset),
      .ni_node_enable         (host_ni_enable),
      .node_ni_parity         (host_node_parity),
      .node_ni_clear          (host_node_clear),
      .node_ni_enable         (host_node_enable),
      .node_ni_step           (host_node_step),
      .node_ni_running        (host_node_running),
      .leaf_node_record_valid (host_record_valid),
      .leaf_node_record       (host_record),
      .node_leaf_release_valid(host_release_valid),
      .node_leaf_release      (host_release),
      .leaf_node_release_ready(host_release_ready)
  );

  // The host's node is a leaf of the tree
  logic unused_host_node;
  assign unused_host_node = ^{host_child_sample, host_child_release, host_child_kind,
                              host_child_step, host_child_epoch, host_child_reward};

  chw_barrier_leaf u_host_leaf (
      .clk_core               (clk_host),
      .rst_core_n             (rst_host_n),
      .core_leaf_record       (host_leaf_record),
      .leaf_core_release_valid(leaf_host_release_valid),
      .leaf_core_release      (leaf_host_release),
      .core_leaf_release_ready(host_leaf_release_ready),
      .clk_mesh               (clk_mesh),
      .rst_mesh_n             (mesh_rst_n),
      .leaf_node_record_valid (host_record_valid),
      .leaf_node_record       (host_record),
      .node_leaf_release_valid(host_release_valid),
      .node_leaf_release      (host_release),
      .leaf_node_release_ready(host_release_ready)
  );

  // Barrier root
  chw_barrier_root #(
      .LEARNING(LEARNING),
      .SUM_W   (SUM_W)
  ) u_root (
      .clk_mesh                   (clk_mesh),
      .rst_mesh_n                 (mesh_rst_n),
      .root_node_sample           (root_node_sample),
      .root_node_release          (root_node_release),
      .root_node_kind             (root_node_kind),
      .root_node_step             (root_node_step),
      .root_node_epoch            (down_epoch[0]),
      .root_node_reward           (down_reward[0]),
      .tile_root_valid            (up_valid[0]),
      .tile_root_done             (up_done[0]),
      .tile_root_expected         (up_expected[0]),
      .tile_root_received         (up_received[0]),
      .host_root_valid            (host_root_valid),
      .host_root_done             (host_root_done),
      .host_root_expected         (host_root_expected),
      .host_root_received         (host_root_received),
      .host_root_cmd_valid        (host_root_cmd_valid),
      .host_root_cmd_kind         (host_root_cmd_kind),
      .host_root_cmd_value        (host_root_cmd_value),
      .root_host_cmd_ready        (root_host_cmd_ready),
      .root_host_status_valid     (root_host_status_valid),
      .root_host_status_running   (root_host_status_running),
      .root_host_status_step      (root_host_status_step),
      .root_host_status_steps_left(root_host_status_steps_left),
      .root_host_status_runs      (root_host_status_runs),
      .root_host_status_timeouts  (root_host_status_timeouts),
      .root_host_status_answer    (root_host_status_answer),
      .host_root_status_ready     (host_root_status_ready),
      .host_root_status_request   (host_root_status_request),
      .root_timeout               (root_host_timeout)
  );

  // Drop count
  // Each row is summed into a register and the rows are summed in the next cycle, so the adder
  // depth stays that of one row at any mesh size.
  logic [MESH_Y-1:0][ERROR_INC_W-1:0] row_errors_q;

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row_errors
    logic [ERROR_INC_W-1:0] row_sum;

    always_comb begin
      row_sum = '0;
      for (int x = 0; x < MESH_X; x++) begin
        row_sum = row_sum + ERROR_INC_W'(tile_errors[y*MESH_X+x]);
      end
    end

    always_ff @(posedge clk_mesh or negedge mesh_rst_n) begin
      if (!mesh_rst_n) begin
        row_errors_q[y] <= '0;
      end else begin
        row_errors_q[y] <= row_sum;
      end
    end
  end

  logic [ERROR_INC_W-1:0] mesh_errors;

  always_comb begin
    mesh_errors = '0;
    for (int y = 0; y < MESH_Y; y++) begin
      mesh_errors = mesh_errors + row_errors_q[y];
    end
  end

  always_ff @(posedge clk_mesh or negedge mesh_rst_n) begin
    if (!mesh_rst_n) begin
      mesh_host_errors <= '0;
    end else begin
      mesh_host_errors <= mesh_errors;
    end
  end

  // Participants reopening
  // A run may start only once the host and every core that is not held in reset by its own pin
  // can take a release. A core held by its pin counts as done at once, so it is left out, and
  // its pin's level is synchronized here only to tell it from a core whose crossings reopen. The
  // synchronizer starts from "not held" after a mesh reset, which only holds a run longer. Each
  // row is reduced into a register and the rows in the next cycle, as the drops are.
  logic [CORES-1:0] core_pin_held;
  logic [MESH_Y-1:0] row_reopening_q;
  logic host_closed_q;

  chw_sync2 #(
      .WIDTH(CORES)
  ) u_core_pin_sync (
      .clk     (clk_mesh),
      .rst_n   (mesh_rst_n),
      .in_async(~core_reset_pin_n),
      .out_sync(core_pin_held)
  );

  for (genvar y = 0; y < MESH_Y; y++) begin : g_row_reopening
    always_ff @(posedge clk_mesh or negedge mesh_rst_n) begin
      if (!mesh_rst_n) begin
        row_reopening_q[y] <= 1'b1;
      end else begin
        row_reopening_q[y] <= |(tile_closed[y*MESH_X+:MESH_X] & ~core_pin_held[y*MESH_X+:MESH_X]);
      end
    end
  end

  always_ff @(posedge clk_mesh or negedge mesh_rst_n) begin
    if (!mesh_rst_n) begin
      host_closed_q       <= 1'b1;
      mesh_host_reopening <= 1'b1;
    end else begin
      host_closed_q       <= host_ni_part_in_reset;
      mesh_host_reopening <= host_closed_q || (|row_reopening_q);
    end
  end

endmodule
