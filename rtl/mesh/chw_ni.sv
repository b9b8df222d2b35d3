// Network interface between a router's local port (or the host port of router (0,0)) and a core
// or the host. Flits cross in per-class asynchronous FIFOs. The mesh side speaks credits to the
// router, takes only spike flits of its tile's current step parity, and keeps the barrier counts.
// In the core role it holds the tile management agent; in the host role it forwards requests
// from the host and keeps new ones back after a host reset until every old response is gone.

module chw_ni
  import chw_pkg::*;
#(
    parameter bit HOST_ROLE = 1'b0,
    parameter int unsigned ROUTER_SPIKE_DEPTH = SPIKE_FIFO_DEPTH,
    parameter int unsigned ROUTER_MGMT_DEPTH = MGMT_FIFO_DEPTH,
    parameter int unsigned INPUT_SPIKE_DEPTH = NI_INPUT_SPIKE_DEPTH,
    parameter int unsigned INPUT_MGMT_DEPTH = NI_INPUT_MGMT_DEPTH,
    parameter int unsigned ROUTER_COUNTERS = RCNT_COUNTERS
) (
    // Mesh clock domain
    input logic clk_mesh,
    input logic rst_mesh_n,

    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    // Router to network interface
    input  logic                 router_ni_valid,
    input  logic      [VC_W-1:0] router_ni_vc,
    input  chw_flit_t            router_ni_flit,
    output logic      [ VCS-1:0] ni_router_credit,

    // Network interface to router
    output logic                 ni_router_valid,
    output logic      [VC_W-1:0] ni_router_vc,
    output chw_flit_t            ni_router_flit,
    input  logic      [ VCS-1:0] router_ni_credit,

    // Barrier node
    input  logic               node_ni_parity,
    input  logic               node_ni_clear,
    input  logic               node_ni_enable,
    input  logic [ STEP_W-1:0] node_ni_step,
    input  logic               node_ni_running,
    output logic [COUNT_W-1:0] ni_node_expected,
    output logic [COUNT_W-1:0] ni_node_drained,
    output logic [COUNT_W-1:0] ni_node_received,
    output logic [COUNT_W-1:0] ni_node_delivered,
    output logic               ni_node_drain_pending,
    output logic               ni_node_part_in_reset,
    output logic               ni_node_enable,

    // Multicast table and counters of the router (core role)
    output logic                                               table_write_en,
    output logic           [MCAST_ROW_ADDR_W-1:0]              table_write_row,
    output chw_mcast_row_t                                     table_write_data,
    output logic                                               table_read_en,
    output logic           [MCAST_ROW_ADDR_W-1:0]              table_read_row,
    input  logic                                               table_read_ready,
    input  logic                                               table_read_valid,
    input  chw_mcast_row_t                                     table_read_data,
    input  logic           [ ROUTER_COUNTERS-1:0][COUNT_W-1:0] router_mgmt_count,

    // Core or host clock domain
    input logic clk_core,
    input logic rst_core_n,

    // Inbound spikes
    output logic       ni_core_spike_valid,
    output chw_spike_t ni_core_spike,
    input  logic       core_ni_spike_ready,

    // Outbound spikes
    input  logic           core_ni_spike_valid,
    input  chw_out_spike_t core_ni_spike,
    output logic           ni_core_spike_ready,

    // Requests toward the core (core role)
    output logic          ni_core_req_valid,
    output chw_mgmt_req_t ni_core_req,
    input  logic          core_ni_req_ready,

    // Responses from the core (core role)
    input  logic          core_ni_rsp_valid,
    input  chw_mgmt_rsp_t core_ni_rsp,
    output logic          ni_core_rsp_ready,

    // Requests from the host (host role)
    input  logic          host_ni_req_valid,
    input  chw_dest_t     host_ni_req_dest,
    input  chw_mgmt_req_t host_ni_req,
    output logic          ni_host_req_ready,

    // Responses toward the host (host role)
    output logic          ni_host_rsp_valid,
    output chw_mgmt_rsp_t ni_host_rsp,
    input  logic          host_ni_rsp_ready,

    output logic ni_core_mesh_in_reset,

    // Old responses still owed after a host reset (host role, mesh clock)
    output logic ni_host_draining
);

  localparam int unsigned SPIKE_W = $bits(chw_spike_t);
  localparam int unsigned OUT_SPIKE_W = $bits(chw_out_spike_t);
  localparam int unsigned REQ_W = $bits(chw_mgmt_req_t);
  localparam int unsigned RSP_W = $bits(chw_mgmt_rsp_t);
  localparam int unsigned HOST_REQ_W = $bits(chw_dest_t) + REQ_W;
  localparam int unsigned SPIKE_CREDIT_W = $clog2(ROUTER_SPIKE_DEPTH + 1);
  localparam int unsigned MGMT_CREDIT_W = $clog2(ROUTER_MGMT_DEPTH + 1);
  localparam int unsigned OUTSTANDING_W = $clog2(MGMT_TAGS + 1) + 1;

  // Input buffers, one per VC
  logic [VCS-1:0] in_push;
  logic [VCS-1:0] in_head_valid;
  chw_flit_t in_head[VCS];
  logic [VCS-1:0] in_pop;
  logic [VCS-1:0] credit_back_q;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_input
    assign in_push[vc] = router_ni_valid && (router_ni_vc == VC_W'(vc));

    chw_ni_input_buffer #(
        .WIDTH(FLIT_W),
        .DEPTH((vc == VC_SPIKE) ? INPUT_SPIKE_DEPTH : INPUT_MGMT_DEPTH)
    ) u_buffer (
        .clk       (clk_mesh),
        .rst_n     (rst_mesh_n),
        .push_valid(in_push[vc]),
        .push_data (router_ni_flit),
        .head_valid(in_head_valid[vc]),
        .head_data (in_head[vc]),
        .pop       (in_pop[vc])
    );
  end

  // Credits return one cycle after the slot is freed
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      credit_back_q <= '0;
    end else begin
      credit_back_q <= in_pop;
    end
  end
  assign ni_router_credit = credit_back_q;

  // Crossing status seen on the mesh side
  logic spike_in_peer_reset;
  logic spike_out_peer_reset;
  logic mgmt_in_peer_reset;
  logic mgmt_out_peer_reset;
  logic part_in_reset;

  assign part_in_reset = spike_in_peer_reset || spike_out_peer_reset || mgmt_in_peer_reset ||
      mgmt_out_peer_reset;
  assign ni_node_part_in_reset = part_in_reset;

  // Crossing status seen on the core or host side
  logic core_spike_in_peer_reset;
  logic core_spike_out_peer_reset;
  logic core_mgmt_in_peer_reset;
  logic core_mgmt_out_peer_reset;

  assign ni_core_mesh_in_reset = core_spike_in_peer_reset || core_spike_out_peer_reset ||
      core_mgmt_in_peer_reset || core_mgmt_out_peer_reset;

  // Inbound spikes
  // A spike of the other parity is early: it stays at the head, and its credit with it, until
  // the release of the next step reaches this tile.
  chw_spike_t in_spike;
  logic spike_current;
  logic spike_write_valid;
  logic spike_write_ready;
  logic spike_drop;
  logic spike_take;
  logic spike_deliver;

  assign in_spike = chw_spike_t'(in_head[VC_SPIKE].body[SPIKE_W-1:0]);
  assign spike_current = in_head_valid[VC_SPIKE] && (in_spike.parity == node_ni_parity);
  assign spike_drop = spike_current && (spike_in_peer_reset || !node_ni_enable);
  assign spike_write_valid = spike_current && !spike_drop;
  assign spike_deliver = spike_write_valid && spike_write_ready;
  assign spike_take = spike_drop || spike_deliver;
  assign in_pop[VC_SPIKE] = spike_take;

  chw_async_fifo #(
      .WIDTH(SPIKE_W),
      .DEPTH(NI_SPIKE_FIFO_DEPTH)
  ) u_spike_in (
      .wr_clk     (clk_mesh),
      .wr_rst_n   (rst_mesh_n),
      .wr_valid   (spike_write_valid),
      .wr_ready   (spike_write_ready),
      .wr_data    (in_spike),
      .wr_in_reset(spike_in_peer_reset),
      .rd_clk     (clk_core),
      .rd_rst_n   (rst_core_n),
      .rd_valid   (ni_core_spike_valid),
      .rd_ready   (core_ni_spike_ready),
      .rd_data    (ni_core_spike),
      .rd_in_reset(core_spike_in_peer_reset)
  );

  // Outbound spikes
  logic           spike_out_valid;
  chw_out_spike_t spike_out;
  logic           spike_out_take;

  chw_async_fifo #(
      .WIDTH(OUT_SPIKE_W),
      .DEPTH(NI_SPIKE_FIFO_DEPTH)
  ) u_spike_out (
      .wr_clk     (clk_core),
      .wr_rst_n   (rst_core_n),
      .wr_valid   (core_ni_spike_valid),
      .wr_ready   (ni_core_spike_ready),
      .wr_data    (core_ni_spike),
      .wr_in_reset(core_spike_out_peer_reset),
      .rd_clk     (clk_mesh),
      .rd_rst_n   (rst_mesh_n),
      .rd_valid   (spike_out_valid),
      .rd_ready   (spike_out_take),
      .rd_data    (spike_out),
      .rd_in_reset(spike_out_peer_reset)
  );

  // Barrier counts
  // A flit is counted one cycle after it is taken or drained, from flops, because both decisions
  // settle late in the cycle and the drained flit's destination count comes from the FIFO's read
  // port. Each count's high half takes the carry of its low half one cycle later still, because
  // synthesis builds a 32-bit carry chain as a ripple chain that misses the period. A taken flit
  // counted late, or a received count whose carry is pending, only makes a sampled received
  // sum smaller. A drained flit not yet counted, or a pending carry of expected or drained, is
  // flagged to the node, which does not count its tile as done meanwhile, so the counts it
  // samples with a done flag are exact. No flit is delivered close enough to a release for a
  // carry of delivered to be pending when the node latches it.
  localparam int unsigned LOW_W = COUNT_W / 2;
  localparam int unsigned HIGH_W = COUNT_W - LOW_W;

  logic [COUNT_W-1:0] expected_q;
  logic [COUNT_W-1:0] drained_q;
  logic [COUNT_W-1:0] received_q;
  logic [COUNT_W-1:0] delivered_q;
  logic expected_carry_q;
  logic drained_carry_q;
  logic received_carry_q;
  logic delivered_carry_q;
  logic [LOW_W:0] expected_low;
  logic [LOW_W:0] drained_low;
  logic [LOW_W:0] received_low;
  logic [LOW_W:0] delivered_low;
  logic take_q;
  logic deliver_q;
  logic drain_q;
  logic [DCOUNT_W-1:0] drain_count_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      take_q    <= 1'b0;
      deliver_q <= 1'b0;
      drain_q   <= 1'b0;
    end else begin
      take_q    <= spike_take && !node_ni_clear;
      deliver_q <= spike_deliver && !node_ni_clear;
      drain_q   <= spike_out_take && !node_ni_clear;
    end
  end

  // Loaded every cycle to keep the grant off its enable, because only drain_q reads it
  always_ff @(posedge clk_mesh) begin
    drain_count_q <= spike_out.dcount;
  end

  // Low halves with their carries
  assign expected_low  = {1'b0, expected_q[LOW_W-1:0]} + (LOW_W + 1)'(drain_q ? drain_count_q : '0);
  assign drained_low   = {1'b0, drained_q[LOW_W-1:0]} + (LOW_W + 1)'(drain_q);
  assign received_low  = {1'b0, received_q[LOW_W-1:0]} + (LOW_W + 1)'(take_q);
  assign delivered_low = {1'b0, delivered_q[LOW_W-1:0]} + (LOW_W + 1)'(deliver_q);

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      expected_q        <= '0;
      drained_q         <= '0;
      received_q        <= '0;
      delivered_q       <= '0;
      expected_carry_q  <= 1'b0;
      drained_carry_q   <= 1'b0;
      received_carry_q  <= 1'b0;
      delivered_carry_q <= 1'b0;
    end else if (node_ni_clear) begin
      expected_q        <= '0;
      drained_q         <= '0;
      received_q        <= '0;
      delivered_q       <= '0;
      expected_carry_q  <= 1'b0;
      drained_carry_q   <= 1'b0;
      received_carry_q  <= 1'b0;
      delivered_carry_q <= 1'b0;
    end else begin
      expected_q <= {
        expected_q[COUNT_W-1:LOW_W] + HIGH_W'(expected_carry_q), expected_low[LOW_W-1:0]
      };
      drained_q <= {drained_q[COUNT_W-1:LOW_W] + HIGH_W'(drained_carry_q), drained_low[LOW_W-1:0]};
      received_q <= {
        received_q[COUNT_W-1:LOW_W] + HIGH_W'(received_carry_q), received_low[LOW_W-1:0]
      };
      expected_carry_q <= expected_low[LOW_W];
      drained_carry_q <= drained_low[LOW_W];
      received_carry_q <= received_low[LOW_W];
      if (spike_in_peer_reset) begin
        delivered_q       <= '0;
        delivered_carry_q <= 1'b0;
      end else begin
        delivered_q <= {
          delivered_q[COUNT_W-1:LOW_W] + HIGH_W'(delivered_carry_q), delivered_low[LOW_W-1:0]
        };
        delivered_carry_q <= delivered_low[LOW_W];
      end
    end
  end

  assign ni_node_expected = expected_q;
  assign ni_node_drained = drained_q;
  assign ni_node_received = received_q;
  assign ni_node_delivered = delivered_q;
  assign ni_node_drain_pending = drain_q || expected_carry_q || drained_carry_q;

  // Management paths by role
  logic      req_out_valid;
  chw_flit_t req_out_flit;
  logic      req_out_take;
  logic      rsp_out_valid;
  chw_flit_t rsp_out_flit;
  logic      rsp_out_take;

  if (!HOST_ROLE) begin : g_core_role
    chw_mgmt_req_t                         mgmt_core_req;
    logic                                  mgmt_core_req_valid;
    logic                                  mgmt_core_req_ready;
    chw_mgmt_rsp_t                         core_rsp;
    logic                                  core_rsp_valid;
    logic                                  core_rsp_ready;
    logic                                  mgmt_rsp_valid;
    chw_mgmt_rsp_t                         mgmt_rsp;
    logic                                  mgmt_req_ready;
    logic                                  agent_table_write_en;
    logic           [MCAST_ROW_ADDR_W-1:0] agent_table_write_row;
    chw_mcast_row_t                        agent_table_write_data;

    chw_async_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(NI_MGMT_FIFO_DEPTH)
    ) u_req_in (
        .wr_clk     (clk_mesh),
        .wr_rst_n   (rst_mesh_n),
        .wr_valid   (mgmt_core_req_valid),
        .wr_ready   (mgmt_core_req_ready),
        .wr_data    (mgmt_core_req),
        .wr_in_reset(mgmt_in_peer_reset),
        .rd_clk     (clk_core),
        .rd_rst_n   (rst_core_n),
        .rd_valid   (ni_core_req_valid),
        .rd_ready   (core_ni_req_ready),
        .rd_data    (ni_core_req),
        .rd_in_reset(core_mgmt_in_peer_reset)
    );

    chw_async_fifo #(
        .WIDTH(RSP_W),
        .DEPTH(NI_MGMT_FIFO_DEPTH)
    ) u_rsp_out (
        .wr_clk     (clk_core),
        .wr_rst_n   (rst_core_n),
        .wr_valid   (core_ni_rsp_valid),
        .wr_ready   (ni_core_rsp_ready),
        .wr_data    (core_ni_rsp),
        .wr_in_reset(core_mgmt_out_peer_reset),
        .rd_clk     (clk_mesh),
        .rd_rst_n   (rst_mesh_n),
        .rd_valid   (core_rsp_valid),
        .rd_ready   (core_rsp_ready),
        .rd_data    (core_rsp),
        .rd_in_reset(mgmt_out_peer_reset)
    );

    // Core out of reset, seen in the mesh clock, so the agent can tell a core held in reset from
    // one whose crossing is still reopening after the reset
    logic core_live_q;
    logic core_live;

    always_ff @(posedge clk_core or negedge rst_core_n) begin
      if (!rst_core_n) begin
        core_live_q <= 1'b0;
      end else begin
        core_live_q <= 1'b1;
      end
    end

    chw_sync2 u_core_live_sync (
        .clk     (clk_mesh),
        .rst_n   (rst_mesh_n),
        .in_async(core_live_q),
        .out_sync(core_live)
    );

    chw_tile_mgmt #(
        .ROUTER_COUNTERS(ROUTER_COUNTERS)
    ) u_tile_mgmt (
        .clk_mesh              (clk_mesh),
        .rst_mesh_n            (rst_mesh_n),
        .tile_x                (tile_x),
        .tile_y                (tile_y),
        .ni_mgmt_req_valid     (in_head_valid[VC_REQ]),
        .ni_mgmt_req           (chw_mgmt_req_t'(in_head[VC_REQ].body)),
        .mgmt_ni_req_ready     (mgmt_req_ready),
        .mgmt_ni_core_req_valid(mgmt_core_req_valid),
        .mgmt_ni_core_req      (mgmt_core_req),
        .ni_mgmt_core_req_ready(mgmt_core_req_ready),
        .ni_mgmt_core_rsp_valid(core_rsp_valid),
        .ni_mgmt_core_rsp      (core_rsp),
        .mgmt_ni_core_rsp_ready(core_rsp_ready),
        .mgmt_ni_rsp_valid     (mgmt_rsp_valid),
        .mgmt_ni_rsp           (mgmt_rsp),
        .ni_mgmt_rsp_ready     (rsp_out_take),
        .ni_mgmt_core_in_reset (part_in_reset),
        .ni_mgmt_core_live     (core_live),
        .ni_mgmt_spike_drop    (spike_drop),
        .node_mgmt_core_enable (node_ni_enable),
        .node_mgmt_step        (node_ni_step),
        .node_mgmt_running     (node_ni_running),
        .mgmt_node_core_enable (ni_node_enable),
        .table_write_en        (agent_table_write_en),
        .table_write_row       (agent_table_write_row),
        .table_write_data      (agent_table_write_data),
        .table_read_en         (table_read_en),
        .table_read_row        (table_read_row),
        .table_read_ready      (table_read_ready),
        .table_read_valid      (table_read_valid),
        .table_read_data       (table_read_data),
        .router_mgmt_count     (router_mgmt_count)
    );

    // Table write register
    // A partial row write merges the row the router has just read, so the write leaves through
    // a flop and reaches the router a cycle later. The agent serves one request at a time, and
    // its next table read comes two cycles after the write at the earliest.
    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        table_write_en <= 1'b0;
      end else begin
        table_write_en <= agent_table_write_en;
      end
    end

    always_ff @(posedge clk_mesh) begin
      if (agent_table_write_en) begin
        table_write_row  <= agent_table_write_row;
        table_write_data <= agent_table_write_data;
      end
    end

    assign in_pop[VC_REQ] = in_head_valid[VC_REQ] && mgmt_req_ready;
    // Responses never travel toward a tile, so one that arrives is discarded.
    assign in_pop[VC_RSP] = in_head_valid[VC_RSP];

    assign req_out_valid = 1'b0;
    assign req_out_flit = '0;
    assign rsp_out_valid = mgmt_rsp_valid;
    assign rsp_out_flit = '{route: unicast_route('0, '0, 1'b1), body: FLIT_BODY_W'(mgmt_rsp)};

    assign ni_host_req_ready = 1'b0;
    assign ni_host_draining = 1'b0;
    assign ni_host_rsp_valid = 1'b0;
    assign ni_host_rsp = '0;

    // Host ports are unused in this role
    logic unused_host;
    assign unused_host = ^{host_ni_req_valid, host_ni_req_dest, host_ni_req, host_ni_rsp_ready};
  end else begin : g_host_role
    // Requests in the array
    // We count requests sent and responses taken. After a host reset every response still
    // owed is dropped here and no new request leaves until the count is zero, so a response
    // of an old request can never be matched to a new one.
    logic [OUTSTANDING_W-1:0] outstanding_q;
    logic host_restart_q;
    logic host_req_valid;
    logic [HOST_REQ_W-1:0] host_req_data;
    logic host_req_ready;
    chw_dest_t host_req_dest;
    chw_mgmt_req_t host_req;
    logic rsp_write_valid;
    logic rsp_write_ready;
    logic rsp_drop;
    chw_mgmt_rsp_t in_rsp;

    chw_async_fifo #(
        .WIDTH(HOST_REQ_W),
        .DEPTH(NI_MGMT_FIFO_DEPTH)
    ) u_req_out (
        .wr_clk     (clk_core),
        .wr_rst_n   (rst_core_n),
        .wr_valid   (host_ni_req_valid),
        .wr_ready   (ni_host_req_ready),
        .wr_data    ({host_ni_req_dest, host_ni_req}),
        .wr_in_reset(core_mgmt_out_peer_reset),
        .rd_clk     (clk_mesh),
        .rd_rst_n   (rst_mesh_n),
        .rd_valid   (host_req_valid),
        .rd_ready   (host_req_ready),
        .rd_data    (host_req_data),
        .rd_in_reset(mgmt_out_peer_reset)
    );

    assign {host_req_dest, host_req} = host_req_data;
    assign req_out_valid = host_req_valid && !host_restart_q && !mgmt_out_peer_reset;
    assign ni_host_draining = host_restart_q;
    assign req_out_flit = '{
            route: unicast_route(host_req_dest.x, host_req_dest.y, 1'b0),
            body: FLIT_BODY_W'(host_req)
        };
    assign host_req_ready = req_out_take;

    assign in_rsp = chw_mgmt_rsp_t'(in_head[VC_RSP].body[RSP_W-1:0]);
    assign rsp_drop = in_head_valid[VC_RSP] && (host_restart_q || mgmt_in_peer_reset);
    assign rsp_write_valid = in_head_valid[VC_RSP] && !rsp_drop;
    assign in_pop[VC_RSP] = rsp_drop || (rsp_write_valid && rsp_write_ready);
    // Requests never travel toward the host, so one that arrives is discarded.
    assign in_pop[VC_REQ] = in_head_valid[VC_REQ];

    chw_async_fifo #(
        .WIDTH(RSP_W),
        .DEPTH(NI_MGMT_FIFO_DEPTH)
    ) u_rsp_in (
        .wr_clk     (clk_mesh),
        .wr_rst_n   (rst_mesh_n),
        .wr_valid   (rsp_write_valid),
        .wr_ready   (rsp_write_ready),
        .wr_data    (in_rsp),
        .wr_in_reset(mgmt_in_peer_reset),
        .rd_clk     (clk_core),
        .rd_rst_n   (rst_core_n),
        .rd_valid   (ni_host_rsp_valid),
        .rd_ready   (host_ni_rsp_ready),
        .rd_data    (ni_host_rsp),
        .rd_in_reset(core_mgmt_in_peer_reset)
    );

    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        outstanding_q <= '0;
      end else if (req_out_take != in_pop[VC_RSP]) begin
        outstanding_q <= req_out_take ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
      end
    end

    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        host_restart_q <= 1'b0;
      end else if (mgmt_in_peer_reset || mgmt_out_peer_reset) begin
        host_restart_q <= 1'b1;
      end else if (outstanding_q == '0) begin
        host_restart_q <= 1'b0;
      end
    end

    assign rsp_out_valid = 1'b0;
    assign rsp_out_flit = '0;
    assign ni_core_req_valid = 1'b0;
    assign ni_core_req = '0;
    assign ni_core_rsp_ready = 1'b0;
    assign table_write_en = 1'b0;
    assign table_write_row = '0;
    assign table_write_data = '0;
    assign table_read_en = 1'b0;
    assign table_read_row = '0;
    // The host always takes part once a release has reached it.
    assign ni_node_enable = 1'b1;

    // Core and tile ports are unused in this role
    logic unused_core;
    assign unused_core = ^{tile_x, tile_y, node_ni_step, node_ni_running, table_read_ready,
                           table_read_valid, table_read_data, router_mgmt_count,
                           core_ni_req_ready, core_ni_rsp_valid, core_ni_rsp, host_req_dest.spare,
                           host_req_dest.host};
  end

  // Output link
  // One flit a cycle toward the router, on a VC holding a credit, with rotating priority.
  logic [SPIKE_CREDIT_W-1:0] spike_credit_q;
  logic [MGMT_CREDIT_W-1:0] req_credit_q;
  logic [MGMT_CREDIT_W-1:0] rsp_credit_q;
  logic [VCS-1:0] link_request;
  logic [VCS-1:0] link_grant;
  logic [VC_W-1:0] link_first_q;

  assign link_request[VC_SPIKE] = spike_out_valid && (spike_credit_q != '0);
  assign link_request[VC_REQ]   = req_out_valid && (req_credit_q != '0);
  assign link_request[VC_RSP]   = rsp_out_valid && (rsp_credit_q != '0);

  // The pointer names the VC that goes first. It is decoded with an explicit default, so a value
  // past the last VC, which the update below never forms, still gives a defined order.
  logic [VCS-1:0] link_first;

  always_comb begin
    case (link_first_q)
      VC_W'(VC_REQ): link_first = VCS'(1) << VC_REQ;
      VC_W'(VC_RSP): link_first = VCS'(1) << VC_RSP;
      default: link_first = VCS'(1) << VC_SPIKE;
    endcase
  end

  function automatic int unsigned vc_after(input int unsigned first, input int unsigned offset);
    return (first + offset < VCS) ? first + offset : first + offset - VCS;
  endfunction

  always_comb begin
    link_grant = '0;
    for (int offset = VCS - 1; offset >= 0; offset--) begin
      for (int first = 0; first < VCS; first++) begin
        if (link_first[first] && link_request[vc_after(first, offset)]) begin
          link_grant = '0;
          link_grant[vc_after(first, offset)] = 1'b1;
        end
      end
    end
  end

  assign spike_out_take = link_grant[VC_SPIKE];
  assign req_out_take   = link_grant[VC_REQ];
  assign rsp_out_take   = link_grant[VC_RSP];

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      link_first_q <= '0;
    end else if (link_grant != '0) begin
      link_first_q <= link_grant[VC_SPIKE] ? VC_W'(VC_REQ) : link_grant[VC_REQ] ? VC_W'(VC_RSP) :
          VC_W'(VC_SPIKE);
    end
  end

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      spike_credit_q <= SPIKE_CREDIT_W'(ROUTER_SPIKE_DEPTH);
      req_credit_q   <= MGMT_CREDIT_W'(ROUTER_MGMT_DEPTH);
      rsp_credit_q   <= MGMT_CREDIT_W'(ROUTER_MGMT_DEPTH);
    end else begin
      if (spike_out_take != router_ni_credit[VC_SPIKE]) begin
        spike_credit_q <= spike_out_take ? spike_credit_q - 1'b1 : spike_credit_q + 1'b1;
      end
      if (req_out_take != router_ni_credit[VC_REQ]) begin
        req_credit_q <= req_out_take ? req_credit_q - 1'b1 : req_credit_q + 1'b1;
      end
      if (rsp_out_take != router_ni_credit[VC_RSP]) begin
        rsp_credit_q <= rsp_out_take ? rsp_credit_q - 1'b1 : rsp_credit_q + 1'b1;
      end
    end
  end

  // Link register
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      ni_router_valid <= 1'b0;
      ni_router_vc    <= '0;
    end else begin
      ni_router_valid <= (link_grant != '0);
      ni_router_vc    <= link_grant[VC_REQ] ? VC_W'(VC_REQ) :
                         link_grant[VC_RSP] ? VC_W'(VC_RSP) : VC_W'(VC_SPIKE);
    end
  end

  chw_flit_t spike_out_flit;

  assign spike_out_flit = '{route: spike_out.route, body: FLIT_BODY_W'(spike_out.spike)};

  always_ff @(posedge clk_mesh) begin
    if (link_grant[VC_REQ]) begin
      ni_router_flit <= req_out_flit;
    end else if (link_grant[VC_RSP]) begin
      ni_router_flit <= rsp_out_flit;
    end else if (link_grant[VC_SPIKE]) begin
      ni_router_flit <= spike_out_flit;
    end
  end

endmodule
