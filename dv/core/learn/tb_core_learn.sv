`timescale 1ns / 1ps

// Learning sweep at the core: one chw_core of the learning build with the network interface and the
// barrier leaf played by the testbench, compared with the reference model after every epoch.

module tb_core_learn;
  import chw_pkg::*;

  import "DPI-C" function void model_reset(
    input int mesh_x,
    input int mesh_y,
    input int learning
  );
  import "DPI-C" function void model_core_reset(
    input int tile_x,
    input int tile_y
  );
  import "DPI-C" function int model_write(
    input int tile_x,
    input int tile_y,
    input int word_addr,
    input longint data,
    input int strobe
  );
  import "DPI-C" function int model_read(
    input int tile_x,
    input int tile_y,
    input int word_addr,
    output longint data
  );
  import "DPI-C" function void model_core_spike(
    input int tile_x,
    input int tile_y,
    input int spike
  );
  import "DPI-C" function int model_core_step(
    input int tile_x,
    input int tile_y,
    input int step,
    input int enabled,
    input int epoch,
    input int reward
  );
  import "DPI-C" function int model_epoch_position(
    input int tile_x,
    input int tile_y
  );
  import "DPI-C" function int model_step_status();

  localparam real CLOCK_PERIOD = 2.5;
  localparam int unsigned SYN_BITS = 1 << SYN_BIT_ADDR_W;
  localparam int unsigned ROW_BITS = 256;
  localparam int unsigned WATCHDOG_DEFAULT = 3_000_000;
  localparam int unsigned MODEL_UNKNOWN = 4;
  localparam int unsigned PHASE_UPDATE = 2;
  localparam int unsigned PHASE_SWEEP = 3;
  localparam logic [23:0] THRESHOLD_FORCED = 24'h40_0000;
  localparam logic [23:0] VOLTAGE_FORCED = 24'h7F_FFFF;

  // Knobs
  string test_name;
  string mode;
  int unsigned seed;
  int unsigned epochs;
  int unsigned epoch_length;
  int unsigned stall;
  int unsigned watchdog_limit;
  int unsigned random_axons;
  int unsigned spike_percent;
  int unsigned fire_percent;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // A sweep of a full memory takes about 22,000 cycles, so a core that answers nothing for far longer is stuck
  localparam int unsigned IDLE_LIMIT = 200_000;
  longint unsigned progress_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(watchdog_limit)) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
    end
    if (core_ni_rsp_valid || core_leaf_release_ready || !rst_n) progress_cycle <= cycle;
    if (cycle - progress_cycle > IDLE_LIMIT) begin
      $fatal(1, "FAIL %s: no response and no release taken for %0d cycles", test_name, IDLE_LIMIT);
    end
  end

  // Device under test
  logic ni_core_spike_valid;
  chw_spike_t ni_core_spike;
  logic core_ni_spike_ready;
  logic core_ni_spike_valid;
  chw_out_spike_t core_ni_spike;
  logic ni_core_spike_ready;
  logic ni_core_req_valid;
  chw_mgmt_req_t ni_core_req;
  logic core_ni_req_ready;
  logic core_ni_rsp_valid;
  chw_mgmt_rsp_t core_ni_rsp;
  logic ni_core_rsp_ready;
  logic ni_core_mesh_in_reset;
  chw_leaf_rec_t core_leaf_record;
  logic leaf_core_release_valid;
  chw_release_t leaf_core_release;
  logic core_leaf_release_ready;

  chw_core #(
      .LEARNING(1'b1)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ni_core_spike_valid    (ni_core_spike_valid),
      .ni_core_spike          (ni_core_spike),
      .core_ni_spike_ready    (core_ni_spike_ready),
      .core_ni_spike_valid    (core_ni_spike_valid),
      .core_ni_spike          (core_ni_spike),
      .ni_core_spike_ready    (ni_core_spike_ready),
      .ni_core_req_valid      (ni_core_req_valid),
      .ni_core_req            (ni_core_req),
      .core_ni_req_ready      (core_ni_req_ready),
      .core_ni_rsp_valid      (core_ni_rsp_valid),
      .core_ni_rsp            (core_ni_rsp),
      .ni_core_rsp_ready      (ni_core_rsp_ready),
      .ni_core_mesh_in_reset  (ni_core_mesh_in_reset),
      .core_leaf_record       (core_leaf_record),
      .leaf_core_release_valid(leaf_core_release_valid),
      .leaf_core_release      (leaf_core_release),
      .core_leaf_release_ready(core_leaf_release_ready)
  );

  // Failure reporting
  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 40) $display("FAIL %s at %0t: %s", test_name, $realtime, message);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Network interface: inbound spikes
  chw_spike_t spike_queue[$];

  always @(posedge clk) begin
    if (!rst_n || ni_core_mesh_in_reset) begin
      ni_core_spike_valid <= 1'b0;
      if (ni_core_mesh_in_reset) spike_queue.delete();
    end else begin
      if (ni_core_spike_valid && core_ni_spike_ready) void'(spike_queue.pop_front());
      if (ni_core_spike_valid && !core_ni_spike_ready) begin
        ni_core_spike_valid <= 1'b1;
      end else if ((spike_queue.size() != 0) && !chance(stall)) begin
        ni_core_spike_valid <= 1'b1;
        ni_core_spike <= spike_queue[0];
      end else begin
        ni_core_spike_valid <= 1'b0;
      end
    end
  end

  // Network interface: outbound spikes, none expected because no neuron has a target
  always @(posedge clk) begin
    if (!rst_n) begin
      ni_core_spike_ready <= 1'b0;
    end else begin
      if (core_ni_spike_valid && ni_core_spike_ready) fail("a flit from a core with no targets");
      ni_core_spike_ready <= !ni_core_mesh_in_reset && !chance(stall);
    end
  end

  // Network interface: management requests and responses, in order, several in flight
  chw_mgmt_rsp_t response_queue[$];
  logic [TAG_W-1:0] next_tag = '0;
  logic [TAG_W-1:0] expected_tag = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      ni_core_rsp_ready <= 1'b0;
    end else begin
      if (core_ni_rsp_valid && ni_core_rsp_ready) response_queue.push_back(core_ni_rsp);
      ni_core_rsp_ready <= !chance(stall);
    end
  end

  task automatic send_request(input chw_mgmt_op_e op, input logic [MGMT_ADDR_W-1:0] addr,
                              input logic [MGMT_DATA_W-1:0] data,
                              input logic [MGMT_STRB_W-1:0] strobe);
    @(posedge clk);
    ni_core_req_valid <= 1'b1;
    ni_core_req <= '{
        generation: 1'b0,
        tag: next_tag,
        op: op,
        addr: addr,
        strobe: strobe,
        data: data
    };
    next_tag = next_tag + 1'b1;
    do @(posedge clk); while (!core_ni_req_ready);
    ni_core_req_valid <= 1'b0;
  endtask

  task automatic take_response(output chw_mgmt_rsp_t response);
    while (response_queue.size() == 0) @(posedge clk);
    response = response_queue.pop_front();
    if (response.tag != expected_tag) begin
      fail($sformatf("response tag %0d, expected %0d", response.tag, expected_tag));
    end
    expected_tag = expected_tag + 1'b1;
  endtask

  task automatic mgmt_access(input chw_mgmt_op_e op, input logic [MGMT_ADDR_W-1:0] addr,
                             input logic [MGMT_DATA_W-1:0] data,
                             input logic [MGMT_STRB_W-1:0] strobe,
                             output logic [MGMT_DATA_W-1:0] rdata, output chw_mgmt_status_e status);
    chw_mgmt_rsp_t response;
    send_request(op, addr, data, strobe);
    take_response(response);
    rdata  = response.data;
    status = response.status;
  endtask

  // A write to the core and to the model
  task automatic write_both(input logic [MGMT_ADDR_W-1:0] addr, input logic [63:0] data,
                            input logic [7:0] strobe = 8'hFF);
    logic [63:0] rdata;
    chw_mgmt_status_e status;
    int model_status;
    mgmt_access(MGMT_WRITE, addr, data, strobe, rdata, status);
    model_status = model_write(0, 0, int'(addr), longint'(data), int'(strobe));
    if (status != chw_mgmt_status_e'(model_status[1:0])) begin
      fail($sformatf("write of word 0x%05h answered %s, model %0d", addr, status.name(),
                     model_status));
    end
  endtask

  // Reads of many words, pipelined, each compared with the model; returns the mismatches
  task automatic compare_words(input logic [MGMT_ADDR_W-1:0] addrs[$], input string what,
                               output int unsigned mismatches);
    logic [63:0] got[$];
    chw_mgmt_status_e statuses[$];
    mismatches = 0;
    fork
      begin
        foreach (addrs[i]) send_request(MGMT_READ, addrs[i], '0, '0);
      end
      begin
        chw_mgmt_rsp_t response;
        foreach (addrs[i]) begin
          take_response(response);
          got.push_back(response.data);
          statuses.push_back(response.status);
        end
      end
    join
    foreach (addrs[i]) begin
      longint expected;
      int model_status;
      model_status = model_read(0, 0, int'(addrs[i]), expected);
      if ((model_status & MODEL_UNKNOWN) != 0) continue;
      if ((statuses[i] != chw_mgmt_status_e'(model_status[1:0])) ||
          (got[i] != 64'(expected))) begin
        mismatches++;
        fail($sformatf("%s: word 0x%05h read 0x%016h (%s), model 0x%016h (status %0d)", what,
                       addrs[i], got[i], statuses[i].name(), expected, model_status & 3));
      end
    end
  endtask

  task automatic read_word(input logic [MGMT_ADDR_W-1:0] addr, output logic [63:0] data);
    chw_mgmt_status_e status;
    mgmt_access(MGMT_READ, addr, '0, '0, data, status);
    if (status != MGMT_OK) fail($sformatf("read of word 0x%05h answered %s", addr, status.name()));
  endtask

  // Barrier leaf
  int unsigned delivered_next = 0;

  task automatic send_release(input chw_release_kind_e kind, input int unsigned step,
                              input bit enabled, input int unsigned epoch,
                              input int unsigned reward);
    chw_release_t message;
    message = '0;
    message.kind = kind;
    message.step = STEP_W'(step);
    message.delivered = COUNT_W'(delivered_next);
    message.enabled = enabled;
    message.learn_epoch = EPOCH_W'(epoch);
    message.learn_reward = REWARD_W'(reward);
    delivered_next = 0;
    @(posedge clk);
    leaf_core_release_valid <= 1'b1;
    leaf_core_release <= message;
    do @(posedge clk); while (!core_leaf_release_ready);
    leaf_core_release_valid <= 1'b0;
  endtask

  task automatic wait_done(input int unsigned step);
    do @(posedge clk); while (!(core_leaf_record.done && (core_leaf_record.step == STEP_W'(step))));
  endtask

  // Synapse image built by the testbench, written to the core and the model
  logic [63:0] image[SYN_WORDS];
  chw_axon_entry_t axon_table[AXONS];
  int unsigned list_axons[$];
  int unsigned syn_words_used;
  int unsigned target_count;

  function automatic void put_bits(input longint unsigned address, input int unsigned width,
                                   input longint unsigned value);
    for (int unsigned i = 0; i < width; i++) begin
      longint unsigned b;
      b = (address + i) % SYN_BITS;
      image[b/64][b%64] = value[i];
    end
  endfunction

  function automatic chw_group_desc_t make_desc(input int unsigned count, input int unsigned width,
                                                input int unsigned delay_w, input bit is_signed,
                                                input int unsigned exponent,
                                                input int unsigned base_delay);
    chw_group_desc_t desc;
    desc.count = GROUP_ENTRIES_W'(count);
    desc.weight_w_m1 = WIDTH_CODE_W'(width - 1);
    desc.delay_w = WIDTH_CODE_W'(delay_w);
    desc.is_signed = is_signed;
    desc.exponent = EXP_W'(exponent);
    desc.base_delay = DELAY_MAX_W'(base_delay);
    return desc;
  endfunction

  function automatic chw_group_desc_t random_desc(input int unsigned count);
    return make_desc(count, $urandom_range(1, 8), $urandom_range(7), 1'($urandom_range(1)),
                     $urandom_range(7), $urandom_range(15));
  endfunction

  // Places a list at a bit address; weights from the list of fields when given, random otherwise.
  // Returns the bit address after the list.
  function automatic longint unsigned place_list(
      input int unsigned axon, input longint unsigned start, input chw_group_desc_t descs[$],
      input int unsigned fields[$]);
    longint unsigned address;
    int unsigned used;
    address = start;
    used = 0;
    axon_table[axon] = '{
        spare: '0,
        valid: 1'b1,
        groups: GROUP_COUNT_W'(descs.size()),
        start: SYN_BIT_ADDR_W'(start),
        desc: descs[0]
    };
    foreach (descs[g]) begin
      int unsigned dw;
      int unsigned ww;
      if (g != 0) begin
        put_bits(address, GROUP_DESC_W, longint'(descs[g]));
        address += GROUP_DESC_W;
      end
      dw = (descs[g].delay_w > 4) ? 4 : descs[g].delay_w;
      ww = descs[g].weight_w_m1 + 1;
      for (int unsigned i = 0; i < descs[g].count; i++) begin
        longint unsigned field;
        int unsigned target;
        target = $urandom_range(target_count - 1);
        field = (used < fields.size()) ? fields[used] : $urandom;
        used++;
        put_bits(address, NEURON_W, target);
        put_bits(address + NEURON_W, dw, $urandom);
        put_bits(address + NEURON_W + dw, ww, field);
        address += NEURON_W + dw + ww;
      end
    end
    list_axons.push_back(axon);
    return address;
  endfunction

  // Configuration: every axon entry, the synapse words in use, states, profiles and targets
  task automatic load_configuration(input logic [63:0] config_word, input bit natural_firing);
    chw_profile_lo_t lo;
    model_reset(1, 1, 1);
    void'(model_write(0, 0, int'(WIN_TILE_CTRL), 64'h1, 8'hFF));
    write_both(WIN_CORE_REG + MGMT_ADDR_W'(CREG_COMMAND), 64'h1);
    delivered_next = 0;
    for (int a = 0; a < AXONS; a++) write_both(WIN_AXON_IN + MGMT_ADDR_W'(a), axon_table[a]);
    for (int w = 0; w < int'(syn_words_used); w++) write_both(WIN_SYNAPSE + MGMT_ADDR_W'(w), image[w]);
    for (int w = 0; w < 2 * NEURONS; w++) write_both(WIN_AXON_OUT + MGMT_ADDR_W'(w), 64'h0);
    for (int n = 0; n < NEURONS; n++) begin
      chw_neuron_state_t state;
      state = '0;
      state.profile = (natural_firing && (n % 2 == 1)) ? 4'($urandom_range(1, 3)) : 4'd0;
      write_both(WIN_STATE + MGMT_ADDR_W'(n), state);
    end

    // Profile 0 fires only when the testbench writes its voltage to the rail, profiles 1 to 3 from input
    lo = '0;
    lo.decay_current = 12'd4095;
    lo.decay_voltage = 12'd256;
    write_both(WIN_PROFILE + 17'd0, lo);
    write_both(WIN_PROFILE + 17'd1, 64'(THRESHOLD_FORCED));
    for (int p = 1; p < PROFILES; p++) begin
      lo = '0;
      lo.decay_current = 12'($urandom_range(0, 2048));
      lo.decay_voltage = 12'($urandom_range(64, 1024));
      lo.bias = 24'($urandom_range(0, 40));
      lo.refractory_period = 8'($urandom_range(0, 2));
      write_both(WIN_PROFILE + MGMT_ADDR_W'(2 * p), lo);
      write_both(WIN_PROFILE + MGMT_ADDR_W'(2 * p + 1), 64'($urandom_range(200, 3000)));
    end
    write_both(WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG), config_word);
  endtask

  function automatic logic [63:0] learn_config(input int unsigned decay_pre,
                                               input int unsigned decay_post,
                                               input int unsigned bump, input int unsigned shift);
    chw_learn_config_t value;
    value.shift = LEARN_SHIFT_W'(shift);
    value.bump = TRACE_W'(bump);
    value.decay_post = TRACE_W'(decay_post);
    value.decay_pre = TRACE_W'(decay_pre);
    return 64'(value);
  endfunction

  // Steps and epochs
  int unsigned step_number = 0;
  int unsigned sweep_count = 0;

  task automatic force_fire(input int unsigned neuron);
    chw_neuron_state_t state;
    state = '0;
    state.voltage = VOLTAGE_FORCED;
    write_both(WIN_STATE + MGMT_ADDR_W'(neuron), state);
  endtask

  task automatic queue_spike(input int unsigned step, input int unsigned axon,
                             input int unsigned payload);
    chw_spike_t spike;
    spike.parity = step[0];
    spike.axon = AXON_W'(axon);
    spike.payload = PAYLOAD_W'(payload);
    spike_queue.push_back(spike);
    model_core_spike(0, 0, int'(spike));
    delivered_next++;
  endtask

  // One step: the neurons to fire are forced before the release, the axons to spike are delivered during
  // the step and integrated in the next one. Returns 1 when the step ended an epoch.
  task automatic run_step(input bit enabled, input int unsigned epoch, input int unsigned reward,
                          input int unsigned post[$], input int unsigned pre[$], output bit swept);
    int sweeps;
    step_number++;
    foreach (post[i]) force_fire(post[i]);
    send_release(REL_RELEASE, step_number, enabled, epoch, reward);
    sweeps = model_core_step(0, 0, int'(step_number), int'(enabled), int'(epoch), int'(reward));
    if (model_step_status() != 0) begin
      fail($sformatf("step %0d: model status %0d (the test reads a word it never wrote)", step_number,
                     model_step_status()));
    end
    // A disabled core takes no spikes in its step, as its mesh side would drop them
    if (enabled) begin
      foreach (pre[i]) queue_spike(step_number, pre[i], (i % 3 == 0) ? $urandom_range(1, 255) : 256);
    end
    wait_done(step_number);
    swept = sweeps != 0;
    if (swept) sweep_count++;
  endtask

  // Synapse memory in use, both trace windows and the configuration against the model
  task automatic compare_learning(input string when, input bit all_axons);
    logic [MGMT_ADDR_W-1:0] addrs[$];
    int unsigned mismatches;
    int unsigned total;
    total = 0;
    for (int w = 0; w < int'(syn_words_used); w++) addrs.push_back(WIN_SYNAPSE + MGMT_ADDR_W'(w));
    compare_words(addrs, {"synapse memory ", when}, mismatches);
    total += mismatches;
    addrs = {};
    if (all_axons) begin
      for (int a = 0; a < AXONS; a++) addrs.push_back(WIN_PRE_TRACE + MGMT_ADDR_W'(a));
    end else begin
      foreach (list_axons[i]) addrs.push_back(WIN_PRE_TRACE + MGMT_ADDR_W'(list_axons[i]));
      for (int i = 0; i < 32; i++) addrs.push_back(WIN_PRE_TRACE + MGMT_ADDR_W'($urandom_range(AXONS - 1)));
    end
    compare_words(addrs, {"pre traces ", when}, mismatches);
    total += mismatches;
    addrs = {};
    for (int n = 0; n < NEURONS; n++) addrs.push_back(WIN_POST_TRACE + MGMT_ADDR_W'(n));
    compare_words(addrs, {"post traces ", when}, mismatches);
    total += mismatches;
    addrs = {WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG)};
    compare_words(addrs, {"learning configuration ", when}, mismatches);
    total += mismatches;
    if (total != 0) $display("%s: %0d words differ from the model", when, total);
  endtask

  function automatic void pick(input int unsigned count, input int unsigned limit,
                               input int unsigned percent, output int unsigned picked[$]);
    picked = {};
    for (int unsigned i = 0; i < count; i++) begin
      if (chance(percent)) picked.push_back(i % limit);
    end
  endfunction

  // An epoch of random pre and post spikes over the list axons and the target neurons
  task automatic run_random_epoch(input int unsigned epoch, input int unsigned reward,
                                  input bit check_each);
    bit swept;
    for (int unsigned k = 0; k < epoch; k++) begin
      int unsigned post[$];
      int unsigned pre[$];
      pick(target_count, target_count, fire_percent, post);
      foreach (list_axons[i]) if (chance(spike_percent)) pre.push_back(list_axons[i]);
      run_step(1'b1, epoch, reward, post, pre, swept);
      if (swept != (k == epoch - 1)) fail($sformatf("step %0d: model sweep out of place", step_number));
    end
    if (check_each) compare_learning($sformatf("after step %0d", step_number), 1'b0);
  endtask

  // Networks
  task automatic build_random(input int unsigned axons, input int unsigned groups_max,
                              input int unsigned entries_max);
    longint unsigned address;
    address = $urandom_range(0, 200);
    for (int i = 0; i < int'(axons); i++) begin
      chw_group_desc_t descs[$];
      int unsigned fields[$];
      int unsigned axon;
      do axon = $urandom_range(AXONS - 1); while (axon_table[axon].valid);
      for (int g = 0; g < int'($urandom_range(1, groups_max)); g++) begin
        descs.push_back(random_desc($urandom_range(0, entries_max)));
      end
      address = place_list(axon, address, descs, fields);
      if (chance(10)) address += $urandom_range(1, 300);
    end
    syn_words_used = int'((address + 63) / 64) + 2;
  endtask

  // Worked example of the rule both ways round and the same step, with rewards 0, +1 and -1:
  // axon 10 (neuron 1), axon 11 (neuron 2), axon 12 (neuron 3) in one list each, 8-bit unsigned weight 100
  task automatic test_pairs_example();
    int unsigned rewards[3] = '{1, 0, 8'hFF};
    logic [63:0] word;
    chw_group_desc_t descs[$];
    int unsigned fields[$];
    longint unsigned address;
    bit swept;
    target_count = 1;
    descs = {make_desc(1, 8, 0, 1'b0, 0, 0)};
    fields = {100};
    address = 0;
    for (int a = 10; a <= 12; a++) begin
      address = place_list(a, address, descs, fields);
      put_bits(axon_table[a].start, NEURON_W, a - 9);
    end
    syn_words_used = 4;
    foreach (rewards[r]) begin
      int unsigned expected[3];
      load_configuration(learn_config(128, 128, 128, 0), 1'b0);
      step_number = 0;
      // Positions 0 to 4: axon 10 at 2 and neuron 1 at 4, neuron 2 at 2 and axon 11 at 4, both at 4 for 12.
      // An axon integrated at position k was delivered in the step before.
      for (int unsigned k = 0; k < 5; k++) begin
        int unsigned post[$];
        int unsigned pre[$];
        if (k == 4) post = {1, 3};
        if (k == 2) post = {2};
        if (k == 1) pre = {10};
        if (k == 3) pre = {11, 12};
        run_step(1'b1, 5, rewards[r], post, pre, swept);
      end
      if (!swept) fail("the worked example did not end an epoch in the model");
      compare_learning($sformatf("after the worked example, reward %0d", $signed(8'(rewards[r]))),
                       1'b1);
      // Values worked by hand: LTP 32 for the causal pair, LTD 32 for the reversed one, LTP 128 same step
      expected[0] = (rewards[r] == 1) ? 132 : (rewards[r] == 0) ? 100 : 68;
      expected[1] = (rewards[r] == 1) ? 68 : (rewards[r] == 0) ? 100 : 132;
      expected[2] = (rewards[r] == 1) ? 228 : (rewards[r] == 0) ? 100 : 0;
      for (int i = 0; i < 3; i++) begin
        longint unsigned bit_address;
        longint unsigned weight;
        bit_address = axon_table[10+i].start + NEURON_W;
        read_word(WIN_SYNAPSE + MGMT_ADDR_W'(bit_address / 64), word);
        weight = (word >> (bit_address % 64)) & 64'hFF;
        if ((bit_address % 64) > 56) begin
          logic [63:0] next;
          read_word(WIN_SYNAPSE + MGMT_ADDR_W'(bit_address / 64 + 1), next);
          weight = ({next, word} >> (bit_address % 64)) & 64'hFF;
        end
        if (weight != expected[i]) begin
          fail($sformatf("worked example, axon %0d, reward %0d: weight %0d, worked by hand %0d",
                         10 + i, $signed(8'(rewards[r])), weight, expected[i]));
        end
      end
      read_word(WIN_PRE_TRACE + 17'd10, word);
      if (word != 64'd32) fail($sformatf("worked example: pre trace of axon 10 is 0x%0h, not 32", word));
      read_word(WIN_POST_TRACE + 17'd2, word);
      if (word != 64'd32) fail($sformatf("worked example: post trace of neuron 2 is 0x%0h, not 32", word));
    end
  endtask

  // Every width signed and unsigned pushed to both ends: one list per format with fields spread over the
  // range, a strong causal epoch with reward 127, then an acausal one with reward -128, then a mild one
  task automatic test_pairs_clamps();
    longint unsigned address;
    int unsigned axon;
    bit swept;
    target_count = 16;
    address = 5;
    axon = 100;
    for (int w = 1; w <= 8; w++) begin
      for (int s = 0; s < 2; s++) begin
        chw_group_desc_t descs[$];
        int unsigned fields[$];
        int unsigned count;
        count = (1 << w) < 12 ? (1 << w) : 12;
        for (int i = 0; i < int'(count); i++) fields.push_back((i == 0) ? 0 : (i == 1) ? (1 << w) - 1 :
                                                               (s == 1 && i == 2) ? (1 << (w - 1)) :
                                                               (s == 1 && i == 3) ? (1 << (w - 1)) - 1 :
                                                               $urandom_range((1 << w) - 1));
        descs = {make_desc(count, w, $urandom_range(4), 1'(s), $urandom_range(7), 0)};
        address = place_list(axon, address, descs, fields);
        axon++;
      end
    end
    syn_words_used = int'((address + 63) / 64) + 2;
    load_configuration(learn_config(32, 32, 200, 0), 1'b0);
    step_number = 0;
    for (int phase = 0; phase < 3; phase++) begin
      int unsigned reward;
      reward = (phase == 0) ? 127 : (phase == 1) ? 8'h80 : 3;
      for (int unsigned k = 0; k < 4; k++) begin
        int unsigned post[$];
        int unsigned pre[$];
        // Causal: pre integrated at 1, post at 2 and 3. Acausal: post at 0 and 1, pre integrated at 3.
        if (phase != 1 && k >= 2) for (int n = 0; n < 16; n++) post.push_back(n);
        if (phase == 1 && k <= 1) for (int n = 0; n < 16; n++) post.push_back(n);
        if ((phase != 1 && k == 0) || (phase == 1 && k == 2) || (phase == 2 && k == 3)) pre = list_axons;
        run_step(1'b1, 4, reward, post, pre, swept);
      end
      compare_learning($sformatf("after clamp epoch %0d", phase), 1'b1);
    end
  endtask

  // Lists packed back to back so that each row holds several, lists that start where another one starts
  // (each rewrites what the one before left), and a list that overlaps the tail of an earlier one
  task automatic test_shared_rows();
    longint unsigned address;
    target_count = 24;
    address = 3;
    for (int i = 0; i < 300; i++) begin
      chw_group_desc_t descs[$];
      int unsigned fields[$];
      descs = {random_desc($urandom_range(1, 3))};
      if (chance(20)) descs.push_back(random_desc($urandom_range(0, 2)));
      address = place_list(200 + 2 * i, address, descs, fields);
    end
    // Each copy sits on the axon after its source, so its list is parsed while the source's entries are
    // still in the sweep's pipeline
    for (int i = 0; i < 40; i++) begin
      int unsigned source;
      int unsigned axon;
      source = 200 + 2 * ((7 * i) % 300);
      axon = source + 1;
      axon_table[axon] = axon_table[source];
      if (i % 4 == 3) begin
        // The same format from the middle of another list: its first entries are the other's later ones
        axon_table[axon].start = axon_table[source].start +
            SYN_BIT_ADDR_W'(NEURON_W + ((axon_table[source].desc.delay_w > 4) ? 4 :
                                        axon_table[source].desc.delay_w) +
                            axon_table[source].desc.weight_w_m1 + 1);
        axon_table[axon].groups = 1;
        if (axon_table[axon].desc.count != 0) axon_table[axon].desc.count -= 1;
      end
      list_axons.push_back(axon);
    end
    syn_words_used = int'((address + 63) / 64) + 2;
    load_configuration(learn_config($urandom_range(255), $urandom_range(255), $urandom_range(40, 255),
                                    $urandom_range(0, 3)), 1'b0);
    step_number = 0;
    for (int e = 0; e < int'(epochs); e++) begin
      if (e % 2 == 1) scramble_traces(60, 24);
      run_random_epoch(epoch_length, (e % 2 == 0) ? $urandom_range(1, 127) : $urandom_range(128, 255),
                       1'b1);
    end
  endtask

  // Trace words written by management at an epoch start, with history bits at and above E among them
  task automatic scramble_traces(input int unsigned axons, input int unsigned neurons);
    for (int unsigned i = 0; i < axons; i++) begin
      write_both(WIN_PRE_TRACE + MGMT_ADDR_W'(list_axons[$urandom_range(list_axons.size() - 1)]),
                 64'($urandom_range(16'hFFFF)));
    end
    for (int unsigned i = 0; i < neurons; i++) begin
      write_both(WIN_POST_TRACE + MGMT_ADDR_W'($urandom_range(target_count - 1)), 64'($urandom_range(16'hFFFF)));
    end
  endtask

  // Random lists, with the epoch length and reward of every release random: only the ones at an epoch
  // start count, and a disabled step in mid-epoch holds the position
  task automatic test_random();
    bit swept;
    target_count = NEURONS;
    build_random(random_axons, 3, 24);
    load_configuration(learn_config($urandom_range(255), $urandom_range(255), $urandom_range(255),
                                    $urandom_range(0, 6)), 1'b1);
    step_number = 0;
    for (int e = 0; e < int'(epochs); e++) begin
      int unsigned epoch;
      int unsigned reward;
      epoch = $urandom_range(1, 8);
      reward = $urandom_range(255);
      if (e % 2 == 1) scramble_traces(40, 80);
      if (e % 3 == 2) begin
        write_both(WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG),
                   learn_config($urandom_range(255), $urandom_range(255), $urandom_range(255),
                                $urandom_range(0, 15)));
      end
      for (int unsigned k = 0; k < epoch; k++) begin
        int unsigned post[$];
        int unsigned pre[$];
        bit enabled;
        enabled = !(k != 0 && chance(10));
        pick(64, 64, fire_percent, post);
        foreach (list_axons[i]) if (chance(spike_percent)) pre.push_back(list_axons[i]);
        run_step(enabled, (k == 0) ? epoch : $urandom_range(8), (k == 0) ? reward : $urandom_range(255),
                 post, pre, swept);
        if (!enabled) k--;
        if (k != epoch - 1 && swept) fail("model sweep in mid-epoch");
      end
      if (model_epoch_position(0, 0) != 0) fail("model epoch position not 0 after an epoch");
      compare_learning($sformatf("after epoch %0d (length %0d, reward %0d)", e, epoch,
                                 $signed(8'(reward))), e == int'(epochs) - 1);
    end
  endtask

  // Trace windows: whole and partial writes, bits above the trace, and learning off with length 0
  task automatic test_windows();
    logic [MGMT_ADDR_W-1:0] addrs[$];
    int unsigned mismatches;
    write_both(WIN_PRE_TRACE + 17'd4095, 64'hFFFF_FFFF_FFFF_ABCD);
    write_both(WIN_POST_TRACE + 17'd1023, 64'h1234);
    write_both(WIN_POST_TRACE + 17'd1023, 64'hFFFF, 8'h02);
    write_both(WIN_PRE_TRACE + 17'd0, 64'h0000_0000_0000_00A5, 8'h01);
    write_both(WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG), 64'hFFFF_FFFF_FFFF_FFFF);
    addrs = {WIN_PRE_TRACE + 17'd4095, WIN_POST_TRACE + 17'd1023, WIN_PRE_TRACE + 17'd0,
             WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG), WIN_POST_TRACE + 17'd1024,
             WIN_ROUTER - 17'd1, WIN_CORE_REG + 17'd3};
    compare_words(addrs, "trace windows", mismatches);
  endtask

  // Mid-sweep cases
  logic [63:0] before_sweep[$];

  task automatic snapshot_model(output logic [63:0] words[$]);
    words = {};
    for (int w = 0; w < int'(syn_words_used); w++) begin
      longint value;
      void'(model_read(0, 0, int'(WIN_SYNAPSE) + w, value));
      words.push_back(value);
    end
  endtask

  // Polls the status register, which is answered at once, until the sweep shows; fails if the step ends first
  task automatic wait_sweep(input int unsigned step, output bit seen);
    logic [63:0] status;
    seen = 0;
    forever begin
      read_word(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STATUS), status);
      if (status[34:33] == 2'(PHASE_SWEEP)) begin
        seen = 1;
        if (status[35]) fail("status shows done during the sweep");
        if (status[31:0] != step) fail($sformatf("status step %0d during the sweep of step %0d",
                                                 status[31:0], step));
        if (core_leaf_record.done && core_leaf_record.step == STEP_W'(step)) begin
          fail("record done during the sweep");
        end
        return;
      end
      if (status[35] && status[31:0] == step) begin
        fail($sformatf("step %0d ended an epoch but no sweep was seen in the status", step));
        return;
      end
    end
  endtask

  // The last step of an epoch, with the release sent and the model stepped, and nothing awaited
  task automatic start_last_step(input int unsigned epoch, input int unsigned reward);
    bit swept;
    int sweeps;
    for (int unsigned k = 0; k + 1 < epoch; k++) begin
      int unsigned post[$];
      int unsigned pre[$];
      pick(target_count, target_count, fire_percent, post);
      foreach (list_axons[i]) if (chance(spike_percent)) pre.push_back(list_axons[i]);
      run_step(1'b1, epoch, reward, post, pre, swept);
    end
    snapshot_model(before_sweep);
    step_number++;
    send_release(REL_RELEASE, step_number, 1'b1, epoch, reward);
    sweeps = model_core_step(0, 0, int'(step_number), 1, int'(epoch), int'(reward));
    if (sweeps != 1) fail("model did not sweep at the end of the epoch");
  endtask

  // Lists on rows of their own, on axons spread over the whole walk, so that a sweep rewrites rows
  // from its start to its end
  task automatic build_row_lists();
    longint unsigned address;
    target_count = 64;
    address = 0;
    for (int i = 0; i < int'(random_axons); i++) begin
      chw_group_desc_t descs[$];
      int unsigned fields[$];
      descs = {random_desc($urandom_range(8, 20))};
      address = place_list((AXONS / random_axons) * i + 5, address, descs, fields);
      address = ((address + ROW_BITS - 1) / ROW_BITS) * ROW_BITS;
    end
    syn_words_used = int'(address / 64) + 4;
  endtask

  task automatic test_sweep_mgmt();
    bit seen;
    logic [63:0] data;
    logic [MGMT_ADDR_W-1:0] addrs[$];
    int unsigned changed_word;
    int unsigned mismatches;
    build_row_lists();
    load_configuration(learn_config(64, 64, 160, 0), 1'b0);
    run_random_epoch(4, 5, 1'b1);
    start_last_step(4, 9);
    wait_sweep(step_number, seen);
    if (seen) begin
      // A synapse word the sweep changes, read during the sweep, gives the new value
      logic [63:0] after[$];
      snapshot_model(after);
      changed_word = 0;
      foreach (after[w]) if (after[w] != before_sweep[w]) changed_word = w;
      addrs = {WIN_SYNAPSE + MGMT_ADDR_W'(changed_word), WIN_PRE_TRACE + MGMT_ADDR_W'(list_axons[0]),
               WIN_POST_TRACE + 17'd5};
      compare_words(addrs, "reads during the sweep", mismatches);
      read_word(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STATUS), data);
      if (data[34:33] == 2'(PHASE_SWEEP)) fail("sweep still running after reads that wait for it");
    end
    wait_done(step_number);
    compare_learning("after the first sweep", 1'b1);

    run_random_epoch(4, 5, 1'b0);
    start_last_step(4, 8'hF0);
    wait_sweep(step_number, seen);
    if (seen) begin
      // Three writes queued during the sweep land after it, so they overwrite what it wrote
      logic [MGMT_ADDR_W-1:0] targets[3];
      logic [63:0] values[3];
      targets = '{WIN_SYNAPSE + MGMT_ADDR_W'(changed_word), WIN_POST_TRACE + 17'd3,
                  WIN_PRE_TRACE + MGMT_ADDR_W'(list_axons[0])};
      values = '{64'h0123_4567_89AB_CDEF, 64'h00C3, 64'h0011};
      fork
        foreach (targets[i]) send_request(MGMT_WRITE, targets[i], values[i], 8'hFF);
        begin
          chw_mgmt_rsp_t response;
          foreach (targets[i]) begin
            take_response(response);
            if (response.status != MGMT_OK) fail("write during the sweep refused");
          end
        end
      join
      foreach (targets[i]) void'(model_write(0, 0, int'(targets[i]), longint'(values[i]), 8'hFF));
    end
    wait_done(step_number);
    compare_learning("after writes during the sweep", 1'b1);
  endtask

  // Profile reads wait out the update of an epoch's last step, so the first is served while the
  // sweep is due and holds its start. The sweep must still run, and the second read waits for it.
  task automatic test_sweep_hold();
    logic [63:0] status;
    logic [MGMT_ADDR_W-1:0] addrs[$];
    int unsigned mismatches;
    build_row_lists();
    load_configuration(learn_config(64, 64, 160, 0), 1'b0);
    run_random_epoch(3, 5, 1'b0);
    addrs = {WIN_PROFILE + 17'd2, WIN_PROFILE + 17'd3};
    for (int k = 0; k < 3; k++) begin
      start_last_step(3, 40 + 80 * k);
      do begin
        read_word(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STATUS), status);
        if (status[34:33] == 2'(PHASE_SWEEP) || (status[35] && status[31:0] == step_number)) begin
          fail($sformatf("step %0d: the update was over before a read could wait for it",
                         step_number));
          return;
        end
      end while (status[34:33] != 2'(PHASE_UPDATE));
      compare_words(addrs, "profile reads across the sweep's start", mismatches);
      wait_done(step_number);
      compare_learning($sformatf("after the sweep of step %0d", step_number), 1'b1);
      if (k < 2) run_random_epoch(3, 5 + k, 1'b0);
    end
  endtask

  task automatic test_sweep_mesh_reset();
    bit seen;
    bit swept;
    int unsigned post[$];
    int unsigned pre[$];
    build_row_lists();
    load_configuration(learn_config(64, 64, 160, 1), 1'b0);
    run_random_epoch(3, 100, 1'b0);
    start_last_step(3, 100);
    wait_sweep(step_number, seen);
    ni_core_mesh_in_reset <= 1'b1;
    repeat (20) @(posedge clk);
    ni_core_mesh_in_reset <= 1'b0;
    // The sweep and close pass finish, then the core waits for a release with done clear
    repeat (20) @(posedge clk);
    compare_learning("after a mesh reset during the sweep", 1'b1);
    if (core_leaf_record.done) fail("record done after a mesh reset");
    // The next run starts at step 1 and the next epoch at position 0
    step_number = 0;
    run_random_epoch(3, 8'hC0, 1'b1);
  endtask

  task automatic test_sweep_core_reset();
    bit seen;
    logic [63:0] after[$];
    logic [MGMT_ADDR_W-1:0] addrs[$];
    logic [63:0] data;
    int unsigned rows_new;
    int unsigned rows_old;
    build_row_lists();
    load_configuration(learn_config(64, 64, 160, 0), 1'b0);
    run_random_epoch(2, 50, 1'b0);
    start_last_step(2, 50);
    wait_sweep(step_number, seen);
    repeat ($urandom_range(1500, 3000)) @(posedge clk);
    rst_n <= 1'b0;
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    response_queue.delete();
    spike_queue.delete();
    expected_tag = next_tag;
    repeat (10) @(posedge clk);
    model_core_reset(0, 0);
    void'(model_write(0, 0, int'(WIN_TILE_CTRL), 64'h1, 8'hFF));

    // Every row is the old one or the new one
    snapshot_model(after);
    rows_new = 0;
    rows_old = 0;
    for (int r = 0; r < int'(syn_words_used) / 4; r++) begin
      logic [63:0] row[4];
      bit is_old;
      bit is_new;
      for (int j = 0; j < 4; j++) read_word(WIN_SYNAPSE + MGMT_ADDR_W'(4 * r + j), row[j]);
      is_old = 1;
      is_new = 1;
      for (int j = 0; j < 4; j++) begin
        if (row[j] != before_sweep[4*r+j]) is_old = 0;
        if (row[j] != after[4*r+j]) is_new = 0;
      end
      if (is_new && !is_old) rows_new++;
      if (is_old && !is_new) rows_old++;
      if (!is_old && !is_new) fail($sformatf("row %0d after a core reset in the sweep is neither old nor new", r));
      for (int j = 0; j < 4; j++) void'(model_write(0, 0, int'(WIN_SYNAPSE) + 4 * r + j, longint'(row[j]), 8'hFF));
    end
    $display("core reset during the sweep: %0d rows rewritten, %0d not yet", rows_new, rows_old);
    if (rows_new == 0 || rows_old == 0) fail("the core reset did not fall in the middle of the sweep's writes");
    addrs = {WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG)};
    compare_words(addrs, "learning configuration after a core reset", rows_new);
    read_word(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STATUS), data);
    if (data[34:33] != 2'd0) fail("phase after a core reset is not 0");

    // Init, then a clean epoch from position 0
    write_both(WIN_CORE_REG + MGMT_ADDR_W'(CREG_COMMAND), 64'h1);
    delivered_next = 0;
    write_both(WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG), learn_config(64, 64, 160, 0));
    run_random_epoch(3, 8'hE0, 1'b1);
    compare_learning("after an epoch that follows a core reset", 1'b1);
  endtask

  // Random lists over a fixed epoch length
  task automatic test_epoch();
    target_count = 128;
    build_random(random_axons, 3, 16);
    load_configuration(learn_config($urandom_range(255), $urandom_range(255), $urandom_range(255),
                                    $urandom_range(0, 4)), 1'b1);
    for (int e = 0; e < int'(epochs); e++) run_random_epoch(epoch_length, $urandom_range(255), 1'b1);
  endtask

  // Decays 0 and 255 and bumps 0 and 255, each pair of settings from a fresh init
  task automatic test_decays();
    int unsigned settings[4][3] = '{'{0, 0, 255}, '{255, 255, 255}, '{0, 255, 0}, '{255, 0, 128}};
    target_count = 96;
    build_random(random_axons, 2, 16);
    foreach (settings[i]) begin
      logic [63:0] config_word;
      config_word = learn_config(settings[i][0], settings[i][1], settings[i][2], 2);
      load_configuration(config_word, 1'b0);
      step_number = 0;
      test_windows();
      write_both(WIN_CORE_REG + MGMT_ADDR_W'(CREG_LEARN_CONFIG), config_word);
      for (int e = 0; e < int'(epochs); e++) begin
        run_random_epoch(epoch_length, (e % 2 == 0) ? 127 : 129, 1'b1);
      end
    end
  endtask

  // Main sequence
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "learn";
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("epochs=%d", epochs)) epochs = 4;
    if (!$value$plusargs("epoch=%d", epoch_length)) epoch_length = 4;
    if (!$value$plusargs("stall=%d", stall)) stall = 20;
    if (!$value$plusargs("axons=%d", random_axons)) random_axons = 120;
    if (!$value$plusargs("spike_percent=%d", spike_percent)) spike_percent = 30;
    if (!$value$plusargs("fire_percent=%d", fire_percent)) fire_percent = 20;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = WATCHDOG_DEFAULT;
    void'($urandom(seed));

    ni_core_spike_valid = 1'b0;
    ni_core_req_valid = 1'b0;
    ni_core_mesh_in_reset = 1'b0;
    leaf_core_release_valid = 1'b0;
    for (int a = 0; a < AXONS; a++) axon_table[a] = '0;
    for (int w = 0; w < SYN_WORDS; w++) image[w] = '0;
    target_count = 64;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (mode)
      "pairs": begin
        test_pairs_example();
        for (int a = 0; a < AXONS; a++) axon_table[a] = '0;
        for (int w = 0; w < SYN_WORDS; w++) image[w] = '0;
        list_axons = {};
        test_pairs_clamps();
      end
      "shared_rows": test_shared_rows();
      "epoch": test_epoch();
      "decays": test_decays();
      "random": test_random();
      "sweep_mgmt": test_sweep_mgmt();
      "sweep_hold": test_sweep_hold();
      "sweep_mesh_reset": test_sweep_mesh_reset();
      "sweep_core_reset": test_sweep_core_reset();
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    $display("%s: %0d steps, %0d sweeps in the model, %0d lists, %0d cycles", test_name, step_number,
             sweep_count, list_axons.size(), cycle);
    if (sweep_count == 0) fail("no sweep ran");
    if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
