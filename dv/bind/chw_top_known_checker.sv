// Top ports: every control output is known from the end of the first resets on

module chw_top_known_checker #(
    parameter int unsigned CORES = 1
) (
    input logic                         clk_mesh,
    input logic                         rst_mesh_n,
    input logic             [CORES-1:0] rst_core_n,
    input logic                         clk_host,
    input logic                         rst_host_n,
    input logic                         s_axi_awready,
    input logic                         s_axi_wready,
    input logic                         s_axi_bvalid,
    input logic             [      1:0] s_axi_bresp,
    input logic                         s_axi_arready,
    input logic                         s_axi_rvalid,
    input logic             [      1:0] s_axi_rresp,
    input logic                         s_axi_rlast,
    input logic                         s_axis_tready,
    input logic                         m_axis_tvalid,
    input logic                         m_axis_tlast,
    input logic                         irq
);

  // Each domain's reset seen low and then high again
  // A netlist starts from X, so nothing is checked before every domain has had its reset. The
  // check then stays on for the rest of the run, later resets included.
  bit host_seen_low = 1'b0;
  bit mesh_seen_low = 1'b0;
  bit [CORES-1:0] core_seen_low = '0;
  bit host_done = 1'b0;
  bit mesh_done = 1'b0;
  bit [CORES-1:0] core_done = '0;
  logic checks_on;

  always @(negedge rst_host_n) host_seen_low = 1'b1;
  always @(negedge rst_mesh_n) mesh_seen_low = 1'b1;
  always @(posedge rst_host_n) if (host_seen_low) host_done = 1'b1;
  always @(posedge rst_mesh_n) if (mesh_seen_low) mesh_done = 1'b1;

  for (genvar core = 0; core < CORES; core++) begin : g_core
    always @(negedge rst_core_n[core]) core_seen_low[core] = 1'b1;
    always @(posedge rst_core_n[core]) if (core_seen_low[core]) core_done[core] = 1'b1;
  end

  assign checks_on = host_done && mesh_done && (&core_done);

  // Valids, readies and the interrupt
  host_controls_known :
  assert property (@(posedge clk_host) checks_on |->
      !$isunknown({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid,
                   s_axis_tready, m_axis_tvalid, irq}))
  else
    $error("top ports: a valid, ready or irq output is unknown after reset (%b)",
           {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid,
            s_axis_tready, m_axis_tvalid, irq});

  // The same outputs seen at mesh edges, so an unknown that comes and goes between host edges is caught too
  mesh_edge_controls_known :
  assert property (@(posedge clk_mesh) checks_on |->
      !$isunknown({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid,
                   s_axis_tready, m_axis_tvalid, irq}))
  else $error("top ports: a valid, ready or irq output is unknown at a mesh edge after reset");

  // Response codes and last flags with their valid
  write_response_known :
  assert property (@(posedge clk_host) checks_on && s_axi_bvalid |-> !$isunknown(s_axi_bresp))
  else $error("top ports: bresp unknown with bvalid");

  read_response_known :
  assert property (@(posedge clk_host) checks_on && s_axi_rvalid |->
      !$isunknown({s_axi_rresp, s_axi_rlast}))
  else $error("top ports: rresp or rlast unknown with rvalid");

  stream_last_known :
  assert property (@(posedge clk_host) checks_on && m_axis_tvalid |-> !$isunknown(m_axis_tlast))
  else $error("top ports: m_axis_tlast unknown with m_axis_tvalid");

endmodule

bind chw_top chw_top_known_checker #(
    .CORES($bits(rst_core_n))
) u_top_known_checker (
    .clk_mesh     (clk_mesh),
    .rst_mesh_n   (rst_mesh_n),
    .rst_core_n   (rst_core_n),
    .clk_host     (clk_host),
    .rst_host_n   (rst_host_n),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready (s_axi_wready),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arready(s_axi_arready),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axis_tready(s_axis_tready),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tlast (m_axis_tlast),
    .irq          (irq)
);
