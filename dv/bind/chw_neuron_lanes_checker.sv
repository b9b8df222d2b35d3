// Assertions on the lane sweep and its management ports

module chw_neuron_lanes_checker
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic seq_lane_start,
    input logic lanes_seq_done,
    input logic lanes_acc_read_valid,
    input logic update_busy_q,
    input logic emit_lanes_busy,
    input logic lanes_mgmt_init_busy,
    input logic emit_lanes_payload_read_en,
    input logic mgmt_state_valid,
    input logic mgmt_state_write,
    input logic [$clog2(WIN_STATE_WORDS)-1:0] mgmt_state_addr,
    input logic [MGMT_DATA_W-1:0] mgmt_state_wdata,
    input logic state_mgmt_ready,
    input logic state_mgmt_rvalid,
    input logic mgmt_profile_valid,
    input logic mgmt_profile_write,
    input logic [$clog2(WIN_PROFILE_WORDS)-1:0] mgmt_profile_addr,
    input logic [MGMT_DATA_W-1:0] mgmt_profile_wdata,
    input logic profile_mgmt_ready,
    input logic profile_mgmt_rvalid,
    input logic mgmt_fired_valid,
    input logic fired_mgmt_ready,
    input logic fired_mgmt_rvalid,
    input logic mgmt_payload_valid,
    input logic mgmt_payload_write,
    input logic [$clog2(WIN_FIRED_PAYLOAD_WORDS)-1:0] mgmt_payload_addr,
    input logic [MGMT_DATA_W-1:0] mgmt_payload_wdata,
    input logic payload_mgmt_ready,
    input logic payload_mgmt_rvalid
);

  localparam int unsigned UPDATE_LIMIT = 140;

  // Sweep
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_lane_start |-> !update_busy_q)
  else $error("seq_lane_start while an update runs");

  a_done_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_lane_start |-> ##[1:UPDATE_LIMIT] lanes_seq_done)
  else $error("update did not finish within %0d cycles", UPDATE_LIMIT);

  // Done answers a start
  logic update_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_open_q <= 1'b0;
    end else if (seq_lane_start) begin
      update_open_q <= 1'b1;
    end else if (lanes_seq_done) begin
      update_open_q <= 1'b0;
    end
  end

  a_done_answers_start :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_seq_done |-> update_open_q)
  else $error("update done without a start");

  a_reads_in_update :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_acc_read_valid |-> (update_busy_q || seq_lane_start))
  else $error("accumulator read outside update");

  a_payload_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_lanes_payload_read_en |-> !(mgmt_payload_valid && payload_mgmt_ready))
  else $error("payload read port taken twice");

  // Management only between phases
  a_state_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) state_mgmt_ready |-> !update_busy_q && !seq_lane_start)
  else $error("state port ready during update");

  a_profile_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) profile_mgmt_ready |-> !update_busy_q && !seq_lane_start)
  else $error("profile port ready during update");

  a_fired_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    fired_mgmt_ready |-> !update_busy_q && !emit_lanes_busy && !lanes_mgmt_init_busy)
  else $error("fired port ready while spikes are out");

  a_payload_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    payload_mgmt_ready |-> !update_busy_q && !emit_lanes_busy && !lanes_mgmt_init_busy)
  else $error("payload port ready while spikes are out");

  // Handshakes
  a_state_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (mgmt_state_valid && !state_mgmt_ready) |=>
    mgmt_state_valid && $stable(
      mgmt_state_write
  ) && $stable(
      mgmt_state_addr
  ) && $stable(
      mgmt_state_wdata
  ))
  else $error("state request withdrawn");

  a_profile_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (mgmt_profile_valid && !profile_mgmt_ready) |=>
    mgmt_profile_valid && $stable(
      mgmt_profile_write
  ) && $stable(
      mgmt_profile_addr
  ) && $stable(
      mgmt_profile_wdata
  ))
  else $error("profile request withdrawn");

  a_payload_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (mgmt_payload_valid && !payload_mgmt_ready) |=>
    mgmt_payload_valid && $stable(
      mgmt_payload_write
  ) && $stable(
      mgmt_payload_addr
  ) && $stable(
      mgmt_payload_wdata
  ))
  else $error("payload request withdrawn");

  c_request_wait_state :
  cover property (@(posedge clk) disable iff (!rst_n) mgmt_state_valid && !state_mgmt_ready);

  c_request_wait_profile :
  cover property (@(posedge clk) disable iff (!rst_n) mgmt_profile_valid && !profile_mgmt_ready);

  c_request_wait_payload :
  cover property (@(posedge clk) disable iff (!rst_n) mgmt_payload_valid && !payload_mgmt_ready);

  a_state_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mgmt_state_valid && state_mgmt_ready) |-> ##3 state_mgmt_rvalid)
  else $error("state access not answered");

  a_state_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) state_mgmt_rvalid |-> $past(
      mgmt_state_valid && state_mgmt_ready, 3
  ))
  else $error("state response without an access");

  a_profile_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mgmt_profile_valid && profile_mgmt_ready) |-> ##1 profile_mgmt_rvalid)
  else $error("profile access not answered");

  a_profile_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) profile_mgmt_rvalid |-> $past(
      mgmt_profile_valid && profile_mgmt_ready
  ))
  else $error("profile response without an access");

  a_fired_answer :
  assert property (@(posedge clk) disable iff (!rst_n) (mgmt_fired_valid && fired_mgmt_ready) |-> ##1 fired_mgmt_rvalid)
  else $error("fired access not answered");

  a_fired_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) fired_mgmt_rvalid |-> $past(
      mgmt_fired_valid && fired_mgmt_ready
  ))
  else $error("fired response without an access");

  a_payload_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mgmt_payload_valid && payload_mgmt_ready) |-> ##3 payload_mgmt_rvalid)
  else $error("payload access not answered");

  a_payload_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) payload_mgmt_rvalid |-> $past(
      mgmt_payload_valid && payload_mgmt_ready, 3
  ))
  else $error("payload response without an access");

endmodule

bind chw_neuron_lanes chw_neuron_lanes_checker u_checker (.*);
