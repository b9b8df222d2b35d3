`timescale 1ns / 1ps

// Core-level testbench: plays the network interface and the barrier leaf around one chw_core and
// checks it against a timestep model of its own.

module tb_core;
  import chw_pkg::*;

  // The learning build with learning off (every release carries E = 0) must behave as this model
  parameter bit LEARNING = 1'b0;

  localparam real CLOCK_PERIOD = 2.5;
  localparam int unsigned SYN_BITS = 1 << SYN_BIT_ADDR_W;
  localparam int unsigned WATCHDOG_DEFAULT = 4_000_000;
  localparam int unsigned FREE_CYCLE_WAIT = 16;
  localparam int unsigned ENGINE_OVERHEAD = 6;
  localparam int unsigned UPDATE_CYCLES_MAX = 140;

  // Knobs
  string test_name;
  string case_name;
  int unsigned seed;
  int unsigned steps;
  int unsigned stall;
  int unsigned dump_every;
  int unsigned watchdog_limit;
  int unsigned random_axons;
  bit inbox_word_check;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(watchdog_limit)) begin
      $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, cycle);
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
      .LEARNING(LEARNING)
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
    $error("FAIL %s: %s", test_name, message);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Model state
  logic [SYN_WORD_W-1:0] model_syn[SYN_WORDS];
  chw_axon_entry_t model_axon[AXONS];
  chw_target_t model_target[NEURONS][TARGETS];
  chw_neuron_state_t model_state[NEURONS];
  chw_profile_lo_t model_profile_lo[PROFILES];
  chw_profile_hi_t model_profile_hi[PROFILES];
  int model_acc[NEURONS][SLOTS];
  bit model_inbox_valid[2][AXONS];
  int model_inbox_payload[2][AXONS];
  bit model_fired[NEURONS];
  int model_fired_payload[NEURONS];
  int unsigned model_buffer_flits[2];
  int unsigned model_buffer_collisions[2];
  int unsigned model_count[CORE_COUNTERS];
  int unsigned model_total[CORE_COUNTERS];
  int unsigned expected_flits[chw_out_spike_t];
  int unsigned expected_flit_total;

  // Axons that carry a list, and axons that must have no effect
  int unsigned list_axons[$];
  int unsigned syn_bit_next;

  // Saturation and rounding helpers
  function automatic longint sat(input longint value, input int unsigned width);
    longint high;
    longint low;
    high = (longint'(1) <<< (width - 1)) - 1;
    low  = -(longint'(1) <<< (width - 1));
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint sext(input longint value, input int unsigned width);
    longint mask;
    mask  = (longint'(1) <<< width) - 1;
    value = value & mask;
    if (value >= (longint'(1) <<< (width - 1))) return value - (longint'(1) <<< width);
    return value;
  endfunction

  // Synapse bitstream
  function automatic longint unsigned get_bits(input longint unsigned address,
                                               input int unsigned width);
    longint unsigned value = 0;
    for (int unsigned i = 0; i < width; i++) begin
      longint unsigned b;
      b = (address + i) % SYN_BITS;
      value |= longint'(model_syn[b/64][b%64]) << i;
    end
    return value;
  endfunction

  function automatic void put_bits(input longint unsigned address, input int unsigned width,
                                   input longint unsigned value);
    for (int unsigned i = 0; i < width; i++) begin
      longint unsigned b;
      b = (address + i) % SYN_BITS;
      model_syn[b/64][b%64] = value[i];
    end
  endfunction

  // Contribution of one synapse, written from the weight and delay decode rule
  function automatic int contribution(input chw_group_desc_t desc, input longint unsigned field,
                                      input int unsigned payload);
    longint value;
    int unsigned width;
    width = desc.weight_w_m1 + 1;
    value = desc.is_signed ? sext(field, width) : longint'(field);
    value = value * (longint'(1) <<< desc.exponent);
    return int'(sat((value * longint'(payload)) / 256, ACC_W));
  endfunction

  // Synapse events of one integrate in stream order: inbox in ascending axon order, each list in
  // list order
  typedef struct {
    int unsigned target;
    int unsigned slot;
    int value;
  } model_event_t;

  function automatic void model_events(input int unsigned s, output model_event_t events[$]);
    int unsigned buffer;
    buffer = (s - 1) % 2;
    events = {};
    for (int unsigned a = 0; a < AXONS; a++) begin
      if (model_inbox_valid[buffer][a]) begin
        int unsigned payload;
        chw_axon_entry_t entry;
        payload = model_inbox_payload[buffer][a];
        entry = model_axon[a];
        if (entry.valid && (entry.groups != 0)) begin
          longint unsigned address;
          chw_group_desc_t desc;
          address = entry.start;
          desc = entry.desc;
          for (int unsigned g = 0; g < entry.groups; g++) begin
            int unsigned delay_width;
            int unsigned weight_width;
            if (g != 0) begin
              desc = chw_group_desc_t'(get_bits(address, GROUP_DESC_W));
              address += GROUP_DESC_W;
            end
            delay_width  = (desc.delay_w > 4) ? 4 : desc.delay_w;
            weight_width = desc.weight_w_m1 + 1;
            for (int unsigned i = 0; i < desc.count; i++) begin
              longint unsigned bits;
              int unsigned delay;
              model_event_t event_entry;
              bits = get_bits(address, NEURON_W + delay_width + weight_width);
              address += NEURON_W + delay_width + weight_width;
              delay = desc.base_delay + int'((bits >> NEURON_W) % (1 << delay_width));
              if (delay > 15) delay = 15;
              event_entry.target = bits % NEURONS;
              event_entry.slot = (s + delay) % SLOTS;
              event_entry.value = contribution(desc, bits >> (NEURON_W + delay_width), payload);
              events.push_back(event_entry);
            end
          end
        end
      end
    end
  endfunction

  function automatic void model_apply(input model_event_t event_entry);
    model_acc[event_entry.target][event_entry.slot] = int'(sat(
        longint'(model_acc[event_entry.target][event_entry.slot]) + event_entry.value, ACC_W));
  endfunction

  // The walk of integrate empties its buffer
  function automatic void model_walk(input int unsigned s);
    int unsigned buffer;
    buffer = (s - 1) % 2;
    model_count[CCNT_SPIKES_IN] = model_buffer_flits[buffer];
    model_count[CCNT_COLLISIONS] = model_buffer_collisions[buffer];
    model_buffer_flits[buffer] = 0;
    model_buffer_collisions[buffer] = 0;
    for (int unsigned a = 0; a < AXONS; a++) begin
      model_inbox_valid[buffer][a]   = 0;
      model_inbox_payload[buffer][a] = 0;
    end
  endfunction

  // Integrate of step s
  function automatic void model_integrate(input int unsigned s);
    model_event_t events[$];
    model_events(s, events);
    model_walk(s);
    foreach (events[i]) model_apply(events[i]);
    model_count[CCNT_SYN_EVENTS] += events.size();
  endfunction

  // LIF update of step s, written from the update rule, with the expected flits
  function automatic void model_update(input int unsigned s);
    expected_flits.delete();
    expected_flit_total = 0;
    for (int unsigned n = 0; n < NEURONS; n++) begin
      chw_neuron_state_t state;
      chw_profile_lo_t lo;
      chw_profile_hi_t hi;
      longint u;
      longint v;
      longint x;
      longint threshold;
      int unsigned r_next;
      bit refractory;
      bit fire;
      int unsigned payload;
      state = model_state[n];
      lo = model_profile_lo[state.profile];
      hi = model_profile_hi[state.profile];
      u = sext(state.current, STATE_W);
      v = sext(state.voltage, STATE_W);
      x = model_acc[n][s%SLOTS];
      model_acc[n][s%SLOTS] = 0;
      threshold = sext(hi.threshold, STATE_W);
      refractory = state.refractory != 0;
      r_next = refractory ? state.refractory - 1 : 0;
      u = sat((u * (4096 - longint'(lo.decay_current))) / 4096 + x, STATE_W);
      fire = 0;
      payload = 0;
      if (refractory) begin
        state.refractory = REFRACT_W'(r_next);
      end else begin
        v = sat((v * (4096 - longint'(lo.decay_voltage))) / 4096 + u + sext(lo.bias, STATE_W),
                STATE_W);
        fire = v >= threshold;
        if (fire) begin
          longint over;
          over = (v - threshold) >> lo.payload_shift;
          payload = lo.graded ? ((over > 255) ? 255 : int'(over)) : 256;
          case (lo.reset_mode)
            RESET_SUBTRACT: v = sat(v - threshold, STATE_W);
            RESET_NONE: v = v;
            default: v = 0;
          endcase
          state.refractory = lo.refractory_period;
        end else begin
          state.refractory = REFRACT_W'(r_next);
        end
      end
      state.spare = '0;
      state.current = STATE_W'(u);
      state.voltage = STATE_W'(v);
      model_state[n] = state;
      model_fired[n] = fire;
      model_fired_payload[n] = payload;
      if (fire) begin
        model_count[CCNT_FIRED]++;
        for (int unsigned k = 0; k < TARGETS; k++) begin
          chw_target_t t;
          chw_out_spike_t flit;
          t = model_target[n][k];
          if (t.dcount != 0) begin
            flit.dcount = t.unicast ? DCOUNT_W'(1) : t.dcount;
            flit.route.mcast = !t.unicast;
            flit.route.id = t.dest;
            flit.spike.parity = s[0];
            flit.spike.axon = t.axon;
            flit.spike.payload = PAYLOAD_W'(payload);
            if (expected_flits.exists(flit)) expected_flits[flit]++;
            else expected_flits[flit] = 1;
            expected_flit_total++;
          end
        end
      end
    end
    model_count[CCNT_FLITS_OUT] = expected_flit_total;
  endfunction

  // Inbox arrival with the collision rule
  function automatic void model_arrive(input chw_spike_t spike);
    int unsigned b;
    b = spike.parity;
    model_buffer_flits[b]++;
    if (model_inbox_valid[b][spike.axon]) begin
      model_buffer_collisions[b]++;
      if (spike.payload > model_inbox_payload[b][spike.axon]) begin
        model_inbox_payload[b][spike.axon] = spike.payload;
      end
    end else begin
      model_inbox_valid[b][spike.axon]   = 1;
      model_inbox_payload[b][spike.axon] = spike.payload;
    end
  endfunction

  // Network interface: inbound spikes
  chw_spike_t spike_queue[$];
  int unsigned spikes_pushed = 0;
  int unsigned spikes_allowed = 0;
  int unsigned spikes_taken = 0;
  bit stalled;

  always @(posedge clk) begin
    if (!rst_n || ni_core_mesh_in_reset) begin
      ni_core_spike_valid <= 1'b0;
      if (ni_core_mesh_in_reset) begin
        spike_queue.delete();
      end
    end else begin
      stalled = chance(stall);
      if (ni_core_spike_valid && core_ni_spike_ready) begin
        void'(spike_queue.pop_front());
        spikes_taken++;
      end
      if (ni_core_spike_valid && !core_ni_spike_ready) begin
        ni_core_spike_valid <= 1'b1;
      end else if ((spike_queue.size() != 0) && (spikes_taken < spikes_allowed) && !stalled) begin
        ni_core_spike_valid <= 1'b1;
        ni_core_spike <= spike_queue[0];
      end else begin
        ni_core_spike_valid <= 1'b0;
      end
    end
  end

  // Network interface: outbound spikes
  // The crossing's ready is low in every cycle its side shows the mesh in reset, as the
  // interface's FIFO gives it, and the core may offer a flit then.
  chw_out_spike_t flit_log[$];
  logic spike_ready_q;

  assign ni_core_spike_ready = spike_ready_q && !ni_core_mesh_in_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      spike_ready_q <= 1'b0;
    end else begin
      if (core_ni_spike_valid && ni_core_spike_ready) begin
        if (ni_core_mesh_in_reset) fail("flit handed over while the mesh side is in reset");
        flit_log.push_back(core_ni_spike);
      end
      spike_ready_q <= !ni_core_mesh_in_reset && !chance(stall);
    end
  end

  // Network interface: management requests and responses
  chw_mgmt_rsp_t response_queue[$];
  logic [TAG_W-1:0] next_tag = '0;
  logic generation = 1'b0;

  logic rsp_ready_q;

  assign ni_core_rsp_ready = rsp_ready_q && !ni_core_mesh_in_reset;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_ready_q <= 1'b0;
    end else begin
      if (core_ni_rsp_valid && ni_core_rsp_ready) begin
        response_queue.push_back(core_ni_rsp);
      end
      rsp_ready_q <= !chance(stall);
    end
  end

  task automatic mgmt_access(input chw_mgmt_op_e op, input logic [MGMT_ADDR_W-1:0] addr,
                             input logic [MGMT_DATA_W-1:0] data,
                             input logic [MGMT_STRB_W-1:0] strobe,
                             output logic [MGMT_DATA_W-1:0] rdata, output chw_mgmt_status_e status);
    chw_mgmt_req_t request;
    chw_mgmt_rsp_t response;
    request = '{
        generation: generation,
        tag: next_tag,
        op: op,
        addr: addr,
        strobe: strobe,
        data: data
    };
    next_tag = next_tag + 1'b1;
    @(posedge clk);
    ni_core_req_valid <= 1'b1;
    ni_core_req <= request;
    do @(posedge clk); while (!core_ni_req_ready);
    ni_core_req_valid <= 1'b0;
    while (response_queue.size() == 0) @(posedge clk);
    response = response_queue.pop_front();
    if ((response.tag != request.tag) || (response.generation != request.generation)) begin
      fail($sformatf("response tag %0d for request tag %0d", response.tag, request.tag));
    end
    if ((response.src_x != '0) || (response.src_y != '0)) fail("response source not left 0");
    rdata  = response.data;
    status = response.status;
  endtask

  task automatic mgmt_write(input logic [MGMT_ADDR_W-1:0] addr, input logic [MGMT_DATA_W-1:0] data,
                            input logic [MGMT_STRB_W-1:0] strobe = '1);
    logic [MGMT_DATA_W-1:0] rdata;
    chw_mgmt_status_e status;
    mgmt_access(MGMT_WRITE, addr, data, strobe, rdata, status);
    if (status != MGMT_OK) fail($sformatf("write of word 0x%05h answered %s", addr, status.name()));
    if (rdata != '0) fail($sformatf("write of word 0x%05h returned data", addr));
  endtask

  task automatic mgmt_read(input logic [MGMT_ADDR_W-1:0] addr, output logic [MGMT_DATA_W-1:0] data);
    chw_mgmt_status_e status;
    mgmt_access(MGMT_READ, addr, '0, '0, data, status);
    if (status != MGMT_OK) fail($sformatf("read of word 0x%05h answered %s", addr, status.name()));
  endtask

  task automatic mgmt_expect(input logic [MGMT_ADDR_W-1:0] addr,
                             input logic [MGMT_DATA_W-1:0] expected, input string what);
    logic [MGMT_DATA_W-1:0] data;
    mgmt_read(addr, data);
    if (data !== expected) begin
      fail($sformatf("%s: word 0x%05h read 0x%016h, expected 0x%016h", what, addr, data, expected));
    end
  endtask

  task automatic mgmt_expect_error(input chw_mgmt_op_e op, input logic [MGMT_ADDR_W-1:0] addr);
    logic [MGMT_DATA_W-1:0] data;
    chw_mgmt_status_e status;
    mgmt_access(op, addr, 64'hFFFF_FFFF_FFFF_FFFF, '1, data, status);
    if ((status != MGMT_ERR_ADDR) || (data != '0)) begin
      fail($sformatf(
           "word 0x%05h op %0d answered %s data 0x%0h, expected an address error",
           addr,
           op,
           status.name(),
           data
           ));
    end
  endtask

  // What the init does to the model: both buffers, the accumulators and the fired state cleared
  function automatic void model_init();
    for (int b = 0; b < 2; b++) begin
      for (int a = 0; a < AXONS; a++) begin
        model_inbox_valid[b][a]   = 0;
        model_inbox_payload[b][a] = 0;
      end
      model_buffer_flits[b] = 0;
      model_buffer_collisions[b] = 0;
    end
    for (int n = 0; n < NEURONS; n++) begin
      model_fired[n] = 0;
      model_fired_payload[n] = 0;
      for (int k = 0; k < SLOTS; k++) model_acc[n][k] = 0;
    end
  endfunction

  task automatic init_command_only();
    mgmt_write(WIN_CORE_REG + MGMT_ADDR_W'(CREG_COMMAND), 64'h1);
  endtask

  task automatic init_command();
    init_command_only();
    model_init();
  endtask

  // Barrier leaf
  task automatic send_release(input chw_release_kind_e kind, input int unsigned step,
                              input int unsigned delivered, input bit enabled);
    @(posedge clk);
    leaf_core_release_valid <= 1'b1;
    leaf_core_release <= '{
        learn_epoch: '0,
        learn_reward: '0,
        kind: kind,
        step: step,
        delivered: delivered,
        enabled: enabled
    };
    do @(posedge clk); while (!core_leaf_release_ready);
    leaf_core_release_valid <= 1'b0;
  endtask

  task automatic wait_done(input int unsigned step);
    do @(posedge clk); while (!(core_leaf_record.done && (core_leaf_record.step == step)));
  endtask

  // Memory dumps against the model
  task automatic check_states(input string when);
    for (int n = 0; n < NEURONS; n++) begin
      mgmt_expect(WIN_STATE + MGMT_ADDR_W'(n), model_state[n], $sformatf(
                  "state of neuron %0d %s", n, when));
    end
  endtask

  task automatic check_fired(input string when, input bit payloads);
    for (int w = 0; w < NEURONS / 64; w++) begin
      logic [63:0] word;
      for (int i = 0; i < 64; i++) word[i] = model_fired[64*w+i];
      mgmt_expect(WIN_FIRED + MGMT_ADDR_W'(w), word, $sformatf("fired bitmap %s", when));
    end
    if (payloads) begin
      for (int n = 0; n < NEURONS; n++) begin
        mgmt_expect(WIN_FIRED_PAYLOAD + MGMT_ADDR_W'(n), 64'(model_fired_payload[n]), $sformatf(
                    "fired payload %s", when));
      end
    end
  endtask

  task automatic check_accumulators(input string when);
    for (int n = 0; n < NEURONS; n++) begin
      for (int k = 0; k < 4; k++) begin
        logic [63:0] word;
        for (int j = 0; j < 4; j++) word[16*j+:16] = 16'(model_acc[n][4*k+j]);
        mgmt_expect(WIN_ACC + MGMT_ADDR_W'(4 * n + k), word, $sformatf("accumulator %s", when));
      end
    end
  endtask

  // The phase lengths depend on timing, so the model cannot give them. An enabled step must stay
  // within the bounds of the specification (four events a cycle at most, one neuron per lane a
  // cycle, update within UPDATE_CYCLES_MAX), a disabled one counts nothing, and the totals must
  // add up the step values read.
  task automatic check_phase_lengths(input int unsigned step, input bit enabled);
    logic [63:0] integrate;
    logic [63:0] update;
    mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + CCNT_INTEGRATE_CYCLES), integrate);
    mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + CCNT_UPDATE_CYCLES), update);
    if (!enabled) begin
      if ((integrate != 0) || (update != 0)) begin
        fail($sformatf(
             "disabled step %0d counts %0d integrate and %0d update cycles", step, integrate, update
             ));
      end
    end else begin
      if ((integrate == 0) || (integrate * UNPACK_WIDTH < 64'(model_count[CCNT_SYN_EVENTS]))) begin
        fail($sformatf(
             "step %0d counts %0d integrate cycles for %0d events",
             step,
             integrate,
             model_count[CCNT_SYN_EVENTS]
             ));
      end
      if ((update < LANE_NEURONS) || (update > UPDATE_CYCLES_MAX)) begin
        fail($sformatf("step %0d counts %0d update cycles", step, update));
      end
    end
    model_total[CCNT_INTEGRATE_CYCLES] += int'(integrate);
    model_total[CCNT_UPDATE_CYCLES] += int'(update);
  endtask

  task automatic check_counters(input int unsigned step, input bit enabled);
    check_phase_lengths(step, enabled);
    for (int k = 0; k < CORE_COUNTERS; k++) begin
      logic [63:0] data;
      if (k == CCNT_STALLS) continue;
      if ((k == CCNT_INTEGRATE_CYCLES) || (k == CCNT_UPDATE_CYCLES)) begin
        mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_TOTAL_COUNT + k), data);
        if (data != 64'(model_total[k])) begin
          fail($sformatf(
               "step %0d total %0d is %0d, sum of the steps %0d", step, k, data, model_total[k]));
        end
        continue;
      end
      mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + k), data);
      if (data != 64'(model_count[k])) begin
        fail($sformatf("step %0d counter %0d is %0d, expected %0d", step, k, data, model_count[k]));
      end
      mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_TOTAL_COUNT + k), data);
      if (data != 64'(model_total[k])) begin
        fail($sformatf("step %0d total %0d is %0d, expected %0d", step, k, data, model_total[k]));
      end
    end
  endtask

  task automatic check_status(input int unsigned step, input bit enabled, input bit done);
    logic [63:0] expected;
    expected = {28'd0, done, 2'd0, enabled, 32'(step)};
    mgmt_expect(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STATUS), expected, $sformatf(
                "status at step %0d", step));
  endtask

  // Flits of a step against the model
  task automatic check_flits(input int unsigned step);
    int unsigned seen[chw_out_spike_t];
    foreach (flit_log[i]) begin
      if (seen.exists(flit_log[i])) seen[flit_log[i]]++;
      else seen[flit_log[i]] = 1;
    end
    foreach (seen[flit]) begin
      int unsigned wanted;
      wanted = expected_flits.exists(flit) ? expected_flits[flit] : 0;
      if (wanted != seen[flit]) begin
        fail($sformatf(
             "step %0d: flit 0x%0h seen %0d times, expected %0d", step, flit, seen[flit], wanted));
      end
    end
    foreach (expected_flits[flit]) begin
      if (!seen.exists(flit)) fail($sformatf("step %0d: flit 0x%0h missing", step, flit));
    end
    if (flit_log.size() != expected_flit_total) begin
      fail($sformatf("step %0d: %0d flits, expected %0d", step, flit_log.size(), expected_flit_total
           ));
    end
    if (core_leaf_record.sent != flit_log.size()) begin
      fail(
          $sformatf(
          "step %0d: record sent %0d, %0d flits taken", step, core_leaf_record.sent, flit_log.size()
          ));
    end
  endtask

  // Memory read and write through every window
  task automatic test_windows();
    logic [63:0] value;
    logic [63:0] data;
    int unsigned n;

    // Synapse words, including a partial strobe and an empty one
    for (int i = 0; i < 8; i++) begin
      n = $urandom_range(SYN_WORDS - 1);
      value = {$urandom, $urandom};
      mgmt_write(WIN_SYNAPSE + MGMT_ADDR_W'(n), value);
      mgmt_expect(WIN_SYNAPSE + MGMT_ADDR_W'(n), value, "synapse word");
    end
    n = 17;
    mgmt_write(WIN_SYNAPSE + MGMT_ADDR_W'(n), 64'h0123_4567_89AB_CDEF);
    mgmt_write(WIN_SYNAPSE + MGMT_ADDR_W'(n + 1), 64'h1111_2222_3333_4444);
    mgmt_write(WIN_SYNAPSE + MGMT_ADDR_W'(n), 64'hFFEE_DDCC_BBAA_9988, 8'b1010_0101);
    mgmt_expect(WIN_SYNAPSE + MGMT_ADDR_W'(n), 64'hFF23_DD67_89AA_CD88, "synapse strobe merge");
    mgmt_expect(WIN_SYNAPSE + MGMT_ADDR_W'(n + 1), 64'h1111_2222_3333_4444,
                "synapse row neighbour");
    mgmt_write(WIN_SYNAPSE + MGMT_ADDR_W'(n), 64'h0, 8'h00);
    mgmt_expect(WIN_SYNAPSE + MGMT_ADDR_W'(n), 64'hFF23_DD67_89AA_CD88, "synapse empty strobe");

    // Axon tables
    for (int i = 0; i < 4; i++) begin
      n = $urandom_range(AXONS - 1);
      value = {$urandom, $urandom};
      mgmt_write(WIN_AXON_IN + MGMT_ADDR_W'(n), value);
      mgmt_expect(WIN_AXON_IN + MGMT_ADDR_W'(n), value, "input axon entry");
      n = $urandom_range(WIN_AXON_OUT_WORDS - 1);
      value = {$urandom, $urandom};
      mgmt_write(WIN_AXON_OUT + MGMT_ADDR_W'(n), value);
      mgmt_expect(WIN_AXON_OUT + MGMT_ADDR_W'(n), value, "output axon word");
    end
    mgmt_write(WIN_AXON_OUT + 17'd6, 64'h0000_0000_0000_0000);
    mgmt_write(WIN_AXON_OUT + 17'd6, 64'hAAAA_BBBB_CCCC_DDDD, 8'b0011_1100);
    mgmt_expect(WIN_AXON_OUT + 17'd6, 64'h0000_BBBB_CCCC_0000, "output axon strobe merge");

    // Neuron state with a partial strobe
    for (int i = 0; i < 4; i++) begin
      n = $urandom_range(NEURONS - 1);
      value = {$urandom, $urandom};
      mgmt_write(WIN_STATE + MGMT_ADDR_W'(n), value);
      mgmt_expect(WIN_STATE + MGMT_ADDR_W'(n), value, "neuron state");
    end
    mgmt_write(WIN_STATE + 17'd9, 64'h0102_0304_0506_0708);
    mgmt_write(WIN_STATE + 17'd9, 64'hF0F0_F0F0_F0F0_F0F0, 8'b1000_0001);
    mgmt_expect(WIN_STATE + 17'd9, 64'hF002_0304_0506_07F0, "neuron state strobe merge");

    // Profiles: the high word keeps only the threshold
    mgmt_write(WIN_PROFILE + 17'd6, 64'h1234_5678_9ABC_DEF0);
    mgmt_expect(WIN_PROFILE + 17'd6, 64'h1234_5678_9ABC_DEF0, "profile low word");
    mgmt_write(WIN_PROFILE + 17'd7, 64'hFFFF_FFFF_FF87_6543);
    mgmt_expect(WIN_PROFILE + 17'd7, 64'h0000_0000_7F87_6543, "profile high word");

    // Fired state, payloads, accumulators and inbox
    mgmt_write(WIN_FIRED + 17'd3, 64'hDEAD_BEEF_0BAD_F00D);
    mgmt_expect(WIN_FIRED + 17'd3, 64'hDEAD_BEEF_0BAD_F00D, "fired bitmap");
    mgmt_write(WIN_FIRED_PAYLOAD + 17'd100, 64'h100);
    mgmt_write(WIN_FIRED_PAYLOAD + 17'd101, 64'h0AB);
    mgmt_expect(WIN_FIRED_PAYLOAD + 17'd100, 64'h100, "fired payload");
    mgmt_expect(WIN_FIRED_PAYLOAD + 17'd101, 64'h0AB, "fired payload neighbour");
    mgmt_write(WIN_ACC + 17'd1234, 64'h8000_7FFF_0001_FFFF);
    mgmt_expect(WIN_ACC + 17'd1234, 64'h8000_7FFF_0001_FFFF, "accumulator word");
    mgmt_write(WIN_ACC + 17'd1234, 64'h0000_0000_1234_0000, 8'b0000_1100);
    mgmt_expect(WIN_ACC + 17'd1234, 64'h8000_7FFF_1234_FFFF, "accumulator strobe merge");
    mgmt_write(WIN_INBOX + 17'd5, 64'h2FF);
    mgmt_write(WIN_INBOX + 17'd4096 + 17'd5, 64'h300);
    mgmt_expect(WIN_INBOX + 17'd5, 64'h2FF, "inbox buffer 0");
    mgmt_expect(WIN_INBOX + 17'd4096 + 17'd5, 64'h300, "inbox buffer 1");

    // Core registers after reset
    mgmt_expect(WIN_CORE_REG + MGMT_ADDR_W'(CREG_COMMAND), 64'h0, "command register");
    check_status(0, 0, 0);
    for (int k = 0; k < CORE_COUNTERS; k++) begin
      mgmt_expect(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + k), 64'h0,
                  "step counter after reset");
      mgmt_expect(WIN_CORE_REG + MGMT_ADDR_W'(CREG_TOTAL_COUNT + k), 64'h0, "total after reset");
    end

    // Addresses that name nothing in this build, and the reserved operations
    mgmt_expect_error(MGMT_READ, WIN_AXON_OUT + 17'(WIN_AXON_OUT_WORDS));
    mgmt_expect_error(MGMT_WRITE, 17'h06500);
    mgmt_expect_error(MGMT_READ, 17'h06810);
    mgmt_expect_error(MGMT_WRITE, 17'h09000);
    mgmt_expect_error(MGMT_READ, WIN_PROFILE + 17'(WIN_PROFILE_WORDS));
    if (!LEARNING) mgmt_expect_error(MGMT_READ, WIN_CORE_REG + 17'(CREG_LEARN_CONFIG));
    mgmt_expect_error(MGMT_WRITE, WIN_CORE_REG + 17'd3);
    mgmt_expect_error(MGMT_READ, WIN_CORE_REG + 17'(CREG_TOTAL_COMP_ERRORS + 1));
    mgmt_expect_error(MGMT_READ, WIN_CORE_REG + 17'd31);
    mgmt_expect_error(MGMT_READ, WIN_FIRED + 17'(WIN_FIRED_WORDS));
    mgmt_expect_error(MGMT_READ, WIN_FIRED_PAYLOAD + 17'(WIN_FIRED_PAYLOAD_WORDS));
    mgmt_expect_error(MGMT_READ, WIN_ACC - 17'd1);
    if (!LEARNING) begin
      mgmt_expect_error(MGMT_READ, WIN_PRE_TRACE);
      mgmt_expect_error(MGMT_WRITE, WIN_POST_TRACE + 17'd5);
    end
    mgmt_expect_error(MGMT_READ, WIN_POST_TRACE + 17'(WIN_POST_TRACE_WORDS));

    // Learning configuration and the trace windows: 28 configuration bits and 16 trace bits
    // kept, byte strobes merged, neuron n of the post window in lane n mod 8
    if (LEARNING) begin
      mgmt_expect(WIN_CORE_REG + 17'(CREG_LEARN_CONFIG), 64'h0,
                  "learning configuration after reset");
      mgmt_write(WIN_CORE_REG + 17'(CREG_LEARN_CONFIG), 64'hFFFF_FFFF_F234_5678);
      mgmt_expect(WIN_CORE_REG + 17'(CREG_LEARN_CONFIG), 64'h0234_5678, "learning configuration");
      mgmt_write(WIN_CORE_REG + 17'(CREG_LEARN_CONFIG), 64'h0000_0000_00AB_0000, 8'b0000_0100);
      mgmt_expect(WIN_CORE_REG + 17'(CREG_LEARN_CONFIG), 64'h02AB_5678,
                  "learning configuration strobe merge");
      for (int k = 0; k < 16; k++) begin
        mgmt_write(WIN_POST_TRACE + 17'(k * 67), 64'hFFFF_0000_0000_0000 | 64'(16'hA500 + k));
      end
      for (int k = 0; k < 16; k++) begin
        mgmt_expect(WIN_POST_TRACE + 17'(k * 67), 64'(16'hA500 + k), "post trace word");
      end
      mgmt_write(WIN_POST_TRACE + 17'd1023, 64'h0000_0000_0000_CC00, 8'b0000_0010);
      mgmt_read(WIN_POST_TRACE + 17'd1023, data);
      if (data[63:16] != '0 || data[15:8] != 8'hCC) fail("post trace strobe merge");
      mgmt_write(WIN_PRE_TRACE + 17'd4095, 64'hFFFF_FFFF_FFFF_5AA5);
      mgmt_expect(WIN_PRE_TRACE + 17'd4095, 64'h5AA5, "pre trace word");
    end
    mgmt_expect_error(MGMT_READ, WIN_ROUTER);
    mgmt_expect_error(MGMT_READ, 17'h1FFFF);
    mgmt_expect_error(chw_mgmt_op_e'(2'd2), WIN_SYNAPSE);
    mgmt_expect_error(chw_mgmt_op_e'(2'd3), WIN_STATE);
    mgmt_expect(WIN_SYNAPSE + 17'd17, 64'hFF23_DD67_89AA_CD88, "synapse word after a reserved op");

    // Init clears the accumulators, inbox and fired state, and keeps the configuration
    init_command();
    mgmt_expect(WIN_ACC + 17'd1234, 64'h0, "accumulator after init");
    mgmt_expect(WIN_FIRED + 17'd3, 64'h0, "fired bitmap after init");
    mgmt_expect(WIN_FIRED_PAYLOAD + 17'd100, 64'h0, "fired payload after init");
    // The whole inbox word is checked by the core_inbox_clear test, the valid bit everywhere
    if (inbox_word_check) begin
      mgmt_expect(WIN_INBOX + 17'd5, 64'h0, "inbox buffer 0 after init");
      mgmt_expect(WIN_INBOX + 17'd4096 + 17'd5, 64'h0, "inbox buffer 1 after init");
    end else begin
      mgmt_read(WIN_INBOX + 17'd5, data);
      if (data[PAYLOAD_W] != 1'b0) fail("inbox buffer 0 valid after init");
      mgmt_read(WIN_INBOX + 17'd4096 + 17'd5, data);
      if (data[PAYLOAD_W] != 1'b0) fail("inbox buffer 1 valid after init");
    end
    mgmt_expect(WIN_PROFILE + 17'd6, 64'h1234_5678_9ABC_DEF0, "profile after init");
    if (LEARNING) begin
      for (int k = 0; k < 16; k++) begin
        mgmt_expect(WIN_POST_TRACE + 17'(k * 67), 64'h0, "post trace after init");
      end
      mgmt_expect(WIN_POST_TRACE + 17'd1023, 64'h0, "post trace after init");
      mgmt_expect(WIN_PRE_TRACE + 17'd4095, 64'h0, "pre trace after init");
      mgmt_expect(WIN_CORE_REG + 17'(CREG_LEARN_CONFIG), 64'h02AB_5678,
                  "learning configuration kept by init");
    end
    mgmt_read(WIN_STATE + 17'd9, data);
    if (data != 64'hF002_0304_0506_07F0) fail("neuron state changed by init");
  endtask

  // Profile high words before any write
  task automatic profile_spare_at_power_up();
    logic [MGMT_DATA_W-1:0] data;
    chw_profile_hi_t hi;
    for (int p = 0; p < PROFILES; p++) begin
      mgmt_read(WIN_PROFILE + MGMT_ADDR_W'(2 * p + 1), data);
      hi = chw_profile_hi_t'(data);
      if (hi.spare !== '0) begin
        fail($sformatf(
             "profile %0d high word read 0x%016h before any write, spare bits not 0", p, data));
      end
    end
    $display("profile spare bits read 0 in all %0d high words before any write", PROFILES);
  endtask

  // Configuration
  task automatic write_profile(input int unsigned p, input chw_profile_lo_t lo,
                               input chw_profile_hi_t hi);
    model_profile_lo[p] = lo;
    model_profile_hi[p] = hi;
    mgmt_write(WIN_PROFILE + MGMT_ADDR_W'(2 * p), lo);
    mgmt_write(WIN_PROFILE + MGMT_ADDR_W'(2 * p + 1), hi);
  endtask

  function automatic chw_group_desc_t random_desc(input int unsigned count);
    chw_group_desc_t desc;
    desc.count = GROUP_ENTRIES_W'(count);
    desc.weight_w_m1 = 3'($urandom_range(7));
    desc.delay_w = 3'($urandom_range(7));
    desc.is_signed = 1'($urandom_range(1));
    desc.exponent = 3'($urandom_range(7));
    desc.base_delay = 4'($urandom_range(15));
    return desc;
  endfunction

  function automatic chw_group_desc_t make_desc(
      input int unsigned count, input int unsigned weight_w_m1, input int unsigned delay_w,
      input bit is_signed, input int unsigned exponent, input int unsigned base_delay);
    chw_group_desc_t desc;
    desc.count = GROUP_ENTRIES_W'(count);
    desc.weight_w_m1 = WIDTH_CODE_W'(weight_w_m1);
    desc.delay_w = WIDTH_CODE_W'(delay_w);
    desc.is_signed = is_signed;
    desc.exponent = EXP_W'(exponent);
    desc.base_delay = DELAY_MAX_W'(base_delay);
    return desc;
  endfunction

  // Places a list of the given groups at the next bit address, entries random, one entry forced
  function automatic void place_list(input int unsigned axon, input chw_group_desc_t descs[$],
                                     input int unsigned forced_target, input longint forced_field,
                                     input int unsigned forced_delay);
    chw_axon_entry_t entry;
    longint unsigned address;
    address = syn_bit_next;
    entry.spare = '0;
    entry.valid = 1'b1;
    entry.groups = GROUP_COUNT_W'(descs.size());
    entry.start = SYN_BIT_ADDR_W'(address);
    entry.desc = descs[0];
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
        longint unsigned bits;
        bits = longint'($urandom) | (longint'($urandom) << 32);
        if ((forced_target < NEURONS) && (g == 0) && (i == 0)) begin
          bits = forced_target | (longint'(forced_delay) << NEURON_W) |
              (longint'(forced_field) << (NEURON_W + dw));
        end
        if ((forced_target >= NEURONS) && (((bits % NEURONS) == 10) || ((bits % NEURONS) == 20))) begin
          bits = bits ^ 1;
        end
        put_bits(address, NEURON_W + dw + ww, bits);
        address += NEURON_W + dw + ww;
      end
    end
    syn_bit_next = int'(address) + $urandom_range(40);
    model_axon[axon] = entry;
  endfunction

  task automatic configure();
    chw_profile_lo_t lo;
    chw_profile_hi_t hi;
    chw_group_desc_t descs[$];
    int unsigned used_bits;

    // Profiles: 0 for the directed neurons, the rest random across the decay and mode ranges
    lo = '{
        decay_current: 12'd0,
        decay_voltage: 12'd0,
        bias: 24'd0,
        refractory_period: 8'd0,
        reset_mode: RESET_ZERO,
        graded: 1'b0,
        payload_shift: 5'd0
    };
    hi = '0;
    hi.threshold = 24'd50;
    write_profile(0, lo, hi);
    lo = '{
        decay_current: 12'd4095,
        decay_voltage: 12'd0,
        bias: 24'd0,
        refractory_period: 8'd0,
        reset_mode: RESET_NONE,
        graded: 1'b0,
        payload_shift: 5'd0
    };
    hi = '0;
    hi.threshold = 24'h7FFFFF;
    write_profile(1, lo, hi);
    for (int p = 2; p < PROFILES; p++) begin
      int unsigned corner;
      corner = $urandom_range(3);
      lo.decay_current = (corner == 0) ? 12'd0 : (corner == 1) ? 12'd4095 : 12'($urandom);
      corner = $urandom_range(3);
      lo.decay_voltage = (corner == 0) ? 12'd0 : (corner == 1) ? 12'd4095 : 12'($urandom);
      lo.bias = 24'(int'($urandom_range(400)) - 200);
      lo.refractory_period = 8'($urandom_range(3));
      lo.reset_mode = chw_reset_mode_e'($urandom_range(3));
      lo.graded = 1'($urandom_range(1));
      lo.payload_shift = 5'($urandom_range(31));
      if (chance(50)) lo.payload_shift = 5'($urandom_range(4));
      hi.threshold = 24'($urandom_range(3000));
      if (chance(15)) hi.threshold = 24'(-int'($urandom_range(100)));
      write_profile(p, lo, hi);
    end

    // Neuron states
    for (int n = 0; n < NEURONS; n++) begin
      chw_neuron_state_t state;
      state = '0;
      state.profile = PROFILE_W'($urandom_range(2, PROFILES - 1));
      state.refractory = 8'($urandom_range(2));
      state.voltage = 24'(int'($urandom_range(2000)) - 1000);
      state.current = 24'(int'($urandom_range(400)) - 200);
      if (chance(3)) state.voltage = 24'h7FFFF0;
      if (chance(3)) state.current = 24'h800010;
      model_state[n] = state;
    end
    model_state[10] = '{
        default: '0,
        profile: 4'd0,
        refractory: 8'd0,
        voltage: 24'd0,
        current: 24'd0
    };
    model_state[20] = '{
        default: '0,
        profile: 4'd1,
        refractory: 8'd0,
        voltage: 24'd0,
        current: 24'd0
    };
    for (int n = 0; n < NEURONS; n++) mgmt_write(WIN_STATE + MGMT_ADDR_W'(n), model_state[n]);

    // Output targets
    for (int n = 0; n < NEURONS; n++) begin
      for (int k = 0; k < TARGETS; k++) begin
        chw_target_t t;
        t.dcount = chance(40) ? '0 : DCOUNT_W'($urandom_range(1, 300));
        t.unicast = 1'($urandom_range(1));
        t.dest = GROUP_W'($urandom);
        t.axon = AXON_W'($urandom);
        model_target[n][k] = t;
      end
    end
    model_target[10][0] = '{dcount: 9'd1, unicast: 1'b1, dest: 10'h021, axon: 12'd77};
    model_target[10][1] = '{dcount: 9'd3, unicast: 1'b0, dest: 10'd5, axon: 12'd99};
    model_target[10][2] = '{dcount: 9'd0, unicast: 1'b0, dest: 10'd6, axon: 12'd100};
    model_target[10][3] = '{dcount: 9'd7, unicast: 1'b1, dest: 10'h012, axon: 12'd4095};
    for (int n = 0; n < NEURONS; n++) begin
      mgmt_write(WIN_AXON_OUT + MGMT_ADDR_W'(2 * n), {model_target[n][1], model_target[n][0]});
      mgmt_write(WIN_AXON_OUT + MGMT_ADDR_W'(2 * n + 1), {model_target[n][3], model_target[n][2]});
    end

    // Directed lists
    // Axon 5: one synapse, weight 100 unsigned, to neuron 10 with delay 0.
    // Axon 8: weight -3 x 2^3 to neuron 20 with delay 15. Axon 9: weight 7 to neuron 20, delay 0.
    // Axon 6 has a valid entry of no groups and axon 7 an invalid one.
    for (int w = 0; w < SYN_WORDS; w++) model_syn[w] = '0;
    // The list that wraps past the end of the memory ends near bit 40 of word 0
    syn_bit_next = 80;
    descs = {};
    descs.push_back(make_desc(1, 7, 0, 1'b0, 0, 0));
    place_list(5, descs, 10, 100, 0);
    descs = {};
    descs.push_back(make_desc(1, 3, 2, 1'b1, 3, 13));
    place_list(8, descs, 20, 4'b1101, 3);
    descs = {};
    descs.push_back(make_desc(2, 2, 6, 1'b0, 0, 0));
    place_list(9, descs, 20, 7, 0);
    model_axon[6] = '{
        spare: '0,
        valid: 1'b1,
        groups: 8'd0,
        start: 20'd3,
        desc: random_desc(4)
    };
    model_axon[7] = '{
        spare: '0,
        valid: 1'b0,
        groups: 8'd3,
        start: 20'd3,
        desc: random_desc(4)
    };
    list_axons = {};

    // Random lists, back to back, a format change inside a word on every group boundary
    for (int i = 0; i < random_axons; i++) begin
      int unsigned axon;
      int unsigned groups;
      do axon = $urandom_range(16, AXONS - 1); while (model_axon[axon].valid);
      groups = $urandom_range(1, 3);
      descs  = {};
      for (int g = 0; g < groups; g++) descs.push_back(random_desc($urandom_range(0, 12)));
      place_list(axon, descs, NEURONS, 0, 0);
      list_axons.push_back(axon);
    end

    // A list that runs past the end of the memory wraps to bit 0
    used_bits = syn_bit_next;
    syn_bit_next = SYN_BITS - 30;
    descs = {};
    descs.push_back(make_desc(3, 7, 4, 1'b1, 2, 1));
    place_list(4000, descs, NEURONS, 0, 0);
    list_axons.push_back(4000);

    // Memory images
    for (int a = 0; a < AXONS; a++) begin
      if ((model_axon[a].valid) || (a == 6) || (a == 7)) begin
        mgmt_write(WIN_AXON_IN + MGMT_ADDR_W'(a), model_axon[a]);
      end
    end
    for (int w = 0; w < SYN_WORDS; w++) begin
      if ((w * 64 < int'(used_bits) + 64) || (w == SYN_WORDS - 1)) begin
        mgmt_write(WIN_SYNAPSE + MGMT_ADDR_W'(w), model_syn[w]);
      end
    end
    syn_bit_next = used_bits;
  endtask

  // Step inputs
  chw_spike_t step_inputs[$];

  function automatic int unsigned random_payload();
    int unsigned pick;
    pick = $urandom_range(9);
    if (pick == 0) return 0;
    if (pick == 1) return 255;
    if (pick < 6) return 256;
    return $urandom_range(1, 255);
  endfunction

  function automatic void make_inputs(input int unsigned step, input bit quiet);
    int unsigned count;
    chw_spike_t  spike;
    step_inputs = {};
    if (quiet) return;
    spike.parity = step[0];
    count = $urandom_range(0, 14);
    for (int i = 0; i < count; i++) begin
      spike.axon = AXON_W'(list_axons[$urandom_range(list_axons.size()-1)]);
      spike.payload = PAYLOAD_W'(random_payload());
      step_inputs.push_back(spike);
      if (chance(15)) begin
        spike.payload = PAYLOAD_W'(random_payload());
        step_inputs.push_back(spike);
      end
    end
    if (step == 1) begin
      step_inputs.push_back('{parity: 1'b1, axon: 12'd5, payload: 9'd256});
      step_inputs.push_back('{parity: 1'b1, axon: 12'd6, payload: 9'd256});
      step_inputs.push_back('{parity: 1'b1, axon: 12'd7, payload: 9'd200});
    end
    if (step == 2) step_inputs.push_back('{parity: 1'b0, axon: 12'd8, payload: 9'd256});
    if (step == 17) step_inputs.push_back('{parity: 1'b1, axon: 12'd9, payload: 9'd256});
    if ((step == 7) || (step == 15) || (step == steps)) begin
      step_inputs.push_back('{parity: step[0], axon: 12'd8, payload: 9'd256});
    end
    step_inputs.shuffle();
  endfunction

  // Hands the inputs of a step to the network interface, holding back a few until the next release
  int unsigned held_back = 0;

  bit hold_none = 1'b0;

  task automatic queue_inputs();
    int unsigned late;
    late = (step_inputs.size() > 0) ?
        $urandom_range(0, (step_inputs.size() > 3) ? 3 : step_inputs.size()) : 0;
    if (hold_none) late = 0;
    foreach (step_inputs[i]) begin
      spike_queue.push_back(step_inputs[i]);
      model_arrive(step_inputs[i]);
    end
    spikes_pushed += step_inputs.size();
    spikes_allowed = spikes_pushed - late;
    held_back = late;
  endtask

  // Management against running phases
  longint unsigned integrate_end_cycle = 0;

  always @(posedge clk) begin
    if (dut.u_seq.integrate_end) integrate_end_cycle <= cycle;
  end

  task automatic read_state_during_integrate(input int unsigned step,
                                             input chw_neuron_state_t expected);
    logic [63:0] data;
    longint unsigned sent_cycle;
    while (dut.u_seq.seq_mgmt_phase != 2'd1) @(posedge clk);
    sent_cycle = cycle;
    mgmt_read(WIN_STATE + 17'd10, data);
    if (integrate_end_cycle < sent_cycle) begin
      fail($sformatf("step %0d: state read answered before integrate ended", step));
    end
    if (data != expected)
      fail($sformatf("step %0d: state read during integrate gave 0x%0h", step, data));
  endtask

  int unsigned free_latency_max = 0;
  longint unsigned request_taken_cycle = 0;
  longint unsigned response_valid_cycle = 0;

  always @(posedge clk) begin
    if (ni_core_req_valid && core_ni_req_ready) request_taken_cycle <= cycle;
    if (core_ni_rsp_valid && (response_valid_cycle < request_taken_cycle))
      response_valid_cycle <= cycle;
  end

  task automatic read_table_during_update(input int unsigned step);
    logic [63:0] data;
    int unsigned latency;
    while (dut.u_seq.seq_mgmt_phase != 2'd2 || !dut.u_seq.seq_mgmt_active) @(posedge clk);
    mgmt_read(WIN_AXON_OUT + 17'd20, data);
    if (data != {model_target[10][1], model_target[10][0]}) fail("output axon read during update");
    latency = int'(response_valid_cycle - request_taken_cycle);
    if (latency > free_latency_max) free_latency_max = latency;
    if (latency > FREE_CYCLE_WAIT + ENGINE_OVERHEAD) begin
      fail($sformatf("step %0d: output axon read took %0d cycles during update", step, latency));
    end
  endtask

  // A disabled core drops the buffer that integrate of step s would walk
  function automatic void discard_buffer(input int unsigned s);
    int unsigned buffer;
    buffer = (s - 1) % 2;
    for (int a = 0; a < AXONS; a++) begin
      model_inbox_valid[buffer][a]   = 0;
      model_inbox_payload[buffer][a] = 0;
    end
    model_buffer_flits[buffer] = 0;
    model_buffer_collisions[buffer] = 0;
  endfunction

  // One step at the core, with the model run alongside
  task automatic run_step(input int unsigned step, input bit enabled, input int unsigned delivered,
                          input bit phase_probe);
    chw_neuron_state_t state10;
    flit_log.delete();
    for (int k = 0; k < CORE_COUNTERS; k++) model_count[k] = 0;
    state10 = model_state[10];

    send_release(REL_RELEASE, step, delivered, enabled);
    spikes_allowed += held_back;
    held_back = 0;

    if (enabled) begin
      model_integrate(step);
      model_update(step);
      for (int k = 0; k < CORE_COUNTERS; k++) model_total[k] += model_count[k];
    end else begin
      discard_buffer(step);
      expected_flits.delete();
      expected_flit_total = 0;
    end

    make_inputs(step, !enabled);
    queue_inputs();

    if (phase_probe && enabled && (step % 2 == 0)) read_state_during_integrate(step, state10);
    if (phase_probe && enabled && (step % 2 == 1)) read_table_during_update(step);

    wait_done(step);
    repeat (4) @(posedge clk);
    check_flits(step);
    check_counters(step, enabled);
    check_status(step, enabled, 1);
  endtask

  // Directed checks with values worked out by hand
  task automatic check_directed(input int unsigned step);
    logic [63:0] data;
    if (step == 2) begin
      chw_out_spike_t flit;
      int unsigned found;
      found = 0;
      foreach (flit_log[i]) begin
        flit = flit_log[i];
        if ((flit == {9'd1, 1'b0, 10'h021, 1'b0, 12'd77, 9'd256}) ||
            (flit == {9'd3, 1'b1, 10'd5, 1'b0, 12'd99, 9'd256}) ||
            (flit == {9'd1, 1'b0, 10'h012, 1'b0, 12'd4095, 9'd256})) begin
          found++;
        end
      end
      if (found != 3) fail($sformatf("neuron 10 made %0d of its 3 flits in step 2", found));
      mgmt_read(WIN_STATE + 17'd10, data);
      if (data != 64'd100) fail($sformatf("neuron 10 after firing: 0x%0h", data));
      mgmt_read(WIN_FIRED, data);
      if (data[10] != 1'b1) fail("neuron 10 not in the fired bitmap");
      mgmt_read(WIN_FIRED_PAYLOAD + 17'd10, data);
      if (data != 64'd256) fail("neuron 10 payload not binary");
    end
    // Axon 8 gives -3 << 3 = -24 in slot 2 at step 3, axon 9 gives 7 in slot 2 at step 18
    if (step == 18) begin
      mgmt_read(WIN_STATE + 17'd20, data);
      if (data[23:0] != 24'(-17))
        fail($sformatf("delay 15 and 0 in one slot: current 0x%0h", data[23:0]));
    end
  endtask

  // Mesh reset in the middle of update, with a request held in the core
  task automatic mesh_reset_during_update(input int unsigned step);
    chw_mgmt_req_t request;
    int unsigned   flits_before;
    send_release(REL_RELEASE, step, 0, 1);
    while (!(dut.u_seq.seq_mgmt_phase == 2'd2 && dut.u_seq.seq_mgmt_active)) @(posedge clk);
    repeat (20) @(posedge clk);

    // A state read waits for the phase, so it is still held when the mesh side resets
    request = '{
        generation: generation,
        tag: next_tag,
        op: MGMT_READ,
        addr: WIN_STATE + 17'd3,
        strobe: '0,
        data: '0
    };
    next_tag = next_tag + 1'b1;
    @(posedge clk);
    ni_core_req_valid <= 1'b1;
    ni_core_req <= request;
    do @(posedge clk); while (!core_ni_req_ready);
    ni_core_req_valid <= 1'b0;
    flits_before = flit_log.size();
    ni_core_mesh_in_reset <= 1'b1;
    repeat (30) @(posedge clk);
    ni_core_mesh_in_reset <= 1'b0;
    repeat (400) @(posedge clk);
    if (response_queue.size() != 0) fail("a request held across a mesh reset was answered");
    if (core_leaf_record.done) fail("record done after a mesh reset");
    if (dut.u_seq.seq_mgmt_active) fail("sequencer still in a phase after a mesh reset");
    $display("mesh reset: %0d flits before the reset, %0d after", flits_before,
             flit_log.size() - flits_before);

    // The next run starts again at step 1
    flit_log.delete();
    send_release(REL_RELEASE, 1, 0, 0);
    wait_done(1);
    if (core_leaf_record.sent != 0) fail("disabled step after a mesh reset sent flits");
    check_status(1, 0, 1);
    mgmt_write(WIN_STATE + 17'd3, 64'h5);
    mgmt_expect(WIN_STATE + 17'd3, 64'h5, "state after a mesh reset");
  endtask

  // Mesh reset that the sequencer sees in the first cycle of update start
  task automatic mesh_reset_at_update_start(input int unsigned step);
    int unsigned lane_starts;
    send_release(REL_RELEASE, step, 0, 1);

    // The core takes the flag through a flop, so we raise it in the cycle integrate ends
    @(negedge clk);
    while (!dut.u_seq.integrate_end) @(negedge clk);
    ni_core_mesh_in_reset <= 1'b1;
    lane_starts = 0;
    repeat (30) begin
      @(posedge clk);
      if (dut.u_seq.seq_lane_start) lane_starts++;
    end
    ni_core_mesh_in_reset <= 1'b0;
    repeat (100) begin
      @(posedge clk);
      if (dut.u_seq.seq_lane_start) lane_starts++;
    end
    if (lane_starts != 0) begin
      fail($sformatf("update started %0d times after a mesh reset", lane_starts));
    end
    if (core_leaf_record.done) fail("record done after a mesh reset at update start");
    if (dut.u_seq.seq_mgmt_active) fail("sequencer in a phase after a mesh reset at update start");

    send_release(REL_RELEASE, 1, 0, 0);
    wait_done(1);
    $display("mesh reset at update start: %0d update starts", lane_starts);
  endtask

  // Mesh reset around the start of integrate
  // The core sees the flag one cycle after the pin. Raised with the release, it is first seen in
  // the integrate start cycle. Raised a cycle earlier, it is seen with the release offered, and a
  // cycle later in the first cycle after the start.
  longint unsigned syn_start_cycle = 0;
  longint unsigned reset_seen_cycle = 0;
  longint unsigned walk_start_cycle = 0;
  logic [2:0] reset_seen_state = '0;
  logic reset_seen_release_valid = 1'b0;
  logic reset_seen_q = 1'b0;
  int unsigned reset_rises = 0;
  int unsigned lane_start_total = 0;
  int unsigned acc_take_total = 0;
  int unsigned syn_start_total = 0;
  int unsigned first_offer_latency = 0;
  bit offer_pending = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_seq.seq_syn_start) begin
        syn_start_cycle <= cycle;
        offer_pending <= 1'b1;
        syn_start_total <= syn_start_total + 1;
      end else if (offer_pending && dut.syn_acc_valid[0]) begin
        offer_pending <= 1'b0;
        if ((first_offer_latency == 0) || (cycle - syn_start_cycle < first_offer_latency)) begin
          first_offer_latency <= int'(cycle - syn_start_cycle);
        end
      end
      if (dut.u_synapse.u_inbox.walk_start) walk_start_cycle <= cycle;
      reset_seen_q <= dut.u_seq.ni_core_mesh_in_reset;
      if (dut.u_seq.ni_core_mesh_in_reset && !reset_seen_q) begin
        reset_rises <= reset_rises + 1;
        reset_seen_cycle <= cycle;
        reset_seen_state <= dut.u_seq.state_q;
        reset_seen_release_valid <= leaf_core_release_valid;
      end
      if (dut.u_seq.seq_lane_start) lane_start_total <= lane_start_total + 1;
      acc_take_total <= acc_take_total + 32'(dut.acc_syn_taken);
    end
  end

  // Reads every accumulator word and lists each prefix of the step's events that it matches.
  // Events of zero value change nothing, so several prefixes can match.
  task automatic match_event_prefix(input model_event_t events[$], input string when,
                                    output int unsigned prefixes[$]);
    int read_acc[NEURONS][SLOTS];
    int expected_acc[NEURONS][SLOTS];
    bit touched[NEURONS][SLOTS];
    int unsigned mismatches;
    int unsigned untouched_mismatches;
    for (int n = 0; n < NEURONS; n++) begin
      for (int k = 0; k < 4; k++) begin
        logic [63:0] word;
        mgmt_read(WIN_ACC + MGMT_ADDR_W'(4 * n + k), word);
        for (int j = 0; j < 4; j++) begin
          read_acc[n][4*k+j] = int'($signed(word[16*j+:16]));
          expected_acc[n][4*k+j] = model_acc[n][4*k+j];
          touched[n][4*k+j] = 1'b0;
        end
      end
    end
    foreach (events[i]) touched[events[i].target][events[i].slot] = 1'b1;

    // Slots that no event of the step reaches must hold their value from before the step
    mismatches = 0;
    untouched_mismatches = 0;
    for (int n = 0; n < NEURONS; n++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (read_acc[n][k] != expected_acc[n][k]) begin
          if (touched[n][k]) mismatches++;
          else untouched_mismatches++;
        end
      end
    end
    if (untouched_mismatches != 0) begin
      fail($sformatf("%s: %0d accumulator slots that no event reaches have changed", when,
                     untouched_mismatches));
    end

    // Apply the events one at a time in stream order
    prefixes = {};
    if (mismatches == 0) prefixes.push_back(0);
    foreach (events[i]) begin
      int unsigned target;
      int unsigned slot;
      target = events[i].target;
      slot = events[i].slot;
      if (read_acc[target][slot] == expected_acc[target][slot]) mismatches++;
      expected_acc[target][slot] = int'(sat(longint'(expected_acc[target][slot]) +
                                            events[i].value, ACC_W));
      if (read_acc[target][slot] == expected_acc[target][slot]) mismatches--;
      if (mismatches == 0) prefixes.push_back(i + 1);
    end
    if (prefixes.size() == 0) begin
      fail($sformatf("%s: the accumulators hold no prefix of the step's %0d events", when,
                     events.size()));
    end
  endtask

  // Valid bit and payload of every inbox word against the model
  task automatic check_inbox(input string when);
    for (int b = 0; b < 2; b++) begin
      for (int a = 0; a < AXONS; a++) begin
        logic [63:0] data;
        mgmt_read(WIN_INBOX + MGMT_ADDR_W'(4096 * b + a), data);
        if (data[PAYLOAD_W] != model_inbox_valid[b][a]) begin
          fail($sformatf("%s: inbox buffer %0d axon %0d valid %0d, expected %0d", when, b, a,
                         data[PAYLOAD_W], model_inbox_valid[b][a]));
        end else if (model_inbox_valid[b][a] &&
                     (data[PAYLOAD_W-1:0] != PAYLOAD_W'(model_inbox_payload[b][a]))) begin
          fail($sformatf("%s: inbox buffer %0d axon %0d payload %0d, expected %0d", when, b, a,
                         data[PAYLOAD_W-1:0], model_inbox_payload[b][a]));
        end
      end
    end
  endtask

  // One case: step 1 leaves its spikes in the buffer that step 2 walks, and the mesh resets
  // around the release of step 2. Starved adds flits to the delivered count that never come, so
  // that integrate is still waiting when the reset is seen.
  task automatic mesh_reset_near_integrate(input int offset, input bit starved);
    model_event_t events[$];
    string when;
    int unsigned prefixes[$];
    int unsigned delivered;
    int unsigned flits_before;
    int unsigned collisions_before;
    logic [63:0] data;
    bit taken;
    int unsigned lane_starts_before;
    int unsigned acc_takes_before;
    int unsigned syn_starts_before;
    int unsigned rises_before;
    int unsigned syn_starts;

    when = $sformatf("mesh reset seen %0d cycles from integrate start", offset);
    if (starved) when = {when, ", integrate waiting"};
    if (offset > 30) fail($sformatf("%s: offset past the release window", when));

    // A fresh run: init, then step 1 with every spike let through
    init_command();
    hold_none = 1'b1;
    run_step(1, 1, 0, 0);
    delivered = step_inputs.size();
    while (spikes_taken != spikes_pushed) @(posedge clk);
    repeat (20) @(posedge clk);

    // Expected outcome from the model: no update, and the events of step 2 dropped from the reset
    model_events(2, events);
    flits_before = model_buffer_flits[1];
    collisions_before = model_buffer_collisions[1];
    if (events.size() == 0) fail($sformatf("%s: step 2 has no events to drop", when));
    flit_log.delete();
    lane_starts_before = lane_start_total;
    acc_takes_before = acc_take_total;
    syn_starts_before = syn_start_total;
    rises_before = reset_rises;

    // Release of step 2 with the reset raised at the offset
    @(posedge clk);
    if (offset < 0) begin
      ni_core_mesh_in_reset <= 1'b1;
      @(posedge clk);
    end
    leaf_core_release_valid <= 1'b1;
    leaf_core_release <= '{
        learn_epoch: '0,
        learn_reward: '0,
        kind: REL_RELEASE,
        step: 2,
        delivered: delivered + (starved ? 2 : 0),
        enabled: 1'b1
    };
    if (offset == 0) ni_core_mesh_in_reset <= 1'b1;
    taken = 1'b0;
    for (int c = 1; c <= 30; c++) begin
      @(posedge clk);
      if (leaf_core_release_valid && core_leaf_release_ready) begin
        taken = 1'b1;
        leaf_core_release_valid <= 1'b0;
      end
      if (c == offset) ni_core_mesh_in_reset <= 1'b1;
    end
    ni_core_mesh_in_reset <= 1'b1;
    repeat (30) @(posedge clk);

    // A release offered while the core sees the reset is not taken. The leaf drops a release it
    // holds when the mesh side is reset, before the core can see the flag, so here it stands for
    // one that the leaf did not drop, and we withdraw it before the flag falls. No phase runs, and
    // the core keeps the state, counters and buffers that step 1 left.
    if (offset < 0) begin
      if (taken) fail($sformatf("%s: release taken while the core sees the reset", when));
      if (reset_rises != rises_before + 1) fail($sformatf("%s: the core never saw the reset", when));
      if ((reset_seen_state != 3'd0) || !reset_seen_release_valid) begin
        fail($sformatf("%s: reset first seen in state %0d, release offered %0d", when,
                       reset_seen_state, reset_seen_release_valid));
      end
      leaf_core_release_valid <= 1'b0;
      @(posedge clk);
      ni_core_mesh_in_reset <= 1'b0;
      repeat (200) @(posedge clk);
      syn_starts = syn_start_total - syn_starts_before;
      if ((syn_starts != 0) || (lane_start_total != lane_starts_before)) begin
        fail($sformatf("%s: %0d integrate and %0d update starts from a dropped release", when,
                       syn_starts, lane_start_total - lane_starts_before));
      end
      if (dut.u_seq.seq_mgmt_active) fail($sformatf("%s: a phase runs after the reset", when));
      if (flit_log.size() != 0) fail($sformatf("%s: %0d flits", when, flit_log.size()));
      if (core_leaf_record.done) fail($sformatf("%s: record done", when));
      check_status(1, 1, 0);
      check_states(when);
      check_fired(when, 1);
      check_accumulators(when);
      check_inbox(when);
      for (int k = 0; k < CORE_COUNTERS; k++) begin
        if (k == CCNT_STALLS) continue;
        mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_TOTAL_COUNT + k), data);
        if (data != 64'(model_total[k])) begin
          fail($sformatf("%s: total %0d is %0d, expected %0d", when, k, data, model_total[k]));
        end
        if ((k == CCNT_INTEGRATE_CYCLES) || (k == CCNT_UPDATE_CYCLES)) continue;
        mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + k), data);
        if (data != 64'(model_count[k])) begin
          fail($sformatf("%s: step counter %0d is %0d, expected %0d", when, k, data,
                         model_count[k]));
        end
      end
      $display("%s: release offered as the reset was first seen not taken, no phase run", when);
      hold_none = 1'b0;
      return;
    end

    leaf_core_release_valid <= 1'b0;
    ni_core_mesh_in_reset <= 1'b0;
    while (dut.u_seq.state_q != 3'd0 || !dut.acc_seq_idle) @(posedge clk);
    repeat (100) @(posedge clk);

    // The reset must have met the intended cycle
    syn_starts = syn_start_total - syn_starts_before;
    if (reset_rises != rises_before + 1) fail($sformatf("%s: the core never saw the reset", when));
    if (!taken || (syn_starts != 1)) begin
      fail($sformatf("%s: release taken %0d, %0d integrate starts", when, taken, syn_starts));
    end
    if (reset_seen_cycle != syn_start_cycle + longint'(offset)) begin
      fail($sformatf("%s: reset first seen %0d cycles after integrate start", when,
                     longint'(reset_seen_cycle) - longint'(syn_start_cycle)));
    end
    if (starved && (walk_start_cycle <= reset_seen_cycle)) begin
      fail($sformatf("%s: the walk started %0d cycles after integrate start, before the reset",
                     when, longint'(walk_start_cycle) - longint'(syn_start_cycle)));
    end

    // No update, no flit, no done
    if (lane_start_total != lane_starts_before) fail($sformatf("%s: update started", when));
    if (flit_log.size() != 0) fail($sformatf("%s: %0d flits", when, flit_log.size()));
    if (core_leaf_record.done) fail($sformatf("%s: record done", when));
    check_status(2, 1, 0);
    check_states(when);
    check_fired(when, 1);

    // Accumulators hold a prefix of the step's events. The discard holds from the cycle after the
    // reset is first seen, and an event offered in that cycle is still taken, which the prefix
    // allows. Within a cycle of the start no event has reached the accumulators yet, so none may
    // be applied.
    match_event_prefix(events, when, prefixes);
    if ((offset <= 1) && (prefixes.size() != 0) && (prefixes[0] != 0)) begin
      fail($sformatf("%s: %0d of %0d events applied", when, prefixes[0], events.size()));
    end

    // The walk still runs to its end and empties its buffer
    model_walk(2);
    check_inbox(when);

    // Counters: the walk's counts, the events taken, and nothing of update. The event count must
    // be one of the prefixes that the accumulators match.
    for (int k = 0; k < CORE_COUNTERS; k++) model_count[k] = 0;
    model_count[CCNT_SPIKES_IN] = flits_before;
    model_count[CCNT_COLLISIONS] = collisions_before;
    model_count[CCNT_SYN_EVENTS] = (prefixes.size() != 0) ? prefixes[0] : 0;
    mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + CCNT_SYN_EVENTS), data);
    foreach (prefixes[i]) begin
      if (data == 64'(prefixes[i])) model_count[CCNT_SYN_EVENTS] = prefixes[i];
    end
    for (int k = 0; k < CORE_COUNTERS; k++) model_total[k] += model_count[k];
    mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + CCNT_INTEGRATE_CYCLES), data);
    model_total[CCNT_INTEGRATE_CYCLES] += int'(data);
    for (int k = 0; k < CORE_COUNTERS; k++) begin
      if ((k == CCNT_STALLS) || (k == CCNT_INTEGRATE_CYCLES)) continue;
      mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + k), data);
      if (data != 64'(model_count[k])) begin
        fail($sformatf("%s: step counter %0d is %0d, expected %0d", when, k, data,
                       model_count[k]));
      end
    end
    for (int k = 0; k < CORE_COUNTERS; k++) begin
      if (k == CCNT_STALLS) continue;
      mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_TOTAL_COUNT + k), data);
      if (data != 64'(model_total[k])) begin
        fail($sformatf("%s: total %0d is %0d, expected %0d", when, k, data, model_total[k]));
      end
      // Later cases are checked from the totals read here, so one miss is reported once
      model_total[k] = int'(data);
    end

    $display("%s: %0d of %0d events applied (%0d prefixes match), %0d taken by the accumulators",
             when, model_count[CCNT_SYN_EVENTS], events.size(), prefixes.size(),
             acc_take_total - acc_takes_before);
    hold_none = 1'b0;
  endtask

  // Spike flits that the core took from its interface and that the inbox had not taken when the
  // mesh reset is seen are dropped with the input buffer. We stall them behind the walk of their
  // own parity, see the reset, and then expect an inbox that holds none of them, and after an init
  // a run equal to the model.
  task automatic mesh_reset_buffered_flits();
    string when;
    int unsigned delivered;
    bit buffered;
    logic [63:0] data;
    int unsigned lane_starts_before;

    when = "mesh reset with flits in the core's input buffer";
    init_command();
    hold_none = 1'b1;
    run_step(1, 1, 0, 0);
    delivered = step_inputs.size();
    while (spikes_taken != spikes_pushed) @(posedge clk);
    repeat (20) @(posedge clk);

    // Release of step 2, whose walk refuses flits of its parity, then three such flits, of which
    // the buffer takes two
    flit_log.delete();
    lane_starts_before = lane_start_total;
    send_release(REL_RELEASE, 2, delivered, 1);
    while (!dut.u_synapse.u_inbox.walking_q) @(posedge clk);
    for (int k = 0; k < 3; k++) begin
      chw_spike_t spike;
      spike.parity = 1'b1;
      spike.axon = AXON_W'(4000 + k);
      spike.payload = 9'd256;
      spike_queue.push_back(spike);
    end
    spikes_pushed += 3;
    spikes_allowed = spikes_pushed;
    buffered = 1'b0;
    for (int c = 0; c < 40; c++) begin
      @(posedge clk);
      if (dut.u_spike_in.head_valid_q && dut.u_spike_in.spare_valid_q &&
          dut.u_synapse.u_inbox.walking_q) begin
        buffered = 1'b1;
        break;
      end
    end
    if (!buffered) fail($sformatf("%s: the buffer never held two flits during the walk", when));

    // The reset, seen while the flits wait
    ni_core_mesh_in_reset <= 1'b1;
    repeat (30) @(posedge clk);
    ni_core_mesh_in_reset <= 1'b0;
    spikes_pushed = spikes_taken;
    spikes_allowed = spikes_taken;
    while (dut.u_seq.state_q != 3'd0 || !dut.acc_seq_idle) @(posedge clk);
    repeat (100) @(posedge clk);
    if (lane_start_total != lane_starts_before) fail($sformatf("%s: update started", when));
    if (dut.u_seq.seq_mgmt_active) fail($sformatf("%s: a phase runs after the reset", when));

    // The walk empties its buffer and the flits never reach the inbox
    model_walk(2);
    check_inbox(when);
    for (int k = 0; k < 3; k++) begin
      mgmt_read(WIN_INBOX + MGMT_ADDR_W'(4096 + 4000 + k), data);
      if (data[PAYLOAD_W]) fail($sformatf("%s: axon %0d reached the inbox", when, 4000 + k));
    end

    // The counters of the aborted step are not modelled, so we take the totals from the core
    for (int k = 0; k < CORE_COUNTERS; k++) begin
      mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_TOTAL_COUNT + k), data);
      model_total[k] = int'(data);
    end

    // A clean run after an init, equal to the model
    init_command();
    hold_none = 1'b0;
    delivered = 0;
    for (int unsigned s = 1; s <= 4; s++) begin
      run_step(s, 1, delivered, 0);
      delivered = step_inputs.size();
    end
    check_states(when);
    check_fired(when, 1);
    check_accumulators(when);
    $display("%s: inbox and the run after the init checked", when);
  endtask

  // Init command during a run. The testbench releases steps itself and hands each step's flits to
  // the interface only when they are to land, so the model knows which flits an init clears. A
  // step that holds an init is checked against the inbox model, and three plain steps follow it,
  // each with flits still arriving after its release, so a needed count that runs ahead of or
  // behind the accepted flits shows as a hang or as a wrong spike count.
  localparam int unsigned INIT_STEP_CYCLES_MAX = 20_000;

  int unsigned init_step = 1;
  int unsigned init_delivered = 0;
  chw_spike_t init_late[$];
  int unsigned init_race_cycles = 0;
  int unsigned init_cases = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_seq.release_take && dut.mgmt_seq_init) begin
      init_race_cycles <= init_race_cycles + 1;
    end
  end

  function automatic void make_flits(input bit parity, input int unsigned count,
                                     output chw_spike_t flits[$]);
    chw_spike_t spike;
    flits = {};
    spike.parity = parity;
    for (int unsigned i = 0; i < count; i++) begin
      spike.axon = AXON_W'(list_axons[$urandom_range(list_axons.size()-1)]);
      spike.payload = PAYLOAD_W'(random_payload());
      flits.push_back(spike);
      if (chance(20)) begin
        spike.payload = PAYLOAD_W'(random_payload());
        flits.push_back(spike);
      end
    end
  endfunction

  // Flits go to the interface here and reach the model where they land
  task automatic send_flits(input chw_spike_t flits[$]);
    foreach (flits[i]) spike_queue.push_back(flits[i]);
    spikes_pushed += flits.size();
    spikes_allowed = spikes_pushed;
  endtask

  function automatic void model_land(input chw_spike_t flits[$]);
    foreach (flits[i]) model_arrive(flits[i]);
  endfunction

  task automatic wait_landed();
    while (spikes_taken != spikes_allowed) @(posedge clk);
    repeat (2) @(posedge clk);
    while (dut.u_spike_in.head_valid_q) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic wait_done_within(input int unsigned step, input string when);
    int unsigned waited;
    waited = 0;
    while (!(core_leaf_record.done && (core_leaf_record.step == step))) begin
      @(posedge clk);
      waited++;
      if (waited == INIT_STEP_CYCLES_MAX) begin
        fail($sformatf(
             "%s: step %0d not done after %0d cycles (phase %0d, needed %0d)",
             when,
             step,
             waited,
             dut.u_seq.seq_mgmt_phase,
             dut.u_seq.needed_q
             ));
        $fatal(1, "FAIL %s: %0d errors", test_name, errors);
      end
    end
  endtask

  task automatic read_inbox_counts(output int unsigned counts[3]);
    logic [63:0] data;
    mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + CCNT_SPIKES_IN), data);
    counts[0] = int'(data);
    mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + CCNT_COLLISIONS), data);
    counts[1] = int'(data);
    mgmt_read(WIN_CORE_REG + MGMT_ADDR_W'(CREG_STEP_COUNT + CCNT_SYN_EVENTS), data);
    counts[2] = int'(data);
  endtask

  task automatic check_inbox_counts(input int unsigned step, input string when);
    int unsigned counts[3];
    read_inbox_counts(counts);
    if ((counts[0] != model_count[CCNT_SPIKES_IN]) ||
        (counts[1] != model_count[CCNT_COLLISIONS]) ||
        (counts[2] != model_count[CCNT_SYN_EVENTS])) begin
      fail($sformatf(
           "%s: step %0d spikes in, collisions and events %0d %0d %0d, expected %0d %0d %0d",
           when,
           step,
           counts[0],
           counts[1],
           counts[2],
           model_count[CCNT_SPIKES_IN],
           model_count[CCNT_COLLISIONS],
           model_count[CCNT_SYN_EVENTS]
           ));
    end
  endtask

  // A plain step, with one to three of its flits held until the next release
  task automatic init_plain_step(input string when);
    chw_spike_t flits[$];
    chw_spike_t sent[$];
    int late;
    for (int k = 0; k < CORE_COUNTERS; k++) model_count[k] = 0;
    send_release(REL_RELEASE, init_step, init_delivered, 1);
    send_flits(init_late);
    model_land(init_late);
    model_integrate(init_step);

    make_flits(init_step[0], $urandom_range(1, 8), flits);
    late = int'($urandom_range(1, (flits.size() > 3) ? 3 : flits.size()));
    sent = {};
    init_late = {};
    foreach (flits[i]) begin
      if (i < flits.size() - late) sent.push_back(flits[i]);
      else init_late.push_back(flits[i]);
    end
    send_flits(sent);
    model_land(sent);
    init_delivered = flits.size();

    wait_done_within(init_step, when);
    check_inbox_counts(init_step, when);
    init_step++;
  endtask

  // One step with an init at the given point, the flits of the previous step partly held back.
  // Offset orders the init request and the release in the races: positive sends the release that
  // many cycles after the request, negative sends the request that many cycles after the release.
  // In the races the held flits follow the release after the given delay.
  task automatic init_case(input string point, input int offset, input int unsigned delay = 30);
    string when;
    chw_spike_t early[$];
    chw_spike_t after[$];
    chw_spike_t late[$];
    bit enabled;
    int unsigned step;
    int unsigned counts[3];
    int unsigned walked_first[3];
    int unsigned init_first[3];
    bit model_valid_saved[2][AXONS];
    int model_payload_saved[2][AXONS];
    int unsigned model_flits_saved[2];
    int unsigned model_collisions_saved[2];

    step = init_step;
    when = $sformatf("init %s (offset %0d, delay %0d) in step %0d", point, offset, delay, step);
    enabled = (point != "discard") && (point != "discard_race");
    late = init_late;
    init_late = {};
    for (int k = 0; k < CORE_COUNTERS; k++) model_count[k] = 0;

    // Flits of this step that land before the init, sent once the node has released the step.
    // A disabled core gets none, because its mesh side drops them.
    if (enabled) begin
      make_flits(step[0], $urandom_range(1, 6), early);
      send_flits(early);
      model_land(early);
      wait_landed();
    end

    case (point)
      // Served before the release, the rest of the previous step landing during the init's sweep
      "idle": begin
        model_init();
        fork
          init_command_only();
          begin
            repeat (20) @(posedge clk);
            send_flits(late);
          end
        join
        model_land(late);
        send_release(REL_RELEASE, step, init_delivered, 1);
        model_integrate(step);
      end

      // Served while integrate waits for the rest of the previous step, so after integrate
      "integrate": begin
        send_release(REL_RELEASE, step, init_delivered, 1);
        while (!(dut.u_seq.seq_mgmt_active && (dut.u_seq.seq_mgmt_phase == 2'd1))) begin
          @(posedge clk);
        end
        fork
          init_command_only();
          begin
            repeat (30) @(posedge clk);
            send_flits(late);
          end
        join
        model_land(late);
        model_integrate(step);
        model_init();
      end

      // Served after update, before the next release
      "update": begin
        send_release(REL_RELEASE, step, init_delivered, 1);
        send_flits(late);
        model_land(late);
        model_integrate(step);
        while (!(dut.u_seq.seq_mgmt_active && (dut.u_seq.seq_mgmt_phase == 2'd2))) begin
          @(posedge clk);
        end
        init_command_only();
        model_init();
      end

      // Request and release close together. Whether the init lands before integrate or after it
      // is free, so the step's counts may be those of either order.
      "race": begin
        fork
          begin
            if (offset < 0) repeat (-offset) @(posedge clk);
            init_command_only();
          end
          begin
            if (offset > 0) repeat (offset) @(posedge clk);
            send_release(REL_RELEASE, step, init_delivered, 1);
            repeat (delay) @(posedge clk);
            send_flits(late);
          end
        join
        model_valid_saved = model_inbox_valid;
        model_payload_saved = model_inbox_payload;
        model_flits_saved = model_buffer_flits;
        model_collisions_saved = model_buffer_collisions;
        model_land(late);
        model_integrate(step);
        walked_first = '{
            model_count[CCNT_SPIKES_IN],
            model_count[CCNT_COLLISIONS],
            model_count[CCNT_SYN_EVENTS]
        };
        model_inbox_valid = model_valid_saved;
        model_inbox_payload = model_payload_saved;
        model_buffer_flits = model_flits_saved;
        model_buffer_collisions = model_collisions_saved;
        for (int k = 0; k < CORE_COUNTERS; k++) model_count[k] = 0;
        model_init();
        model_land(late);
        model_integrate(step);
        init_first = '{
            model_count[CCNT_SPIKES_IN],
            model_count[CCNT_COLLISIONS],
            model_count[CCNT_SYN_EVENTS]
        };
      end

      // A disabled step, served once the discard walk has taken the rest of the previous step
      "discard": begin
        send_release(REL_RELEASE, step, init_delivered, 0);
        while (!(dut.u_seq.state_q == 3'd2)) @(posedge clk);
        fork
          init_command_only();
          begin
            repeat (30) @(posedge clk);
            send_flits(late);
          end
        join
        model_land(late);
        discard_buffer(step);
        model_init();
      end

      // A disabled step with the request and the release close together. With a long delay the
      // held flits land after the init's sweep, and the discard walk must still wait for them.
      "discard_race": begin
        fork
          init_command_only();
          begin
            if (offset > 0) repeat (offset) @(posedge clk);
            send_release(REL_RELEASE, step, init_delivered, 0);
            repeat (delay) @(posedge clk);
            send_flits(late);
          end
        join
        model_land(late);
        discard_buffer(step);
        model_init();
      end

      default: fail($sformatf("unknown init point %s", point));
    endcase

    // Flits of this step that land after the init, one of them held until the next release
    if (enabled) begin
      make_flits(step[0], $urandom_range(1, 6), after);
      init_late.push_back(after.pop_back());
      send_flits(after);
      model_land(after);
      init_delivered = early.size() + after.size() + 1;
    end else begin
      init_delivered = 0;
    end

    wait_done_within(step, when);
    check_status(step, enabled, 1);
    if (point == "race") begin
      read_inbox_counts(counts);
      if ((counts != walked_first) && (counts != init_first)) begin
        fail($sformatf(
             "%s: spikes in, collisions and events %0d %0d %0d, expected %0d %0d %0d or %0d %0d %0d",
             when,
             counts[0],
             counts[1],
             counts[2],
             init_first[0],
             init_first[1],
             init_first[2],
             walked_first[0],
             walked_first[1],
             walked_first[2]
             ));
      end
      $display("%s: counts of the %s order", when,
               (counts == init_first) ? "init-first" : "walk-first");
    end else begin
      check_inbox_counts(step, when);
    end
    init_step++;

    for (int i = 0; i < 3; i++) init_plain_step($sformatf("%s, step %0d after it", when, i + 1));
    init_cases++;
  endtask

  task automatic init_during_run();
    init_command();
    for (int i = 0; i < 2; i++) init_plain_step("before any init");
    init_case("idle", 0);
    for (int offset = -3; offset <= 5; offset++) init_case("race", offset);
    init_case("integrate", 0);
    init_case("update", 0);
    init_case("discard", 0);
    for (int offset = 0; offset <= 3; offset++) init_case("discard_race", offset);
    init_case("discard_race", 1, 700);
    init_case("idle", 0);

    // Let the held flits land, and compare both buffers with the model
    send_flits(init_late);
    model_land(init_late);
    wait_landed();
    check_inbox("after the inits");
    if (init_race_cycles == 0) fail("no init met a release in the same cycle");
    $display("%0d inits during the run, %0d in the cycle of a release, last step %0d", init_cases,
             init_race_cycles, init_step - 1);
  endtask

  // Main sequence
  initial begin
    int unsigned delivered;
    int unsigned stop_step;
    int unsigned disabled_step;
    int unsigned disabled_stop_step;

    if (!$value$plusargs("test=%s", test_name)) test_name = "core";
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("steps=%d", steps)) steps = 20;
    if (!$value$plusargs("stall=%d", stall)) stall = 30;
    if (!$value$plusargs("dump_every=%d", dump_every)) dump_every = 5;
    if (!$value$plusargs("axons=%d", random_axons)) random_axons = 96;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = WATCHDOG_DEFAULT;
    inbox_word_check = $test$plusargs("inbox_word_check");
    void'($urandom(seed));
    stop_step = 12;
    disabled_stop_step = 15;
    disabled_step = 8;

    ni_core_spike_valid = 1'b0;
    ni_core_req_valid = 1'b0;
    ni_core_mesh_in_reset = 1'b0;
    leaf_core_release_valid = 1'b0;
    for (int k = 0; k < CORE_COUNTERS; k++) model_total[k] = 0;
    for (int a = 0; a < AXONS; a++) model_axon[a] = '0;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    if (core_leaf_record != '0) fail("leaf record not clear after reset");

    // Profiles have no reset, so this reads whatever the flops hold at power-up
    if (case_name == "profile_spare") begin
      profile_spare_at_power_up();
      if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
      $display("PASS %s", test_name);
      $finish;
    end

    test_windows();
    init_command();
    configure();
    check_states("after configuration");
    $display("configured: %0d lists, %0d synapse bits", list_axons.size() + 3, syn_bit_next);

    if (case_name == "mesh_reset_integrate") begin
      int unsigned latency;
      mesh_reset_near_integrate(0, 0);
      mesh_reset_near_integrate(-1, 0);
      mesh_reset_near_integrate(1, 0);
      mesh_reset_near_integrate(0, 1);
      mesh_reset_near_integrate(1, 1);
      mesh_reset_near_integrate(4, 1);

      // Past the first offer the reset cuts the stream, and the accumulators keep a prefix of it
      latency = first_offer_latency;
      $display("first event offered to the accumulators %0d cycles after integrate start",
               latency);
      if (latency < 2) fail($sformatf("first event offered %0d cycles after start", latency));
      for (int offset = int'(latency) - 1; offset <= int'(latency) + 2; offset++) begin
        mesh_reset_near_integrate(offset, 0);
      end
      mesh_reset_near_integrate(int'(latency) + 8, 0);
      if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
      $display("PASS %s", test_name);
      $finish;
    end

    if (case_name == "init_during_run") begin
      init_during_run();
      if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
      $display("PASS %s", test_name);
      $finish;
    end

    if (case_name == "mesh_reset_buffer") begin
      mesh_reset_buffered_flits();
      if (errors != 0) $fatal(1, "FAIL %s: %0d errors", test_name, errors);
      $display("PASS %s", test_name);
      $finish;
    end

    delivered = 0;
    for (int unsigned s = 1; s <= steps; s++) begin
      bit enabled;
      enabled = (s != disabled_step);
      if (s == stop_step + 1) begin
        // A stop ends the run, and its late flits stay in the crossing until the next run starts
        flit_log.delete();
        send_release(REL_STOP, stop_step, delivered, 1);
        check_status(stop_step, 1, 1);
        repeat (50) @(posedge clk);
        if (dut.u_seq.seq_mgmt_active) fail("a phase ran after a stop");
        if (flit_log.size() != 0) fail("flits after a stop");
        delivered = 0;
      end
      if (s == disabled_stop_step + 1) begin
        // A stop that finds the core disabled empties the previous-parity buffer
        flit_log.delete();
        send_release(REL_STOP, disabled_stop_step, delivered, 0);
        spikes_allowed += held_back;
        held_back = 0;
        discard_buffer(disabled_stop_step + 1);
        do @(posedge clk); while (dut.u_seq.seq_mgmt_phase != 2'd0);
        check_status(disabled_stop_step, 0, 1);
        if (flit_log.size() != 0) fail("flits after a stop");
        delivered = 0;
      end
      run_step(s, enabled, delivered, 1);
      check_directed(s);
      delivered = step_inputs.size();
      if ((s % dump_every == 0) || (s == steps)) begin
        check_states($sformatf("after step %0d", s));
        check_fired($sformatf("after step %0d", s), s == steps);
      end
    end
    check_accumulators("at the end of the run");

    // Init after a stop, once every flit of the last step has landed, so the next integrate has
    // no wait
    flit_log.delete();
    send_release(REL_STOP, steps, delivered, 1);
    spikes_allowed += held_back;
    held_back = 0;
    repeat (100) @(posedge clk);
    init_command();

    mesh_reset_during_update(steps + 1);
    mesh_reset_at_update_start(2);

    $display("free-cycle read during update: at most %0d cycles from request to response",
             free_latency_max);
    if (errors != 0) begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
