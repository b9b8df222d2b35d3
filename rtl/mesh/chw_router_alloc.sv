// Separable input-first switch allocator. Every input first picks one eligible VC, whose head flit
// had a credit for at least one of its requested outputs or is a dropped flit, then every output
// picks one of the inputs asking for it. Both stages use rotating priority. The VC arbiters take
// the inputs' eligibility flags, registered a cycle ahead, so no logic sits ahead of them. A head
// leaves (input_done) when no output it asks for lacks a credit or went to another input, as the
// output arbiters' passed-over flags tell.

module chw_router_alloc
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Heads of the input FIFOs, with their registered eligibility
    input logic           [PORTS-1:0][VCS-1:0] head_eligible,
    input chw_port_mask_t [PORTS-1:0][VCS-1:0] head_request,
    input logic           [PORTS-1:0][VCS-1:0] head_drop,

    // Output credits, per output per VC
    input logic [PORTS-1:0][VCS-1:0] credit_available,

    // Per input: the VC served, also one-hot, the VC whose head leaves, and the outputs it won
    output logic           [PORTS-1:0]           input_valid,
    output logic           [PORTS-1:0][ VCS-1:0] input_grant,
    output logic           [PORTS-1:0][ VCS-1:0] input_done,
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
  // Requests masked by the exact credits, beside the VC arbiters
  chw_port_mask_t [PORTS-1:0][VCS-1:0] vc_request;
  logic           [PORTS-1:0][VCS-1:0] vc_credited;
  logic           [PORTS-1:0][VCS-1:0] vc_grant;
  logic           [PORTS-1:0][VCS-1:0] vc_passed;
  chw_port_mask_t [PORTS-1:0]          input_request;
  logic           [PORTS-1:0]          input_drop;

  for (genvar port = 0; port < PORTS; port++) begin : g_input
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      assign vc_request[port][vc]  = head_request[port][vc] & credit_mask[vc];
      assign vc_credited[port][vc] = ((head_request[port][vc] & ~credit_mask[vc]) == '0);
    end

    chw_rr_arbiter #(
        .WIDTH(VCS)
    ) vc_arbiter (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(head_eligible[port]),
        .advance(input_valid[port]),
        .grant  (vc_grant[port]),
        .passed (vc_passed[port])
    );

    assign input_grant[port] = vc_grant[port];

    // The grant is one-hot, so the selections are ORs of its terms
    always_comb begin
      input_vc[port] = '0;
      input_request[port] = '0;
      input_drop[port] = 1'b0;
      for (int vc = 0; vc < VCS; vc++) begin
        input_vc[port] = input_vc[port] | (vc_grant[port][vc] ? VC_W'(vc) : '0);
        input_request[port] = input_request[port]
            | (vc_request[port][vc] & {PORTS{vc_grant[port][vc] && !head_drop[port][vc]}});
        input_drop[port] = input_drop[port] || (vc_grant[port][vc] && head_drop[port][vc]);
      end
    end
  end

  // Output stage
  logic [PORTS-1:0][PORTS-1:0] output_request;
  logic [PORTS-1:0][PORTS-1:0] output_passed;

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
        .grant  (output_input[output_port]),
        .passed (output_passed[output_port])
    );

    assign output_valid[output_port] = (output_request[output_port] != '0);
  end

  // Outputs won and lost by each input
  chw_port_mask_t [PORTS-1:0] input_lost;

  for (genvar input_port = 0; input_port < PORTS; input_port++) begin : g_won
    for (genvar output_port = 0; output_port < PORTS; output_port++) begin : g_by_output
      assign input_outputs[input_port][output_port] = output_input[output_port][input_port];
      assign input_lost[input_port][output_port] = output_passed[output_port][input_port];
    end
    assign input_valid[input_port] = input_drop[input_port]
        || ((input_request[input_port] & ~input_lost[input_port]) != '0);

    for (genvar vc = 0; vc < VCS; vc++) begin : g_done
      assign input_done[input_port][vc] = vc_grant[input_port][vc] && (head_drop[input_port][vc]
          || (vc_credited[input_port][vc] && (input_lost[input_port] == '0)));
    end
  end

  // The VC arbiters' passed-over flags are not needed
  logic unused_vc_passed;

  assign unused_vc_passed = ^vc_passed;

endmodule
