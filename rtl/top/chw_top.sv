// Cahow-SNN array top: a MESH_X by MESH_Y mesh of tiles behind an AXI4 slave and two AXI4-Stream ports.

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

endmodule
