// Host interface: the AXI4 slave, the global registers with run control and the interrupt, and
// the two spike streams. Tile accesses leave as management requests through the host network
// interface, and the host's part in the barrier goes through its leaf, both in the host clock.
// Run control and status cross to the barrier root here, so a small part runs in the mesh clock.

module chw_host_if
  import chw_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2,
    parameter bit LEARNING = 1'b0,
    parameter int unsigned ERROR_INC_W = array_error_w(MESH_X * MESH_Y)
) (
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

    output logic irq,

    // Host network interface, host side
    output logic           host_ni_spike_valid,
    output chw_out_spike_t host_ni_spike,
    input  logic           ni_host_spike_ready,
    input  logic           ni_host_spike_valid,
    input  chw_spike_t     ni_host_spike,
    output logic           host_ni_spike_ready,
    output logic           host_ni_req_valid,
    output chw_dest_t      host_ni_req_dest,
    output chw_mgmt_req_t  host_ni_req,
    input  logic           ni_host_req_ready,
    input  logic           ni_host_rsp_valid,
    input  chw_mgmt_rsp_t  ni_host_rsp,
    output logic           host_ni_rsp_ready,
    input  logic           ni_host_draining,

    // Host barrier leaf, host side
    output chw_leaf_rec_t host_leaf_record,
    input  logic          leaf_host_release_valid,
    // Only the kind, step and delivered count of a release are used. The host always takes
    // part, so the enable bit is not needed, and the host keeps no learning state, so the epoch
    // length and the reward are not needed either.
    /* verilator lint_off UNUSEDSIGNAL */
    input  chw_release_t  leaf_host_release,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          host_leaf_release_ready,

    // Array reset
    output logic host_array_reset,
    input  logic array_host_all_in_reset,
    input  logic array_host_all_running,

    // Mesh reset pin, before the mesh's synchronizer
    input logic mesh_reset_pin_n,

    // Mesh clock domain
    input logic clk_mesh,
    input logic rst_mesh_n,

    // Barrier root run control
    output logic                          host_root_cmd_valid,
    output logic [   ROOT_CMD_KIND_W-1:0] host_root_cmd_kind,
    output logic [            STEP_W-1:0] host_root_cmd_value,
    input  logic                          root_host_cmd_ready,
    input  logic                          root_host_status_valid,
    input  logic                          root_host_status_running,
    input  logic [            STEP_W-1:0] root_host_status_steps_left,
    input  logic [            STEP_W-1:0] root_host_status_step,
    input  logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_runs,
    input  logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_timeouts,
    input  logic                          root_host_status_answer,
    output logic                          host_root_status_ready,
    output logic                          host_root_status_request,
    input  logic                          root_host_timeout,

    // Router drops across the array in this mesh cycle
    input logic [ERROR_INC_W-1:0] mesh_host_errors,

    // Some participant's crossings still reopening after a reset
    input logic mesh_host_reopening
);

  // We count the beats of a burst from AWLEN, so WLAST is not needed
  logic unused_wlast;
  assign unused_wlast = s_axi_wlast;

  // Mesh reset in the host clock, for the generation bit only
  logic generation_rst_n;

  chw_reset_sync u_generation_reset (
      .clk        (clk_host),
      .rst_n_async(rst_mesh_n),
      .rst_n_sync (generation_rst_n)
  );

  // Registers and run control
  logic [REG_INDEX_W-1:0] axi_regs_read_index;
  logic [ AXI_DATA_W-1:0] regs_axi_read_data;
  logic [            1:0] regs_axi_read_resp;
  logic                   axi_regs_write_valid;
  logic [REG_INDEX_W-1:0] axi_regs_write_index;
  logic [ AXI_DATA_W-1:0] axi_regs_write_data;
  logic [ AXI_STRB_W-1:0] axi_regs_write_strobe;
  logic                   regs_axi_write_ready;
  logic [            1:0] regs_axi_write_resp;
  logic                   regs_host_settled;
  logic                   regs_host_mesh_up;
  logic                   regs_host_mesh_held;
  logic                   regs_host_gating;

  chw_host_regs #(
      .MESH_X     (MESH_X),
      .MESH_Y     (MESH_Y),
      .LEARNING   (LEARNING),
      .ERROR_INC_W(ERROR_INC_W)
  ) u_regs (
      .clk_host                   (clk_host),
      .rst_host_n                 (rst_host_n),
      .axi_regs_read_index        (axi_regs_read_index),
      .regs_axi_read_data         (regs_axi_read_data),
      .regs_axi_read_resp         (regs_axi_read_resp),
      .axi_regs_write_valid       (axi_regs_write_valid),
      .axi_regs_write_index       (axi_regs_write_index),
      .axi_regs_write_data        (axi_regs_write_data),
      .axi_regs_write_strobe      (axi_regs_write_strobe),
      .regs_axi_write_ready       (regs_axi_write_ready),
      .regs_axi_write_resp        (regs_axi_write_resp),
      .regs_host_settled          (regs_host_settled),
      .regs_host_mesh_up          (regs_host_mesh_up),
      .regs_host_mesh_held        (regs_host_mesh_held),
      .regs_host_gating           (regs_host_gating),
      .ni_host_draining           (ni_host_draining),
      .host_array_reset           (host_array_reset),
      .array_host_all_in_reset    (array_host_all_in_reset),
      .array_host_all_running     (array_host_all_running),
      .irq                        (irq),
      .mesh_reset_pin_n           (mesh_reset_pin_n),
      .clk_mesh                   (clk_mesh),
      .rst_mesh_n                 (rst_mesh_n),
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

  // AXI4 slave
  chw_host_axi #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
  ) u_axi (
      .clk_host             (clk_host),
      .rst_host_n           (rst_host_n),
      .generation_rst_n     (generation_rst_n),
      .regs_axi_settled     (regs_host_settled),
      .regs_axi_mesh_up     (regs_host_mesh_up),
      .regs_axi_mesh_held   (regs_host_mesh_held),
      .s_axi_awid           (s_axi_awid),
      .s_axi_awaddr         (s_axi_awaddr),
      .s_axi_awlen          (s_axi_awlen),
      .s_axi_awsize         (s_axi_awsize),
      .s_axi_awburst        (s_axi_awburst),
      .s_axi_awvalid        (s_axi_awvalid),
      .s_axi_awready        (s_axi_awready),
      .s_axi_wdata          (s_axi_wdata),
      .s_axi_wstrb          (s_axi_wstrb),
      .s_axi_wvalid         (s_axi_wvalid),
      .s_axi_wready         (s_axi_wready),
      .s_axi_bid            (s_axi_bid),
      .s_axi_bresp          (s_axi_bresp),
      .s_axi_bvalid         (s_axi_bvalid),
      .s_axi_bready         (s_axi_bready),
      .s_axi_arid           (s_axi_arid),
      .s_axi_araddr         (s_axi_araddr),
      .s_axi_arlen          (s_axi_arlen),
      .s_axi_arsize         (s_axi_arsize),
      .s_axi_arburst        (s_axi_arburst),
      .s_axi_arvalid        (s_axi_arvalid),
      .s_axi_arready        (s_axi_arready),
      .s_axi_rid            (s_axi_rid),
      .s_axi_rdata          (s_axi_rdata),
      .s_axi_rresp          (s_axi_rresp),
      .s_axi_rlast          (s_axi_rlast),
      .s_axi_rvalid         (s_axi_rvalid),
      .s_axi_rready         (s_axi_rready),
      .axi_regs_read_index  (axi_regs_read_index),
      .regs_axi_read_data   (regs_axi_read_data),
      .regs_axi_read_resp   (regs_axi_read_resp),
      .axi_regs_write_valid (axi_regs_write_valid),
      .axi_regs_write_index (axi_regs_write_index),
      .axi_regs_write_data  (axi_regs_write_data),
      .axi_regs_write_strobe(axi_regs_write_strobe),
      .regs_axi_write_ready (regs_axi_write_ready),
      .regs_axi_write_resp  (regs_axi_write_resp),
      .host_ni_req_valid    (host_ni_req_valid),
      .host_ni_req_dest     (host_ni_req_dest),
      .host_ni_req          (host_ni_req),
      .ni_host_req_ready    (ni_host_req_ready),
      .ni_host_rsp_valid    (ni_host_rsp_valid),
      .ni_host_rsp          (ni_host_rsp),
      .host_ni_rsp_ready    (host_ni_rsp_ready)
  );

  // Spike streams
  logic release_take;

  assign release_take = leaf_host_release_valid && host_leaf_release_ready;

  chw_host_stream_in u_stream_in (
      .clk_host           (clk_host),
      .rst_host_n         (rst_host_n),
      .regs_host_mesh_up  (regs_host_mesh_up),
      .regs_host_gating   (regs_host_gating),
      .s_axis_tdata       (s_axis_tdata),
      .s_axis_tvalid      (s_axis_tvalid),
      .s_axis_tready      (s_axis_tready),
      .host_ni_spike_valid(host_ni_spike_valid),
      .host_ni_spike      (host_ni_spike),
      .ni_host_spike_ready(ni_host_spike_ready),
      .release_take       (release_take),
      .release_kind       (leaf_host_release.kind),
      .release_step       (leaf_host_release.step),
      .host_leaf_record   (host_leaf_record)
  );

  chw_host_stream_out u_stream_out (
      .clk_host               (clk_host),
      .rst_host_n             (rst_host_n),
      .regs_host_mesh_up      (regs_host_mesh_up),
      .ni_host_spike_valid    (ni_host_spike_valid),
      .ni_host_spike          (ni_host_spike),
      .host_ni_spike_ready    (host_ni_spike_ready),
      .leaf_host_release_valid(leaf_host_release_valid),
      .release_kind           (leaf_host_release.kind),
      .release_step           (leaf_host_release.step),
      .release_delivered      (leaf_host_release.delivered),
      .host_leaf_release_ready(host_leaf_release_ready),
      .m_axis_tdata           (m_axis_tdata),
      .m_axis_tvalid          (m_axis_tvalid),
      .m_axis_tlast           (m_axis_tlast),
      .m_axis_tready          (m_axis_tready)
  );

endmodule
