// Synapse engine and inbox testbench: random lists in every format against the list model.
`timescale 1ns / 1ps

module tb_synapse;
  import chw_pkg::*;
  import chw_syn_tb_pkg::*;

  localparam real CLOCK_PERIOD = 2.5;
  localparam real SETTLE = 0.1;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned INTEGRATE_TIMEOUT = 200_000;
  localparam int unsigned MGMT_WAIT_LIMIT = 16;
  localparam int unsigned AXON_WAIT_BOUND = 8;
  localparam int unsigned RESERVED_WORD = 8000;
  localparam int unsigned RESERVED_WORDS = 384;
  localparam int unsigned RESERVED_AXON = 2000;
  localparam int unsigned RESERVED_AXONS = 96;

  logic clk;
  logic rst_n;

  // Device under test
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
  logic mgmt_inbox_valid;
  logic mgmt_inbox_write;
  logic [AXON_W:0] mgmt_inbox_addr;
  logic [MGMT_DATA_W-1:0] mgmt_inbox_wdata;
  logic inbox_mgmt_ready;
  logic inbox_mgmt_rvalid;
  logic [MGMT_DATA_W-1:0] inbox_mgmt_rdata;
  logic mgmt_inbox_clear;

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
      .mgmt_inbox_valid       (mgmt_inbox_valid),
      .mgmt_inbox_write       (mgmt_inbox_write),
      .mgmt_inbox_addr        (mgmt_inbox_addr),
      .mgmt_inbox_wdata       (mgmt_inbox_wdata),
      .inbox_mgmt_ready       (inbox_mgmt_ready),
      .inbox_mgmt_rvalid      (inbox_mgmt_rvalid),
      .inbox_mgmt_rdata       (inbox_mgmt_rdata),
      .mgmt_inbox_clear       (mgmt_inbox_clear),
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

  // Test state
  string test_name;
  int unsigned seed;
  int errors;
  longint cycle;
  syn_model model;
  bit buffer_valid[2][AXONS];
  int unsigned buffer_payload[2][AXONS];
  int unsigned buffer_accepted[2];
  int unsigned buffer_collisions[2];
  chw_spike_t flit_queue[$];
  int unsigned flit_rate;
  int unsigned take_all_percent;
  bit freeze;
  bit integrating;
  event_queue_t observed;
  int unsigned mgmt_max_wait;
  longint total_events;
  int unsigned axon_held;
  int unsigned axon_forced_takes;
  int unsigned cycles_out_of_reset;

  // Scenario counts, read from inside the engine
  int unsigned joins;
  int unsigned jumps;
  int unsigned descriptors;
  int unsigned partial_takes;
  int unsigned consumed_axons;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_unpack.plan && u_dut.u_unpack.join_next) joins++;
      if (u_dut.u_unpack.unpack_rows_jump) jumps++;
      if (u_dut.u_unpack.plan && u_dut.u_unpack.plan_desc) descriptors++;
      if (acc_syn_taken < 3'($countones(syn_acc_valid))) partial_takes++;
    end
  end

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors > 20) begin
      $fatal(1, "FAIL %s: too many errors", test_name);
    end
  endtask

  // Axon table port rule
  // A held access must leave no free port cycle, and it may take a cycle from the walk only once
  // it has waited the bound. The walk's demand for the port is read from the fetch.
  always @(posedge clk) begin
    if (!rst_n) begin
      axon_held <= 0;
      cycles_out_of_reset <= 0;
    end else begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      if (mgmt_axon_in_valid && !axon_in_mgmt_ready) begin
        if (!u_dut.u_fetch.fetch_wants && cycles_out_of_reset > 0) begin
          fail("axon table access held on a free port cycle");
        end
        if (axon_held >= AXON_WAIT_BOUND) begin
          fail($sformatf("axon table access held past %0d cycles", AXON_WAIT_BOUND));
        end
        axon_held <= axon_held + 1;
      end else begin
        if (mgmt_axon_in_valid && u_dut.u_fetch.fetch_wants) begin
          axon_forced_takes++;
          if (axon_held != AXON_WAIT_BOUND) begin
            fail($sformatf("axon table access took the walk's cycle after %0d cycles, not %0d",
                           axon_held, AXON_WAIT_BOUND));
          end
        end
        axon_held <= 0;
      end
    end
  end

  // Clock and watchdog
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

  // Flit driver, which also keeps the inbox model
  task automatic accept_flit(chw_spike_t flit);
    int unsigned buffer;
    buffer = flit.parity;
    buffer_accepted[buffer]++;
    if (buffer_valid[buffer][flit.axon]) begin
      buffer_collisions[buffer]++;
      if (flit.payload > buffer_payload[buffer][flit.axon]) begin
        buffer_payload[buffer][flit.axon] = flit.payload;
      end
    end else begin
      buffer_valid[buffer][flit.axon]   = 1'b1;
      buffer_payload[buffer][flit.axon] = flit.payload;
    end
  endtask

  initial begin
    bit accepted;
    accepted = 1'b0;
    ni_core_spike_valid = 1'b0;
    ni_core_spike = '0;
    forever begin
      @(negedge clk);
      if (accepted || !rst_n) begin
        ni_core_spike_valid = 1'b0;
        accepted = 1'b0;
      end
      if (rst_n && !ni_core_spike_valid && flit_queue.size() != 0 && $urandom_range(
              99
          ) < flit_rate) begin
        ni_core_spike = flit_queue.pop_front();
        ni_core_spike_valid = 1'b1;
      end
      #(SETTLE);
      if (ni_core_spike_valid && core_ni_spike_ready) begin
        accept_flit(ni_core_spike);
        accepted = 1'b1;
      end
    end
  end

  // Accumulator side: takes a random prefix
  initial begin
    acc_syn_taken = '0;
    forever begin
      int unsigned count;
      int unsigned taken;
      @(negedge clk);
      count = 0;
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        if (syn_acc_valid[k]) count = k + 1;
      end
      if (freeze) begin
        taken = 0;
      end else if ($urandom_range(99) < take_all_percent) begin
        taken = count;
      end else begin
        taken = $urandom_range(count);
      end
      acc_syn_taken = 3'(taken);
      for (int unsigned k = 0; k < taken; k++) begin
        observed.push_back(syn_acc_event[k]);
      end
    end
  end

  // Management masters, one access at a time per port
  task automatic synapse_access(input bit write, input int unsigned address,
                                input logic [63:0] wdata, output logic [63:0] rdata);
    int unsigned waited;
    @(negedge clk);
    mgmt_synapse_valid = 1'b1;
    mgmt_synapse_write = write;
    mgmt_synapse_addr = SYN_WORD_ADDR_W'(address);
    mgmt_synapse_wdata = wdata;
    waited = 0;
    #(SETTLE);
    while (!synapse_mgmt_ready) begin
      @(negedge clk);
      waited++;
      #(SETTLE);
    end
    if (waited > mgmt_max_wait) mgmt_max_wait = waited;
    @(negedge clk);
    mgmt_synapse_valid = 1'b0;
    waited = 0;
    while (!synapse_mgmt_rvalid) begin
      @(negedge clk);
      if (++waited > 4) fail("synapse management response missing");
    end
    rdata = synapse_mgmt_rdata;
  endtask

  task automatic axon_access(input bit write, input int unsigned address, input logic [63:0] wdata,
                             output logic [63:0] rdata);
    int unsigned waited;
    @(negedge clk);
    mgmt_axon_in_valid = 1'b1;
    mgmt_axon_in_write = write;
    mgmt_axon_in_addr = AXON_W'(address);
    mgmt_axon_in_wdata = wdata;
    waited = 0;
    #(SETTLE);
    while (!axon_in_mgmt_ready) begin
      @(negedge clk);
      waited++;
      #(SETTLE);
    end
    if (waited > mgmt_max_wait) mgmt_max_wait = waited;
    @(negedge clk);
    mgmt_axon_in_valid = 1'b0;
    waited = 0;
    while (!axon_in_mgmt_rvalid) begin
      @(negedge clk);
      if (++waited > 4) fail("axon table management response missing");
    end
    rdata = axon_in_mgmt_rdata;
  endtask

  task automatic inbox_access(input bit write, input int unsigned address, input logic [63:0] wdata,
                              output logic [63:0] rdata);
    int unsigned waited;
    @(negedge clk);
    mgmt_inbox_valid = 1'b1;
    mgmt_inbox_write = write;
    mgmt_inbox_addr = (AXON_W + 1)'(address);
    mgmt_inbox_wdata = wdata;
    waited = 0;
    #(SETTLE);
    while (!inbox_mgmt_ready) begin
      @(negedge clk);
      if (++waited > 64) fail("inbox management not accepted between phases");
      #(SETTLE);
    end
    @(negedge clk);
    mgmt_inbox_valid = 1'b0;
    waited = 0;
    while (!inbox_mgmt_rvalid) begin
      @(negedge clk);
      if (++waited > 4) fail("inbox management response missing");
    end
    rdata = inbox_mgmt_rdata;
  endtask

  // Writes every changed word and axon entry of the model
  task automatic load_model();
    logic [63:0] unused;
    foreach (model.word_dirty[w]) begin
      synapse_access(1'b1, w, model.words[w], unused);
      model.word_written[w] = 1'b1;
    end
    model.word_dirty.delete();
    foreach (model.axon_dirty[a]) begin
      axon_access(1'b1, a, model.axons[a], unused);
      model.axon_written[a] = 1'b1;
    end
    model.axon_dirty.delete();
  endtask

  task automatic wait_flits_drained();
    int unsigned waited;
    waited = 0;
    while (flit_queue.size() != 0 || ni_core_spike_valid) begin
      @(negedge clk);
      if (++waited > 100_000) begin
        fail("flits not accepted");
        break;
      end
    end
  endtask

  function automatic bit same_events(event_queue_t left, event_queue_t right);
    if (left.size() != right.size()) return 1'b0;
    foreach (left[i]) begin
      if (left[i] !== right[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Random group format and entries
  function automatic syn_group random_group(int unsigned max_count);
    syn_group group;
    group = new();
    group.desc = '0;
    group.desc.weight_w_m1 = 3'($urandom_range(7));
    group.desc.delay_w = 3'($urandom_range(7));
    group.desc.is_signed = 1'($urandom_range(1));
    group.desc.exponent = 3'($urandom_range(7));
    group.desc.base_delay = 4'($urandom_range(15));
    group.desc.count = 11'($urandom_range(max_count));
    for (int unsigned j = 0; j < group.desc.count; j++) begin
      entry_t item;
      item.target = $urandom_range(NEURONS - 1);
      item.delay_field = $urandom_range((1 << delay_width(group.desc)) - 1);
      item.weight_field = $urandom_range((1 << weight_width(group.desc)) - 1);
      group.entries.push_back(item);
    end
    return group;
  endfunction

  function automatic group_queue_t random_list();
    group_queue_t groups;
    int unsigned  group_count;
    int unsigned  max_count;
    int unsigned  choice;
    choice = $urandom_range(99);
    group_count = (choice < 40) ? 1 : (choice < 75) ? $urandom_range(2, 3) : $urandom_range(4, 7);
    max_count = ($urandom_range(9) == 0) ? 60 : 9;
    for (int unsigned g = 0; g < group_count; g++) begin
      groups.push_back(random_group(max_count));
    end
    return groups;
  endfunction

  // Lays out lists for a set of axons and checks the model decodes what was encoded
  task automatic configure(int unsigned axons[$], int unsigned layout);
    int unsigned order[$];
    int unsigned address;
    int unsigned first;
    order = axons;
    if (layout == 2) order.shuffle();
    // Some layouts run past the last bit and wrap to bit 0
    address = ($urandom_range(5) == 0) ? SYN_BITS - $urandom_range(3000) : $urandom_range(200_000);
    first   = address;
    foreach (order[i]) begin
      int unsigned axon;
      int unsigned kind;
      axon = order[i];
      kind = $urandom_range(99);
      if (kind < 8) begin
        chw_axon_entry_t entry;
        entry = chw_axon_entry_t'({$urandom, $urandom});
        entry.valid = 1'b0;
        model.set_axon(axon, entry);
      end else if (kind < 16) begin
        chw_axon_entry_t entry;
        entry = chw_axon_entry_t'({$urandom, $urandom});
        entry.valid = 1'b1;
        entry.groups = '0;
        model.set_axon(axon, entry);
      end else begin
        group_queue_t groups;
        event_queue_t wanted;
        event_queue_t decoded;
        int unsigned  payload;
        if (layout == 1 || layout == 2) begin
          address += ($urandom_range(1) == 0) ? 0 : $urandom_range((layout == 2) ? 600 : 40);
        end
        // Starts late in a row, so the first window needs the next row as well
        if (layout == 2 && $urandom_range(2) == 0) begin
          address = (address / SYN_ROW_W + 1) * SYN_ROW_W + $urandom_range(129, SYN_ROW_W - 1);
        end
        groups = random_list();
        address += model.encode(axon, address, groups);
        payload = $urandom_range(256);
        wanted  = intent(groups, payload, 5);
        decoded = model.decode(axon, payload, 5);
        if (!same_events(wanted, decoded)) begin
          $fatal(1, "FAIL %s: list model disagrees with the list encoder at axon %0d", test_name,
                 axon);
        end
      end
    end
    if ((first < RESERVED_WORD * SYN_WORD_W) ? (address >= RESERVED_WORD * SYN_WORD_W) :
        (address >= SYN_BITS + RESERVED_WORD * SYN_WORD_W)) begin
      $fatal(1, "FAIL %s: lists overflow the test region", test_name);
    end
  endtask

  // Management traffic during integrate: it must be served within the bound and never change
  // the event stream
  task automatic mgmt_traffic();
    logic [63:0] data;
    int unsigned used_words[$];
    foreach (model.word_written[w]) begin
      if (w < RESERVED_WORD || w >= RESERVED_WORD + RESERVED_WORDS) used_words.push_back(w);
    end
    while (integrating) begin
      int unsigned choice;
      choice = $urandom_range(6);
      if (used_words.size() == 0 && choice < 2) choice = 2;
      repeat ($urandom_range(30)) @(negedge clk);
      if (!integrating) break;
      case (choice)
        0: begin
          int unsigned word;
          word = used_words[$urandom_range(used_words.size()-1)];
          synapse_access(1'b0, word, '0, data);
          if (data !== model.words[word]) fail($sformatf("synapse word %0d read wrong", word));
        end
        1: begin
          int unsigned word;
          word = used_words[$urandom_range(used_words.size()-1)];
          synapse_access(1'b1, word, model.words[word], data);
        end
        2: begin
          int unsigned word;
          word = $urandom_range(RESERVED_WORD, RESERVED_WORD + RESERVED_WORDS - 1);
          model.words[word] = {$urandom, $urandom};
          model.word_written[word] = 1'b1;
          synapse_access(1'b1, word, model.words[word], data);
        end
        6: begin
          // The inbox is read and written back by the walk, so it must refuse management
          @(negedge clk);
          mgmt_inbox_valid = 1'b1;
          mgmt_inbox_write = 1'b0;
          mgmt_inbox_addr  = (AXON_W + 1)'($urandom);
          mgmt_inbox_wdata = '0;
          #(SETTLE);
          if (inbox_mgmt_ready && integrating && !syn_seq_done) begin
            fail("inbox took a management access during integrate");
          end
          @(negedge clk);
          mgmt_inbox_valid = 1'b0;
        end
        3: begin
          int unsigned axon;
          axon = $urandom_range(RESERVED_AXON, RESERVED_AXON + RESERVED_AXONS - 1);
          model.axons[axon] = {$urandom, $urandom};
          model.axon_written[axon] = 1'b1;
          axon_access(1'b1, axon, model.axons[axon], data);
        end
        default: begin
          int unsigned axon;
          axon = $urandom_range(RESERVED_AXON, RESERVED_AXON + RESERVED_AXONS - 1);
          if (model.axon_written.exists(axon)) begin
            axon_access(1'b0, axon, '0, data);
            if (data !== model.axons[axon]) fail($sformatf("axon entry %0d read wrong", axon));
          end
        end
      endcase
    end
  endtask

  // Reads back inbox words against the model
  task automatic check_inbox(int unsigned buffer, int unsigned axons[$]);
    logic [63:0] data;
    foreach (axons[i]) begin
      inbox_access(1'b0, buffer * AXONS + axons[i], '0, data);
      if (data[PAYLOAD_W] !== buffer_valid[buffer][axons[i]] ||
          (buffer_valid[buffer][axons[i]] &&
           data[PAYLOAD_W-1:0] !== PAYLOAD_W'(buffer_payload[buffer][axons[i]]))) begin
        fail($sformatf(
             "inbox buffer %0d axon %0d reads %h, model valid %0d payload %0d",
             buffer,
             axons[i],
             data[PAYLOAD_W:0],
             buffer_valid[buffer][axons[i]],
             buffer_payload[buffer][axons[i]]
             ));
      end
    end
  endtask

  // One integrate of step s, with late flits of its buffer held back until after the start
  task automatic integrate(int unsigned step, chw_spike_t late_flits[$], chw_spike_t next_flits[$],
                           bit with_mgmt, int unsigned extra_needed);
    int unsigned  buffer;
    int unsigned  needed;
    int unsigned  expected_spikes;
    int unsigned  expected_collisions;
    event_queue_t expected;
    int unsigned  waited;
    buffer = (step - 1) % 2;
    wait_flits_drained();
    needed = buffer_accepted[buffer] + late_flits.size() + extra_needed;
    observed.delete();

    @(negedge clk);
    seq_syn_start  = 1'b1;
    seq_syn_step   = STEP_W'(step);
    seq_syn_needed = COUNT_W'(needed);
    @(negedge clk);
    seq_syn_start = 1'b0;
    integrating   = 1'b1;

    // The walk must wait for every needed flit
    if (late_flits.size() != 0) begin
      repeat ($urandom_range(
          20, 120
      )) begin
        @(negedge clk);
        if (observed.size() != 0 || syn_seq_done) begin
          fail("integrate started before the needed flits arrived");
          break;
        end
      end
      foreach (late_flits[i]) flit_queue.push_back(late_flits[i]);
      wait_flits_drained();
    end
    foreach (next_flits[i]) flit_queue.push_back(next_flits[i]);

    fork
      begin
        if (with_mgmt) mgmt_traffic();
      end
      begin
        waited = 0;
        while (!syn_seq_done) begin
          @(negedge clk);
          if (++waited > INTEGRATE_TIMEOUT) begin
            $fatal(1, "FAIL %s: integrate of step %0d never finished", test_name, step);
          end
        end
        integrating = 1'b0;
      end
    join

    // Expected stream: ascending axons of the walked buffer, list order within each
    expected_spikes = buffer_accepted[buffer];
    expected_collisions = buffer_collisions[buffer];
    for (int unsigned axon = 0; axon < AXONS; axon++) begin
      if (buffer_valid[buffer][axon]) begin
        event_queue_t list_events;
        chw_axon_entry_t entry;
        entry = model.axons[axon];
        if (!entry.valid || entry.groups == 0) consumed_axons++;
        list_events = model.decode(axon, buffer_payload[buffer][axon], step);
        foreach (list_events[i]) expected.push_back(list_events[i]);
        buffer_valid[buffer][axon] = 1'b0;
      end
    end
    buffer_accepted[buffer]   = 0;
    buffer_collisions[buffer] = 0;

    // Let the last taken events reach the queue
    @(negedge clk);
    if (observed.size() != expected.size()) begin
      fail($sformatf("step %0d: %0d events, expected %0d", step, observed.size(), expected.size()));
    end
    foreach (expected[i]) begin
      if (i >= observed.size()) break;
      if (observed[i] !== expected[i]) begin
        fail($sformatf(
             "step %0d event %0d: %s, expected %s",
             step,
             i,
             event_text(
                 observed[i]
             ),
             event_text(
                 expected[i]
             )
             ));
        break;
      end
    end
    if (syn_seq_events != COUNT_W'(expected.size())) begin
      fail($sformatf(
           "step %0d: event counter %0d, expected %0d", step, syn_seq_events, expected.size()));
    end
    if (syn_seq_spikes != COUNT_W'(expected_spikes) ||
        syn_seq_collisions != COUNT_W'(expected_collisions)) begin
      fail($sformatf(
           "step %0d: spikes %0d collisions %0d, expected %0d and %0d",
           step,
           syn_seq_spikes,
           syn_seq_collisions,
           expected_spikes,
           expected_collisions
           ));
    end
    total_events += expected.size();
  endtask

  function automatic chw_spike_t flit(int unsigned parity, int unsigned axon, int unsigned payload);
    chw_spike_t spike;
    spike.parity = 1'(parity);
    spike.axon = AXON_W'(axon);
    spike.payload = PAYLOAD_W'(payload);
    return spike;
  endfunction

  // Any axon outside the few kept for management traffic
  function automatic int unsigned random_axon();
    int unsigned axon;
    axon = $urandom_range(AXONS - 1 - RESERVED_AXONS);
    return (axon >= RESERVED_AXON) ? axon + RESERVED_AXONS : axon;
  endfunction

  function automatic int unsigned random_payload();
    int unsigned choice;
    choice = $urandom_range(9);
    return (choice == 0) ? 0 : (choice == 1) ? 255 : (choice < 5) ? 256 : $urandom_range(255);
  endfunction

  // Random steps: lists in every format, random layouts and stalls, collisions and late flits
  task automatic random_steps(int unsigned first_step, int unsigned steps);
    int unsigned step;
    step = first_step;
    repeat (steps) begin
      int unsigned buffer;
      int unsigned axons[$];
      bit chosen[int];
      chw_spike_t early[$];
      chw_spike_t late[$];
      chw_spike_t next[$];
      int unsigned spikes;
      int unsigned next_count;
      buffer = (step - 1) % 2;

      // Axons of this step: those already delivered plus new ones. Flits of this step still
      // queued from the last walk must land first, or their axons would keep stale lists.
      wait_flits_drained();
      for (int unsigned axon = 0; axon < AXONS; axon++) begin
        if (buffer_valid[buffer][axon]) chosen[axon] = 1'b1;
      end
      spikes = ($urandom_range(4) == 0) ? $urandom_range(1, 8) : $urandom_range(20, 160);
      repeat (spikes) begin
        int unsigned axon;
        axon = ($urandom_range(3) == 0) ? random_axon() :
            $urandom_range(0, 300) + 64 * $urandom_range(0, 3);
        chosen[axon] = 1'b1;
        repeat (($urandom_range(
            5
        ) == 0) ? $urandom_range(
            2, 3
        ) : 1) begin
          if ($urandom_range(4) == 0) late.push_back(flit(buffer, axon, random_payload()));
          else early.push_back(flit(buffer, axon, random_payload()));
        end
      end
      foreach (chosen[a]) axons.push_back(a);
      axons.sort();

      configure(axons, $urandom_range(2));
      load_model();
      flit_rate = $urandom_range(30, 100);
      take_all_percent = $urandom_range(20, 100);
      foreach (early[i]) flit_queue.push_back(early[i]);
      wait_flits_drained();
      if ($urandom_range(2) == 0) check_inbox(buffer, axons);

      // Flits of the next step arrive during this walk
      next_count = $urandom_range(30);
      repeat (next_count) begin
        next.push_back(flit(1 - buffer, random_axon(), random_payload()));
      end
      integrate(step, late, next, $urandom_range(2) == 0, 0);
      if ($urandom_range(3) == 0) check_inbox(buffer, axons);
      step++;
    end
  endtask

  // Inbox rules: collisions, walk order, the needed count, both parities, management and clear
  task automatic inbox_steps();
    int unsigned axons[$];
    chw_spike_t early[$];
    chw_spike_t late[$];
    chw_spike_t next[$];
    chw_spike_t none[$];
    logic [63:0] data;
    int unsigned pairs[8][2] = '{
        '{0, 256},
        '{256, 0},
        '{255, 256},
        '{256, 255},
        '{0, 255},
        '{255, 0},
        '{0, 0},
        '{256, 256}
    };

    // One entry a list, weight 255 << 7, so the contribution shows the payload
    axons = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 63, 64, 65, 127, 128, 2047, 2048, 3999, 4032, 4095};
    foreach (axons[i]) begin
      group_queue_t groups;
      syn_group group;
      entry_t item;
      int unsigned length;
      group = new();
      group.desc = '0;
      group.desc.weight_w_m1 = 3'd7;
      group.desc.exponent = 3'd7;
      group.desc.count = 11'd1;
      item.target = axons[i] % NEURONS;
      item.delay_field = 0;
      item.weight_field = 255;
      group.entries.push_back(item);
      groups.push_back(group);
      length = model.encode(axons[i], 1000 + 64 * i, groups);
    end
    load_model();
    flit_rate = 100;
    take_all_percent = 70;

    // Step 1 walks buffer 0: collision pairs, a triple, and late flits
    foreach (pairs[i]) begin
      early.push_back(flit(0, axons[i], pairs[i][0]));
      early.push_back(flit(0, axons[i], pairs[i][1]));
    end
    early.push_back(flit(0, 3999, 17));
    early.push_back(flit(0, 3999, 200));
    early.push_back(flit(0, 3999, 100));
    late.push_back(flit(0, 3000, 0));
    late.push_back(flit(0, 64, 256));
    late.push_back(flit(0, 2047, 1));
    late.push_back(flit(0, 4095, 200));
    early.push_back(flit(0, 4032, 256));
    foreach (early[i]) flit_queue.push_back(early[i]);
    wait_flits_drained();
    check_inbox(0, axons);
    check_inbox(1, axons);
    model.set_axon(3000, '0);
    load_model();
    next = '{flit(1, 127, 255), flit(1, 128, 256), flit(1, 128, 3), flit(1, 65, 0)};
    integrate(1, late, next, 1'b0, 0);
    check_inbox(0, axons);
    check_inbox(1, axons);

    // Step 2 walks buffer 1, filled during the walk of step 1
    early = '{flit(1, 2048, 99), flit(1, 9, 256)};
    late  = '{flit(1, 2048, 250)};
    foreach (early[i]) flit_queue.push_back(early[i]);
    integrate(2, late, none, 1'b0, 0);

    // Step 3: a management write sets an axon in buffer 0 without counting as a flit
    inbox_access(1'b1, 0 * AXONS + 5, 64'h200 | 64'd77, data);
    buffer_valid[0][5]   = 1'b1;
    buffer_payload[0][5] = 77;
    inbox_access(1'b1, 0 * AXONS + 6, 64'h0 | 64'd77, data);
    flit_queue.push_back(flit(0, 7, 128));
    wait_flits_drained();
    check_inbox(0, axons);
    integrate(3, none, none, 1'b0, 0);

    // Step 4: init clears both buffers and their counts
    flit_queue.push_back(flit(1, 8, 256));
    flit_queue.push_back(flit(0, 8, 256));
    wait_flits_drained();
    @(negedge clk);
    mgmt_inbox_clear = 1'b1;
    @(negedge clk);
    mgmt_inbox_clear = 1'b0;
    foreach (buffer_valid[b, a]) buffer_valid[b][a] = 1'b0;
    buffer_accepted   = '{0, 0};
    buffer_collisions = '{0, 0};
    check_inbox(0, axons);
    check_inbox(1, axons);
    integrate(4, none, none, 1'b0, 0);
    integrate(5, none, none, 1'b0, 0);

    // Step 6: a walk over every word with the binary payload
    for (int unsigned axon = 0; axon < AXONS; axon += 61) begin
      flit_queue.push_back(flit(1, axon, 256));
    end
    wait_flits_drained();
    for (int unsigned axon = 0; axon < AXONS; axon += 61) begin
      if (!model.axon_written.exists(axon) && !model.axon_dirty.exists(axon)) begin
        model.set_axon(axon, '0);
      end
    end
    load_model();
    integrate(6, none, none, 1'b0, 0);
  endtask

  // Axon table reads during walks of dropped lists, so the walk wants the port in every cycle and
  // each read must wait out the bound
  task automatic mgmt_wait_steps(int unsigned steps);
    chw_spike_t none[$];
    logic [63:0] data;
    int unsigned reads;
    int unsigned read_axon;
    reads = 0;
    read_axon = RESERVED_AXON;
    model.axons[read_axon] = {$urandom, $urandom};
    model.axon_written[read_axon] = 1'b1;
    axon_access(1'b1, read_axon, model.axons[read_axon], data);

    for (int unsigned step = 1; step <= steps; step++) begin
      int unsigned buffer;
      int unsigned first;
      buffer = (step - 1) % 2;
      first = $urandom_range(RESERVED_AXON - 400);
      for (int unsigned axon = first; axon < first + 400; axon++) begin
        chw_axon_entry_t entry;
        entry = chw_axon_entry_t'({$urandom, $urandom});
        entry.valid = 1'($urandom_range(1));
        if (entry.valid) entry.groups = '0;
        model.set_axon(axon, entry);
        flit_queue.push_back(flit(buffer, axon, random_payload()));
      end
      load_model();
      flit_rate = 100;
      wait_flits_drained();

      fork
        integrate(step, none, none, 1'b0, 0);
        begin
          wait (integrating);
          repeat ($urandom_range(2, 6)) @(negedge clk);
          while (integrating) begin
            axon_access(1'b0, read_axon, '0, data);
            reads++;
            if (data !== model.axons[read_axon]) begin
              fail($sformatf("axon entry %0d read wrong", read_axon));
            end
          end
        end
      join
    end
    $display("%0d axon table reads, %0d took the walk's cycle", reads, axon_forced_takes);
    if (axon_forced_takes == 0) fail("no axon table read waited out the bound");
  endtask

  // A core reset in the middle of a walk with flits and management traffic in flight, then an
  // access in the first cycle after reset and more random steps
  task automatic reset_steps(int unsigned steps);
    int unsigned step;
    step = 1;
    repeat (steps) begin
      int unsigned buffer;
      int unsigned axons[$];
      int unsigned walked[$];
      logic [63:0] data;
      random_steps(step, $urandom_range(1, 2));
      step += 2;
      buffer = (step - 1) % 2;
      wait_flits_drained();

      repeat ($urandom_range(20, 120)) axons.push_back(random_axon());
      for (int unsigned axon = 0; axon < AXONS; axon++) begin
        if (buffer_valid[buffer][axon]) axons.push_back(axon);
      end
      axons.sort();
      axons = axons.unique();
      configure(axons, $urandom_range(2));
      load_model();
      foreach (axons[i]) flit_queue.push_back(flit(buffer, axons[i], random_payload()));
      wait_flits_drained();
      for (int unsigned axon = 0; axon < AXONS; axon++) begin
        if (buffer_valid[buffer][axon]) walked.push_back(axon);
      end

      @(negedge clk);
      seq_syn_start  = 1'b1;
      seq_syn_step   = STEP_W'(step);
      seq_syn_needed = COUNT_W'(buffer_accepted[buffer]);
      @(negedge clk);
      seq_syn_start = 1'b0;
      repeat (20) flit_queue.push_back(flit(1 - buffer, random_axon(), 256));
      repeat ($urandom_range(2, 80)) @(negedge clk);

      // Reset at an arbitrary point of the cycle
      #($urandom_range(1, 20) * CLOCK_PERIOD / 25);
      rst_n = 1'b0;
      flit_queue.delete();
      #(SETTLE);
      if (core_ni_spike_ready || synapse_mgmt_ready || axon_in_mgmt_ready || inbox_mgmt_ready ||
          syn_acc_valid != '0) begin
        fail("a port is open during reset");
      end
      repeat (3) @(negedge clk);
      foreach (buffer_valid[b, a]) buffer_valid[b][a] = 1'b0;
      buffer_accepted   = '{0, 0};
      buffer_collisions = '{0, 0};
      observed.delete();
      rst_n = 1'b1;

      // First cycle after reset: the inbox is empty and the SRAM keeps its contents
      inbox_access(1'b0, buffer * AXONS + walked[0], '0, data);
      if (data[PAYLOAD_W] !== 1'b0) fail("inbox not cleared by reset");
      check_inbox(buffer, walked);
      check_inbox(1 - buffer, walked);
      foreach (model.word_written[w]) begin
        synapse_access(1'b0, w, '0, data);
        if (data !== model.words[w]) fail($sformatf("synapse word %0d lost at reset", w));
        break;
      end
      step++;
    end
    random_steps(step, 2);
  endtask

  // A management write to a row the engine holds in its row buffer, while the engine is stalled
  // with its cursor before that row. Every bit past the cursor is still to be read, so the whole
  // stream must follow the new memory contents.
  task automatic row_write_steps(int unsigned steps);
    int unsigned row_writes;
    row_writes = 0;
    for (int unsigned step = 1; step <= steps; step++) begin
      int unsigned buffer;
      int unsigned axon;
      int unsigned start;
      int unsigned waited;
      int unsigned cursor;
      int unsigned head;
      int unsigned count;
      int unsigned word;
      int unsigned list_end;
      group_queue_t groups;
      syn_group group;
      event_queue_t expected;
      logic [63:0] data;
      buffer = (step - 1) % 2;
      axon = random_axon();
      start = $urandom_range(100_000);
      group = new();
      group.desc = '0;
      group.desc.weight_w_m1 = 3'($urandom_range(7));
      group.desc.delay_w = 3'($urandom_range(4));
      group.desc.exponent = 3'($urandom_range(7));
      group.desc.count = 11'($urandom_range(200, 400));
      for (int unsigned j = 0; j < group.desc.count; j++) begin
        entry_t item;
        item.target = $urandom_range(NEURONS - 1);
        item.delay_field = $urandom_range((1 << delay_width(group.desc)) - 1);
        item.weight_field = $urandom_range((1 << weight_width(group.desc)) - 1);
        group.entries.push_back(item);
      end
      groups.push_back(group);
      list_end = start + model.encode(axon, start, groups);
      load_model();
      flit_queue.push_back(flit(buffer, axon, 256));
      wait_flits_drained();

      take_all_percent = 100;
      @(negedge clk);
      seq_syn_start  = 1'b1;
      seq_syn_step   = STEP_W'(step);
      seq_syn_needed = COUNT_W'(buffer_accepted[buffer]);
      observed.delete();
      @(negedge clk);
      seq_syn_start = 1'b0;
      integrating = 1'b1;

      // Stall once the cursor is well into the list, then let the pipeline settle
      waited = 0;
      cursor = start + $urandom_range(300, 2000);
      while (!u_dut.u_unpack.list_active_q || u_dut.u_unpack.cursor_q < cursor ||
             u_dut.u_unpack.cursor_q >= list_end) begin
        @(negedge clk);
        if (++waited > 10_000) $fatal(1, "FAIL %s: the cursor never moved", test_name);
      end
      freeze = 1'b1;
      repeat (20) @(negedge clk);
      cursor = u_dut.u_unpack.cursor_q;
      head   = u_dut.u_rows.head_q;
      count  = u_dut.u_rows.count_q;
      // The last buffered word that still holds unread bits of the list
      word   = ((head + count) * SYN_ROW_W) / SYN_WORD_W - 1;
      if (word > (list_end - 1) / SYN_WORD_W) word = (list_end - 1) / SYN_WORD_W;
      if (word * SYN_WORD_W >= cursor && word / (SYN_ROW_W / SYN_WORD_W) >= head) begin
        model.words[word] = {$urandom, $urandom};
        synapse_access(1'b1, word, model.words[word], data);
        row_writes++;
      end
      freeze = 1'b0;

      waited = 0;
      while (!syn_seq_done) begin
        @(negedge clk);
        if (++waited > INTEGRATE_TIMEOUT) $fatal(1, "FAIL %s: integrate never finished", test_name);
      end
      integrating = 1'b0;
      @(negedge clk);
      expected = model.decode(axon, 256, step);
      if (!same_events(observed, expected)) begin
        fail($sformatf("step %0d: the stream does not follow the written word %0d", step, word));
      end
      total_events += expected.size();
      buffer_valid[buffer][axon] = 1'b0;
      buffer_accepted[buffer] = 0;
      buffer_collisions[buffer] = 0;
    end
    $display("%0d of %0d steps wrote a buffered row", row_writes, steps);
    if (row_writes == 0) fail("no step wrote a buffered row");
  endtask

  initial begin
    int unsigned steps;
    errors = 0;
    cycle = 0;
    joins = 0;
    jumps = 0;
    descriptors = 0;
    partial_takes = 0;
    consumed_axons = 0;
    total_events = 0;
    mgmt_max_wait = 0;
    axon_forced_takes = 0;
    integrating = 1'b0;
    flit_rate = 100;
    take_all_percent = 100;
    freeze = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "syn_unpack";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("steps=%d", steps)) steps = 40;
    void'($urandom(seed));
    model = new();
    foreach (buffer_valid[b, a]) buffer_valid[b][a] = 1'b0;
    buffer_accepted = '{0, 0};
    buffer_collisions = '{0, 0};

    rst_n = 1'b0;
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
    mgmt_inbox_valid = 1'b0;
    mgmt_inbox_write = 1'b0;
    mgmt_inbox_addr = '0;
    mgmt_inbox_wdata = '0;
    mgmt_inbox_clear = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_name == "syn_inbox") begin
      inbox_steps();
    end else if (test_name == "syn_reset") begin
      reset_steps(steps);
    end else if (test_name == "syn_row_write") begin
      row_write_steps(steps);
    end else if (test_name == "syn_mgmt_wait") begin
      mgmt_wait_steps(steps);
    end else begin
      random_steps(1, steps);
    end

    if (mgmt_max_wait > MGMT_WAIT_LIMIT) begin
      fail($sformatf("management waited %0d cycles, limit %0d", mgmt_max_wait, MGMT_WAIT_LIMIT));
    end
    $display(
        "scenarios: %0d joined lists, %0d buffer jumps, %0d descriptors, %0d formats changing inside a word, %0d empty groups, %0d invalid or empty axons, %0d partial takes",
        joins, jumps, descriptors, model.word_format_changes, model.empty_groups, consumed_axons,
        partial_takes);
    if (test_name != "syn_inbox" && test_name != "syn_row_write" &&
        test_name != "syn_mgmt_wait") begin
      if (total_events == 0) fail("no synapse events were checked");
      if (joins == 0 || jumps == 0 || descriptors == 0 || model.word_format_changes == 0 ||
          model.empty_groups == 0 || consumed_axons == 0 || partial_takes == 0) begin
        fail("a required scenario did not occur");
      end
    end
    $display("checked %0d events in %0d cycles, longest management wait %0d cycles", total_events,
             cycle, mgmt_max_wait);
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
