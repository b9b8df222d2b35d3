// Assertions on one LIF lane

module chw_lif_lane_checker
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lanes_lane_valid,
    input logic lane_lanes_valid,
    input chw_neuron_state_t lane_lanes_state,
    input logic lane_lanes_fire,
    input logic [PAYLOAD_W-1:0] lane_lanes_payload,
    input chw_neuron_state_t lanes_lane_state,
    input chw_profile_t [PROFILES-1:0] lanes_lane_profiles
);

  localparam int unsigned LATENCY = LIF_LANE_LATENCY;

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_lane_valid |-> ##LATENCY lane_lanes_valid)
  else $error("lane result missing %0d cycles after its state", LATENCY);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) lane_lanes_valid |-> $past(
      lanes_lane_valid, LATENCY
  ))
  else $error("lane result without a state");

  // Refractory count from the state and profile that entered the lane
  logic [LATENCY-1:0][REFRACT_W-1:0] refractory_in_q;
  logic [LATENCY-1:0][REFRACT_W-1:0] period_in_q;
  logic [REFRACT_W-1:0] refractory_in;
  logic [REFRACT_W-1:0] period_in;

  always_ff @(posedge clk) begin
    refractory_in_q <= {refractory_in_q[LATENCY-2:0], lanes_lane_state.refractory};
    period_in_q <= {
      period_in_q[LATENCY-2:0], lanes_lane_profiles[lanes_lane_state.profile].lo.refractory_period
    };
  end

  assign refractory_in = refractory_in_q[LATENCY-1];
  assign period_in = period_in_q[LATENCY-1];

  a_refractory_no_fire :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_lanes_valid && (refractory_in != '0) |->
        !lane_lanes_fire && (lane_lanes_state.refractory == refractory_in - 1'b1))
  else $error("a refractory neuron fired or its count did not step down");

  a_refractory_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_lanes_valid && (refractory_in == '0) |->
        (lane_lanes_state.refractory == (lane_lanes_fire ? period_in : '0)))
  else $error("refractory count %0d after a neuron out of refractory", lane_lanes_state.refractory);

  a_payload_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_lanes_valid |-> (lane_lanes_fire ? (lane_lanes_payload <= PAYLOAD_BINARY) : (lane_lanes_payload == '0)))
  else $error("payload %0d out of range", lane_lanes_payload);

  a_spare_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lane_lanes_valid |-> (lane_lanes_state.spare == '0))
  else $error("spare state bits written");

endmodule

bind chw_lif_lane chw_lif_lane_checker u_checker (.*);
