// Neuromorphic core: the inbox and synapse engine, the dendritic accumulators, the eight LIF lanes,
// the spike emitter, the sequencer and the management engine, all in the core clock. The core talks
// to the core side of its network interface and to its barrier leaf, both of which sit in the tile.
// The learning engine will join at the inbox walk (pre traces), the sequencer after emit (the
// end-of-epoch sweep) and the pre trace window. The post traces sit in the lanes.

module chw_core
  import chw_pkg::*;
#(
    parameter bit LEARNING = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Inbound spikes
    input  logic       ni_core_spike_valid,
    input  chw_spike_t ni_core_spike,
    output logic       core_ni_spike_ready,

    // Outbound spikes
    output logic           core_ni_spike_valid,
    output chw_out_spike_t core_ni_spike,
    input  logic           ni_core_spike_ready,

    // Management requests and responses
    input  logic          ni_core_req_valid,
    input  chw_mgmt_req_t ni_core_req,
    output logic          core_ni_req_ready,
    output logic          core_ni_rsp_valid,
    output chw_mgmt_rsp_t core_ni_rsp,
    input  logic          ni_core_rsp_ready,

    input logic ni_core_mesh_in_reset,

    // Barrier leaf
    output chw_leaf_rec_t core_leaf_record,
    input  logic          leaf_core_release_valid,
    input  chw_release_t  leaf_core_release,
    output logic          core_leaf_release_ready
);

  localparam int unsigned UNITS = 11;
  localparam int unsigned OFFSET_W = SYN_WORD_ADDR_W;

  localparam int unsigned U_SYNAPSE = 0;
  localparam int unsigned U_AXON_IN = 1;
  localparam int unsigned U_AXON_OUT = 2;
  localparam int unsigned U_STATE = 3;
  localparam int unsigned U_PROFILE = 4;
  localparam int unsigned U_FIRED = 5;
  localparam int unsigned U_PAYLOAD = 6;
  localparam int unsigned U_ACC = 7;
  localparam int unsigned U_INBOX = 8;
  localparam int unsigned U_PRE = 9;
  localparam int unsigned U_POST = 10;

  // Sequencer to the datapath
  logic seq_syn_start;
  logic [STEP_W-1:0] seq_syn_step;
  logic [COUNT_W-1:0] seq_syn_needed;
  logic seq_syn_discard;
  logic syn_seq_done;
  logic [COUNT_W-1:0] syn_seq_spikes;
  logic [COUNT_W-1:0] syn_seq_collisions;
  logic [COUNT_W-1:0] syn_seq_events;
  logic [COUNT_W-1:0] syn_seq_stalls;
  logic acc_seq_idle;
  logic seq_lane_start;
  logic [STEP_W-1:0] seq_lane_step;
  logic lanes_seq_done;
  logic [COUNT_W-1:0] lanes_seq_fired;
  logic emit_seq_done;
  logic [COUNT_W-1:0] emit_seq_flits;

  // Synapse events
  logic [UNPACK_WIDTH-1:0] syn_acc_valid;
  chw_syn_event_t [UNPACK_WIDTH-1:0] syn_acc_event;
  logic [UNPACK_WIDTH-1:0] steer_acc_valid;
  logic [2:0] acc_syn_taken;
  logic [2:0] steer_syn_taken;
  logic [2:0] discard_count;

  // Lanes, accumulators and emitter
  logic lanes_acc_read_valid;
  logic [LANE_NEURON_W-1:0] lanes_acc_read_index;
  logic [SLOT_W-1:0] lanes_acc_read_slot;
  logic acc_lanes_read_valid;
  logic [LANES-1:0][ACC_W-1:0] acc_lanes_read_value;
  logic lanes_emit_valid;
  logic [LANE_NEURON_W-1:0] lanes_emit_row;
  logic [LANES-1:0] lanes_emit_fired;
  logic lanes_emit_done;
  logic emit_lanes_payload_read_en;
  logic [LANE_NEURON_W-1:0] emit_lanes_payload_read_row;
  logic [LANES-1:0][PAYLOAD_W-1:0] lanes_emit_payload_row;
  logic emit_lanes_busy;

  // Management
  logic [UNITS-1:0] mgmt_unit_valid;
  logic mgmt_unit_write;
  logic [OFFSET_W-1:0] mgmt_unit_addr;
  logic [MGMT_DATA_W-1:0] mgmt_unit_wdata;
  logic [UNITS-1:0] unit_mgmt_ready;
  logic [UNITS-1:0] unit_mgmt_rvalid;
  logic [UNITS-1:0][MGMT_DATA_W-1:0] unit_mgmt_rdata;
  logic mgmt_acc_init;
  logic mgmt_lanes_init;
  logic mgmt_inbox_clear;
  logic mgmt_seq_init;
  logic acc_mgmt_init_busy;
  logic lanes_mgmt_init_busy;
  logic mgmt_seq_hold;
  logic seq_mgmt_active;
  logic [STEP_W-1:0] seq_mgmt_step;
  logic seq_mgmt_enabled;
  logic [1:0] seq_mgmt_phase;
  logic seq_mgmt_done;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_step_count;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_total_count;

  // Learning
  chw_learn_config_t mgmt_learn_config;
  logic [EPOCH_POS_W-1:0] seq_lanes_epoch_pos;
  logic seq_lanes_learn_active;
  logic [EPOCH_W-1:0] seq_lanes_epoch_len;
  logic [LANES-1:0] learn_lanes_post_read_valid;
  logic [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index;
  chw_trace_t [LANES-1:0] lanes_learn_post_read_data;
  logic learn_lanes_close_start;
  logic lanes_learn_close_done;

  // Sequencer
  chw_core_seq u_seq (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .leaf_core_release_valid(leaf_core_release_valid),
      .leaf_core_release      (leaf_core_release),
      .core_leaf_release_ready(core_leaf_release_ready),
      .core_leaf_record       (core_leaf_record),
      .ni_core_mesh_in_reset  (ni_core_mesh_in_reset),
      .seq_syn_start          (seq_syn_start),
      .seq_syn_step           (seq_syn_step),
      .seq_syn_needed         (seq_syn_needed),
      .seq_syn_discard        (seq_syn_discard),
      .syn_seq_done           (syn_seq_done),
      .syn_seq_spikes         (syn_seq_spikes),
      .syn_seq_collisions     (syn_seq_collisions),
      .syn_seq_events         (syn_seq_events),
      .syn_seq_stalls         (syn_seq_stalls),
      .acc_seq_idle           (acc_seq_idle),
      .seq_lane_start         (seq_lane_start),
      .seq_lane_step          (seq_lane_step),
      .lanes_seq_done         (lanes_seq_done),
      .lanes_seq_fired        (lanes_seq_fired),
      .emit_seq_done          (emit_seq_done),
      .emit_seq_flits         (emit_seq_flits),
      .mgmt_seq_hold          (mgmt_seq_hold),
      .mgmt_seq_init          (mgmt_seq_init),
      .seq_mgmt_active        (seq_mgmt_active),
      .seq_mgmt_step          (seq_mgmt_step),
      .seq_mgmt_enabled       (seq_mgmt_enabled),
      .seq_mgmt_phase         (seq_mgmt_phase),
      .seq_mgmt_done          (seq_mgmt_done),
      .seq_mgmt_step_count    (seq_mgmt_step_count),
      .seq_mgmt_total_count   (seq_mgmt_total_count)
  );

  // Inbox and synapse engine
  chw_synapse_engine u_synapse (
      .clk                (clk),
      .rst_n              (rst_n),
      .ni_core_spike_valid(ni_core_spike_valid),
      .ni_core_spike      (ni_core_spike),
      .core_ni_spike_ready(core_ni_spike_ready),
      .seq_syn_start      (seq_syn_start),
      .seq_syn_step       (seq_syn_step),
      .seq_syn_needed     (seq_syn_needed),
      .syn_seq_done       (syn_seq_done),
      .syn_seq_spikes     (syn_seq_spikes),
      .syn_seq_collisions (syn_seq_collisions),
      .syn_seq_events     (syn_seq_events),
      .syn_seq_stalls     (syn_seq_stalls),
      .syn_acc_valid      (syn_acc_valid),
      .syn_acc_event      (syn_acc_event),
      .acc_syn_taken      (steer_syn_taken),
      .mgmt_synapse_valid (mgmt_unit_valid[U_SYNAPSE]),
      .mgmt_synapse_write (mgmt_unit_write),
      .mgmt_synapse_addr  (mgmt_unit_addr[SYN_WORD_ADDR_W-1:0]),
      .mgmt_synapse_wdata (mgmt_unit_wdata),
      .synapse_mgmt_ready (unit_mgmt_ready[U_SYNAPSE]),
      .synapse_mgmt_rvalid(unit_mgmt_rvalid[U_SYNAPSE]),
      .synapse_mgmt_rdata (unit_mgmt_rdata[U_SYNAPSE]),
      .mgmt_axon_in_valid (mgmt_unit_valid[U_AXON_IN]),
      .mgmt_axon_in_write (mgmt_unit_write),
      .mgmt_axon_in_addr  (mgmt_unit_addr[AXON_W-1:0]),
      .mgmt_axon_in_wdata (mgmt_unit_wdata),
      .axon_in_mgmt_ready (unit_mgmt_ready[U_AXON_IN]),
      .axon_in_mgmt_rvalid(unit_mgmt_rvalid[U_AXON_IN]),
      .axon_in_mgmt_rdata (unit_mgmt_rdata[U_AXON_IN]),
      .mgmt_inbox_valid   (mgmt_unit_valid[U_INBOX]),
      .mgmt_inbox_write   (mgmt_unit_write),
      .mgmt_inbox_addr    (mgmt_unit_addr[AXON_W:0]),
      .mgmt_inbox_wdata   (mgmt_unit_wdata),
      .inbox_mgmt_ready   (unit_mgmt_ready[U_INBOX]),
      .inbox_mgmt_rvalid  (unit_mgmt_rvalid[U_INBOX]),
      .inbox_mgmt_rdata   (unit_mgmt_rdata[U_INBOX]),
      .mgmt_inbox_clear   (mgmt_inbox_clear)
  );

  // Discarded walk
  // A disabled core, or one whose mesh side was reset, still walks the buffer to empty it, and we
  // take every offered event here so that none reaches the accumulators.
  always_comb begin
    discard_count = '0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      discard_count = discard_count + 3'(syn_acc_valid[k]);
    end
  end

  assign steer_acc_valid = seq_syn_discard ? '0 : syn_acc_valid;
  assign steer_syn_taken = seq_syn_discard ? discard_count : acc_syn_taken;

  // Dendritic accumulators
  chw_dendrite_acc u_acc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .syn_acc_valid       (steer_acc_valid),
      .syn_acc_event       (syn_acc_event),
      .acc_syn_taken       (acc_syn_taken),
      .seq_syn_start       (seq_syn_start),
      .syn_seq_done        (syn_seq_done),
      .acc_seq_idle        (acc_seq_idle),
      .lanes_acc_read_valid(lanes_acc_read_valid),
      .lanes_acc_read_index(lanes_acc_read_index),
      .lanes_acc_read_slot (lanes_acc_read_slot),
      .acc_lanes_read_valid(acc_lanes_read_valid),
      .acc_lanes_read_value(acc_lanes_read_value),
      .mgmt_acc_valid      (mgmt_unit_valid[U_ACC]),
      .mgmt_acc_write      (mgmt_unit_write),
      .mgmt_acc_addr       (mgmt_unit_addr[$clog2(WIN_ACC_WORDS)-1:0]),
      .mgmt_acc_wdata      (mgmt_unit_wdata),
      .acc_mgmt_ready      (unit_mgmt_ready[U_ACC]),
      .acc_mgmt_rvalid     (unit_mgmt_rvalid[U_ACC]),
      .acc_mgmt_rdata      (unit_mgmt_rdata[U_ACC]),
      .mgmt_acc_init       (mgmt_acc_init),
      .acc_mgmt_init_busy  (acc_mgmt_init_busy)
  );

  // Neuron lanes
  chw_neuron_lanes #(
      .LEARNING(LEARNING)
  ) u_lanes (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_lane_start             (seq_lane_start),
      .seq_lane_step              (seq_lane_step),
      .lanes_seq_done             (lanes_seq_done),
      .lanes_seq_fired            (lanes_seq_fired),
      .lanes_acc_read_valid       (lanes_acc_read_valid),
      .lanes_acc_read_index       (lanes_acc_read_index),
      .lanes_acc_read_slot        (lanes_acc_read_slot),
      .acc_lanes_read_value       (acc_lanes_read_value),
      .lanes_emit_valid           (lanes_emit_valid),
      .lanes_emit_row             (lanes_emit_row),
      .lanes_emit_fired           (lanes_emit_fired),
      .lanes_emit_done            (lanes_emit_done),
      .emit_lanes_payload_read_en (emit_lanes_payload_read_en),
      .emit_lanes_payload_read_row(emit_lanes_payload_read_row),
      .lanes_emit_payload_row     (lanes_emit_payload_row),
      .emit_lanes_busy            (emit_lanes_busy),
      .mgmt_state_valid           (mgmt_unit_valid[U_STATE]),
      .mgmt_state_write           (mgmt_unit_write),
      .mgmt_state_addr            (mgmt_unit_addr[$clog2(WIN_STATE_WORDS)-1:0]),
      .mgmt_state_wdata           (mgmt_unit_wdata),
      .state_mgmt_ready           (unit_mgmt_ready[U_STATE]),
      .state_mgmt_rvalid          (unit_mgmt_rvalid[U_STATE]),
      .state_mgmt_rdata           (unit_mgmt_rdata[U_STATE]),
      .mgmt_profile_valid         (mgmt_unit_valid[U_PROFILE]),
      .mgmt_profile_write         (mgmt_unit_write),
      .mgmt_profile_addr          (mgmt_unit_addr[$clog2(WIN_PROFILE_WORDS)-1:0]),
      .mgmt_profile_wdata         (mgmt_unit_wdata),
      .profile_mgmt_ready         (unit_mgmt_ready[U_PROFILE]),
      .profile_mgmt_rvalid        (unit_mgmt_rvalid[U_PROFILE]),
      .profile_mgmt_rdata         (unit_mgmt_rdata[U_PROFILE]),
      .mgmt_fired_valid           (mgmt_unit_valid[U_FIRED]),
      .mgmt_fired_write           (mgmt_unit_write),
      .mgmt_fired_addr            (mgmt_unit_addr[$clog2(WIN_FIRED_WORDS)-1:0]),
      .mgmt_fired_wdata           (mgmt_unit_wdata),
      .fired_mgmt_ready           (unit_mgmt_ready[U_FIRED]),
      .fired_mgmt_rvalid          (unit_mgmt_rvalid[U_FIRED]),
      .fired_mgmt_rdata           (unit_mgmt_rdata[U_FIRED]),
      .mgmt_payload_valid         (mgmt_unit_valid[U_PAYLOAD]),
      .mgmt_payload_write         (mgmt_unit_write),
      .mgmt_payload_addr          (mgmt_unit_addr[$clog2(WIN_FIRED_PAYLOAD_WORDS)-1:0]),
      .mgmt_payload_wdata         (mgmt_unit_wdata),
      .payload_mgmt_ready         (unit_mgmt_ready[U_PAYLOAD]),
      .payload_mgmt_rvalid        (unit_mgmt_rvalid[U_PAYLOAD]),
      .payload_mgmt_rdata         (unit_mgmt_rdata[U_PAYLOAD]),
      .mgmt_lanes_init            (mgmt_lanes_init),
      .lanes_mgmt_init_busy       (lanes_mgmt_init_busy),
      .seq_lanes_epoch_pos        (seq_lanes_epoch_pos),
      .seq_lanes_learn_active     (seq_lanes_learn_active),
      .seq_lanes_epoch_len        (seq_lanes_epoch_len),
      .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
      .learn_lanes_post_read_index(learn_lanes_post_read_index),
      .lanes_learn_post_read_data (lanes_learn_post_read_data),
      .learn_lanes_close_start    (learn_lanes_close_start),
      .mgmt_learn_config          (mgmt_learn_config),
      .lanes_learn_close_done     (lanes_learn_close_done),
      .mgmt_post_valid            (mgmt_unit_valid[U_POST]),
      .mgmt_post_write            (mgmt_unit_write),
      .mgmt_post_addr             (mgmt_unit_addr[$clog2(WIN_POST_TRACE_WORDS)-1:0]),
      .mgmt_post_wdata            (mgmt_unit_wdata),
      .post_mgmt_ready            (unit_mgmt_ready[U_POST]),
      .post_mgmt_rvalid           (unit_mgmt_rvalid[U_POST]),
      .post_mgmt_rdata            (unit_mgmt_rdata[U_POST])
  );

  // Spike emitter
  chw_spike_emitter u_emitter (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_lane_start             (seq_lane_start),
      .seq_lane_step              (seq_lane_step),
      .emit_seq_done              (emit_seq_done),
      .emit_seq_flits             (emit_seq_flits),
      .lanes_emit_valid           (lanes_emit_valid),
      .lanes_emit_row             (lanes_emit_row),
      .lanes_emit_fired           (lanes_emit_fired),
      .lanes_emit_done            (lanes_emit_done),
      .emit_lanes_payload_read_en (emit_lanes_payload_read_en),
      .emit_lanes_payload_read_row(emit_lanes_payload_read_row),
      .lanes_emit_payload_row     (lanes_emit_payload_row),
      .emit_lanes_busy            (emit_lanes_busy),
      .core_ni_spike_valid        (core_ni_spike_valid),
      .core_ni_spike              (core_ni_spike),
      .ni_core_spike_ready        (ni_core_spike_ready),
      .ni_core_mesh_in_reset      (ni_core_mesh_in_reset),
      .mgmt_axon_out_valid        (mgmt_unit_valid[U_AXON_OUT]),
      .mgmt_axon_out_write        (mgmt_unit_write),
      .mgmt_axon_out_addr         (mgmt_unit_addr[$clog2(WIN_AXON_OUT_WORDS)-1:0]),
      .mgmt_axon_out_wdata        (mgmt_unit_wdata),
      .axon_out_mgmt_ready        (unit_mgmt_ready[U_AXON_OUT]),
      .axon_out_mgmt_rvalid       (unit_mgmt_rvalid[U_AXON_OUT]),
      .axon_out_mgmt_rdata        (unit_mgmt_rdata[U_AXON_OUT])
  );

  // Management engine
  chw_mgmt_engine #(
      .LEARNING(LEARNING)
  ) u_mgmt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ni_core_req_valid    (ni_core_req_valid),
      .ni_core_req          (ni_core_req),
      .core_ni_req_ready    (core_ni_req_ready),
      .core_ni_rsp_valid    (core_ni_rsp_valid),
      .core_ni_rsp          (core_ni_rsp),
      .ni_core_rsp_ready    (ni_core_rsp_ready),
      .ni_core_mesh_in_reset(ni_core_mesh_in_reset),
      .mgmt_unit_valid      (mgmt_unit_valid),
      .mgmt_unit_write      (mgmt_unit_write),
      .mgmt_unit_addr       (mgmt_unit_addr),
      .mgmt_unit_wdata      (mgmt_unit_wdata),
      .unit_mgmt_ready      (unit_mgmt_ready),
      .unit_mgmt_rvalid     (unit_mgmt_rvalid),
      .unit_mgmt_rdata      (unit_mgmt_rdata),
      .mgmt_acc_init        (mgmt_acc_init),
      .mgmt_lanes_init      (mgmt_lanes_init),
      .mgmt_inbox_clear     (mgmt_inbox_clear),
      .mgmt_seq_init        (mgmt_seq_init),
      .acc_mgmt_init_busy   (acc_mgmt_init_busy),
      .lanes_mgmt_init_busy (lanes_mgmt_init_busy),
      .mgmt_seq_hold        (mgmt_seq_hold),
      .seq_mgmt_active      (seq_mgmt_active),
      .seq_mgmt_step        (seq_mgmt_step),
      .seq_mgmt_enabled     (seq_mgmt_enabled),
      .seq_mgmt_phase       (seq_mgmt_phase),
      .seq_mgmt_done        (seq_mgmt_done),
      .seq_mgmt_step_count  (seq_mgmt_step_count),
      .seq_mgmt_total_count (seq_mgmt_total_count),
      .mgmt_learn_config    (mgmt_learn_config)
  );

  // The lanes take the accumulator values on a fixed two-cycle schedule and need no valid
  logic unused_read_valid;
  assign unused_read_valid = acc_lanes_read_valid;

  // Learning engine side, until it lands
  // Learning stays off in every epoch, nothing reads or closes the post traces, and the pre
  // trace window answers every access with zero data.
  logic pre_rvalid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_rvalid_q <= 1'b0;
    end else begin
      pre_rvalid_q <= mgmt_unit_valid[U_PRE];
    end
  end

  assign seq_lanes_epoch_pos = '0;
  assign seq_lanes_learn_active = 1'b0;
  assign seq_lanes_epoch_len = '0;
  assign learn_lanes_post_read_valid = '0;
  assign learn_lanes_post_read_index = '0;
  assign learn_lanes_close_start = 1'b0;
  assign unit_mgmt_ready[U_PRE] = 1'b1;
  assign unit_mgmt_rvalid[U_PRE] = pre_rvalid_q;
  assign unit_mgmt_rdata[U_PRE] = '0;

  logic unused_learning;
  assign unused_learning = ^{lanes_learn_post_read_data, lanes_learn_close_done, mgmt_learn_config};

endmodule
