// Router invariants: credits, grants, and flit accounting per input VC

module chw_router_checker
  import chw_pkg::*;
#(
    parameter int unsigned SPIKE_DEPTH = SPIKE_FIFO_DEPTH,
    parameter int unsigned MGMT_DEPTH = MGMT_FIFO_DEPTH,
    parameter int unsigned MESH_SPIKE_CREDITS = SPIKE_FIFO_DEPTH,
    parameter int unsigned MESH_MGMT_CREDITS = MGMT_FIFO_DEPTH,
    parameter int unsigned LOCAL_SPIKE_CREDITS = NI_SPIKE_FIFO_DEPTH,
    parameter int unsigned LOCAL_MGMT_CREDITS = NI_MGMT_FIFO_DEPTH,
    parameter int unsigned WEST_SPIKE_CREDITS = SPIKE_FIFO_DEPTH,
    parameter int unsigned WEST_MGMT_CREDITS = MGMT_FIFO_DEPTH,
    parameter int unsigned CREDIT_W = 5,
    parameter int unsigned OCCUPANCY_W = 4
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic           [PORTS-1:0]                             in_valid,
    input logic           [PORTS-1:0][ VC_W-1:0]                  in_vc,
    input logic           [PORTS-1:0][  VCS-1:0]                  in_credit,
    input logic           [PORTS-1:0]                             out_valid,
    input logic           [PORTS-1:0][  VCS-1:0]                  out_credit,
    input logic           [PORTS-1:0][  VCS-1:0][   CREDIT_W-1:0] credit_count,
    input logic           [PORTS-1:0][  VCS-1:0]                  credit_taken,
    input logic           [PORTS-1:0][  VCS-1:0]                  credit_available_q,
    input logic           [PORTS-1:0][  VCS-1:0]                  head_valid,
    input chw_port_mask_t [PORTS-1:0][  VCS-1:0]                  head_request,
    input logic           [PORTS-1:0]                             alloc_input_valid,
    input logic           [PORTS-1:0][ VC_W-1:0]                  alloc_input_vc,
    input chw_port_mask_t [PORTS-1:0]                             alloc_input_outputs,
    input logic           [PORTS-1:0]                             alloc_output_valid,
    input logic           [PORTS-1:0][PORTS-1:0]                  alloc_output_input,
    input logic           [PORTS-1:0]                             pop_valid,
    input logic           [PORTS-1:0][  VCS-1:0][OCCUPANCY_W-1:0] occupancy
);

  function automatic int unsigned credit_limit(input int unsigned port, input int unsigned vc);
    if (port == int'(PORT_L))
      return (vc == int'(VC_SPIKE)) ? LOCAL_SPIKE_CREDITS : LOCAL_MGMT_CREDITS;
    if (port == int'(PORT_W))
      return (vc == int'(VC_SPIKE)) ? WEST_SPIKE_CREDITS : WEST_MGMT_CREDITS;
    return (vc == int'(VC_SPIKE)) ? MESH_SPIKE_CREDITS : MESH_MGMT_CREDITS;
  endfunction

  // Outputs
  for (genvar port = 0; port < PORTS; port++) begin : g_output
    one_winner :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc_output_input[port]))
    else $error("router output %0d granted to several inputs", port);

    // Grants seen at the previous edge
    logic granted_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        granted_q <= 1'b0;
      end else begin
        granted_q <= alloc_output_valid[port];
      end
    end

    output_follows_grant :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid[port] == granted_q)
    else $error("router output %0d lost a granted flit or sent one it was not granted", port);

    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      credit_in_bounds :
      assert property (@(posedge clk) disable iff (!rst_n)
          credit_count[port][vc] <= CREDIT_W'(credit_limit(
          port, vc
      )))
      else
        $error("router output %0d VC %0d holds more credits than the downstream depth", port, vc);

      credit_flag_matches_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          credit_available_q[port][vc] == (credit_count[port][vc] != '0))
      else $error("router output %0d VC %0d credit flag disagrees with its count", port, vc);

      credit_before_send :
      assert property (@(posedge clk) disable iff (!rst_n)
          credit_taken[port][vc] |-> credit_count[port][vc] != '0)
      else $error("router output %0d VC %0d sent without a credit", port, vc);

      credit_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          out_credit[port][vc] && !credit_taken[port][vc]
          |-> credit_count[port][vc] < CREDIT_W'(credit_limit(
          port, vc
      )))
      else $error("router output %0d VC %0d got a credit it never spent", port, vc);
    end
  end

  // Inputs
  for (genvar port = 0; port < PORTS; port++) begin : g_input
    grant_within_request :
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_input_valid[port] |-> head_valid[port][alloc_input_vc[port]]
        && (alloc_input_outputs[port] & ~head_request[port][alloc_input_vc[port]]) == '0)
    else $error("router input %0d granted an output its head flit did not ask for", port);

    pop_when_served :
    assert property (@(posedge clk) disable iff (!rst_n)
        pop_valid[port]
        |-> (head_request[port][alloc_input_vc[port]] & ~alloc_input_outputs[port]) == '0)
    else $error("router input %0d dequeued a flit with outputs still to serve", port);

    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      logic [31:0] arrived_q;
      logic [31:0] departed_q;
      logic        depart_q;
      logic        arrive;
      logic        depart;

      assign arrive = in_valid[port] && (in_vc[port] == VC_W'(vc));
      assign depart = pop_valid[port] && (alloc_input_vc[port] == VC_W'(vc));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          arrived_q  <= '0;
          departed_q <= '0;
          depart_q   <= 1'b0;
        end else begin
          arrived_q  <= arrived_q + 32'(arrive);
          departed_q <= departed_q + 32'(depart);
          depart_q   <= depart;
        end
      end

      flit_conserved :
      assert property (@(posedge clk) disable iff (!rst_n)
          arrived_q - departed_q == 32'(occupancy[port][vc]))
      else $error("router input %0d VC %0d lost or duplicated a flit", port, vc);

      occupancy_in_bounds :
      assert property (@(posedge clk) disable iff (!rst_n)
          occupancy[port][vc] <= OCCUPANCY_W'((vc == int'(VC_SPIKE)) ? SPIKE_DEPTH : MGMT_DEPTH))
      else $error("router input %0d VC %0d holds more flits than its FIFO depth", port, vc);

      // Credits owed for flits that left. The local input holds them back while a table read waits.
      logic [31:0] owed_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          owed_q <= '0;
        end else begin
          owed_q <= owed_q + 32'(depart) - 32'(in_credit[port][vc]);
        end
      end

      if (port != int'(PORT_L)) begin : g_prompt
        credit_after_dequeue :
        assert property (@(posedge clk) disable iff (!rst_n) in_credit[port][vc] == depart_q)
        else $error("router input %0d VC %0d credit return does not follow its dequeues", port, vc);
      end

      credit_for_departure :
      assert property (@(posedge clk) disable iff (!rst_n) in_credit[port][vc] |-> owed_q != '0)
      else $error("router input %0d VC %0d returned a credit for no dequeue", port, vc);

      credits_owed_in_bounds :
      assert property (@(posedge clk) disable iff (!rst_n)
          owed_q <= 32'((vc == int'(VC_SPIKE)) ? SPIKE_DEPTH : MGMT_DEPTH))
      else $error("router input %0d VC %0d owes more credits than its FIFO depth", port, vc);
    end
  end

endmodule

bind chw_router chw_router_checker #(
    .SPIKE_DEPTH        (SPIKE_DEPTH),
    .MGMT_DEPTH         (MGMT_DEPTH),
    .MESH_SPIKE_CREDITS (MESH_SPIKE_CREDITS),
    .MESH_MGMT_CREDITS  (MESH_MGMT_CREDITS),
    .LOCAL_SPIKE_CREDITS(LOCAL_SPIKE_CREDITS),
    .LOCAL_MGMT_CREDITS (LOCAL_MGMT_CREDITS),
    .WEST_SPIKE_CREDITS (WEST_SPIKE_CREDITS),
    .WEST_MGMT_CREDITS  (WEST_MGMT_CREDITS),
    .CREDIT_W           (CREDIT_W),
    .OCCUPANCY_W        (OCCUPANCY_W)
) router_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .in_valid           (in_valid),
    .in_vc              (in_vc),
    .in_credit          (in_credit),
    .out_valid          (out_valid),
    .out_credit         (out_credit),
    .credit_count       (credit_count),
    .credit_taken       (credit_taken),
    .credit_available_q (credit_available_q),
    .head_valid         (head_valid),
    .head_request       (head_request),
    .alloc_input_valid  (alloc_input_valid),
    .alloc_input_vc     (alloc_input_vc),
    .alloc_input_outputs(alloc_input_outputs),
    .alloc_output_valid (alloc_output_valid),
    .alloc_output_input (alloc_output_input),
    .pop_valid          (pop_valid),
    .occupancy          (occupancy)
);

