// Neuromorphic core: the inbox and synapse engine, the dendritic accumulators, the eight LIF lanes,
// the spike emitter, the sequencer and the management engine, all in the core clock. The core talks
// to the core side of its network interface and to its barrier leaf, both of which sit in the tile,
// and every signal it drives toward them comes from its own flops, so no path runs through the core
// from one tile unit to another. The learning build adds the learning engine, which marks the
// histories of the axons integrate walks and runs the end-of-epoch sweep through the synapse
// engine after emit.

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

  localparam int unsigned UNITS = CORE_MGMT_UNITS;
  localparam int unsigned OFFSET_W = SYN_WORD_ADDR_W;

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
  logic [COUNT_W-1:0] lanes_seq_comp_errors;
  logic emit_seq_done;
  logic [COUNT_W-1:0] emit_seq_flits;

  // Synapse events
  logic [UNPACK_WIDTH-1:0] syn_acc_valid;
  chw_syn_event_t [UNPACK_WIDTH-1:0] syn_acc_event;
  logic [UNPACK_WIDTH-1:0] steer_acc_valid;
  logic [UNPACK_TAKEN_W-1:0] acc_syn_taken;
  logic [UNPACK_TAKEN_W-1:0] steer_syn_taken;
  logic [UNPACK_TAKEN_W-1:0] discard_count;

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
  logic [CORE_PHASE_W-1:0] seq_mgmt_phase;
  logic seq_mgmt_done;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_step_count;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_total_count;
  logic [COUNT_W-1:0] seq_mgmt_step_comp_errors;
  logic [COUNT_W-1:0] seq_mgmt_total_comp_errors;

  // Learning engine
  logic [EPOCH_POS_W-1:0] seq_learn_epoch_pos;
  logic seq_learn_active;
  logic [EPOCH_W-1:0] seq_learn_epoch_len;
  logic [REWARD_W-1:0] seq_learn_reward;
  logic seq_learn_sweep_start;
  logic learn_seq_walk_busy;
  logic learn_seq_done;
  logic learn_mgmt_init_busy;
  chw_learn_config_t mgmt_learn_config;
  logic inbox_learn_word_valid;
  logic [AXON_WORD_INDEX_W-1:0] inbox_learn_word_index;
  logic [AXON_WORD_BITS-1:0] inbox_learn_word_bits;
  logic learn_inbox_stall;
  logic learn_syn_sweep;
  logic learn_syn_hold;
  logic learn_syn_sweep_start;
  logic learn_fetch_valid;
  logic [AXON_W-1:0] learn_fetch_axon;
  logic [PAYLOAD_W-1:0] learn_fetch_tag;
  logic fetch_learn_ready;
  logic learn_syn_advance;
  logic [UNPACK_WIDTH-1:0] syn_learn_valid;
  logic [UNPACK_WIDTH-1:0][NEURON_W-1:0] syn_learn_target;
  logic [UNPACK_WIDTH-1:0][WEIGHT_MAX_W-1:0] syn_learn_field;
  logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] syn_learn_width_m1;
  logic [UNPACK_WIDTH-1:0] syn_learn_signed;
  logic [UNPACK_WIDTH-1:0][PAYLOAD_W-1:0] syn_learn_tag;
  logic [UNPACK_WIDTH-1:0][UNPACK_OFFSET_W-1:0] syn_learn_offset;
  logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] syn_learn_delay_w;
  logic [SYN_BIT_ADDR_W-1:0] syn_learn_origin;
  logic [RANGE_LENGTH_W-1:0] syn_learn_length;
  logic [SYN_BIT_ADDR_W-1:0] syn_learn_plan_origin;
  logic [RANGE_LENGTH_W-1:0] syn_learn_plan_length;
  logic [UNPACK_STAGES-1:0] syn_learn_stage_valid;
  logic [UNPACK_STAGES-1:0][SYN_BIT_ADDR_W-1:0] syn_learn_stage_origin;
  logic [UNPACK_STAGES-1:0][RANGE_LENGTH_W-1:0] syn_learn_stage_length;
  logic learn_syn_plan_hold;
  logic syn_learn_idle;
  logic cache_rows_req;
  logic cache_rows_write;
  logic [SYN_ROW_ADDR_W-1:0] cache_rows_addr;
  logic [SYN_ROW_W-1:0] cache_rows_wdata;
  logic rows_cache_grant;
  logic [SYN_ROW_W-1:0] rows_cache_rdata;
  logic [ROW_SLOTS-1:0] cache_rows_slot_valid;
  logic [ROW_SLOTS-1:0][SYN_ROW_ADDR_W-1:0] cache_rows_slot_row;
  logic [ROW_SLOTS-1:0][SYN_ROW_W-1:0] cache_rows_slot_data;
  logic [ROW_SLOTS-1:0] cache_rows_slot_changed;
  logic [LANES-1:0] learn_lanes_post_read_valid;
  logic [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index;
  chw_trace_t [LANES-1:0] lanes_learn_post_read_data;
  logic lanes_learn_any_from_root;
  logic learn_lanes_reverse_start;
  logic lanes_learn_reverse_done;
  logic learn_lanes_close_start;
  logic lanes_learn_close_done;
  logic mgmt_pre_valid;
  logic pre_mgmt_ready;
  logic pre_mgmt_rvalid;
  logic [MGMT_DATA_W-1:0] pre_mgmt_rdata;

  // Boundary registers
  // The mesh-side reset flag is taken through a flop, because the emitter's valid, the management
  // engine's ready and the sequencer's release ready all fall with it. Each unit still sees the
  // flag before its crossing reopens, since the crossings' own ready and valid are low meanwhile.
  logic mesh_in_reset_q;
  logic buffer_syn_spike_valid;
  chw_spike_t buffer_syn_spike;
  logic syn_buffer_spike_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mesh_in_reset_q <= 1'b0;
    end else begin
      mesh_in_reset_q <= ni_core_mesh_in_reset;
    end
  end

  // Inbound spikes pass a two-entry buffer, so the ready toward the interface is a flop and not
  // the inbox's collision, management and walk decision on the arriving flit's parity. We flush
  // it while the mesh side is in reset, as its crossing is, so no flit from before the reset can
  // reach the inbox after it.
  chw_skid_buffer #(
      .WIDTH($bits(chw_spike_t))
  ) u_spike_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (mesh_in_reset_q),
      .in_valid (ni_core_spike_valid),
      .in_data  (ni_core_spike),
      .in_ready (core_ni_spike_ready),
      .out_valid(buffer_syn_spike_valid),
      .out_data (buffer_syn_spike),
      .out_ready(syn_buffer_spike_ready)
  );

  // Sequencer
  chw_core_seq #(
      .LEARNING(LEARNING)
  ) u_seq (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .leaf_core_release_valid   (leaf_core_release_valid),
      .leaf_core_release         (leaf_core_release),
      .core_leaf_release_ready   (core_leaf_release_ready),
      .core_leaf_record          (core_leaf_record),
      .ni_core_mesh_in_reset     (mesh_in_reset_q),
      .seq_syn_start             (seq_syn_start),
      .seq_syn_step              (seq_syn_step),
      .seq_syn_needed            (seq_syn_needed),
      .seq_syn_discard           (seq_syn_discard),
      .syn_seq_done              (syn_seq_done),
      .syn_seq_spikes            (syn_seq_spikes),
      .syn_seq_collisions        (syn_seq_collisions),
      .syn_seq_events            (syn_seq_events),
      .syn_seq_stalls            (syn_seq_stalls),
      .acc_seq_idle              (acc_seq_idle),
      .seq_lane_start            (seq_lane_start),
      .seq_lane_step             (seq_lane_step),
      .lanes_seq_done            (lanes_seq_done),
      .lanes_seq_fired           (lanes_seq_fired),
      .lanes_seq_comp_errors     (lanes_seq_comp_errors),
      .emit_seq_done             (emit_seq_done),
      .emit_seq_flits            (emit_seq_flits),
      .mgmt_seq_hold             (mgmt_seq_hold),
      .mgmt_seq_init             (mgmt_seq_init),
      .seq_mgmt_active           (seq_mgmt_active),
      .seq_mgmt_step             (seq_mgmt_step),
      .seq_mgmt_enabled          (seq_mgmt_enabled),
      .seq_mgmt_phase            (seq_mgmt_phase),
      .seq_mgmt_done             (seq_mgmt_done),
      .seq_mgmt_step_count       (seq_mgmt_step_count),
      .seq_mgmt_total_count      (seq_mgmt_total_count),
      .seq_mgmt_step_comp_errors (seq_mgmt_step_comp_errors),
      .seq_mgmt_total_comp_errors(seq_mgmt_total_comp_errors),
      .seq_learn_epoch_pos       (seq_learn_epoch_pos),
      .seq_learn_active          (seq_learn_active),
      .seq_learn_epoch_len       (seq_learn_epoch_len),
      .seq_learn_reward          (seq_learn_reward),
      .seq_learn_sweep_start     (seq_learn_sweep_start),
      .learn_seq_walk_busy       (learn_seq_walk_busy),
      .learn_seq_done            (learn_seq_done)
  );

  // Inbox and synapse engine
  chw_synapse_engine #(
      .LEARNING(LEARNING)
  ) u_synapse (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ni_core_spike_valid    (buffer_syn_spike_valid),
      .ni_core_spike          (buffer_syn_spike),
      .core_ni_spike_ready    (syn_buffer_spike_ready),
      .seq_syn_start          (seq_syn_start),
      .seq_syn_step           (seq_syn_step),
      .seq_syn_needed         (seq_syn_needed),
      .ni_core_mesh_in_reset  (mesh_in_reset_q),
      .syn_seq_done           (syn_seq_done),
      .syn_seq_spikes         (syn_seq_spikes),
      .syn_seq_collisions     (syn_seq_collisions),
      .syn_seq_events         (syn_seq_events),
      .syn_seq_stalls         (syn_seq_stalls),
      .syn_acc_valid          (syn_acc_valid),
      .syn_acc_event          (syn_acc_event),
      .acc_syn_taken          (steer_syn_taken),
      .acc_syn_applied        (seq_syn_discard ? '0 : acc_syn_taken),
      .mgmt_synapse_valid     (mgmt_unit_valid[UNIT_SYNAPSE]),
      .mgmt_synapse_write     (mgmt_unit_write),
      .mgmt_synapse_addr      (mgmt_unit_addr[SYN_WORD_ADDR_W-1:0]),
      .mgmt_synapse_wdata     (mgmt_unit_wdata),
      .synapse_mgmt_ready     (unit_mgmt_ready[UNIT_SYNAPSE]),
      .synapse_mgmt_rvalid    (unit_mgmt_rvalid[UNIT_SYNAPSE]),
      .synapse_mgmt_rdata     (unit_mgmt_rdata[UNIT_SYNAPSE]),
      .mgmt_axon_in_valid     (mgmt_unit_valid[UNIT_AXON_IN]),
      .mgmt_axon_in_write     (mgmt_unit_write),
      .mgmt_axon_in_addr      (mgmt_unit_addr[AXON_W-1:0]),
      .mgmt_axon_in_wdata     (mgmt_unit_wdata),
      .axon_in_mgmt_ready     (unit_mgmt_ready[UNIT_AXON_IN]),
      .axon_in_mgmt_rvalid    (unit_mgmt_rvalid[UNIT_AXON_IN]),
      .axon_in_mgmt_rdata     (unit_mgmt_rdata[UNIT_AXON_IN]),
      .mgmt_inbox_valid       (mgmt_unit_valid[UNIT_INBOX]),
      .mgmt_inbox_write       (mgmt_unit_write),
      .mgmt_inbox_addr        (mgmt_unit_addr[AXON_W:0]),
      .mgmt_inbox_wdata       (mgmt_unit_wdata),
      .inbox_mgmt_ready       (unit_mgmt_ready[UNIT_INBOX]),
      .inbox_mgmt_rvalid      (unit_mgmt_rvalid[UNIT_INBOX]),
      .inbox_mgmt_rdata       (unit_mgmt_rdata[UNIT_INBOX]),
      .mgmt_inbox_clear       (mgmt_inbox_clear),
      .inbox_learn_word_valid (inbox_learn_word_valid),
      .inbox_learn_word_index (inbox_learn_word_index),
      .inbox_learn_word_bits  (inbox_learn_word_bits),
      .learn_inbox_stall      (learn_inbox_stall),
      .learn_syn_sweep        (learn_syn_sweep),
      .learn_syn_hold         (learn_syn_hold),
      .learn_syn_sweep_start  (learn_syn_sweep_start),
      .learn_fetch_valid      (learn_fetch_valid),
      .learn_fetch_axon       (learn_fetch_axon),
      .learn_fetch_tag        (learn_fetch_tag),
      .fetch_learn_ready      (fetch_learn_ready),
      .learn_syn_advance      (learn_syn_advance),
      .learn_syn_plan_hold    (learn_syn_plan_hold),
      .syn_learn_valid        (syn_learn_valid),
      .syn_learn_target       (syn_learn_target),
      .syn_learn_field        (syn_learn_field),
      .syn_learn_width_m1     (syn_learn_width_m1),
      .syn_learn_signed       (syn_learn_signed),
      .syn_learn_tag          (syn_learn_tag),
      .syn_learn_offset       (syn_learn_offset),
      .syn_learn_delay_w      (syn_learn_delay_w),
      .syn_learn_origin       (syn_learn_origin),
      .syn_learn_length       (syn_learn_length),
      .syn_learn_plan_origin  (syn_learn_plan_origin),
      .syn_learn_plan_length  (syn_learn_plan_length),
      .syn_learn_stage_valid  (syn_learn_stage_valid),
      .syn_learn_stage_origin (syn_learn_stage_origin),
      .syn_learn_stage_length (syn_learn_stage_length),
      .syn_learn_idle         (syn_learn_idle),
      .cache_rows_req         (cache_rows_req),
      .cache_rows_write       (cache_rows_write),
      .cache_rows_addr        (cache_rows_addr),
      .cache_rows_wdata       (cache_rows_wdata),
      .rows_cache_grant       (rows_cache_grant),
      .rows_cache_rdata       (rows_cache_rdata),
      .cache_rows_slot_valid  (cache_rows_slot_valid),
      .cache_rows_slot_row    (cache_rows_slot_row),
      .cache_rows_slot_data   (cache_rows_slot_data),
      .cache_rows_slot_changed(cache_rows_slot_changed)
  );

  // Discarded walk
  // A disabled core, or one whose mesh side was reset, still walks the buffer to empty it, and we
  // take every offered event here so that none reaches the accumulators.
  always_comb begin
    discard_count = '0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      discard_count = discard_count + UNPACK_TAKEN_W'(syn_acc_valid[k]);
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
      .mgmt_acc_valid      (mgmt_unit_valid[UNIT_ACC]),
      .mgmt_acc_write      (mgmt_unit_write),
      .mgmt_acc_addr       (mgmt_unit_addr[$clog2(WIN_ACC_WORDS)-1:0]),
      .mgmt_acc_wdata      (mgmt_unit_wdata),
      .acc_mgmt_ready      (unit_mgmt_ready[UNIT_ACC]),
      .acc_mgmt_rvalid     (unit_mgmt_rvalid[UNIT_ACC]),
      .acc_mgmt_rdata      (unit_mgmt_rdata[UNIT_ACC]),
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
      .lanes_seq_comp_errors      (lanes_seq_comp_errors),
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
      .mgmt_state_valid           (mgmt_unit_valid[UNIT_STATE]),
      .mgmt_state_write           (mgmt_unit_write),
      .mgmt_state_addr            (mgmt_unit_addr[$clog2(WIN_STATE_WORDS)-1:0]),
      .mgmt_state_wdata           (mgmt_unit_wdata),
      .state_mgmt_ready           (unit_mgmt_ready[UNIT_STATE]),
      .state_mgmt_rvalid          (unit_mgmt_rvalid[UNIT_STATE]),
      .state_mgmt_rdata           (unit_mgmt_rdata[UNIT_STATE]),
      .mgmt_profile_valid         (mgmt_unit_valid[UNIT_PROFILE]),
      .mgmt_profile_write         (mgmt_unit_write),
      .mgmt_profile_addr          (mgmt_unit_addr[$clog2(WIN_PROFILE_WORDS)-1:0]),
      .mgmt_profile_wdata         (mgmt_unit_wdata),
      .profile_mgmt_ready         (unit_mgmt_ready[UNIT_PROFILE]),
      .profile_mgmt_rvalid        (unit_mgmt_rvalid[UNIT_PROFILE]),
      .profile_mgmt_rdata         (unit_mgmt_rdata[UNIT_PROFILE]),
      .mgmt_fired_valid           (mgmt_unit_valid[UNIT_FIRED]),
      .mgmt_fired_write           (mgmt_unit_write),
      .mgmt_fired_addr            (mgmt_unit_addr[$clog2(WIN_FIRED_WORDS)-1:0]),
      .mgmt_fired_wdata           (mgmt_unit_wdata),
      .fired_mgmt_ready           (unit_mgmt_ready[UNIT_FIRED]),
      .fired_mgmt_rvalid          (unit_mgmt_rvalid[UNIT_FIRED]),
      .fired_mgmt_rdata           (unit_mgmt_rdata[UNIT_FIRED]),
      .mgmt_payload_valid         (mgmt_unit_valid[UNIT_PAYLOAD]),
      .mgmt_payload_write         (mgmt_unit_write),
      .mgmt_payload_addr          (mgmt_unit_addr[$clog2(WIN_FIRED_PAYLOAD_WORDS)-1:0]),
      .mgmt_payload_wdata         (mgmt_unit_wdata),
      .payload_mgmt_ready         (unit_mgmt_ready[UNIT_PAYLOAD]),
      .payload_mgmt_rvalid        (unit_mgmt_rvalid[UNIT_PAYLOAD]),
      .payload_mgmt_rdata         (unit_mgmt_rdata[UNIT_PAYLOAD]),
      .mgmt_lanes_init            (mgmt_lanes_init),
      .lanes_mgmt_init_busy       (lanes_mgmt_init_busy),
      .seq_lanes_epoch_pos        (seq_learn_epoch_pos),
      .seq_lanes_learn_active     (seq_learn_active),
      .seq_lanes_epoch_len        (seq_learn_epoch_len),
      .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
      .learn_lanes_post_read_index(learn_lanes_post_read_index),
      .lanes_learn_post_read_data (lanes_learn_post_read_data),
      .lanes_learn_any_from_root  (lanes_learn_any_from_root),
      .learn_lanes_reverse_start  (learn_lanes_reverse_start),
      .lanes_learn_reverse_done   (lanes_learn_reverse_done),
      .learn_lanes_close_start    (learn_lanes_close_start),
      .mgmt_learn_config          (mgmt_learn_config),
      .lanes_learn_close_done     (lanes_learn_close_done),
      .mgmt_post_valid            (mgmt_unit_valid[UNIT_POST]),
      .mgmt_post_write            (mgmt_unit_write),
      .mgmt_post_addr             (mgmt_unit_addr[$clog2(WIN_POST_TRACE_WORDS)-1:0]),
      .mgmt_post_wdata            (mgmt_unit_wdata),
      .post_mgmt_ready            (unit_mgmt_ready[UNIT_POST]),
      .post_mgmt_rvalid           (unit_mgmt_rvalid[UNIT_POST]),
      .post_mgmt_rdata            (unit_mgmt_rdata[UNIT_POST])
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
      .ni_core_mesh_in_reset      (mesh_in_reset_q),
      .mgmt_axon_out_valid        (mgmt_unit_valid[UNIT_AXON_OUT]),
      .mgmt_axon_out_write        (mgmt_unit_write),
      .mgmt_axon_out_addr         (mgmt_unit_addr[$clog2(WIN_AXON_OUT_WORDS)-1:0]),
      .mgmt_axon_out_wdata        (mgmt_unit_wdata),
      .axon_out_mgmt_ready        (unit_mgmt_ready[UNIT_AXON_OUT]),
      .axon_out_mgmt_rvalid       (unit_mgmt_rvalid[UNIT_AXON_OUT]),
      .axon_out_mgmt_rdata        (unit_mgmt_rdata[UNIT_AXON_OUT])
  );

  // Management engine
  chw_mgmt_engine #(
      .LEARNING(LEARNING)
  ) u_mgmt (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .ni_core_req_valid         (ni_core_req_valid),
      .ni_core_req               (ni_core_req),
      .core_ni_req_ready         (core_ni_req_ready),
      .core_ni_rsp_valid         (core_ni_rsp_valid),
      .core_ni_rsp               (core_ni_rsp),
      .ni_core_rsp_ready         (ni_core_rsp_ready),
      .ni_core_mesh_in_reset     (mesh_in_reset_q),
      .mgmt_unit_valid           (mgmt_unit_valid),
      .mgmt_unit_write           (mgmt_unit_write),
      .mgmt_unit_addr            (mgmt_unit_addr),
      .mgmt_unit_wdata           (mgmt_unit_wdata),
      .unit_mgmt_ready           (unit_mgmt_ready),
      .unit_mgmt_rvalid          (unit_mgmt_rvalid),
      .unit_mgmt_rdata           (unit_mgmt_rdata),
      .mgmt_acc_init             (mgmt_acc_init),
      .mgmt_lanes_init           (mgmt_lanes_init),
      .mgmt_inbox_clear          (mgmt_inbox_clear),
      .mgmt_seq_init             (mgmt_seq_init),
      .acc_mgmt_init_busy        (acc_mgmt_init_busy || learn_mgmt_init_busy),
      .lanes_mgmt_init_busy      (lanes_mgmt_init_busy),
      .mgmt_seq_hold             (mgmt_seq_hold),
      .seq_mgmt_active           (seq_mgmt_active),
      .seq_mgmt_step             (seq_mgmt_step),
      .seq_mgmt_enabled          (seq_mgmt_enabled),
      .seq_mgmt_phase            (seq_mgmt_phase),
      .seq_mgmt_done             (seq_mgmt_done),
      .seq_mgmt_step_count       (seq_mgmt_step_count),
      .seq_mgmt_total_count      (seq_mgmt_total_count),
      .seq_mgmt_step_comp_errors (seq_mgmt_step_comp_errors),
      .seq_mgmt_total_comp_errors(seq_mgmt_total_comp_errors),
      .mgmt_learn_config         (mgmt_learn_config)
  );

  // Learning engine
  if (LEARNING) begin : g_learning
    // A disabled or abandoned step walks the inbox without integrating, so it marks no history
    logic history_word_valid;

    assign history_word_valid = inbox_learn_word_valid && seq_learn_active && !seq_syn_discard;

    chw_learning_engine u_learning (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .seq_learn_sweep_start      (seq_learn_sweep_start),
        .learn_seq_done             (learn_seq_done),
        .learn_seq_walk_busy        (learn_seq_walk_busy),
        .seq_learn_epoch_pos        (seq_learn_epoch_pos),
        .seq_learn_epoch_len        (seq_learn_epoch_len),
        .seq_learn_reward           (seq_learn_reward),
        .mgmt_learn_config          (mgmt_learn_config),
        .inbox_learn_word_valid     (history_word_valid),
        .inbox_learn_word_index     (inbox_learn_word_index),
        .inbox_learn_word_bits      (inbox_learn_word_bits),
        .learn_inbox_stall          (learn_inbox_stall),
        .learn_syn_sweep            (learn_syn_sweep),
        .learn_syn_hold             (learn_syn_hold),
        .learn_syn_sweep_start      (learn_syn_sweep_start),
        .learn_fetch_valid          (learn_fetch_valid),
        .learn_fetch_axon           (learn_fetch_axon),
        .learn_fetch_tag            (learn_fetch_tag),
        .fetch_learn_ready          (fetch_learn_ready),
        .learn_syn_advance          (learn_syn_advance),
        .learn_syn_plan_hold        (learn_syn_plan_hold),
        .syn_learn_valid            (syn_learn_valid),
        .syn_learn_target           (syn_learn_target),
        .syn_learn_field            (syn_learn_field),
        .syn_learn_width_m1         (syn_learn_width_m1),
        .syn_learn_signed           (syn_learn_signed),
        .syn_learn_tag              (syn_learn_tag),
        .syn_learn_offset           (syn_learn_offset),
        .syn_learn_delay_w          (syn_learn_delay_w),
        .syn_learn_origin           (syn_learn_origin),
        .syn_learn_length           (syn_learn_length),
        .syn_learn_plan_origin      (syn_learn_plan_origin),
        .syn_learn_plan_length      (syn_learn_plan_length),
        .syn_learn_stage_valid      (syn_learn_stage_valid),
        .syn_learn_stage_origin     (syn_learn_stage_origin),
        .syn_learn_stage_length     (syn_learn_stage_length),
        .syn_learn_idle             (syn_learn_idle),
        .cache_rows_req             (cache_rows_req),
        .cache_rows_write           (cache_rows_write),
        .cache_rows_addr            (cache_rows_addr),
        .cache_rows_wdata           (cache_rows_wdata),
        .rows_cache_grant           (rows_cache_grant),
        .rows_cache_rdata           (rows_cache_rdata),
        .cache_rows_slot_valid      (cache_rows_slot_valid),
        .cache_rows_slot_row        (cache_rows_slot_row),
        .cache_rows_slot_data       (cache_rows_slot_data),
        .cache_rows_slot_changed    (cache_rows_slot_changed),
        .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
        .learn_lanes_post_read_index(learn_lanes_post_read_index),
        .lanes_learn_post_read_data (lanes_learn_post_read_data),
        .lanes_learn_any_from_root  (lanes_learn_any_from_root),
        .learn_lanes_reverse_start  (learn_lanes_reverse_start),
        .lanes_learn_reverse_done   (lanes_learn_reverse_done),
        .learn_lanes_close_start    (learn_lanes_close_start),
        .lanes_learn_close_done     (lanes_learn_close_done),
        .mgmt_pre_valid             (mgmt_pre_valid),
        .mgmt_pre_write             (mgmt_unit_write),
        .mgmt_pre_addr              (mgmt_unit_addr[AXON_W-1:0]),
        .mgmt_pre_wdata             (mgmt_unit_wdata),
        .pre_mgmt_ready             (pre_mgmt_ready),
        .pre_mgmt_rvalid            (pre_mgmt_rvalid),
        .pre_mgmt_rdata             (pre_mgmt_rdata),
        .mgmt_learn_init            (mgmt_acc_init),
        .learn_mgmt_init_busy       (learn_mgmt_init_busy)
    );
  end else begin : g_no_learning
    assign learn_seq_done = 1'b0;
    assign learn_seq_walk_busy = 1'b0;
    assign learn_mgmt_init_busy = 1'b0;
    assign learn_inbox_stall = 1'b0;
    assign learn_syn_sweep = 1'b0;
    assign learn_syn_hold = 1'b0;
    assign learn_syn_sweep_start = 1'b0;
    assign learn_fetch_valid = 1'b0;
    assign learn_fetch_axon = '0;
    assign learn_fetch_tag = '0;
    assign learn_syn_advance = 1'b0;
    assign learn_syn_plan_hold = 1'b0;
    assign cache_rows_req = 1'b0;
    assign cache_rows_write = 1'b0;
    assign cache_rows_addr = '0;
    assign cache_rows_wdata = '0;
    assign cache_rows_slot_valid = '0;
    assign cache_rows_slot_row = '0;
    assign cache_rows_slot_data = '0;
    assign cache_rows_slot_changed = '0;
    assign learn_lanes_post_read_valid = '0;
    assign learn_lanes_post_read_index = '0;
    assign learn_lanes_reverse_start = 1'b0;
    assign learn_lanes_close_start = 1'b0;
    assign pre_mgmt_ready = 1'b0;
    assign pre_mgmt_rvalid = 1'b0;
    assign pre_mgmt_rdata = '0;

    logic unused_learning;
    assign unused_learning = ^{seq_learn_epoch_pos, seq_learn_active, seq_learn_epoch_len,
                               seq_learn_reward, seq_learn_sweep_start, mgmt_learn_config,
                               inbox_learn_word_valid, inbox_learn_word_index,
                               inbox_learn_word_bits, fetch_learn_ready, syn_learn_valid,
                               syn_learn_target, syn_learn_field, syn_learn_width_m1,
                               syn_learn_signed, syn_learn_tag, syn_learn_offset,
                               syn_learn_delay_w, syn_learn_origin, syn_learn_length,
                               syn_learn_plan_origin, syn_learn_plan_length,
                               syn_learn_stage_valid, syn_learn_stage_origin,
                               syn_learn_stage_length, syn_learn_idle,
                               rows_cache_grant, rows_cache_rdata, lanes_learn_post_read_data,
                               lanes_learn_any_from_root, lanes_learn_reverse_done,
                               lanes_learn_close_done, mgmt_pre_valid};
  end

  // Pre trace window
  assign mgmt_pre_valid = mgmt_unit_valid[UNIT_PRE];
  assign unit_mgmt_ready[UNIT_PRE] = pre_mgmt_ready;
  assign unit_mgmt_rvalid[UNIT_PRE] = pre_mgmt_rvalid;
  assign unit_mgmt_rdata[UNIT_PRE] = pre_mgmt_rdata;

  // The lanes take the accumulator values on a fixed two-cycle schedule and need no valid
  logic unused_read_valid;
  assign unused_read_valid = acc_lanes_read_valid;

endmodule
