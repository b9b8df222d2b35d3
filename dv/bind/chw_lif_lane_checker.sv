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
    input logic valid_s6,
    input logic fire_s6,
    input logic refractory_s6,
    input logic [REFRACT_W-1:0] refractory_next_s6
);

  localparam int unsigned LATENCY = 6;

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_lane_valid |-> ##LATENCY lane_lanes_valid)
  else $error("lane result missing %0d cycles after its state", LATENCY);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) lane_lanes_valid |-> $past(
      lanes_lane_valid, LATENCY
  ))
  else $error("lane result without a state");

  a_refractory_no_fire :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_s6 && refractory_s6) |-> !fire_s6)
  else $error("a refractory neuron fired");

  a_refractory_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (valid_s6 && !refractory_s6 && !fire_s6) |-> (refractory_next_s6 == '0))
  else $error("refractory counter loaded without a spike");

  a_payload_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_lanes_valid |-> (lane_lanes_fire ? (lane_lanes_payload <= PAYLOAD_BINARY) : (lane_lanes_payload == '0)))
  else $error("payload %0d out of range", lane_lanes_payload);

  a_spare_zero :
  assert property (@(posedge clk) disable iff (!rst_n) lane_lanes_valid |-> (lane_lanes_state.spare == '0))
  else $error("spare state bits written");

endmodule

bind chw_lif_lane chw_lif_lane_checker u_checker (.*);
