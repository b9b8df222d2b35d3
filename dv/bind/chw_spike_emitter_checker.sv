// Assertions on the spike emitter

module chw_spike_emitter_checker
  import chw_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH  = 4,
    parameter int unsigned MGMT_WAIT_MAX = 16
) (
    input logic clk,
    input logic rst_n,
    input logic seq_lane_start,
    input logic emit_seq_done,
    input logic lanes_emit_valid,
    input logic [LANE_NEURON_W-1:0] lanes_emit_row,
    input logic [LANES-1:0] lanes_emit_fired,
    input logic lanes_emit_done,
    input logic emit_lanes_busy,
    input logic core_ni_spike_valid,
    input chw_out_spike_t core_ni_spike,
    input logic ni_core_spike_ready,
    input logic ni_core_mesh_in_reset,
    input logic mgmt_axon_out_valid,
    input logic mgmt_axon_out_write,
    input logic [$clog2(WIN_AXON_OUT_WORDS)-1:0] mgmt_axon_out_addr,
    input logic [MGMT_DATA_W-1:0] mgmt_axon_out_wdata,
    input logic axon_out_mgmt_ready,
    input logic axon_out_mgmt_rvalid,
    input logic [MGMT_DATA_W-1:0] axon_out_mgmt_rdata,
    input logic [NEURONS-1:0] pending_q,
    input logic pick,
    input logic [NEURON_W-1:0] pick_neuron,
    input logic dropping,
    input logic fetch_valid_q,
    input logic [$clog2(BUFFER_DEPTH):0] buffer_count_q,
    input logic lanes_done_q,
    input logic flit_taken_q
);

  // Rows never overwrite a spike still waiting
  logic [LANES-1:0] row_pending;

  always_comb begin
    for (int i = 0; i < LANES; i++) row_pending[i] = pending_q[LANES*lanes_emit_row+i];
  end

  a_no_spike_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lanes_emit_valid && !dropping) |-> ((row_pending & lanes_emit_fired) == '0))
  else $error("a fired neuron of row %0d was still pending", lanes_emit_row);

  a_pick_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> pending_q[pick_neuron])
  else $error("picked neuron %0d was not pending", pick_neuron);

  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (buffer_count_q + ($clog2(
      BUFFER_DEPTH
  ) + 1)'(fetch_valid_q)) <= ($clog2(
      BUFFER_DEPTH
  ) + 1)'(BUFFER_DEPTH))
  else $error("row buffer overrun");

  // Service bound
  // Fired rows arrive in row order, so a pending neuron of row r waits only for the pending
  // neurons of lower rows in its own lane, at most r of them. Its lane is granted at least once
  // in every LANES picks while it has a neuron pending, so the neuron is picked within
  // (r + 1) * LANES picks of the emitter after it fired. We keep one count of all picks and note
  // it when a neuron fires, which costs a row of flops per cycle rather than a counter per neuron.
  localparam int unsigned PICKS_W = 32;

  logic [PICKS_W-1:0] picks_q;
  logic [PICKS_W-1:0] fired_at_q[NEURONS];

  function automatic logic [PICKS_W-1:0] pick_bound(input int unsigned neuron);
    return PICKS_W'((neuron / LANES + 1) * LANES);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picks_q <= '0;
    end else if (pick) begin
      picks_q <= picks_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_emit_valid) begin
      for (int i = 0; i < LANES; i++) begin
        if (lanes_emit_fired[i]) fired_at_q[LANES*lanes_emit_row+i] <= picks_q + PICKS_W'(pick);
      end
    end
  end

  a_service_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick |-> (picks_q - fired_at_q[pick_neuron]) < pick_bound(
      pick_neuron
  ))
  else
    $error(
        "neuron %0d picked after %0d picks, more than (row + 1) * %0d",
        pick_neuron,
        picks_q - fired_at_q[pick_neuron],
        LANES
    );

  // Flit handshake with the network interface
  a_flit_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (core_ni_spike_valid && !ni_core_spike_ready) |=>
      ni_core_mesh_in_reset || (core_ni_spike_valid && $stable(
      core_ni_spike
  )))
  else $error("flit changed or withdrawn under backpressure");

  a_flit_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    core_ni_spike_valid |-> (core_ni_spike.dcount != '0) &&
      (core_ni_spike.route.mcast || (core_ni_spike.dcount == DCOUNT_W'(1))))
  else $error("flit with a bad destination count");

  // No flit of a step cut by a mesh reset is offered, from the reset until the next step starts
  logic mesh_reset_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_reset_seen_q <= 1'b0;
    end else if (ni_core_mesh_in_reset) begin
      mesh_reset_seen_q <= 1'b1;
    end else if (seq_lane_start) begin
      mesh_reset_seen_q <= 1'b0;
    end
  end

  a_flit_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_core_mesh_in_reset || mesh_reset_seen_q |-> !core_ni_spike_valid)
  else $error("flit of a step cut by a mesh reset offered before the next step");

  // Completion
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    emit_seq_done |-> lanes_done_q && (pending_q == '0) && (buffer_count_q == '0) && !core_ni_spike_valid)
  else $error("emit_seq_done with spikes left");

  a_done_counted :
  assert property (@(posedge clk) disable iff (!rst_n) emit_seq_done |-> !flit_taken_q)
  else $error("emit_seq_done before the last flit was counted");

  a_start_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_lane_start |-> !emit_lanes_busy && !core_ni_spike_valid)
  else $error("update started before the previous step's spikes were out");

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) emit_seq_done |=> !emit_seq_done)
  else $error("emit_seq_done longer than one cycle");

  a_lanes_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_emit_done |-> !lanes_done_q)
  else $error("second lanes done in one step");

  // Management within the wait bound
  int unsigned waited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waited_q <= 0;
    end else if (mgmt_axon_out_valid && !axon_out_mgmt_ready) begin
      waited_q <= waited_q + 1;
    end else begin
      waited_q <= 0;
    end
  end

  a_mgmt_wait :
  assert property (@(posedge clk) disable iff (!rst_n) waited_q < MGMT_WAIT_MAX)
  else $error("axon table access waited %0d cycles", waited_q);

  a_mgmt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) (mgmt_axon_out_valid && !axon_out_mgmt_ready) |=>
    mgmt_axon_out_valid && $stable(
      mgmt_axon_out_write
  ) && $stable(
      mgmt_axon_out_addr
  ) && $stable(
      mgmt_axon_out_wdata
  ))
  else $error("axon table request withdrawn");

  a_mgmt_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mgmt_axon_out_valid && axon_out_mgmt_ready) |-> ##3 axon_out_mgmt_rvalid)
  else $error("axon table access not answered");

  a_mgmt_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) axon_out_mgmt_rvalid |-> $past(
      mgmt_axon_out_valid && axon_out_mgmt_ready, 3
  ))
  else $error("axon table response without an access");

  a_mgmt_write_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (axon_out_mgmt_rvalid && $past(mgmt_axon_out_write, 3)) |-> (axon_out_mgmt_rdata == '0))
  else $error("axon table write answered with data %h", axon_out_mgmt_rdata);

endmodule

bind chw_spike_emitter chw_spike_emitter_checker #(
    .BUFFER_DEPTH (BUFFER_DEPTH),
    .MGMT_WAIT_MAX(MGMT_WAIT_MAX)
) u_checker (.*);