// Credits an input holds back are exactly those it owes for departed flits and has not returned,
// and only the local input, whose table read can wait, holds any
module chw_router_input_checker
  import chw_pkg::*;
#(
    parameter int unsigned PORT = PORT_L,
    parameter int unsigned SPIKE_DEPTH = SPIKE_FIFO_DEPTH,
    parameter int unsigned MGMT_DEPTH = MGMT_FIFO_DEPTH,
    parameter bit TABLE_READ_PORT = 1'b0,
    parameter int unsigned TABLE_READ_WAIT = 8
) (
    input logic                                                                  clk,
    input logic                                                                  rst_n,
    input logic           [                  VCS-1:0]                            in_credit,
    input logic           [                  VCS-1:0]                            pop,
    input logic                                                                  hold_credits,
    input logic                                                                  table_read_en,
    input logic                                                                  table_read_ready,
    input logic           [$clog2(SPIKE_DEPTH+1)-1:0]                            spike_held,
    input logic           [ $clog2(MGMT_DEPTH+1)-1:0]                            request_held,
    input logic           [ $clog2(MGMT_DEPTH+1)-1:0]                            response_held,
    input logic           [                  VCS-1:0]                            head_valid,
    input logic           [                  VCS-1:0]                            eligible_q,
    input chw_port_mask_t [                  VCS-1:0]                            residual_q,
    input logic           [                  VCS-1:0]                            drop_q,
    input logic           [                  VCS-1:0][ROUTER_ERROR_COUNTERS-1:0] head_error,
    input chw_port_mask_t [                  VCS-1:0]                            head_mask,
    input chw_port_mask_t [                  VCS-1:0]                            credit_idle
);

  logic [VCS-1:0][31:0] held;

  assign held[VC_SPIKE] = 32'(spike_held);
  assign held[VC_REQ] = 32'(request_held);
  assign held[VC_RSP] = 32'(response_held);

  for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
    logic [31:0] owed_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q <= '0;
      end else begin
        owed_q <= owed_q + 32'(pop[vc]) - 32'(in_credit[vc]);
      end
    end

    held_credits_owed :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q == held[vc] + 32'(in_credit[vc]))
    else
      $error("router input %0d VC %0d holds %0d credits but owes %0d", PORT, vc, held[vc], owed_q);

    // A credit returns in the cycle after a dequeue, and a held one in the cycle after the hold
    // ends, unless the local input is holding its credits back.
    credit_after_dequeue :
    assert property (@(posedge clk) disable iff (!rst_n) pop[vc] && !hold_credits |=> in_credit[vc])
    else
      $error("router input %0d VC %0d returned no credit in the cycle after a dequeue", PORT, vc);

    held_credit_returned :
    assert property (@(posedge clk) disable iff (!rst_n)
        (held[vc] != '0) && !hold_credits |=> in_credit[vc])
    else $error("router input %0d VC %0d kept a held credit with the hold over", PORT, vc);

    no_credit_while_held :
    assert property (@(posedge clk) disable iff (!rst_n) hold_credits |=> !in_credit[vc])
    else $error("router input %0d VC %0d returned a credit while holding them back", PORT, vc);

    if (PORT != int'(PORT_L)) begin : g_prompt
      held_only_at_local :
      assert property (@(posedge clk) disable iff (!rst_n) held[vc] == '0)
      else $error("router input %0d VC %0d holds credits back", PORT, vc);
    end
  end

  // Registered requests
  // The eligibility registered in the last cycle must agree with the head it now stands for, the
  // residual mask and drop flag, and the idle credit flags that the last cycle gave.
  chw_port_mask_t [VCS-1:0] credit_idle_q;

  always_ff @(posedge clk) begin
    credit_idle_q <= credit_idle;
  end

  for (genvar vc = 0; vc < VCS; vc++) begin : g_request
    eligible_matches_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        eligible_q[vc] == (head_valid[vc]
        && (drop_q[vc] || ((residual_q[vc] & credit_idle_q[vc]) != '0))))
    else $error("router input %0d VC %0d eligibility disagrees with its head", PORT, vc);

    drop_matches_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[vc] |-> drop_q[vc] == (head_error[vc] != '0))
    else $error("router input %0d VC %0d drop flag disagrees with its head", PORT, vc);

    residual_within_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_valid[vc] |-> (residual_q[vc] & ~head_mask[vc]) == '0)
    else $error("router input %0d VC %0d requests an output outside its head's mask", PORT, vc);
  end

  // Credits are held back exactly while a table read has waited its limit for the port
  localparam int unsigned WAIT_W = $clog2(TABLE_READ_WAIT + 1);

  logic [WAIT_W-1:0] read_waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_waited_q <= '0;
    end else if (!TABLE_READ_PORT || !table_read_en || table_read_ready) begin
      read_waited_q <= '0;
    end else if (read_waited_q != WAIT_W'(TABLE_READ_WAIT)) begin
      read_waited_q <= read_waited_q + 1'b1;
    end
  end

  credits_held_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_credits == (read_waited_q == WAIT_W'(TABLE_READ_WAIT)))
  else $error("router input %0d holds credits %0b after a table read waited %0d cycles", PORT,
              hold_credits, read_waited_q);

endmodule

bind chw_router_input chw_router_input_checker #(
    .PORT       (PORT),
    .SPIKE_DEPTH(SPIKE_DEPTH),
    .MGMT_DEPTH (MGMT_DEPTH),
    .TABLE_READ_PORT(TABLE_READ_PORT),
    .TABLE_READ_WAIT(TABLE_READ_WAIT)
) input_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_credit    (in_credit),
    .pop          (pop),
    .hold_credits (hold_credits),
    .table_read_en(table_read_en),
    .table_read_ready(table_read_ready),
    .spike_held   (g_vc[chw_pkg::VC_SPIKE].held),
    .request_held (g_vc[chw_pkg::VC_REQ].held),
    .response_held(g_vc[chw_pkg::VC_RSP].held),
    .head_valid   (head_valid),
    .eligible_q   (eligible_q),
    .residual_q   (residual_q),
    .drop_q       (drop_q),
    .head_error   (head_error),
    .head_mask    ({g_vc[2].fifo_head[chw_pkg::FLIT_W+:chw_pkg::PORTS],
                    g_vc[1].fifo_head[chw_pkg::FLIT_W+:chw_pkg::PORTS],
                    g_vc[0].fifo_head[chw_pkg::FLIT_W+:chw_pkg::PORTS]}),
    .credit_idle  (credit_idle)
);
