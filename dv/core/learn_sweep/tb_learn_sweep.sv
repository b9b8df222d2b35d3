// Learning engine with the synapse engine: the history walk of integrate and the end-of-epoch sweep,
// against the learning rule computed here from the specification. The testbench plays the lanes
// (post trace banks with a registered read port, and the close pass) and the sequencer.
`timescale 1ns / 1ps

module tb_learn_sweep;
  import chw_pkg::*;
  import chw_syn_tb_pkg::*;

  localparam real CLOCK_PERIOD = 2.5;
  localparam real SETTLE = 0.1;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned CLOSE_CYCLES = 128;
  localparam real TARGET_RATE = 1.0;

  logic clk;
  logic rst_n;

  // Synapse engine ports
  logic ni_core_spike_valid;
  chw_spike_t ni_core_spike;
  logic core_ni_spike_ready;
  logic seq_syn_start;
  logic [STEP_W-1:0] seq_syn_step;
  logic [COUNT_W-1:0] seq_syn_needed;
  logic syn_seq_done;
  logic [COUNT_W-1:0] syn_seq_spikes;
  logic [COUNT_W-1:0] syn_seq_collisions;
  logic [COUNT_W-1:0] syn_seq_events;
  logic [COUNT_W-1:0] syn_seq_stalls;
  logic [UNPACK_WIDTH-1:0] syn_acc_valid;
  chw_syn_event_t [UNPACK_WIDTH-1:0] syn_acc_event;
  logic [2:0] acc_syn_taken;
  logic mgmt_synapse_valid;
  logic mgmt_synapse_write;
  logic [SYN_WORD_ADDR_W-1:0] mgmt_synapse_addr;
  logic [MGMT_DATA_W-1:0] mgmt_synapse_wdata;
  logic synapse_mgmt_ready;
  logic synapse_mgmt_rvalid;
  logic [MGMT_DATA_W-1:0] synapse_mgmt_rdata;
  logic mgmt_axon_in_valid;
  logic mgmt_axon_in_write;
  logic [AXON_W-1:0] mgmt_axon_in_addr;
  logic [MGMT_DATA_W-1:0] mgmt_axon_in_wdata;
  logic axon_in_mgmt_ready;
  logic axon_in_mgmt_rvalid;
  logic [MGMT_DATA_W-1:0] axon_in_mgmt_rdata;
  logic inbox_mgmt_ready;
  logic inbox_mgmt_rvalid;
  logic [MGMT_DATA_W-1:0] inbox_mgmt_rdata;

  // Learning engine ports
  logic seq_learn_sweep_start;
  logic learn_seq_done;
  logic learn_seq_walk_busy;
  logic [EPOCH_POS_W-1:0] seq_learn_epoch_pos;
  logic [EPOCH_W-1:0] seq_learn_epoch_len;
  logic [REWARD_W-1:0] seq_learn_reward;
  chw_learn_config_t mgmt_learn_config;
  logic inbox_learn_word_valid;
  logic [AXON_W-7:0] inbox_learn_word_index;
  logic [63:0] inbox_learn_word_bits;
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
  logic [UNPACK_WIDTH-1:0][2:0] syn_learn_width_m1;
  logic [UNPACK_WIDTH-1:0] syn_learn_signed;
  logic [UNPACK_WIDTH-1:0][PAYLOAD_W-1:0] syn_learn_tag;
  logic [UNPACK_WIDTH-1:0][6:0] syn_learn_offset;
  logic [UNPACK_WIDTH-1:0][2:0] syn_learn_delay_w;
  logic [SYN_BIT_ADDR_W-1:0] syn_learn_origin;
  logic [7:0] syn_learn_length;
  logic [SYN_BIT_ADDR_W-1:0] syn_learn_plan_origin;
  logic [7:0] syn_learn_plan_length;
  logic [1:0] syn_learn_stage_valid;
  logic [1:0][SYN_BIT_ADDR_W-1:0] syn_learn_stage_origin;
  logic [1:0][7:0] syn_learn_stage_length;
  logic learn_syn_plan_hold;
  logic syn_learn_idle;
  logic cache_rows_req;
  logic cache_rows_write;
  logic [SYN_ROW_ADDR_W-1:0] cache_rows_addr;
  logic [SYN_ROW_W-1:0] cache_rows_wdata;
  logic rows_cache_grant;
  logic [SYN_ROW_W-1:0] rows_cache_rdata;
  logic [3:0] cache_rows_slot_valid;
  logic [3:0][SYN_ROW_ADDR_W-1:0] cache_rows_slot_row;
  logic [3:0][SYN_ROW_W-1:0] cache_rows_slot_data;
  logic [3:0] cache_rows_slot_changed;
  logic [LANES-1:0] learn_lanes_post_read_valid;
  logic [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index;
  chw_trace_t [LANES-1:0] lanes_learn_post_read_data;
  logic learn_lanes_close_start;
  logic lanes_learn_close_done;
  logic mgmt_pre_valid;
  logic mgmt_pre_write;
  logic [AXON_W-1:0] mgmt_pre_addr;
  logic [MGMT_DATA_W-1:0] mgmt_pre_wdata;
  logic pre_mgmt_ready;
  logic pre_mgmt_rvalid;
  logic [MGMT_DATA_W-1:0] pre_mgmt_rdata;
  logic mgmt_learn_init;
  logic learn_mgmt_init_busy;

  chw_synapse_engine #(
      .LEARNING(1'b1)
  ) u_syn (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ni_core_spike_valid    (ni_core_spike_valid),
      .ni_core_spike          (ni_core_spike),
      .core_ni_spike_ready    (core_ni_spike_ready),
      .seq_syn_start          (seq_syn_start),
      .seq_syn_step           (seq_syn_step),
      .seq_syn_needed         (seq_syn_needed),
      .ni_core_mesh_in_reset  (1'b0),
      .syn_seq_done           (syn_seq_done),
      .syn_seq_spikes         (syn_seq_spikes),
      .syn_seq_collisions     (syn_seq_collisions),
      .syn_seq_events         (syn_seq_events),
      .syn_seq_stalls         (syn_seq_stalls),
      .syn_acc_valid          (syn_acc_valid),
      .syn_acc_event          (syn_acc_event),
      .acc_syn_taken          (acc_syn_taken),
      .acc_syn_applied        (acc_syn_taken),
      .mgmt_synapse_valid     (mgmt_synapse_valid),
      .mgmt_synapse_write     (mgmt_synapse_write),
      .mgmt_synapse_addr      (mgmt_synapse_addr),
      .mgmt_synapse_wdata     (mgmt_synapse_wdata),
      .synapse_mgmt_ready     (synapse_mgmt_ready),
      .synapse_mgmt_rvalid    (synapse_mgmt_rvalid),
      .synapse_mgmt_rdata     (synapse_mgmt_rdata),
      .mgmt_axon_in_valid     (mgmt_axon_in_valid),
      .mgmt_axon_in_write     (mgmt_axon_in_write),
      .mgmt_axon_in_addr      (mgmt_axon_in_addr),
      .mgmt_axon_in_wdata     (mgmt_axon_in_wdata),
      .axon_in_mgmt_ready     (axon_in_mgmt_ready),
      .axon_in_mgmt_rvalid    (axon_in_mgmt_rvalid),
      .axon_in_mgmt_rdata     (axon_in_mgmt_rdata),
      .mgmt_inbox_valid       (1'b0),
      .mgmt_inbox_write       (1'b0),
      .mgmt_inbox_addr        ('0),
      .mgmt_inbox_wdata       ('0),
      .inbox_mgmt_ready       (inbox_mgmt_ready),
      .inbox_mgmt_rvalid      (inbox_mgmt_rvalid),
      .inbox_mgmt_rdata       (inbox_mgmt_rdata),
      .mgmt_inbox_clear       (1'b0),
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

  chw_learning_engine u_learn (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_learn_sweep_start      (seq_learn_sweep_start),
      .learn_seq_done             (learn_seq_done),
      .learn_seq_walk_busy        (learn_seq_walk_busy),
      .seq_learn_epoch_pos        (seq_learn_epoch_pos),
      .seq_learn_epoch_len        (seq_learn_epoch_len),
      .seq_learn_reward           (seq_learn_reward),
      .mgmt_learn_config          (mgmt_learn_config),
      .inbox_learn_word_valid     (inbox_learn_word_valid),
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
      .learn_lanes_close_start    (learn_lanes_close_start),
      .lanes_learn_close_done     (lanes_learn_close_done),
      .mgmt_pre_valid             (mgmt_pre_valid),
      .mgmt_pre_write             (mgmt_pre_write),
      .mgmt_pre_addr              (mgmt_pre_addr),
      .mgmt_pre_wdata             (mgmt_pre_wdata),
      .pre_mgmt_ready             (pre_mgmt_ready),
      .pre_mgmt_rvalid            (pre_mgmt_rvalid),
      .pre_mgmt_rdata             (pre_mgmt_rdata),
      .mgmt_learn_init            (mgmt_learn_init),
      .learn_mgmt_init_busy       (learn_mgmt_init_busy)
  );

  // Accumulators: every offered event is taken
  always_comb begin
    acc_syn_taken = '0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      acc_syn_taken = acc_syn_taken + 3'(syn_acc_valid[k]);
    end
  end

  // Lanes: post trace banks with a registered read, and the close pass
  chw_trace_t post_trace[NEURONS];
  int unsigned close_count;
  longint post_reads;

  always_ff @(posedge clk) begin
    for (int b = 0; b < LANES; b++) begin
      if (learn_lanes_post_read_valid[b]) begin
        lanes_learn_post_read_data[b] <= post_trace[LANES*learn_lanes_post_read_index[b]+b];
      end else begin
        lanes_learn_post_read_data[b] <= 'x;
      end
    end
  end

  // Where the sweep's cycles go
  longint batches;
  longint conflict_cycles;
  longint cache_stall_cycles;
  longint hazard_cycles;

  always @(posedge clk) begin
    post_reads <= post_reads + longint'($countones(learn_lanes_post_read_valid));
    if (u_learn.u_sweep.move) batches <= batches + 1;
    if (u_learn.u_sweep.r_valid_q && !u_learn.u_sweep.covered) begin
      conflict_cycles <= conflict_cycles + 1;
    end
    if (u_learn.u_sweep.sweep_cache_valid && !u_learn.u_sweep.cache_sweep_merge) begin
      cache_stall_cycles <= cache_stall_cycles + 1;
    end
    if (learn_syn_sweep && learn_syn_plan_hold && u_syn.u_unpack.have_first && u_syn.u_unpack.resident) begin
      hazard_cycles <= hazard_cycles + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_count <= 0;
      lanes_learn_close_done <= 1'b0;
    end else begin
      lanes_learn_close_done <= close_count == 1;
      if (learn_lanes_close_start) begin
        close_count <= CLOSE_CYCLES;
      end else if (close_count != 0) begin
        close_count <= close_count - 1;
      end
    end
  end

  // Test state
  string test_name;
  int unsigned seed;
  int errors;
  longint cycle;
  syn_model model;
  logic [15:0] pre_trace[AXONS];
  int unsigned entries;
  int unsigned changed;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
    end
  end

  // Management accesses
  task automatic synapse_access(bit write, int unsigned address, logic [63:0] data,
                                output logic [63:0] rdata);
    @(negedge clk);
    mgmt_synapse_valid = 1'b1;
    mgmt_synapse_write = write;
    mgmt_synapse_addr  = SYN_WORD_ADDR_W'(address);
    mgmt_synapse_wdata = data;
    #(SETTLE);
    while (!synapse_mgmt_ready) begin
      @(negedge clk);
      #(SETTLE);
    end
    @(negedge clk);
    mgmt_synapse_valid = 1'b0;
    while (!synapse_mgmt_rvalid) @(negedge clk);
    rdata = synapse_mgmt_rdata;
  endtask

  task automatic axon_write(int unsigned address, logic [63:0] data);
    @(negedge clk);
    mgmt_axon_in_valid = 1'b1;
    mgmt_axon_in_write = 1'b1;
    mgmt_axon_in_addr  = AXON_W'(address);
    mgmt_axon_in_wdata = data;
    #(SETTLE);
    while (!axon_in_mgmt_ready) begin
      @(negedge clk);
      #(SETTLE);
    end
    @(negedge clk);
    mgmt_axon_in_valid = 1'b0;
    while (!axon_in_mgmt_rvalid) @(negedge clk);
  endtask

  task automatic pre_access(bit write, int unsigned address, logic [63:0] data,
                            output logic [63:0] rdata);
    @(negedge clk);
    mgmt_pre_valid = 1'b1;
    mgmt_pre_write = write;
    mgmt_pre_addr  = AXON_W'(address);
    mgmt_pre_wdata = data;
    #(SETTLE);
    while (!pre_mgmt_ready) begin
      @(negedge clk);
      #(SETTLE);
    end
    @(negedge clk);
    mgmt_pre_valid = 1'b0;
    while (!pre_mgmt_rvalid) @(negedge clk);
    rdata = pre_mgmt_rdata;
  endtask

  // The learning rule, written out from the specification
  function automatic int decay_of(int trace, int decay);
    return (trace * (256 - decay)) / 256;
  endfunction

  function automatic int step_of(int trace, int decay, int bump, bit spiked);
    int next;
    next = decay_of(trace, decay) + (spiked ? bump : 0);
    return (next > 255) ? 255 : next;
  endfunction

  function automatic int new_field(int field, int width, bit is_signed, int reward, int ltp,
                                   int ltd, int shift);
    longint value;
    longint product;
    longint delta;
    longint low;
    longint high;
    value = field;
    if (is_signed && field >= (1 << (width - 1))) value = field - (1 << width);
    product = longint'(reward) * longint'(ltp - ltd);
    delta = (product < 0) ? -((-product) / (longint'(1) << shift)) : product / (longint'(1) << shift);
    low = is_signed ? -(longint'(1) << (width - 1)) : 0;
    high = is_signed ? (longint'(1) << (width - 1)) - 1 : (longint'(1) << width) - 1;
    value = value + delta;
    if (value < low) value = low;
    if (value > high) value = high;
    return int'(value & ((longint'(1) << width) - 1));
  endfunction

  // Expected memory after the sweep: every list in axon order, each field rewritten in place
  task automatic expect_sweep(int length, int reward, chw_learn_config_t rule);
    int pre[AXONS][EPOCH_MAX];
    int post[NEURONS][EPOCH_MAX];
    int post_before[NEURONS][EPOCH_MAX];
    entries = 0;
    changed = 0;
    for (int a = 0; a < AXONS; a++) begin
      int trace;
      trace = pre_trace[a][7:0];
      for (int k = 0; k < length; k++) begin
        trace = step_of(trace, rule.decay_pre, rule.bump, pre_trace[a][8+k]);
        pre[a][k] = trace;
      end
    end
    for (int n = 0; n < NEURONS; n++) begin
      int trace;
      trace = post_trace[n].start;
      for (int k = 0; k < length; k++) begin
        post_before[n][k] = decay_of(trace, rule.decay_post);
        trace = step_of(trace, rule.decay_post, rule.bump, post_trace[n].history[k]);
        post[n][k] = trace;
      end
    end
    for (int a = 0; a < AXONS; a++) begin
      chw_axon_entry_t entry;
      chw_group_desc_t desc;
      int unsigned address;
      entry = model.axons[a];
      if (!entry.valid) continue;
      address = entry.start;
      desc = entry.desc;
      for (int unsigned g = 0; g < entry.groups; g++) begin
        if (g != 0) begin
          desc = chw_group_desc_t'(model.get_bits(address, GROUP_DESC_W));
          address += GROUP_DESC_W;
        end
        for (int unsigned j = 0; j < desc.count; j++) begin
          int unsigned target;
          int unsigned field_address;
          int field;
          int field_next;
          int ltp;
          int ltd;
          target = int'(model.get_bits(address, NEURON_W));
          field_address = address + NEURON_W + delay_width(desc);
          field = int'(model.get_bits(field_address, weight_width(desc)));
          ltp = 0;
          ltd = 0;
          for (int k = 0; k < length; k++) begin
            if (post_trace[target].history[k]) ltp += pre[a][k];
            if (pre_trace[a][8+k]) ltd += post_before[target][k];
          end
          field_next =
              new_field(field, weight_width(desc), desc.is_signed, reward, ltp, ltd, rule.shift);
          model.put_bits(field_address, weight_width(desc), 64'(field_next));
          entries++;
          if (field_next != field) changed++;
          address += entry_width(desc);
        end
      end
    end
    for (int a = 0; a < AXONS; a++) begin
      pre_trace[a] = 16'(pre[a][length-1]);
    end
  endtask

  // Random lists in every format, in a random order of axons, so that lists start anywhere
  task automatic build_random(int unsigned max_groups, int unsigned max_count);
    int unsigned order[AXONS];
    int unsigned address;
    foreach (order[i]) order[i] = i;
    order.shuffle();
    address = $urandom_range(300);
    foreach (order[i]) begin
      int unsigned  a;
      group_queue_t groups;
      int unsigned  bits;
      a = order[i];
      if ($urandom_range(9) == 0) continue;
      for (int unsigned g = 0; g < $urandom_range(max_groups, 1); g++) begin
        syn_group group;
        group = new();
        group.desc = '0;
        group.desc.weight_w_m1 = 3'($urandom_range(7));
        group.desc.delay_w = 3'($urandom_range(7));
        group.desc.is_signed = 1'($urandom_range(1));
        group.desc.exponent = 3'($urandom_range(7));
        group.desc.base_delay = 4'($urandom_range(15));
        group.desc.count = 11'(($urandom_range(7) == 0) ? 0 : $urandom_range(max_count));
        for (int unsigned j = 0; j < group.desc.count; j++) begin
          entry_t item;
          item.target = $urandom_range(NEURONS - 1);
          item.delay_field = $urandom_range(15);
          item.weight_field = $urandom_range(255);
          group.entries.push_back(item);
        end
        groups.push_back(group);
      end
      bits = 25 * groups.size() + max_count * 22 * groups.size();
      if (address + bits >= SYN_BITS - 200) break;
      address += model.encode(a, address, groups);
      if ($urandom_range(3) == 0) address += $urandom_range(40);
    end
  endtask

  // Axons whose lists overlap others: some share another axon's list, some start inside one
  task automatic add_overlaps(int unsigned count);
    int unsigned used[$];
    for (int unsigned a = 0; a < AXONS; a++) begin
      chw_axon_entry_t entry;
      entry = model.axons[a];
      if (entry.valid && entry.groups != 0) used.push_back(a);
    end
    // The overlapping list goes to the next axon, so both are in the sweep's pipe together
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned a;
      chw_axon_entry_t entry;
      a = used[$urandom_range(used.size()-2)];
      entry = model.axons[a];
      a++;
      if ($urandom_range(1) == 0) begin
        entry.start = entry.start + SYN_BIT_ADDR_W'($urandom_range(200, 1));
        entry.groups = 1;
        entry.desc.count = 11'($urandom_range(8, 1));
        entry.desc.weight_w_m1 = 3'($urandom_range(7));
        entry.desc.delay_w = 3'($urandom_range(4));
        entry.desc.is_signed = 1'($urandom_range(1));
      end
      model.set_axon(a, entry);
    end
  endtask

  // Single-group lists of 8-bit weights and 4-bit delays packed from bit 0, as in the synapse
  // benchmark, so the memory is nearly full
  task automatic build_full();
    int unsigned lengths [AXONS];
    int unsigned total;
    int unsigned address;
    total = 0;
    foreach (lengths[a]) begin
      lengths[a] = $urandom_range(5, 18);
      total += lengths[a];
    end
    while (total < 47_600) begin
      int unsigned a;
      a = $urandom_range(AXONS - 1);
      if (lengths[a] < 22) begin
        lengths[a]++;
        total++;
      end
    end
    while (total > 47_600) begin
      int unsigned a;
      a = $urandom_range(AXONS - 1);
      if (lengths[a] > 5) begin
        lengths[a]--;
        total--;
      end
    end
    address = 0;
    foreach (lengths[a]) begin
      group_queue_t groups;
      syn_group group;
      group = new();
      group.desc = '0;
      group.desc.weight_w_m1 = 3'd7;
      group.desc.delay_w = 3'd4;
      group.desc.is_signed = 1'($urandom_range(1));
      group.desc.exponent = 3'($urandom_range(7));
      group.desc.base_delay = 4'($urandom_range(15));
      group.desc.count = 11'(lengths[a]);
      for (int unsigned j = 0; j < lengths[a]; j++) begin
        entry_t item;
        item.target = $urandom_range(NEURONS - 1);
        item.delay_field = $urandom_range(15);
        item.weight_field = $urandom_range(255);
        group.entries.push_back(item);
      end
      groups.push_back(group);
      address += model.encode(a, address, groups);
    end
    $display("synapse SRAM holds %0d entries in %0d of %0d bits", total, address, SYN_BITS);
  endtask

  // Integrate of one step with the given axons spiking, which marks their histories at the position
  task automatic integrate_step(int unsigned step, int position, bit spiking[AXONS]);
    int unsigned spikes;
    seq_learn_epoch_pos = EPOCH_POS_W'(position);
    spikes = 0;
    for (int unsigned a = 0; a < AXONS; a++) begin
      if (!spiking[a]) continue;
      spikes++;
      @(negedge clk);
      ni_core_spike_valid = 1'b1;
      ni_core_spike = '{parity: 1'((step - 1) % 2), axon: AXON_W'(a), payload: PAYLOAD_W'(256)};
      #(SETTLE);
      while (!core_ni_spike_ready) begin
        @(negedge clk);
        #(SETTLE);
      end
    end
    @(negedge clk);
    ni_core_spike_valid = 1'b0;
    seq_syn_start = 1'b1;
    seq_syn_step = STEP_W'(step);
    seq_syn_needed = COUNT_W'(spikes);
    @(negedge clk);
    seq_syn_start = 1'b0;
    while (!syn_seq_done) @(negedge clk);
    while (learn_seq_walk_busy) @(negedge clk);
    for (int unsigned a = 0; a < AXONS; a++) begin
      if (spiking[a]) pre_trace[a][8+position] = 1'b1;
    end
  endtask

  initial begin
    int length;
    int reward;
    chw_learn_config_t rule;
    longint sweep_start;
    longint sweep_cycles;
    logic [63:0] rdata;
    bit full;
    bit history;
    bit empty;
    int rounds;
    real rate;

    errors = 0;
    cycle = 0;
    post_reads = 0;
    batches = 0;
    conflict_cycles = 0;
    cache_stall_cycles = 0;
    hazard_cycles = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "learn_sweep";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    full = $test$plusargs("full");
    history = $test$plusargs("history");
    empty = $test$plusargs("empty");
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    void'($urandom(seed));
    model = new();

    rst_n = 1'b0;
    ni_core_spike_valid = 1'b0;
    ni_core_spike = '0;
    seq_syn_start = 1'b0;
    seq_syn_step = '0;
    seq_syn_needed = '0;
    mgmt_synapse_valid = 1'b0;
    mgmt_synapse_write = 1'b0;
    mgmt_synapse_addr = '0;
    mgmt_synapse_wdata = '0;
    mgmt_axon_in_valid = 1'b0;
    mgmt_axon_in_write = 1'b0;
    mgmt_axon_in_addr = '0;
    mgmt_axon_in_wdata = '0;
    mgmt_pre_valid = 1'b0;
    mgmt_pre_write = 1'b0;
    mgmt_pre_addr = '0;
    mgmt_pre_wdata = '0;
    mgmt_learn_init = 1'b0;
    seq_learn_sweep_start = 1'b0;
    seq_learn_epoch_pos = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Each round writes a new memory over the last one, so a row left in the sweep's cache
    // must not leak into the next
    for (int round = 0; round < rounds; round++) begin
      model  = new();

      // Rule parameters
      length = full ? EPOCH_MAX : $urandom_range(EPOCH_MAX, 1);
      reward = $urandom_range(255) - 128;
      if (reward == 0) reward = 1;
      rule.shift = LEARN_SHIFT_W'($urandom_range(full ? 6 : 10));
      rule.bump = TRACE_W'($urandom_range(255));
      rule.decay_post = TRACE_W'($urandom_range(255));
      rule.decay_pre = TRACE_W'($urandom_range(255));
      mgmt_learn_config = rule;
      seq_learn_epoch_len = EPOCH_W'(length);
      seq_learn_reward = REWARD_W'(reward);
      $display("E %0d reward %0d shift %0d bump %0d decay_pre %0d decay_post %0d", length, reward,
               rule.shift, rule.bump, rule.decay_pre, rule.decay_post);

      // Init clears the pre traces
      @(negedge clk);
      mgmt_learn_init = 1'b1;
      @(negedge clk);
      mgmt_learn_init = 1'b0;
      while (learn_mgmt_init_busy) @(negedge clk);
      for (int a = 0; a < 64; a++) begin
        pre_access(1'b0, $urandom_range(AXONS - 1), '0, rdata);
        if (rdata != '0) begin
          errors++;
          $error("pre trace word reads %h after init", rdata);
        end
      end

      // Configuration
      if (full) build_full();
      else if (!empty) build_random(3, 12);
      if ($test$plusargs("overlap")) add_overlaps(60);
      for (int unsigned w = 0; w < SYN_WORDS; w++) synapse_access(1'b1, w, model.words[w], rdata);
      for (int unsigned a = 0; a < AXONS; a++) axon_write(a, model.axons[a]);
      for (int unsigned a = 0; a < AXONS; a++) begin
        pre_trace[a] = 16'($urandom_range(65535));
        if (!full && $urandom_range(3) == 0) pre_trace[a][15:8] = '0;
        pre_access(1'b1, a, {48'($urandom), pre_trace[a]}, rdata);
      end
      foreach (post_trace[n]) begin
        post_trace[n] = chw_trace_t'(16'($urandom_range(65535)));
      end

      // Histories set by integrate on top of the written ones
      if (history) begin
        for (int step = 1; step <= 3; step++) begin
          bit spiking  [AXONS];
          int position;
          foreach (spiking[a]) spiking[a] = $urandom_range(7) == 0;
          position = $urandom_range(length - 1);
          integrate_step(step, position, spiking);
        end
        for (int unsigned a = 0; a < AXONS; a++) begin
          pre_access(1'b0, a, '0, rdata);
          if (rdata != 64'(pre_trace[a])) begin
            errors++;
            if (errors < 10)
              $error("axon %0d: pre trace %h after integrate, expected %h", a, rdata, pre_trace[a]);
          end
        end
      end

      // Sweep
      expect_sweep(length, reward, rule);
      @(negedge clk);
      seq_learn_sweep_start = 1'b1;
      sweep_start = cycle;
      @(negedge clk);
      seq_learn_sweep_start = 1'b0;
      while (!learn_seq_done) @(negedge clk);
      sweep_cycles = cycle - sweep_start - CLOSE_CYCLES - 1;

      // Results
      for (int unsigned w = 0; w < SYN_WORDS; w++) begin
        synapse_access(1'b0, w, '0, rdata);
        if (rdata !== model.words[w]) begin
          errors++;
          if (errors < 10) $error("synapse word %0d: %h, expected %h", w, rdata, model.words[w]);
        end
      end
      for (int unsigned a = 0; a < AXONS; a++) begin
        pre_access(1'b0, a, '0, rdata);
        if (rdata !== 64'(pre_trace[a])) begin
          errors++;
          if (errors < 10) $error("axon %0d: pre trace %h, expected %h", a, rdata, pre_trace[a]);
        end
      end

      rate = real'(entries) / real'(sweep_cycles);
      $display(
          "%0d batches, %0d cycles of bank conflicts, %0d cycles waiting for cached rows, %0d plans held",
          batches, conflict_cycles, cache_stall_cycles, hazard_cycles);
      $display("%0d entries, %0d changed, %0d post reads, sweep %0d cycles before the close pass",
               entries, changed, post_reads, sweep_cycles);
      if (full) begin
        $display("FIGURE learn_sweep_cycles %0d cycles for a full synapse memory", sweep_cycles);
        if (rate >= TARGET_RATE) begin
          $display("FIGURE learn_sweep_entries_per_cycle %0.3f entries/cycle target >= %0.1f",
                   rate, TARGET_RATE);
        end else begin
          $display("FIGURE learn_sweep_entries_per_cycle %0.3f entries/cycle target >= %0.1f MISS",
                   rate, TARGET_RATE);
        end
      end
      if (empty) begin
        $display("FIGURE learn_sweep_cycles_empty %0d cycles with no synapse", sweep_cycles);
      end else if (changed == 0) begin
        errors++;
        $error("no weight changed, so the test shows nothing");
      end
    end
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
