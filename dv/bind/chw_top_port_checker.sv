// Top ports: no port accepts or offers a transfer while the logic behind it is in reset

module chw_top_port_checker (
    input logic clk_mesh,
    input logic rst_mesh_n,
    input logic clk_host,
    input logic rst_host_n,
    input logic s_axi_awready,
    input logic s_axi_wready,
    input logic s_axi_bvalid,
    input logic s_axi_arready,
    input logic s_axi_rvalid,
    input logic s_axis_tready,
    input logic m_axis_tvalid,
    input logic irq
);

  // Checks start once each side has left its first reset. Before that a flop whose reset level
  // was there from time zero has seen no reset edge, so its output is still the random start value.
  bit host_seen_low = 1'b0;
  bit host_was_reset = 1'b0;
  bit mesh_seen_low = 1'b0;
  bit mesh_was_reset = 1'b0;
  logic checks_off;

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) host_seen_low <= 1'b1;
    else if (host_seen_low) host_was_reset <= 1'b1;
  end

  always @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) mesh_seen_low <= 1'b1;
    else if (mesh_seen_low) mesh_was_reset <= 1'b1;
  end

`ifdef CHW_PORT_CHECKS_FROM_POWER_ON
  // The top-level testbench lowers every reset before the first clock edge, so there the checks run
  // from power-on. The first two edges of each clock are skipped, because a flop behind an internal
  // reset that started low at time zero is only reset by its first clock edge.
  int host_edges = 0;
  int mesh_edges = 0;

  always @(posedge clk_host) if (host_edges < 2) host_edges <= host_edges + 1;
  always @(posedge clk_mesh) if (mesh_edges < 2) mesh_edges <= mesh_edges + 1;

  assign checks_off = host_edges < 2 || mesh_edges < 2;
`else
  assign checks_off = !host_was_reset || !mesh_was_reset;
`endif

  // Host reset: every ready and valid output and the interrupt low
  host_ports_quiet_in_reset :
  assert property (@(posedge clk_host) disable iff (checks_off) !rst_host_n |->
      !s_axi_awready && !s_axi_wready && !s_axi_bvalid && !s_axi_arready && !s_axi_rvalid &&
      !s_axis_tready && !m_axis_tvalid && !irq)
  else $error("top ports: a ready, valid or irq output is high in the host reset");

  // Mesh reset: the input stream takes nothing once the host can have seen the reset, which is
  // three host edges through its synchronizer
  stream_closed_in_mesh_reset :
  assert property (@(posedge clk_host) disable iff (checks_off) (!rst_mesh_n) [* 4] |-> !s_axis_tready)
  else $error("top ports: s_axis_tready high while the mesh is in reset");

  // Reset cover points
  reset_host_address_taken_early :
  cover property (@(posedge clk_host) disable iff (checks_off)
      $rose(rst_host_n) ##[1:3] (s_axi_arready || s_axi_awready));

  reset_mesh_read_answered :
  cover property (@(posedge clk_host) disable iff (checks_off) !rst_mesh_n && s_axi_rvalid);

endmodule

bind chw_top chw_top_port_checker u_top_port_checker (
    .clk_mesh     (clk_mesh),
    .rst_mesh_n   (rst_mesh_n),
    .clk_host     (clk_host),
    .rst_host_n   (rst_host_n),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready (s_axi_wready),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .irq          (irq)
);
