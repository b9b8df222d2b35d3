// Spike flits leaving one router, reported to the reference model for the per-router delivery check
`timescale 1ns / 1ps

module chw_router_monitor
  import chw_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic      [COORD_W-1:0]           tile_x,
    input logic      [COORD_W-1:0]           tile_y,
    input logic      [  PORTS-1:0]           out_valid,
    input logic      [  PORTS-1:0][VC_W-1:0] out_vc,
    input chw_flit_t [  PORTS-1:0]           out_flit
);

  import "DPI-C" function void model_monitor_register(
    input int tile_x,
    input int tile_y
  );
  import "DPI-C" function void model_observe_flit(
    input int tile_x,
    input int tile_y,
    input int port,
    input int route,
    input int spike,
    input int upper_nonzero
  );

  logic registered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      registered_q <= 1'b0;
    end else if (!registered_q) begin
      model_monitor_register(int'(tile_x), int'(tile_y));
      registered_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        if (out_valid[port] && out_vc[port] == VC_SPIKE) begin
          model_observe_flit(int'(tile_x), int'(tile_y), port, int'(out_flit[port].route),
                             int'(out_flit[port].body[$bits(chw_spike_t)-1:0]),
                             int'(|out_flit[port].body[FLIT_BODY_W-1:$bits(chw_spike_t)]));
        end
      end
    end
  end

endmodule
