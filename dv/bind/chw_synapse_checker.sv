// Assertions for chw_synapse_engine: the event handshake, the phase handshake and the management ports.

module chw_synapse_checker
  import chw_pkg::*;
#(
    localparam int unsigned TAKEN_W = $clog2(UNPACK_WIDTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // The sequencer's abandon of the step after a mesh reset
    input logic mesh_abandon,

    // The core's input buffer, which empties while the core sees a mesh reset
    input logic spike_flush,

    input logic       ni_core_spike_valid,
    input chw_spike_t ni_core_spike,
    input logic       core_ni_spike_ready,

    input logic               seq_syn_start,
    input logic [COUNT_W-1:0] seq_syn_needed,
    input logic               syn_seq_done,
    input logic               active_q,

    input logic           [UNPACK_WIDTH-1:0] syn_acc_valid,
    input chw_syn_event_t [UNPACK_WIDTH-1:0] syn_acc_event,
    input logic           [       TAKEN_W-1:0] acc_syn_taken,

    input logic                       mgmt_synapse_valid,
    input logic                       mgmt_synapse_write,
    input logic [SYN_WORD_ADDR_W-1:0] mgmt_synapse_addr,
    input logic                       synapse_mgmt_ready,
    input logic                       synapse_mgmt_rvalid,
    input logic                       mgmt_axon_in_valid,
    input logic                       mgmt_axon_in_write,
    input logic [         AXON_W-1:0] mgmt_axon_in_addr,
    input logic                       axon_in_mgmt_ready,
    input logic                       axon_in_mgmt_rvalid,
    input logic                       mgmt_inbox_valid,
    input logic                       inbox_mgmt_ready,
    input logic                       inbox_mgmt_rvalid
);

  localparam int unsigned MGMT_WAIT_LIMIT = 16;

  // Event stream
  logic [TAKEN_W-1:0] valid_count;
  logic prefix_ok;

  always_comb begin
    valid_count = '0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      valid_count = valid_count + TAKEN_W'(syn_acc_valid[k]);
    end
  end

  // Lanes 0 up to some lane, so one more than the flags carries into the lane above the last
  assign prefix_ok = ((syn_acc_valid + 1'b1) & syn_acc_valid) == '0;

  a_valid_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) prefix_ok)
  else $error("syn_acc_valid is not a prefix: %b", syn_acc_valid);

  a_taken_bound :
  assert property (@(posedge clk) disable iff (!rst_n) acc_syn_taken <= valid_count)
  else $error("acc_syn_taken %0d exceeds the %0d offered events", acc_syn_taken, valid_count);

  a_events_in_integrate :
  assert property (@(posedge clk) disable iff (!rst_n) (syn_acc_valid != '0) |-> active_q);

  // Untaken events come back first and in order
  logic [TAKEN_W-1:0] left_q;
  logic [TAKEN_W-1:0] taken_q;
  chw_syn_event_t [UNPACK_WIDTH-1:0] event_q;
  logic replay_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_q  <= '0;
      taken_q <= '0;
    end else begin
      left_q  <= valid_count - acc_syn_taken;
      taken_q <= acc_syn_taken;
    end
  end

  always_ff @(posedge clk) begin
    event_q <= syn_acc_event;
  end

  always_comb begin
    replay_ok = 1'b1;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      if (TAKEN_W'(k) < left_q) begin
        replay_ok = replay_ok && syn_acc_valid[k] &&
            (syn_acc_event[k] == event_q[TAKEN_W'(k)+taken_q]);
      end
    end
  end

  a_replay_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) replay_ok)
  else $error("untaken synapse events were not offered again in order");

  // Phase handshake
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) seq_syn_start |-> !active_q);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) syn_seq_done |=> !syn_seq_done);

  // A mesh reset clears the needed count under a running integrate
  a_needed_stable :
  assert property (@(posedge clk) disable iff (!rst_n || mesh_abandon) active_q && !seq_syn_start |-> $stable(
      seq_syn_needed
  ));

  // Inbound spikes are held until taken, unless the core's input buffer is flushed
  a_spike_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_core_spike_valid && !core_ni_spike_ready && !spike_flush |=>
      ni_core_spike_valid && $stable(ni_core_spike));

  // Management ports: requests held, one response per access, bounded wait
  int unsigned synapse_wait_q;
  int unsigned axon_wait_q;
  int unsigned synapse_open_q;
  int unsigned axon_open_q;
  int unsigned inbox_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synapse_wait_q <= 0;
      axon_wait_q <= 0;
      synapse_open_q <= 0;
      axon_open_q <= 0;
      inbox_open_q <= 0;
    end else begin
      synapse_wait_q <= (mgmt_synapse_valid && !synapse_mgmt_ready) ? synapse_wait_q + 1 : 0;
      axon_wait_q <= (mgmt_axon_in_valid && !axon_in_mgmt_ready) ? axon_wait_q + 1 : 0;
      synapse_open_q <= synapse_open_q + int'(mgmt_synapse_valid && synapse_mgmt_ready) -
          int'(synapse_mgmt_rvalid);
      axon_open_q <= axon_open_q + int'(mgmt_axon_in_valid && axon_in_mgmt_ready) -
          int'(axon_in_mgmt_rvalid);
      inbox_open_q <= inbox_open_q + int'(mgmt_inbox_valid && inbox_mgmt_ready) -
          int'(inbox_mgmt_rvalid);
    end
  end

  a_synapse_wait :
  assert property (@(posedge clk) disable iff (!rst_n) synapse_wait_q <= MGMT_WAIT_LIMIT);
  a_axon_wait :
  assert property (@(posedge clk) disable iff (!rst_n) axon_wait_q <= MGMT_WAIT_LIMIT);
  a_synapse_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      (synapse_open_q <= 1) && (!synapse_mgmt_rvalid || synapse_open_q == 1));
  a_axon_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axon_open_q <= 1) && (!axon_in_mgmt_rvalid || axon_open_q == 1));
  a_inbox_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      (inbox_open_q <= 1) && (!inbox_mgmt_rvalid || inbox_open_q == 1));
  a_synapse_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgmt_synapse_valid && !synapse_mgmt_ready |=> mgmt_synapse_valid &&
      $stable(
      mgmt_synapse_write
  ) && $stable(
      mgmt_synapse_addr
  ));
  a_axon_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgmt_axon_in_valid && !axon_in_mgmt_ready |=> mgmt_axon_in_valid &&
      $stable(
      mgmt_axon_in_write
  ) && $stable(
      mgmt_axon_in_addr
  ));

endmodule
