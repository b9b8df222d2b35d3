// Separable input-first switch allocator. Every input first picks one VC whose head flit can use at
// least one of its requested outputs (or is a dropped flit), then every output picks one of the
// inputs asking for it. Both stages use rotating priority and see only registered masks and credits.

module chw_router_alloc
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Heads of the input FIFOs
    input logic           [PORTS-1:0][VCS-1:0] head_valid,
    input chw_port_mask_t [PORTS-1:0][VCS-1:0] head_request,
    input logic           [PORTS-1:0][VCS-1:0] head_drop,

    // Output credits, per output per VC
    input logic [PORTS-1:0][VCS-1:0] credit_available,

    // Per input: the VC served, also one-hot, and the outputs it won
    output logic           [PORTS-1:0]           input_valid,
    output logic           [PORTS-1:0][ VCS-1:0] input_grant,
    output logic           [PORTS-1:0][VC_W-1:0] input_vc,
    output chw_port_mask_t [PORTS-1:0]           input_outputs,

    // Per output: the winning input
    output logic [PORTS-1:0]            output_valid,
    output logic [PORTS-1:0][PORTS-1:0] output_input
);

  // Credit mask per VC over the outputs
  chw_port_mask_t [VCS-1:0] credit_mask;

  for (genvar vc = 0; vc < VCS; vc++) begin : g_credit_mask
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      assign credit_mask[vc][port] = credit_available[port][vc];
    end
  end

  // Input stage
  logic           [PORTS-1:0][VCS-1:0] vc_eligible;
  logic           [PORTS-1:0][VCS-1:0] vc_grant;
  chw_port_mask_t [PORTS-1:0]          input_request;
  logic           [PORTS-1:0]          input_drop;

  for (genvar port = 0; port < PORTS; port++) begin : g_input
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      assign vc_eligible[port][vc] = head_valid[port][vc]
          && (head_drop[port][vc] || ((head_request[port][vc] & credit_mask[vc]) != '0));
    end

    chw_rr_arbiter #(
        .WIDTH(VCS)
    ) vc_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(vc_eligible[port]),
        .advance(input_valid[port]),
        .grant  (vc_grant[port])
    );

    assign input_grant[port] = vc_grant[port];

    always_comb begin
      input_vc[port] = '0;
      input_request[port] = '0;
      input_drop[port] = 1'b0;
      for (int vc = 0; vc < VCS; vc++) begin
        if (vc_grant[port][vc]) begin
          input_vc[port] = VC_W'(vc);
          input_request[port] = head_drop[port][vc] ? '0 : (head_request[port][vc] & credit_mask[vc]);
          input_drop[port] = head_drop[port][vc];
        end
      end
    end
  end

  // Output stage
  logic [PORTS-1:0][PORTS-1:0] output_request;

  for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_output
    for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_request
      assign output_request[output_port][input_port] = input_request[input_port][output_port];
    end

    chw_rr_arbiter #(
        .WIDTH(PORTS)
    ) output_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(output_request[output_port]),
        .advance(1'b1),
        .grant  (output_input[output_port])
    );

    assign output_valid[output_port] = (output_request[output_port] != '0);
  end

  // Outputs won by each input
  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_won
    for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_by_output
      assign input_outputs[input_port][output_port] = output_input[output_port][input_port];
    end
    assign input_valid[input_port] = input_drop[input_port] || (input_outputs[input_port] != '0);
  end

endmodule
