// Proof properties inside the router, one expression each

module chw_router_props
  import chw_pkg::*;
#(
    parameter int unsigned SPIKE_DEPTH = 2,
    parameter int unsigned MGMT_DEPTH = 2,
    parameter int unsigned CREDIT_W = 2,
    parameter int unsigned OCCUPANCY_W = 3,
    parameter int unsigned CREDIT_LIMIT = 2
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic           [PORTS-1:0]                            in_valid,
    input logic           [PORTS-1:0][VC_W-1:0]                  in_vc,
    input logic           [PORTS-1:0][ VCS-1:0]                  in_credit,
    input logic           [PORTS-1:0]                            out_valid,
    input logic           [PORTS-1:0][ VCS-1:0][   CREDIT_W-1:0] credit_count,
    input logic           [PORTS-1:0][ VCS-1:0]                  credit_taken,
    input logic           [PORTS-1:0][ VCS-1:0]                  head_valid,
    input chw_port_mask_t [PORTS-1:0][ VCS-1:0]                  head_request,
    input logic           [PORTS-1:0]                            alloc_input_valid,
    input logic           [PORTS-1:0][VC_W-1:0]                  alloc_input_vc,
    input chw_port_mask_t [PORTS-1:0]                            alloc_input_outputs,
    input logic           [PORTS-1:0]                            alloc_output_valid,
    input logic           [PORTS-1:0]                            pop_valid,
    input logic           [PORTS-1:0][ VCS-1:0][OCCUPANCY_W-1:0] occupancy
);

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic granted_q = 1'b0;

    always_ff @(posedge clk) begin
      granted_q <= rst_n && alloc_output_valid[port];
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        output_follows_grant : assert (out_valid[port] == granted_q);
        grant_within_request :
        assert (!alloc_input_valid[port] || (head_valid[port][alloc_input_vc[port]]
            && (alloc_input_outputs[port] & ~head_request[port][alloc_input_vc[port]]) == '0));
        pop_when_served :
        assert (!pop_valid[port]
            || (head_request[port][alloc_input_vc[port]] & ~alloc_input_outputs[port]) == '0);
      end
    end

    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      logic [OCCUPANCY_W-1:0] balance_q = '0;
      logic [OCCUPANCY_W-1:0] owed_q = '0;
      logic depart_q = 1'b0;
      logic arrive;
      logic depart;

      assign arrive = in_valid[port] && (in_vc[port] == VC_W'(vc));
      assign depart = pop_valid[port] && (alloc_input_vc[port] == VC_W'(vc));

      // Flits in minus flits out, kept modulo a width that the occupancy can never wrap
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          balance_q <= '0;
          owed_q    <= '0;
          depart_q  <= 1'b0;
        end else begin
          balance_q <= balance_q + OCCUPANCY_W'(arrive) - OCCUPANCY_W'(depart);
          owed_q    <= owed_q + OCCUPANCY_W'(depart) - OCCUPANCY_W'(in_credit[port][vc]);
          depart_q  <= depart;
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n) begin
          flit_conserved : assert (balance_q == occupancy[port][vc]);
          occupancy_in_bounds :
          assert (occupancy[port][vc] <= OCCUPANCY_W'((vc == 0) ? SPIKE_DEPTH : MGMT_DEPTH));
          // The local input holds credits back while a table read waits
          credit_after_dequeue :
          assert ((port == int'(PORT_L)) || (in_credit[port][vc] == depart_q));
          credit_for_departure : assert (!in_credit[port][vc] || owed_q != '0);
          credits_owed_in_bounds :
          assert (owed_q <= OCCUPANCY_W'((vc == 0) ? SPIKE_DEPTH : MGMT_DEPTH));
          credit_in_bounds : assert (credit_count[port][vc] <= CREDIT_W'(CREDIT_LIMIT));
          credit_before_send : assert (!credit_taken[port][vc] || credit_count[port][vc] != '0);
        end
      end
    end
  end

endmodule

bind chw_router chw_router_props #(
    .SPIKE_DEPTH (SPIKE_DEPTH),
    .MGMT_DEPTH  (MGMT_DEPTH),
    .CREDIT_W    (CREDIT_W),
    .OCCUPANCY_W (OCCUPANCY_W),
    .CREDIT_LIMIT(MESH_SPIKE_CREDITS)
) router_props (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_valid           (in_valid),
    .in_vc              (in_vc),
    .in_credit          (in_credit),
    .out_valid          (out_valid),
    .credit_count       (credit_count),
    .credit_taken       (credit_taken),
    .head_valid         (head_valid),
    .head_request       (head_request),
    .alloc_input_valid  (alloc_input_valid),
    .alloc_input_vc     (alloc_input_vc),
    .alloc_input_outputs(alloc_input_outputs),
    .alloc_output_valid (alloc_output_valid),
    .pop_valid          (pop_valid),
    .occupancy          (occupancy)
);
