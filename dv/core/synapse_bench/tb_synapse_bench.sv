// Synapse benchmark: a full synapse SRAM of 8-bit weights and 4-bit delays, every axon spiking.
`timescale 1ns / 1ps

module tb_synapse_bench;
  import chw_pkg::*;
  import chw_syn_tb_pkg::*;

  localparam real CLOCK_PERIOD = 2.5;
  localparam real SETTLE = 0.1;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned ENTRY_BITS = NEURON_W + 4 + 8;
  localparam int unsigned TOTAL_ENTRIES = 47_600;
  localparam int unsigned MIN_LENGTH = 5;
  localparam int unsigned MAX_LENGTH = 18;
  localparam real TARGET_RATE = 3.2;

  // The accumulators themselves take the events when REAL_ACC is set, otherwise a model of
  // their acceptance rule (two entries per bank a cycle, FIFO room, one drain a bank a cycle)
  parameter bit REAL_ACC = 1'b1;
  parameter int unsigned MODEL_FIFO_DEPTH = 8;

  logic clk;
  logic rst_n;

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

  chw_synapse_engine u_dut (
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
      .inbox_learn_word_valid (),
      .inbox_learn_word_index (),
      .inbox_learn_word_bits  (),
      .learn_inbox_stall      (1'b0),
      .learn_syn_sweep        (1'b0),
      .learn_syn_hold         (1'b0),
      .learn_syn_sweep_start  (1'b0),
      .learn_fetch_valid      (1'b0),
      .learn_fetch_axon       ('0),
      .learn_fetch_tag        ('0),
      .fetch_learn_ready      (),
      .learn_syn_advance      (1'b0),
      .syn_learn_valid        (),
      .syn_learn_target       (),
      .syn_learn_field        (),
      .syn_learn_width_m1     (),
      .syn_learn_signed       (),
      .syn_learn_tag          (),
      .syn_learn_offset       (),
      .syn_learn_delay_w      (),
      .syn_learn_origin       (),
      .syn_learn_length       (),
      .syn_learn_plan_origin  (),
      .syn_learn_plan_length  (),
      .syn_learn_stage_valid  (),
      .syn_learn_stage_origin (),
      .syn_learn_stage_length (),
      .learn_syn_plan_hold    (1'b0),
      .syn_learn_idle         (),
      .cache_rows_req         (1'b0),
      .cache_rows_write       (1'b0),
      .cache_rows_addr        ('0),
      .cache_rows_wdata       ('0),
      .rows_cache_grant       (),
      .rows_cache_rdata       (),
      .cache_rows_slot_valid  ('0),
      .cache_rows_slot_row    ('0),
      .cache_rows_slot_data   ('0),
      .cache_rows_slot_changed('0)
  );

  // Accumulator side
  logic [LANES-1:0][$clog2(MODEL_FIFO_DEPTH+1)-1:0] model_fill_q;
  logic [2:0] model_taken;
  logic acc_idle;

  if (REAL_ACC) begin : g_real_acc
    logic acc_seq_idle;
    logic acc_lanes_read_valid;
    logic signed [LANES-1:0][ACC_W-1:0] acc_lanes_read_value;
    logic acc_mgmt_ready;
    logic acc_mgmt_rvalid;
    logic [MGMT_DATA_W-1:0] acc_mgmt_rdata;
    logic acc_mgmt_init_busy;

    chw_dendrite_acc u_acc (
        .clk                 (clk),
        .rst_n               (rst_n),
        .syn_acc_valid       (syn_acc_valid),
        .syn_acc_event       (syn_acc_event),
        .acc_syn_taken       (acc_syn_taken),
        .seq_syn_start       (seq_syn_start),
        .syn_seq_done        (syn_seq_done),
        .acc_seq_idle        (acc_seq_idle),
        .lanes_acc_read_valid(1'b0),
        .lanes_acc_read_index('0),
        .lanes_acc_read_slot ('0),
        .acc_lanes_read_valid(acc_lanes_read_valid),
        .acc_lanes_read_value(acc_lanes_read_value),
        .mgmt_acc_valid      (1'b0),
        .mgmt_acc_write      (1'b0),
        .mgmt_acc_addr       ('0),
        .mgmt_acc_wdata      ('0),
        .acc_mgmt_ready      (acc_mgmt_ready),
        .acc_mgmt_rvalid     (acc_mgmt_rvalid),
        .acc_mgmt_rdata      (acc_mgmt_rdata),
        .mgmt_acc_init       (1'b0),
        .acc_mgmt_init_busy  (acc_mgmt_init_busy)
    );

    assign acc_idle = acc_seq_idle;
  end else begin : g_model_acc
    assign acc_syn_taken = model_taken;
    assign acc_idle = (model_fill_q == '0);
  end

  // Acceptance model: the longest prefix in which no bank gets more than two entries or more
  // than its free room
  always_comb begin
    int unsigned per_bank[LANES];
    bit stop;
    foreach (per_bank[b]) per_bank[b] = 0;
    model_taken = '0;
    stop = 1'b0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      int unsigned bank;
      bank = (syn_acc_event[k].neuron + syn_acc_event[k].neuron / LANES) % LANES;
      if (!stop && syn_acc_valid[k] && per_bank[bank] < 2 &&
          per_bank[bank] + 1 <= MODEL_FIFO_DEPTH - model_fill_q[bank]) begin
        per_bank[bank]++;
        model_taken = 3'(k + 1);
      end else begin
        stop = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_fill_q <= '0;
    end else begin
      for (int b = 0; b < LANES; b++) begin
        int unsigned fill;
        fill = model_fill_q[b];
        if (fill != 0) fill--;
        for (int k = 0; k < UNPACK_WIDTH; k++) begin
          if (k < model_taken &&
              (syn_acc_event[k].neuron + syn_acc_event[k].neuron / LANES) % LANES == b) fill++;
        end
        model_fill_q[b] <= $bits(model_fill_q[b])'(fill);
      end
    end
  end

  // Test state
  string test_name;
  int unsigned seed;
  int errors;
  longint cycle;
  syn_model model;
  int unsigned payloads[AXONS];
  event_queue_t observed;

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

  // Taken events, read after the edge when the handshake has settled
  initial begin
    forever begin
      @(negedge clk);
      #(SETTLE);
      for (int unsigned k = 0; k < acc_syn_taken; k++) begin
        observed.push_back(syn_acc_event[k]);
      end
    end
  end

  task automatic synapse_write(int unsigned address, logic [63:0] data);
    @(negedge clk);
    mgmt_synapse_valid = 1'b1;
    mgmt_synapse_write = 1'b1;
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

  // Single-group lists packed back to back from bit 0, lengths drawn and then topped up so the
  // SRAM is nearly full. With trees set, each list goes to consecutive compartments of one lane
  // (neurons 8j + i for a run of j), as a list aimed at one tree would.
  task automatic build_memory(bit trees);
    int unsigned lengths [AXONS];
    int unsigned total;
    int unsigned address;
    int unsigned lane;
    int unsigned row;
    total = 0;
    foreach (lengths[a]) begin
      lengths[a] = $urandom_range(MIN_LENGTH, MAX_LENGTH);
      total += lengths[a];
    end
    while (total < TOTAL_ENTRIES) begin
      int unsigned axon;
      axon = $urandom_range(AXONS - 1);
      if (lengths[axon] < MAX_LENGTH + 4) begin
        lengths[axon]++;
        total++;
      end
    end
    while (total > TOTAL_ENTRIES) begin
      int unsigned axon;
      axon = $urandom_range(AXONS - 1);
      if (lengths[axon] > MIN_LENGTH) begin
        lengths[axon]--;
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
      lane = $urandom_range(LANES - 1);
      row = $urandom_range(LANE_NEURONS - 1);
      for (int unsigned j = 0; j < lengths[a]; j++) begin
        entry_t item;
        item.target = trees ? LANES * ((row + j) % LANE_NEURONS) + lane :
            $urandom_range(NEURONS - 1);
        item.delay_field = $urandom_range(15);
        item.weight_field = $urandom_range(255);
        group.entries.push_back(item);
      end
      groups.push_back(group);
      address += model.encode(a, address, groups);
    end
    if (address > SYN_BITS) begin
      $fatal(1, "FAIL %s: %0d bits do not fit the synapse SRAM", test_name, address);
    end
    $display("synapse SRAM holds %0d entries in %0d of %0d bits (%0.1f per list)", total, address,
             SYN_BITS, real'(total) / AXONS);
  endtask

  initial begin
    longint delivery_start;
    longint delivery_cycles;
    longint integrate_start;
    longint integrate_cycles;
    longint drain_cycles;
    longint step_cycles;
    event_queue_t expected;
    real rate;
    real step_rate;
    int unsigned stride;
    int unsigned spikes;
    int unsigned trees;
    string figure;
    errors = 0;
    cycle  = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "syn_bench";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stride=%d", stride)) stride = 1;
    if (!$value$plusargs("trees=%d", trees)) trees = 0;
    figure = (trees != 0) ? "_trees" : "";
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
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Configuration through the management ports
    build_memory(trees != 0);
    for (int unsigned w = 0; w < SYN_WORDS; w++) synapse_write(w, model.words[w]);
    for (int unsigned a = 0; a < AXONS; a++) axon_write(a, model.axons[a]);

    // Delivery of step 0: one flit a cycle, to every axon unless a stride is given
    delivery_start = cycle;
    spikes = 0;
    for (int unsigned a = 0; a < AXONS; a++) begin
      payloads[a] = ($urandom_range(1) == 0) ? 256 : $urandom_range(255);
      if (a % stride != 0) continue;
      spikes++;
      @(negedge clk);
      ni_core_spike_valid = 1'b1;
      ni_core_spike = '{parity: 1'b0, axon: AXON_W'(a), payload: PAYLOAD_W'(payloads[a])};
      #(SETTLE);
      while (!core_ni_spike_ready) begin
        @(negedge clk);
        #(SETTLE);
      end
    end
    @(negedge clk);
    ni_core_spike_valid = 1'b0;
    delivery_cycles = cycle - delivery_start;

    // Integrate of step 1
    observed.delete();
    seq_syn_start  = 1'b1;
    seq_syn_step   = STEP_W'(1);
    seq_syn_needed = COUNT_W'(spikes);
    @(posedge clk);
    integrate_start = cycle;
    @(negedge clk);
    seq_syn_start = 1'b0;
    while (!syn_seq_done) @(posedge clk);
    integrate_cycles = cycle - integrate_start;
    while (!acc_idle) @(posedge clk);
    drain_cycles = cycle - integrate_start - integrate_cycles;
    repeat (2) @(negedge clk);

    // Event stream against the list model
    for (int unsigned a = 0; a < AXONS; a += stride) begin
      event_queue_t list_events;
      list_events = model.decode(a, payloads[a], 1);
      foreach (list_events[i]) expected.push_back(list_events[i]);
    end
    if (observed.size() != expected.size()) begin
      errors++;
      $error("%0d events taken, expected %0d", observed.size(), expected.size());
    end
    foreach (expected[i]) begin
      if (i < observed.size() && observed[i] !== expected[i]) begin
        errors++;
        $error("event %0d: %s, expected %s", i, event_text(observed[i]), event_text(expected[i]));
        break;
      end
    end
    if (syn_seq_events != COUNT_W'(expected.size()) || syn_seq_spikes != COUNT_W'(spikes)) begin
      errors++;
      $error("counters: events %0d spikes %0d", syn_seq_events, syn_seq_spikes);
    end

    // Rates over integrate and over the step. The step here is the delivery of its flits at one a
    // cycle and its integrate up to the accumulators' drain, as the sequencer ends the phase. Update,
    // emit and the barrier are not in this bench, and in the array they only lengthen the step.
    step_cycles = delivery_cycles + integrate_cycles + drain_cycles;
    rate = real'(syn_seq_events) / real'(integrate_cycles);
    step_rate = real'(syn_seq_events) / real'(step_cycles);
    $display(
        "%0d events in %0d integrate cycles, %0d stall cycles, %0d drain cycles, %0d delivery cycles",
        syn_seq_events, integrate_cycles, syn_seq_stalls, drain_cycles, delivery_cycles);
    $display("accumulators: %s", REAL_ACC ? "chw_dendrite_acc" : "acceptance model");
    if (stride != 1) begin
      $display("FIGURE synapse_integrate_events_per_cycle_stride_%0d %0.3f events/cycle", stride,
               rate);
      $display("FIGURE synapse_step_events_per_cycle_stride_%0d %0.3f events/cycle", stride,
               step_rate);
    end else begin
      $display("FIGURE synapse_integrate_events_per_cycle%s %0.3f events/cycle", figure, rate);
      $display("FIGURE synapse_step_events_per_cycle%s %0.3f events/cycle target >= %0.1f%s",
               figure, step_rate, TARGET_RATE, (step_rate >= TARGET_RATE) ? "" : " MISS");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
