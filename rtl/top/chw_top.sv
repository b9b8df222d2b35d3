// Cahow-SNN array top: a MESH_X by MESH_Y mesh of tiles behind an AXI4 slave and two AXI4-Stream
// ports. Each of the host, mesh and core clock domains releases its reset through its own
// synchronizer, and the host's array reset joins the mesh and core resets ahead of theirs.

module chw_top
  import chw_pkg::*;
#(
  parameter int unsigned MESH_X = 2,
  parameter int unsigned MESH_Y = 2,
  parameter bit LEARNING = 1'b0,
  localparam int unsigned CORES = MESH_X * MESH_Y
) (
  // Mesh clock domain
  input logic clk_mesh,
  input logic rst_mesh_n,

  // Core clock domains, core index y * MESH_X + x
  input logic [CORES-1:0] clk_core,
  input logic [CORES-1:0] rst_core_n,

  // Host clock domain
  input logic clk_host,
  input logic rst_host_n,

  // AXI4 slave write address
  input  logic [  AXI_ID_W-1:0] s_axi_awid,
  input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
  input  logic [           7:0] s_axi_awlen,
  input  logic [           2:0] s_axi_awsize,
  input  logic [           1:0] s_axi_awburst,
  input  logic                  s_axi_awvalid,
  output logic                  s_axi_awready,

  // AXI4 slave write data
  input  logic [AXI_DATA_W-1:0] s_axi_wdata,
  input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
  input  logic                  s_axi_wlast,
  input  logic                  s_axi_wvalid,
  output logic                  s_axi_wready,

  // AXI4 slave write response
  output logic [AXI_ID_W-1:0] s_axi_bid,
  output logic [         1:0] s_axi_bresp,
  output logic                s_axi_bvalid,
  input  logic                s_axi_bready,

  // AXI4 slave read address
  input  logic [  AXI_ID_W-1:0] s_axi_arid,
  input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
  input  logic [           7:0] s_axi_arlen,
  input  logic [           2:0] s_axi_arsize,
  input  logic [           1:0] s_axi_arburst,
  input  logic                  s_axi_arvalid,
  output logic                  s_axi_arready,

  // AXI4 slave read data
  output logic [  AXI_ID_W-1:0] s_axi_rid,
  output logic [AXI_DATA_W-1:0] s_axi_rdata,
  output logic [           1:0] s_axi_rresp,
  output logic                  s_axi_rlast,
  output logic                  s_axi_rvalid,
  input  logic                  s_axi_rready,

  // AXI4-Stream spike input
  input  logic [AXI_DATA_W-1:0] s_axis_tdata,
  input  logic                  s_axis_tvalid,
  output logic                  s_axis_tready,

  // AXI4-Stream spike output
  output logic [AXI_DATA_W-1:0] m_axis_tdata,
  output logic                  m_axis_tvalid,
  output logic                  m_axis_tlast,
  input  logic                  m_axis_tready,

  // Level-sensitive interrupt
  output logic irq
);

  localparam int unsigned ERROR_INC_W = array_error_w(CORES);

  // Resets
  // The array reset from the host registers is a flop in the host clock, so it can join the
  // asynchronous resets of the mesh and of every core without a glitch. Each domain releases it
  // through its own synchronizer, the mesh's here and each core's in its tile.
  logic host_array_reset;
  logic array_reset_request;
  logic host_rst_n;
  logic mesh_async_rst_n;
  logic mesh_sync_rst_n;
  logic mesh_rst_n;
  logic [CORES-1:0] core_rst_n;
  logic [CORES-1:0] mesh_core_in_reset;
  logic array_host_all_in_reset;
  logic array_host_all_running;

  chw_reset_sync u_host_reset (
      .clk        (clk_host),
      .rst_n_async(rst_host_n),
      .rst_n_sync (host_rst_n)
  );

  // The request counts only while the host domain is out of reset. Its flop is cleared by that
  // reset anyway, so this changes nothing after power-up, but a flop that powers up set can then
  // never hold the mesh and cores in reset before the host reset has reached it.
  assign array_reset_request = host_array_reset && host_rst_n;

  assign mesh_async_rst_n = rst_mesh_n && !array_reset_request;

  chw_reset_sync u_mesh_reset (
      .clk        (clk_mesh),
      .rst_n_async(mesh_async_rst_n),
      .rst_n_sync (mesh_sync_rst_n)
  );

  assign core_rst_n = rst_core_n & ~{CORES{array_reset_request}};

  // Mesh reset stages of the host interface
  // Every tile and the mesh's own logic take the synchronizer's release through two more flops,
  // so the host interface's mesh side and the mesh's reset state take the same stages. Otherwise
  // the host could see the mesh up before the logic behind its ports has left reset. Only the
  // pin's own level goes to the host unstaged, and it decides between holding and refusing an
  // access.
  chw_sync2 u_host_mesh_reset (
      .clk     (clk_mesh),
      .rst_n   (mesh_async_rst_n),
      .in_async(mesh_sync_rst_n),
      .out_sync(mesh_rst_n)
  );

  // Reset state for the array-reset handshake
  logic mesh_in_reset_q;

  chw_reset_flag u_mesh_in_reset (
      .clk  (clk_mesh),
      .rst_n(mesh_rst_n),
      .flag (mesh_in_reset_q)
  );

  assign array_host_all_in_reset = mesh_in_reset_q && (&mesh_core_in_reset);
  assign array_host_all_running  = !mesh_in_reset_q && !(|mesh_core_in_reset);

  // Host interface
  logic                                    host_ni_spike_valid;
  chw_out_spike_t                          host_ni_spike;
  logic                                    ni_host_spike_ready;
  logic                                    ni_host_spike_valid;
  chw_spike_t                              ni_host_spike;
  logic                                    host_ni_spike_ready;
  logic                                    host_ni_req_valid;
  chw_dest_t                               host_ni_req_dest;
  chw_mgmt_req_t                           host_ni_req;
  logic                                    ni_host_req_ready;
  logic                                    ni_host_rsp_valid;
  chw_mgmt_rsp_t                           ni_host_rsp;
  logic                                    host_ni_rsp_ready;
  logic                                    mesh_host_draining;
  logic                                    ni_host_draining;
  chw_leaf_rec_t                           host_leaf_record;
  logic                                    leaf_host_release_valid;
  chw_release_t                            leaf_host_release;
  logic                                    host_leaf_release_ready;
  logic                                    host_root_cmd_valid;
  logic           [   ROOT_CMD_KIND_W-1:0] host_root_cmd_kind;
  logic           [            STEP_W-1:0] host_root_cmd_value;
  logic                                    root_host_cmd_ready;
  logic                                    root_host_status_valid;
  logic                                    root_host_status_running;
  logic           [            STEP_W-1:0] root_host_status_step;
  logic           [            STEP_W-1:0] root_host_status_steps_left;
  logic           [ROOT_EVENT_COUNT_W-1:0] root_host_status_runs;
  logic           [ROOT_EVENT_COUNT_W-1:0] root_host_status_timeouts;
  logic                                    root_host_status_answer;
  logic                                    host_root_status_ready;
  logic                                    host_root_status_request;
  logic                                    root_host_timeout;
  logic           [       ERROR_INC_W-1:0] mesh_host_errors;
  logic                                    mesh_host_reopening;

  chw_host_if #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .LEARNING   (LEARNING),
      .ERROR_INC_W(ERROR_INC_W)
  ) u_host_if (
      .clk_host                   (clk_host),
      .rst_host_n                 (host_rst_n),
      .s_axi_awid                 (s_axi_awid),
      .s_axi_awaddr               (s_axi_awaddr),
      .s_axi_awlen                (s_axi_awlen),
      .s_axi_awsize               (s_axi_awsize),
      .s_axi_awburst              (s_axi_awburst),
      .s_axi_awvalid              (s_axi_awvalid),
      .s_axi_awready              (s_axi_awready),
      .s_axi_wdata                (s_axi_wdata),
      .s_axi_wstrb                (s_axi_wstrb),
      .s_axi_wlast                (s_axi_wlast),
      .s_axi_wvalid               (s_axi_wvalid),
      .s_axi_wready               (s_axi_wready),
      .s_axi_bid                  (s_axi_bid),
      .s_axi_bresp                (s_axi_bresp),
      .s_axi_bvalid               (s_axi_bvalid),
      .s_axi_bready               (s_axi_bready),
      .s_axi_arid                 (s_axi_arid),
      .s_axi_araddr               (s_axi_araddr),
      .s_axi_arlen                (s_axi_arlen),
      .s_axi_arsize               (s_axi_arsize),
      .s_axi_arburst              (s_axi_arburst),
      .s_axi_arvalid              (s_axi_arvalid),
      .s_axi_arready              (s_axi_arready),
      .s_axi_rid                  (s_axi_rid),
      .s_axi_rdata                (s_axi_rdata),
      .s_axi_rresp                (s_axi_rresp),
      .s_axi_rlast                (s_axi_rlast),
      .s_axi_rvalid               (s_axi_rvalid),
      .s_axi_rready               (s_axi_rready),
      .s_axis_tdata               (s_axis_tdata),
      .s_axis_tvalid              (s_axis_tvalid),
      .s_axis_tready              (s_axis_tready),
      .m_axis_tdata               (m_axis_tdata),
      .m_axis_tvalid              (m_axis_tvalid),
      .m_axis_tlast               (m_axis_tlast),
      .m_axis_tready              (m_axis_tready),
      .irq                        (irq),
      .host_ni_spike_valid        (host_ni_spike_valid),
      .host_ni_spike              (host_ni_spike),
      .ni_host_spike_ready        (ni_host_spike_ready),
      .ni_host_spike_valid        (ni_host_spike_valid),
      .ni_host_spike              (ni_host_spike),
      .host_ni_spike_ready        (host_ni_spike_ready),
      .host_ni_req_valid          (host_ni_req_valid),
      .host_ni_req_dest           (host_ni_req_dest),
      .host_ni_req                (host_ni_req),
      .ni_host_req_ready          (ni_host_req_ready),
      .ni_host_rsp_valid          (ni_host_rsp_valid),
      .ni_host_rsp                (ni_host_rsp),
      .host_ni_rsp_ready          (host_ni_rsp_ready),
      .ni_host_draining           (ni_host_draining),
      .host_leaf_record           (host_leaf_record),
      .leaf_host_release_valid    (leaf_host_release_valid),
      .leaf_host_release          (leaf_host_release),
      .host_leaf_release_ready    (host_leaf_release_ready),
      .host_array_reset           (host_array_reset),
      .array_host_all_in_reset    (array_host_all_in_reset),
      .array_host_all_running     (array_host_all_running),
      .mesh_reset_pin_n           (rst_mesh_n),
      .clk_mesh                   (clk_mesh),
      .rst_mesh_n                 (mesh_rst_n),
      .host_root_cmd_valid        (host_root_cmd_valid),
      .host_root_cmd_kind         (host_root_cmd_kind),
      .host_root_cmd_value        (host_root_cmd_value),
      .root_host_cmd_ready        (root_host_cmd_ready),
      .root_host_status_valid     (root_host_status_valid),
      .root_host_status_running   (root_host_status_running),
      .root_host_status_steps_left(root_host_status_steps_left),
      .root_host_status_step      (root_host_status_step),
      .root_host_status_runs      (root_host_status_runs),
      .root_host_status_timeouts  (root_host_status_timeouts),
      .root_host_status_answer    (root_host_status_answer),
      .host_root_status_ready     (host_root_status_ready),
      .host_root_status_request   (host_root_status_request),
      .root_host_timeout          (root_host_timeout),
      .mesh_host_errors           (mesh_host_errors),
      .mesh_host_reopening        (mesh_host_reopening)
  );

  chw_sync2 u_draining_sync (
      .clk     (clk_host),
      .rst_n   (host_rst_n),
      .in_async(mesh_host_draining),
      .out_sync(ni_host_draining)
  );

  // Mesh
  chw_mesh #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .LEARNING(LEARNING)
  ) u_mesh (
      .clk_mesh                   (clk_mesh),
      .rst_mesh_n                 (mesh_async_rst_n),
      .rst_mesh_sync_n            (mesh_sync_rst_n),
      .clk_core                   (clk_core),
      .rst_core_n                 (core_rst_n),
      .mesh_core_in_reset         (mesh_core_in_reset),
      .core_reset_pin_n           (rst_core_n),
      .clk_host                   (clk_host),
      .rst_host_n                 (host_rst_n),
      .host_ni_spike_valid        (host_ni_spike_valid),
      .host_ni_spike              (host_ni_spike),
      .ni_host_spike_ready        (ni_host_spike_ready),
      .ni_host_spike_valid        (ni_host_spike_valid),
      .ni_host_spike              (ni_host_spike),
      .host_ni_spike_ready        (host_ni_spike_ready),
      .host_ni_req_valid          (host_ni_req_valid),
      .host_ni_req_dest           (host_ni_req_dest),
      .host_ni_req                (host_ni_req),
      .ni_host_req_ready          (ni_host_req_ready),
      .ni_host_rsp_valid          (ni_host_rsp_valid),
      .ni_host_rsp                (ni_host_rsp),
      .host_ni_rsp_ready          (host_ni_rsp_ready),
      .mesh_host_draining         (mesh_host_draining),
      .host_leaf_record           (host_leaf_record),
      .leaf_host_release_valid    (leaf_host_release_valid),
      .leaf_host_release          (leaf_host_release),
      .host_leaf_release_ready    (host_leaf_release_ready),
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
      .root_host_timeout          (root_host_timeout),
      .mesh_host_errors           (mesh_host_errors),
      .mesh_host_reopening        (mesh_host_reopening)
  );

endmodule
