// Synapse engine: inbox, axon fetch, row buffer, unpacker and contribution stages of one core.
// Integrate walks the inbox, fetches each spike's list from the input axon table and unpacks the
// lists from the synapse SRAM into up to four events a cycle for the accumulators. The whole
// pipeline behind the fetch moves in lock step into an output queue and holds while the queue
// holds more than four events, so the stream order never depends on timing.

module chw_synapse_engine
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

    // Sequencer
    input  logic               seq_syn_start,
    input  logic [ STEP_W-1:0] seq_syn_step,
    input  logic [COUNT_W-1:0] seq_syn_needed,
    input  logic               ni_core_mesh_in_reset,
    output logic               syn_seq_done,
    output logic [COUNT_W-1:0] syn_seq_spikes,
    output logic [COUNT_W-1:0] syn_seq_collisions,
    output logic [COUNT_W-1:0] syn_seq_events,
    output logic [COUNT_W-1:0] syn_seq_stalls,

    // Accumulators
    output logic           [  UNPACK_WIDTH-1:0] syn_acc_valid,
    output chw_syn_event_t [  UNPACK_WIDTH-1:0] syn_acc_event,
    input  logic           [UNPACK_TAKEN_W-1:0] acc_syn_taken,
    input  logic           [UNPACK_TAKEN_W-1:0] acc_syn_applied,

    // Management window WIN_SYNAPSE
    input  logic                       mgmt_synapse_valid,
    input  logic                       mgmt_synapse_write,
    input  logic [SYN_WORD_ADDR_W-1:0] mgmt_synapse_addr,
    input  logic [    MGMT_DATA_W-1:0] mgmt_synapse_wdata,
    output logic                       synapse_mgmt_ready,
    output logic                       synapse_mgmt_rvalid,
    output logic [    MGMT_DATA_W-1:0] synapse_mgmt_rdata,

    // Management window WIN_AXON_IN
    input  logic                   mgmt_axon_in_valid,
    input  logic                   mgmt_axon_in_write,
    input  logic [     AXON_W-1:0] mgmt_axon_in_addr,
    input  logic [MGMT_DATA_W-1:0] mgmt_axon_in_wdata,
    output logic                   axon_in_mgmt_ready,
    output logic                   axon_in_mgmt_rvalid,
    output logic [MGMT_DATA_W-1:0] axon_in_mgmt_rdata,

    // Management window WIN_INBOX, and the init clear
    input  logic                   mgmt_inbox_valid,
    input  logic                   mgmt_inbox_write,
    input  logic [       AXON_W:0] mgmt_inbox_addr,
    input  logic [MGMT_DATA_W-1:0] mgmt_inbox_wdata,
    output logic                   inbox_mgmt_ready,
    output logic                   inbox_mgmt_rvalid,
    output logic [MGMT_DATA_W-1:0] inbox_mgmt_rdata,
    input  logic                   mgmt_inbox_clear,

    // Learning engine: walked inbox words, and the sweep mode, in which the learning engine walks
    // the axons and takes the unpacker's raw entries in place of the contribution stages
    output logic                                              inbox_learn_word_valid,
    output logic [AXON_WORD_INDEX_W-1:0]                      inbox_learn_word_index,
    output logic [   AXON_WORD_BITS-1:0]                      inbox_learn_word_bits,
    input  logic                                              learn_inbox_stall,
    input  logic                                              learn_syn_sweep,
    input  logic                                              learn_syn_hold,
    input  logic                                              learn_syn_sweep_start,
    input  logic                                              learn_fetch_valid,
    input  logic [           AXON_W-1:0]                      learn_fetch_axon,
    input  logic [        PAYLOAD_W-1:0]                      learn_fetch_tag,
    output logic                                              fetch_learn_ready,
    input  logic                                              learn_syn_advance,
    output logic [     UNPACK_WIDTH-1:0]                      syn_learn_valid,
    output logic [     UNPACK_WIDTH-1:0][       NEURON_W-1:0] syn_learn_target,
    output logic [     UNPACK_WIDTH-1:0][   WEIGHT_MAX_W-1:0] syn_learn_field,
    output logic [     UNPACK_WIDTH-1:0][   WIDTH_CODE_W-1:0] syn_learn_width_m1,
    output logic [     UNPACK_WIDTH-1:0]                      syn_learn_signed,
    output logic [     UNPACK_WIDTH-1:0][      PAYLOAD_W-1:0] syn_learn_tag,
    output logic [     UNPACK_WIDTH-1:0][UNPACK_OFFSET_W-1:0] syn_learn_offset,
    output logic [     UNPACK_WIDTH-1:0][   WIDTH_CODE_W-1:0] syn_learn_delay_w,
    output logic [   SYN_BIT_ADDR_W-1:0]                      syn_learn_origin,
    output logic [   RANGE_LENGTH_W-1:0]                      syn_learn_length,
    output logic [   SYN_BIT_ADDR_W-1:0]                      syn_learn_plan_origin,
    output logic [   RANGE_LENGTH_W-1:0]                      syn_learn_plan_length,
    output logic [    UNPACK_STAGES-1:0]                      syn_learn_stage_valid,
    output logic [    UNPACK_STAGES-1:0][ SYN_BIT_ADDR_W-1:0] syn_learn_stage_origin,
    output logic [    UNPACK_STAGES-1:0][ RANGE_LENGTH_W-1:0] syn_learn_stage_length,
    input  logic                                              learn_syn_plan_hold,
    output logic                                              syn_learn_idle,
    input  logic                                              cache_rows_req,
    input  logic                                              cache_rows_write,
    input  logic [   SYN_ROW_ADDR_W-1:0]                      cache_rows_addr,
    input  logic [        SYN_ROW_W-1:0]                      cache_rows_wdata,
    output logic                                              rows_cache_grant,
    output logic [        SYN_ROW_W-1:0]                      rows_cache_rdata,
    input  logic [        ROW_SLOTS-1:0]                      cache_rows_slot_valid,
    input  logic [        ROW_SLOTS-1:0][ SYN_ROW_ADDR_W-1:0] cache_rows_slot_row,
    input  logic [        ROW_SLOTS-1:0][      SYN_ROW_W-1:0] cache_rows_slot_data,
    input  logic [        ROW_SLOTS-1:0]                      cache_rows_slot_changed
);

  localparam int unsigned TAKEN_W = UNPACK_TAKEN_W;

  // Only the slot base and the parity are taken from the step number
  logic unused_step;
  assign unused_step = ^seq_syn_step[STEP_W-1:SLOT_W];

  // Phase state
  logic active_q;
  logic walk_done_q;
  logic [SLOT_W-1:0] slot_base_q;
  logic advance;
  logic finish;
  logic walk_parity;

  // Integrate of step s walks the buffer of step s-1
  assign walk_parity = !seq_syn_step[0];

  // Inbox to fetch
  logic inbox_busy;
  logic inbox_walk_done;
  logic inbox_fetch_valid;
  logic [AXON_W-1:0] inbox_fetch_axon;
  logic [PAYLOAD_W-1:0] inbox_fetch_payload;
  logic fetch_inbox_ready;

  // Sweep mode
  logic sweep;
  logic unpack_advance;
  logic walk_fetch_valid;
  logic [AXON_W-1:0] walk_fetch_axon;
  logic [PAYLOAD_W-1:0] walk_fetch_payload;
  logic fetch_ready;

  assign sweep = LEARNING && learn_syn_sweep;
  assign walk_fetch_valid = sweep ? learn_fetch_valid : inbox_fetch_valid;
  assign walk_fetch_axon = sweep ? learn_fetch_axon : inbox_fetch_axon;
  assign walk_fetch_payload = sweep ? learn_fetch_tag : inbox_fetch_payload;
  assign fetch_inbox_ready = fetch_ready && !sweep;
  assign fetch_learn_ready = fetch_ready && sweep;
  assign unpack_advance = sweep ? learn_syn_advance : advance;

  // Fetch to unpacker
  logic fetch_unpack_valid;
  logic [SYN_BIT_ADDR_W-1:0] fetch_unpack_start;
  logic [GROUP_COUNT_W-1:0] fetch_unpack_groups;
  chw_group_desc_t fetch_unpack_desc;
  logic [PAYLOAD_W-1:0] fetch_unpack_payload;
  logic unpack_fetch_pop;
  logic fetch_idle;

  // Row buffer
  logic unpack_rows_move;
  logic unpack_rows_jump;
  logic unpack_rows_jump_wanted;
  logic [SYN_ROW_ADDR_W-1:0] unpack_rows_head;
  logic unpack_rows_fresh;
  logic unpack_rows_lead_valid;
  logic [SYN_ROW_ADDR_W-1:0] unpack_rows_lead_row;
  logic [SYN_ROW_ADDR_W-1:0] rows_unpack_head;
  logic [ROW_COUNT_W-1:0] rows_unpack_count;
  logic [ROW_COUNT_W-1:0] rows_unpack_ready;
  logic [ROW_COUNT_W-1:0] rows_unpack_landed;
  logic [SYN_ROW_ADDR_W-1:0] rows_unpack_lead_row;
  logic [LEAD_COUNT_W-1:0] rows_unpack_lead_count;
  logic rows_unpack_lead_copy;
  logic [LEAD_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_lead_data;
  logic [ROW_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_data;

  // Unpacker to contribution stages
  logic [UNPACK_WIDTH-1:0] unpack_weight_valid;
  logic [UNPACK_WIDTH-1:0][NEURON_W-1:0] unpack_weight_target;
  logic [UNPACK_WIDTH-1:0][DELAY_MAX_W-1:0] unpack_weight_delay;
  logic [UNPACK_WIDTH-1:0][WEIGHT_MAX_W-1:0] unpack_weight_field;
  logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] unpack_weight_width_m1;
  logic [UNPACK_WIDTH-1:0] unpack_weight_signed;
  logic [UNPACK_WIDTH-1:0][EXP_W-1:0] unpack_weight_exponent;
  logic [UNPACK_WIDTH-1:0][DELAY_MAX_W-1:0] unpack_weight_base;
  logic [UNPACK_WIDTH-1:0][PAYLOAD_W-1:0] unpack_weight_payload;
  logic unpack_idle;

  logic [UNPACK_WIDTH-1:0] weight_syn_valid;
  chw_syn_event_t [UNPACK_WIDTH-1:0] weight_syn_event;
  logic [UNPACK_WIDTH-1:0] product_valid;

  chw_inbox u_inbox (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ni_core_spike_valid   (ni_core_spike_valid),
      .ni_core_spike         (ni_core_spike),
      .core_ni_spike_ready   (core_ni_spike_ready),
      .seq_syn_start         (seq_syn_start),
      .syn_inbox_phase       (active_q),
      .syn_inbox_parity      (walk_parity),
      .seq_syn_needed        (seq_syn_needed),
      .ni_core_mesh_in_reset (ni_core_mesh_in_reset),
      .inbox_syn_busy        (inbox_busy),
      .inbox_syn_walk_done   (inbox_walk_done),
      .inbox_syn_spikes      (syn_seq_spikes),
      .inbox_syn_collisions  (syn_seq_collisions),
      .inbox_fetch_valid     (inbox_fetch_valid),
      .inbox_fetch_axon      (inbox_fetch_axon),
      .inbox_fetch_payload   (inbox_fetch_payload),
      .fetch_inbox_ready     (fetch_inbox_ready),
      .mgmt_inbox_valid      (mgmt_inbox_valid),
      .mgmt_inbox_write      (mgmt_inbox_write),
      .mgmt_inbox_addr       (mgmt_inbox_addr),
      .mgmt_inbox_wdata      (mgmt_inbox_wdata),
      .inbox_mgmt_ready      (inbox_mgmt_ready),
      .inbox_mgmt_rvalid     (inbox_mgmt_rvalid),
      .inbox_mgmt_rdata      (inbox_mgmt_rdata),
      .mgmt_inbox_clear      (mgmt_inbox_clear),
      .inbox_learn_word_valid(inbox_learn_word_valid),
      .inbox_learn_word_index(inbox_learn_word_index),
      .inbox_learn_word_bits (inbox_learn_word_bits),
      .learn_inbox_stall     (LEARNING && learn_inbox_stall)
  );

  chw_syn_fetch u_fetch (
      .clk                 (clk),
      .rst_n               (rst_n),
      .inbox_fetch_valid   (walk_fetch_valid),
      .inbox_fetch_axon    (walk_fetch_axon),
      .inbox_fetch_payload (walk_fetch_payload),
      .fetch_inbox_ready   (fetch_ready),
      .fetch_unpack_valid  (fetch_unpack_valid),
      .fetch_unpack_start  (fetch_unpack_start),
      .fetch_unpack_groups (fetch_unpack_groups),
      .fetch_unpack_desc   (fetch_unpack_desc),
      .fetch_unpack_payload(fetch_unpack_payload),
      .unpack_fetch_pop    (unpack_fetch_pop),
      .fetch_syn_idle      (fetch_idle),
      .mgmt_axon_in_valid  (mgmt_axon_in_valid),
      .mgmt_axon_in_write  (mgmt_axon_in_write),
      .mgmt_axon_in_addr   (mgmt_axon_in_addr),
      .mgmt_axon_in_wdata  (mgmt_axon_in_wdata),
      .axon_in_mgmt_ready  (axon_in_mgmt_ready),
      .axon_in_mgmt_rvalid (axon_in_mgmt_rvalid),
      .axon_in_mgmt_rdata  (axon_in_mgmt_rdata)
  );

  chw_syn_rows u_rows (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .syn_rows_restart       (seq_syn_start || (LEARNING && learn_syn_sweep_start)),
      .syn_rows_active        (active_q || sweep),
      .unpack_rows_move       (unpack_rows_move),
      .unpack_rows_jump       (unpack_rows_jump),
      .unpack_rows_jump_wanted(unpack_rows_jump_wanted),
      .unpack_rows_head       (unpack_rows_head),
      .unpack_rows_fresh      (unpack_rows_fresh),
      .unpack_rows_lead_valid (unpack_rows_lead_valid),
      .unpack_rows_lead_row   (unpack_rows_lead_row),
      .rows_unpack_head       (rows_unpack_head),
      .rows_unpack_count      (rows_unpack_count),
      .rows_unpack_ready      (rows_unpack_ready),
      .rows_unpack_landed     (rows_unpack_landed),
      .rows_unpack_lead_row   (rows_unpack_lead_row),
      .rows_unpack_lead_count (rows_unpack_lead_count),
      .rows_unpack_lead_copy  (rows_unpack_lead_copy),
      .rows_unpack_lead_data  (rows_unpack_lead_data),
      .rows_unpack_data       (rows_unpack_data),
      .mgmt_synapse_valid     (mgmt_synapse_valid),
      .mgmt_synapse_write     (mgmt_synapse_write),
      .mgmt_synapse_addr      (mgmt_synapse_addr),
      .mgmt_synapse_wdata     (mgmt_synapse_wdata),
      .synapse_mgmt_ready     (synapse_mgmt_ready),
      .synapse_mgmt_rvalid    (synapse_mgmt_rvalid),
      .synapse_mgmt_rdata     (synapse_mgmt_rdata),
      .syn_rows_sweep         (LEARNING && learn_syn_hold),
      .cache_rows_req         (sweep && cache_rows_req),
      .cache_rows_write       (cache_rows_write),
      .cache_rows_addr        (cache_rows_addr),
      .cache_rows_wdata       (cache_rows_wdata),
      .rows_cache_grant       (rows_cache_grant),
      .rows_cache_rdata       (rows_cache_rdata),
      .cache_rows_slot_valid  (sweep ? cache_rows_slot_valid : '0),
      .cache_rows_slot_row    (cache_rows_slot_row),
      .cache_rows_slot_data   (cache_rows_slot_data),
      .cache_rows_slot_changed(sweep ? cache_rows_slot_changed : '0)
  );

  chw_syn_unpack #(
      .LEARNING(LEARNING)
  ) u_unpack (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .syn_unpack_advance       (unpack_advance),
      .fetch_unpack_valid       (fetch_unpack_valid),
      .fetch_unpack_start       (fetch_unpack_start),
      .fetch_unpack_groups      (fetch_unpack_groups),
      .fetch_unpack_desc        (fetch_unpack_desc),
      .fetch_unpack_payload     (fetch_unpack_payload),
      .unpack_fetch_pop         (unpack_fetch_pop),
      .unpack_rows_move         (unpack_rows_move),
      .unpack_rows_jump         (unpack_rows_jump),
      .unpack_rows_jump_wanted  (unpack_rows_jump_wanted),
      .unpack_rows_head         (unpack_rows_head),
      .unpack_rows_fresh        (unpack_rows_fresh),
      .unpack_rows_lead_valid   (unpack_rows_lead_valid),
      .unpack_rows_lead_row     (unpack_rows_lead_row),
      .rows_unpack_head         (rows_unpack_head),
      .rows_unpack_count        (rows_unpack_count),
      .rows_unpack_ready        (rows_unpack_ready),
      .rows_unpack_landed       (rows_unpack_landed),
      .rows_unpack_lead_row     (rows_unpack_lead_row),
      .rows_unpack_lead_count   (rows_unpack_lead_count),
      .rows_unpack_lead_copy    (rows_unpack_lead_copy),
      .rows_unpack_lead_data    (rows_unpack_lead_data),
      .rows_unpack_data         (rows_unpack_data),
      .unpack_weight_valid      (unpack_weight_valid),
      .unpack_weight_target     (unpack_weight_target),
      .unpack_weight_delay      (unpack_weight_delay),
      .unpack_weight_field      (unpack_weight_field),
      .unpack_weight_width_m1   (unpack_weight_width_m1),
      .unpack_weight_signed     (unpack_weight_signed),
      .unpack_weight_exponent   (unpack_weight_exponent),
      .unpack_weight_base       (unpack_weight_base),
      .unpack_weight_payload    (unpack_weight_payload),
      .unpack_syn_idle          (unpack_idle),
      .unpack_learn_origin      (syn_learn_origin),
      .unpack_learn_length      (syn_learn_length),
      .unpack_learn_offset      (syn_learn_offset),
      .unpack_learn_delay_w     (syn_learn_delay_w),
      .unpack_learn_plan_origin (syn_learn_plan_origin),
      .unpack_learn_plan_length (syn_learn_plan_length),
      .unpack_learn_stage_valid (syn_learn_stage_valid),
      .unpack_learn_stage_origin(syn_learn_stage_origin),
      .unpack_learn_stage_length(syn_learn_stage_length),
      .syn_unpack_sweep         (sweep),
      .learn_unpack_hold        (sweep && learn_syn_plan_hold)
  );

  // Raw entries of the sweep
  assign syn_learn_valid = sweep ? unpack_weight_valid : '0;
  assign syn_learn_target = unpack_weight_target;
  assign syn_learn_field = unpack_weight_field;
  assign syn_learn_width_m1 = unpack_weight_width_m1;
  assign syn_learn_signed = unpack_weight_signed;
  assign syn_learn_tag = unpack_weight_payload;
  assign syn_learn_idle = fetch_idle && unpack_idle;

  for (genvar k = 0; k < UNPACK_WIDTH; k++) begin : g_weight
    chw_syn_weight u_weight (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .syn_weight_advance    (unpack_advance),
        .syn_weight_slot_base  (slot_base_q),
        .unpack_weight_valid   (unpack_weight_valid[k] && !sweep),
        .unpack_weight_target  (unpack_weight_target[k]),
        .unpack_weight_delay   (unpack_weight_delay[k]),
        .unpack_weight_field   (unpack_weight_field[k]),
        .unpack_weight_width_m1(unpack_weight_width_m1[k]),
        .unpack_weight_signed  (unpack_weight_signed[k]),
        .unpack_weight_exponent(unpack_weight_exponent[k]),
        .unpack_weight_base    (unpack_weight_base[k]),
        .unpack_weight_payload (unpack_weight_payload[k]),
        .weight_syn_valid      (weight_syn_valid[k]),
        .weight_syn_event      (weight_syn_event[k]),
        .weight_syn_pending    (product_valid[k])
    );
  end

  // Output queue
  // The queue holds two groups of events. The oldest four are offered, the taken prefix leaves
  // and the rest move to the front. The pipeline behind it advances whenever the queue holds at
  // most four events, which is known from a register, so the accumulators' take decision only
  // steers the queue and never holds the pipeline in the cycle it is made.
  // The take is applied a cycle late. The events stay in out_event_q one more cycle and the
  // registered skip picks the offered window past the ones taken, so the take loads only the
  // skip, the count and the valids rather than every entry of the queue.
  localparam int unsigned OUT_DEPTH = 2 * UNPACK_WIDTH;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned LANE_INDEX_W = $clog2(UNPACK_WIDTH);
  localparam int unsigned TAKES = UNPACK_WIDTH + 1;

  chw_syn_event_t [OUT_DEPTH-1:0] out_event_q;
  logic [OUT_COUNT_W-1:0] out_count_q;
  logic [UNPACK_WIDTH-1:0] out_valid_q;
  logic [OUT_COUNT_W-1:0] offered_count;
  logic [OUT_COUNT_W-1:0] incoming_count;
  logic out_stalled;

  assign advance = out_count_q <= OUT_COUNT_W'(UNPACK_WIDTH);
  assign offered_count = advance ? out_count_q : OUT_COUNT_W'(UNPACK_WIDTH);
  assign out_stalled = OUT_COUNT_W'(acc_syn_taken) != offered_count;

  // The contribution stages hand over a prefix of their lanes
  always_comb begin
    incoming_count = '0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      if (weight_syn_valid[k]) begin
        incoming_count = OUT_COUNT_W'(k + 1);
      end
    end
  end

  // Count and valids after each possible take, which then only picks one
  logic [TAKES-1:0][OUT_COUNT_W-1:0] count_after;
  logic [TAKES-1:0][UNPACK_WIDTH-1:0] valid_after;

  always_comb begin
    for (int t = 0; t < TAKES; t++) begin
      count_after[t] = out_count_q - OUT_COUNT_W'(unsigned'(t)) + (advance ? incoming_count : '0);
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        valid_after[t][k] = OUT_COUNT_W'(unsigned'(k)) < count_after[t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= '0;
      out_valid_q <= '0;
    end else begin
      out_count_q <= count_after[acc_syn_taken];
      out_valid_q <= valid_after[acc_syn_taken];
    end
  end

  // Skip, one-hot, in copies: one for the low neuron bits of each offered event, which set the
  // bank, one for the rest of each offered event and one for the queue's move
  // Synthesis merges the copies' flops, but the muxes built from them keep the bank bits' path
  // short. The loop through the accumulators' take lost over 200 ps with a single skip.
  logic [UNPACK_WIDTH-1:0][TAKES-1:0] out_bank_skip_q;
  logic [UNPACK_WIDTH-1:0][TAKES-1:0] out_rest_skip_q;
  logic [TAKES-1:0] out_move_skip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        out_bank_skip_q[k] <= TAKES'(1);
        out_rest_skip_q[k] <= TAKES'(1);
      end
      out_move_skip_q <= TAKES'(1);
    end else begin
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        out_bank_skip_q[k] <= TAKES'(1) << acc_syn_taken;
        out_rest_skip_q[k] <= TAKES'(1) << acc_syn_taken;
      end
      out_move_skip_q <= TAKES'(1) << acc_syn_taken;
    end
  end

  // Queue move: the kept events, which start at the skip, then the incoming ones
  localparam int unsigned EVENT_W = $bits(chw_syn_event_t);

  chw_syn_event_t [OUT_DEPTH-1:0] out_event_next;

  always_comb begin
    for (int k = 0; k < OUT_DEPTH; k++) begin
      logic [EVENT_W-1:0] kept;
      kept = '0;
      for (int t = 0; t < TAKES; t++) begin
        kept = kept | ({EVENT_W{out_move_skip_q[t]}} & out_event_q[(k+t)%OUT_DEPTH]);
      end
      if (OUT_COUNT_W'(k) < out_count_q) begin
        out_event_next[k] = kept;
      end else begin
        out_event_next[k] = weight_syn_event[LANE_INDEX_W'(OUT_COUNT_W'(k)-out_count_q)];
      end
    end
  end

  always_ff @(posedge clk) begin
    out_event_q <= out_event_next;
  end

  // Offered window
  localparam int unsigned BANK_BITS = 2 * LANE_W;
  localparam int unsigned ROW_BITS = NEURON_W - BANK_BITS;

  always_comb begin
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      syn_acc_event[k] = '0;
      for (int t = 0; t < TAKES; t++) begin
        syn_acc_event[k].neuron[BANK_BITS-1:0] |= {BANK_BITS{out_bank_skip_q[k][t]}} &
            out_event_q[k+t].neuron[BANK_BITS-1:0];
        syn_acc_event[k].neuron[NEURON_W-1:BANK_BITS] |= {ROW_BITS{out_rest_skip_q[k][t]}} &
            out_event_q[k+t].neuron[NEURON_W-1:BANK_BITS];
        syn_acc_event[k].slot |= {SLOT_W{out_rest_skip_q[k][t]}} & out_event_q[k+t].slot;
        syn_acc_event[k].value |= {ACC_W{out_rest_skip_q[k][t]}} & out_event_q[k+t].value;
      end
    end
  end

  assign syn_acc_valid = out_valid_q;

  // Phase and completion
  assign finish = active_q && walk_done_q && !inbox_busy && fetch_idle && unpack_idle &&
      (product_valid == '0) && (weight_syn_valid == '0) && (out_count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      walk_done_q <= 1'b0;
      slot_base_q <= '0;
      syn_seq_done <= 1'b0;
    end else begin
      syn_seq_done <= finish;
      if (seq_syn_start) begin
        active_q <= 1'b1;
        walk_done_q <= 1'b0;
        slot_base_q <= seq_syn_step[SLOT_W-1:0];
      end else begin
        if (inbox_walk_done) begin
          walk_done_q <= 1'b1;
        end
        if (finish) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  // Event and stall counts of the running integrate
  // The take of each cycle is registered before it is added, which keeps the accumulators' take
  // decision apart from the 32-bit adds. The last take is counted in the cycle after it, which is
  // before the done goes out. Events are counted from the accumulators' own take, not from the
  // queue's, because the queue's also holds the events that a discarded walk drops.
  logic [TAKEN_W-1:0] taken_q;
  logic stalled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      stalled_q <= 1'b0;
      syn_seq_events <= '0;
      syn_seq_stalls <= '0;
    end else if (seq_syn_start) begin
      taken_q <= '0;
      stalled_q <= 1'b0;
      syn_seq_events <= '0;
      syn_seq_stalls <= '0;
    end else begin
      taken_q <= acc_syn_applied;
      stalled_q <= out_stalled;
      syn_seq_events <= syn_seq_events + COUNT_W'(taken_q);
      syn_seq_stalls <= syn_seq_stalls + COUNT_W'(stalled_q);
    end
  end

endmodule
