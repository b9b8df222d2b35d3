// Assertions on the network interface: credits, parity acceptance, barrier counts and management.

module chw_ni_checker
  import chw_pkg::*;
#(
    parameter bit HOST_ROLE = 1'b0,
    parameter int unsigned ROUTER_SPIKE_DEPTH = SPIKE_FIFO_DEPTH,
    parameter int unsigned ROUTER_MGMT_DEPTH = MGMT_FIFO_DEPTH,
    parameter int unsigned INPUT_SPIKE_DEPTH = NI_INPUT_SPIKE_DEPTH,
    parameter int unsigned INPUT_MGMT_DEPTH = NI_INPUT_MGMT_DEPTH
) (
    input logic                     clk_mesh,
    input logic                     rst_mesh_n,
    input logic       [COORD_W-1:0] tile_x,
    input logic       [COORD_W-1:0] tile_y,
    input logic                     router_ni_valid,
    input logic       [   VC_W-1:0] router_ni_vc,
    input logic       [    VCS-1:0] ni_router_credit,
    input logic                     ni_router_valid,
    input logic       [   VC_W-1:0] ni_router_vc,
    input chw_flit_t                ni_router_flit,
    input logic       [    VCS-1:0] router_ni_credit,
    input logic                     node_ni_parity,
    input logic                     node_ni_clear,
    input logic       [COUNT_W-1:0] expected_q,
    input logic       [COUNT_W-1:0] drained_q,
    input logic       [COUNT_W-1:0] received_q,
    input logic       [COUNT_W-1:0] delivered_q,
    input logic                     spike_in_peer_reset,
    input logic                     take_q,
    input logic                     drain_q,
    input logic                     expected_carry_q,
    input logic                     drained_carry_q,
    input logic                     received_carry_q,
    input logic                     delivered_carry_q,
    input logic                     spike_take,
    input logic                     spike_out_take,
    input chw_spike_t               in_spike,
    input logic                     req_out_take,
    input logic       [    VCS-1:0] in_pop,
    input logic       [    VCS-1:0] link_request,
    input logic       [    VCS-1:0] link_grant,
    input chw_flit_t                req_out_flit,
    input chw_flit_t                rsp_out_flit,
    input chw_flit_t                spike_out_flit
);

  localparam int unsigned LEVEL_W = 8;

  // Credits seen at the link
  // Both directions are tracked from the link alone: flits sent less credits returned must
  // stay within the depth of the buffer on the far side.
  logic [VCS-1:0][LEVEL_W-1:0] toward_router_q;
  logic [VCS-1:0][LEVEL_W-1:0] toward_ni_q;
  logic [LEVEL_W-1:0] outstanding_q;

  function automatic int unsigned router_depth(int unsigned vc);
    return (vc == VC_SPIKE) ? ROUTER_SPIKE_DEPTH : ROUTER_MGMT_DEPTH;
  endfunction

  function automatic int unsigned input_depth(int unsigned vc);
    return (vc == VC_SPIKE) ? INPUT_SPIKE_DEPTH : INPUT_MGMT_DEPTH;
  endfunction

  for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
    logic sent;
    logic arrived;
    assign sent = ni_router_valid && (ni_router_vc == VC_W'(vc));
    assign arrived = router_ni_valid && (router_ni_vc == VC_W'(vc));

    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        toward_router_q[vc] <= '0;
        toward_ni_q[vc] <= '0;
      end else begin
        toward_router_q[vc] <= toward_router_q[vc] + LEVEL_W'(sent) - LEVEL_W'(router_ni_credit[vc]);
        toward_ni_q[vc] <= toward_ni_q[vc] + LEVEL_W'(arrived) - LEVEL_W'(ni_router_credit[vc]);
      end
    end

    a_router_room :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        toward_router_q[vc] <= LEVEL_W'(router_depth(
        vc
    )))
    else $error("ni checker: more flits sent on VC %0d than the router has room for", vc);

    a_router_credit_owed :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        !(router_ni_credit[vc] && toward_router_q[vc] == '0 && !sent))
    else $error("ni checker: credit on VC %0d returned with none outstanding", vc);

    a_input_room :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        toward_ni_q[vc] <= LEVEL_W'(input_depth(
        vc
    )))
    else $error("ni checker: input buffer of VC %0d overflows", vc);

    a_input_credit_owed :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        !(ni_router_credit[vc] && toward_ni_q[vc] == '0 && !arrived))
    else $error("ni checker: NI returned a credit on VC %0d for no flit", vc);
  end

  // Parity acceptance
  a_parity_taken :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      spike_take |-> (in_spike.parity == node_ni_parity))
  else $error("ni checker: spike of the other parity taken from the router");

  // Counts
  a_no_count_at_clear :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      node_ni_clear |-> !spike_take && !spike_out_take)
  else $error("ni checker: a flit was counted in the cycle of a release");

  // Nothing is taken or drained in the cycle before a release, whose clear would lose the count
  a_no_take_before_clear :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      node_ni_clear |-> !take_q && !drain_q)
  else $error("ni checker: a flit taken or drained just before a release was not counted");

  // A count's value includes the carry its high half has still to take
  localparam int unsigned LOW_W = COUNT_W / 2;
  logic [COUNT_W:0] expected_value;
  logic [COUNT_W:0] drained_value;
  logic [COUNT_W:0] received_value;
  logic [COUNT_W:0] delivered_value;

  assign expected_value = (COUNT_W + 1)'(expected_q) + ((COUNT_W + 1)'(expected_carry_q) << LOW_W);
  assign drained_value = (COUNT_W + 1)'(drained_q) + ((COUNT_W + 1)'(drained_carry_q) << LOW_W);
  assign received_value = (COUNT_W + 1)'(received_q) + ((COUNT_W + 1)'(received_carry_q) << LOW_W);
  assign delivered_value = (COUNT_W + 1)'(delivered_q) +
      ((COUNT_W + 1)'(delivered_carry_q) << LOW_W);

  a_counts_rise :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      !node_ni_clear |=> (expected_value >= $past(
      expected_value
  )) && (drained_value >= $past(
      drained_value
  )) && (received_value >= $past(
      received_value
  )))
  else $error("ni checker: a barrier count decreased within a step");

  a_delivered_rises :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      !node_ni_clear && !spike_in_peer_reset |=> delivered_value >= $past(
      delivered_value
  ))
  else $error("ni checker: delivered decreased within a step");

  // The delivered count latched with a release has no carry pending
  a_delivered_carry_at_clear :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      node_ni_clear |-> !delivered_carry_q)
  else $error("ni checker: delivered count latched at a release with its carry pending");

  a_delivered_within_received :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) delivered_value <= received_value)
  else $error("ni checker: delivered exceeds received");

  // Management direction
  if (HOST_ROLE) begin : g_host
    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + LEVEL_W'(req_out_take) - LEVEL_W'(in_pop[VC_RSP]);
      end
    end

    a_response_requested :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        in_pop[VC_RSP] |-> (outstanding_q != '0) || req_out_take)
    else $error("ni checker: response taken with no request outstanding");

    a_no_request_to_host :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        !(router_ni_valid && router_ni_vc == VC_W'(VC_REQ)))
    else $error("ni checker: request sent toward the host");
  end else begin : g_core
    assign outstanding_q = '0;

    a_no_response_to_tile :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        !(router_ni_valid && router_ni_vc == VC_W'(VC_RSP)))
    else $error("ni checker: response sent toward a tile");

    // A tile sends no request, and every management flit it sends is a response for the host
    // that names this tile as its source
    chw_mgmt_rsp_t sent_rsp;

    assign sent_rsp = chw_mgmt_rsp_t'(ni_router_flit.body[$bits(chw_mgmt_rsp_t)-1:0]);

    a_tile_sends_own_response :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        ni_router_valid && (ni_router_vc != VC_W'(VC_SPIKE)) |->
        (ni_router_vc == VC_W'(VC_RSP)) && (ni_router_flit.route == unicast_route('0, '0, 1'b1)) &&
        (sent_rsp.src_x == tile_x) && (sent_rsp.src_y == tile_y))
    else $error("ni checker: management flit of a tile that is not its response to the host");
  end

  // Link flit of the granted VC
  chw_flit_t granted_flit;

  always_comb begin
    if (link_grant[VC_REQ]) begin
      granted_flit = req_out_flit;
    end else if (link_grant[VC_RSP]) begin
      granted_flit = rsp_out_flit;
    end else begin
      granted_flit = spike_out_flit;
    end
  end

  a_link_flit_granted :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      (link_grant != '0) |=> ni_router_flit == $past(
      granted_flit
  ))
  else $error("ni checker: link flit differs from the granted VC's flit");

  // Output link
  // Priority rotates past each granted VC, so a VC that keeps requesting is passed over by at most
  // one grant to each other VC.
  for (genvar vc = 0; vc < VCS; vc++) begin : g_link
    logic [1:0] passed_q;

    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        passed_q <= '0;
      end else if (!link_request[vc] || link_grant[vc]) begin
        passed_q <= '0;
      end else if ((link_grant != '0) && (passed_q != '1)) begin
        passed_q <= passed_q + 1'b1;
      end
    end

    a_link_grant_one_hot :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) $onehot0(link_grant))
    else $error("ni checker: more than one VC granted the link");

    a_link_passed_bound :
    assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
        link_request[vc] && !link_grant[vc] && (link_grant != '0) |-> passed_q < 2'(VCS - 1))
    else $error("ni checker: VC %0d passed over by more than %0d grants in a row", vc, VCS - 1);
  end

endmodule

bind chw_ni chw_ni_checker #(
    .HOST_ROLE(HOST_ROLE),
    .ROUTER_SPIKE_DEPTH(ROUTER_SPIKE_DEPTH),
    .ROUTER_MGMT_DEPTH(ROUTER_MGMT_DEPTH),
    .INPUT_SPIKE_DEPTH(INPUT_SPIKE_DEPTH),
    .INPUT_MGMT_DEPTH(INPUT_MGMT_DEPTH)
) u_ni_checker (.*);
