`timescale 1ns / 1ps

// Lanes and emitter testbench: the testbench plays the accumulators and the network interface,
// and checks states, fired bits, payloads and flits against its own LIF model. The learning build
// also checks the post traces: history bits set in update, sweep reads and the close pass.

module tb_neuron_lanes #(
    parameter bit LEARNING = 1'b0
);
  import chw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3000000;
  localparam int unsigned UPDATE_TARGET = 140;
  localparam int unsigned MGMT_WAIT_LIMIT = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Post traces as the specification defines them: bit k of the history is set when the neuron
  // fires at position k of an epoch of E steps, and the close pass makes the start value T(E-1)
  // with T(-1) = start, T(k) = min(255, trunc(T(k-1) * (256 - decay_post) / 256) + h[k] * bump).
  int model_post_start[NEURONS];
  int model_post_history[NEURONS];
  int epoch_len = 0;
  int epoch_pos = 0;
  int close_cycles_max = 0;
  int post_words_checked = 0;
  int post_bits_set = 0;
  int sweep_reads_checked = 0;
  int closes_run = 0;
  int close_saturated = 0;

  function automatic int trace_next(int trace, int decay_value, int bump, bit spiked);
    int next;
    next = (trace * (256 - decay_value)) / 256;
    if (spiked) next = next + bump;
    if (next > 255) next = 255;
    return next;
  endfunction

  function automatic logic [63:0] post_word(int neuron);
    return {48'h0, 8'(model_post_history[neuron]), 8'(model_post_start[neuron])};
  endfunction

  task automatic check_post(string what);
    logic [63:0] rdata;
    for (int n = 0; n < NEURONS; n++) begin
      mgmt_access(PORT_POST, 1'b0, n, '0, rdata);
      post_words_checked++;
      if (rdata !== post_word(n)) begin
        fail_check($sformatf("%s: post trace of %0d reads %h, expected %h", what, n, rdata,
                             post_word(n)));
        model_post_start[n] = int'(rdata[7:0]);
        model_post_history[n] = int'(rdata[15:8]);
      end
    end
  endtask

  // Random words, with bits above the trace set to show they are dropped
  task automatic write_post_random();
    logic [63:0] rdata;
    logic [63:0] value;
    for (int n = 0; n < NEURONS; n++) begin
      value = {$urandom(), $urandom()};
      case ($urandom_range(0, 5))
        0: value[7:0] = 8'd255;
        1: value[7:0] = 8'd0;
        default: ;
      endcase
      if ($urandom_range(0, 1) == 0) value[15:8] = '0;
      mgmt_access(PORT_POST, 1'b1, n, value, rdata);
      model_post_start[n] = int'(value[7:0]);
      model_post_history[n] = int'(value[15:8]);
    end
  endtask

  // History bits of the update just run
  function automatic void post_after_update();
    for (int n = 0; n < NEURONS; n++) begin
      if (epoch_len != 0 && model_fired[n]) begin
        model_post_history[n] = model_post_history[n] | (1 << epoch_pos);
        post_bits_set++;
      end
    end
  endfunction

  // Sweep reads on random lanes and rows, each checked in the cycle after it
  task automatic check_sweep_reads(int cycles);
    logic [LANES-1:0] asked;
    logic [LANES-1:0][LANE_NEURON_W-1:0] rows;
    asked = '0;
    for (int c = 0; c <= cycles; c++) begin
      for (int i = 0; i < LANES; i++) begin
        learn_lanes_post_read_valid[i] <= (c < cycles) && ($urandom_range(0, 3) != 0);
        learn_lanes_post_read_index[i] <= LANE_NEURON_W'($urandom());
      end
      @(posedge clk);
      for (int i = 0; i < LANES; i++) begin
        if (asked[i]) begin
          int neuron = LANES * int'(rows[i]) + i;
          sweep_reads_checked++;
          if (lanes_learn_post_read_data[i] !== chw_trace_t'(post_word(neuron))) begin
            fail_check($sformatf("sweep read of neuron %0d gives %h, expected %h", neuron,
                                 lanes_learn_post_read_data[i], post_word(neuron)));
          end
        end
      end
      asked = learn_lanes_post_read_valid;
      rows  = learn_lanes_post_read_index;
    end
    learn_lanes_post_read_valid <= '0;
  endtask

  // Close pass with a random configuration, changed under the pass to show it was latched
  task automatic close_pass();
    chw_learn_config_t setting;
    int cycles = 0;
    int done_seen = 0;
    setting = chw_learn_config_t'($urandom());
    if (closes_run == 0) begin
      setting.decay_post = 8'd0;
      setting.bump = 8'd255;
    end else if (closes_run == 1) begin
      setting.decay_post = 8'd255;
      setting.bump = 8'd1;
    end else case ($urandom_range(0, 5))
      0: setting.decay_post = 8'd0;
      1: setting.decay_post = 8'd255;
      2: setting.decay_post = 8'd128;
      default: ;
    endcase
    if (closes_run > 1) case ($urandom_range(0, 4))
      0: setting.bump = 8'd255;
      1: setting.bump = 8'd0;
      2: setting.bump = 8'd128;
      default: ;
    endcase
    for (int n = 0; n < NEURONS; n++) begin
      int trace = model_post_start[n];
      for (int k = 0; k < epoch_len; k++) begin
        trace = trace_next(trace, int'(setting.decay_post), int'(setting.bump),
                           model_post_history[n][k]);
        if (trace == 255 && model_post_history[n][k]) close_saturated++;
      end
      model_post_start[n] = trace;
      model_post_history[n] = 0;
    end
    mgmt_learn_config <= setting;
    seq_lanes_epoch_len <= EPOCH_W'(epoch_len);
    learn_lanes_close_start <= 1'b1;
    @(posedge clk);
    learn_lanes_close_start <= 1'b0;
    mgmt_learn_config <= chw_learn_config_t'($urandom());
    seq_lanes_epoch_len <= EPOCH_W'($urandom());
    while (cycles < 1000) begin
      @(posedge clk);
      cycles++;
      if (lanes_learn_close_done) begin
        done_seen++;
        break;
      end
    end
    repeat (3) begin
      @(posedge clk);
      if (lanes_learn_close_done) done_seen++;
    end
    if (done_seen != 1) fail_check($sformatf("close pass done pulsed %0d times", done_seen));
    if (cycles > close_cycles_max) close_cycles_max = cycles;
    closes_run++;
    $display("INFO close pass of epoch %0d, decay %0d bump %0d: %0d cycles", epoch_len,
             setting.decay_post, setting.bump, cycles);
    check_post($sformatf("after the close pass of an epoch of %0d", epoch_len));
  endtask

  // Epoch bookkeeping after each update: history check, sweep reads, and the close pass at the
  // last position, then a new random epoch length (0 turns learning off)
  task automatic post_epoch_step(int step);
    post_after_update();
    check_post($sformatf("step %0d, epoch position %0d of %0d", step, epoch_pos, epoch_len));
    check_sweep_reads(200);
    if (epoch_len != 0) epoch_pos++;
    if (epoch_len == 0 || epoch_pos == epoch_len) begin
      if (epoch_len != 0) close_pass();
      epoch_pos = 0;
      epoch_len = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(1, EPOCH_MAX);
      if (closes_run == 1) epoch_len = EPOCH_MAX;
    end
    seq_lanes_epoch_pos <= EPOCH_POS_W'(epoch_pos);
    seq_lanes_learn_active <= (epoch_len != 0);
  endtask

  // Sequencer side
  logic seq_lane_start;
  logic [STEP_W-1:0] seq_lane_step;
  logic lanes_seq_done;
  logic [COUNT_W-1:0] lanes_seq_fired;
  logic [COUNT_W-1:0] lanes_seq_comp_errors;
  logic emit_seq_done;
  logic [COUNT_W-1:0] emit_seq_flits;

  // Accumulator side
  logic lanes_acc_read_valid;
  logic [LANE_NEURON_W-1:0] lanes_acc_read_index;
  logic [SLOT_W-1:0] lanes_acc_read_slot;
  logic acc_lanes_read_valid;
  logic [LANES-1:0][ACC_W-1:0] acc_lanes_read_value;

  // Between lanes and emitter
  logic lanes_emit_valid;
  logic [LANE_NEURON_W-1:0] lanes_emit_row;
  logic [LANES-1:0] lanes_emit_fired;
  logic lanes_emit_done;
  logic emit_lanes_payload_read_en;
  logic [LANE_NEURON_W-1:0] emit_lanes_payload_read_row;
  logic [LANES-1:0][PAYLOAD_W-1:0] lanes_emit_payload_row;
  logic emit_lanes_busy;

  // Network interface side
  logic core_ni_spike_valid;
  chw_out_spike_t core_ni_spike;
  logic ni_core_spike_ready;
  logic ni_core_mesh_in_reset;

  // Management ports, in the order of the port enum below
  typedef enum int {
    PORT_STATE,
    PORT_PROFILE,
    PORT_FIRED,
    PORT_PAYLOAD,
    PORT_AXON_OUT,
    PORT_POST
  } mgmt_port_e;

  logic [5:0] mgmt_valid;
  logic mgmt_write;
  logic [16:0] mgmt_addr;
  logic [MGMT_DATA_W-1:0] mgmt_wdata;
  logic [5:0] mgmt_ready;
  logic [5:0] mgmt_rvalid;
  logic [5:0][MGMT_DATA_W-1:0] mgmt_rdata;
  logic mgmt_lanes_init;
  logic lanes_mgmt_init_busy;

  // Learning side: epoch, sweep reads and close pass
  logic [EPOCH_POS_W-1:0] seq_lanes_epoch_pos;
  logic seq_lanes_learn_active;
  logic [EPOCH_W-1:0] seq_lanes_epoch_len;
  logic [LANES-1:0] learn_lanes_post_read_valid;
  logic [LANES-1:0][LANE_NEURON_W-1:0] learn_lanes_post_read_index;
  chw_trace_t [LANES-1:0] lanes_learn_post_read_data;
  logic learn_lanes_close_start;
  chw_learn_config_t mgmt_learn_config;
  logic lanes_learn_close_done;

  chw_neuron_lanes #(
      .LEARNING(LEARNING)
  ) u_lanes (
      .clk(clk),
      .rst_n(rst_n),
      .seq_lane_start(seq_lane_start),
      .seq_lane_step(seq_lane_step),
      .lanes_seq_done(lanes_seq_done),
      .lanes_seq_fired(lanes_seq_fired),
      .lanes_seq_comp_errors(lanes_seq_comp_errors),
      .lanes_acc_read_valid(lanes_acc_read_valid),
      .lanes_acc_read_index(lanes_acc_read_index),
      .lanes_acc_read_slot(lanes_acc_read_slot),
      .acc_lanes_read_value(acc_lanes_read_value),
      .lanes_emit_valid(lanes_emit_valid),
      .lanes_emit_row(lanes_emit_row),
      .lanes_emit_fired(lanes_emit_fired),
      .lanes_emit_done(lanes_emit_done),
      .emit_lanes_payload_read_en(emit_lanes_payload_read_en),
      .emit_lanes_payload_read_row(emit_lanes_payload_read_row),
      .lanes_emit_payload_row(lanes_emit_payload_row),
      .emit_lanes_busy(emit_lanes_busy),
      .mgmt_state_valid(mgmt_valid[PORT_STATE]),
      .mgmt_state_write(mgmt_write),
      .mgmt_state_addr(mgmt_addr[$clog2(WIN_STATE_WORDS)-1:0]),
      .mgmt_state_wdata(mgmt_wdata),
      .state_mgmt_ready(mgmt_ready[PORT_STATE]),
      .state_mgmt_rvalid(mgmt_rvalid[PORT_STATE]),
      .state_mgmt_rdata(mgmt_rdata[PORT_STATE]),
      .mgmt_profile_valid(mgmt_valid[PORT_PROFILE]),
      .mgmt_profile_write(mgmt_write),
      .mgmt_profile_addr(mgmt_addr[$clog2(WIN_PROFILE_WORDS)-1:0]),
      .mgmt_profile_wdata(mgmt_wdata),
      .profile_mgmt_ready(mgmt_ready[PORT_PROFILE]),
      .profile_mgmt_rvalid(mgmt_rvalid[PORT_PROFILE]),
      .profile_mgmt_rdata(mgmt_rdata[PORT_PROFILE]),
      .mgmt_fired_valid(mgmt_valid[PORT_FIRED]),
      .mgmt_fired_write(mgmt_write),
      .mgmt_fired_addr(mgmt_addr[$clog2(WIN_FIRED_WORDS)-1:0]),
      .mgmt_fired_wdata(mgmt_wdata),
      .fired_mgmt_ready(mgmt_ready[PORT_FIRED]),
      .fired_mgmt_rvalid(mgmt_rvalid[PORT_FIRED]),
      .fired_mgmt_rdata(mgmt_rdata[PORT_FIRED]),
      .mgmt_payload_valid(mgmt_valid[PORT_PAYLOAD]),
      .mgmt_payload_write(mgmt_write),
      .mgmt_payload_addr(mgmt_addr[$clog2(WIN_FIRED_PAYLOAD_WORDS)-1:0]),
      .mgmt_payload_wdata(mgmt_wdata),
      .payload_mgmt_ready(mgmt_ready[PORT_PAYLOAD]),
      .payload_mgmt_rvalid(mgmt_rvalid[PORT_PAYLOAD]),
      .payload_mgmt_rdata(mgmt_rdata[PORT_PAYLOAD]),
      .mgmt_lanes_init(mgmt_lanes_init),
      .lanes_mgmt_init_busy(lanes_mgmt_init_busy),
      .seq_lanes_epoch_pos(seq_lanes_epoch_pos),
      .seq_lanes_learn_active(seq_lanes_learn_active),
      .seq_lanes_epoch_len(seq_lanes_epoch_len),
      .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
      .learn_lanes_post_read_index(learn_lanes_post_read_index),
      .lanes_learn_post_read_data(lanes_learn_post_read_data),
      .learn_lanes_close_start(learn_lanes_close_start),
      .mgmt_learn_config(mgmt_learn_config),
      .lanes_learn_close_done(lanes_learn_close_done),
      .learn_lanes_reverse_start(1'b0),
      .lanes_learn_reverse_done(),
      .mgmt_post_valid(mgmt_valid[PORT_POST]),
      .mgmt_post_write(mgmt_write),
      .mgmt_post_addr(mgmt_addr[$clog2(WIN_POST_TRACE_WORDS)-1:0]),
      .mgmt_post_wdata(mgmt_wdata),
      .post_mgmt_ready(mgmt_ready[PORT_POST]),
      .post_mgmt_rvalid(mgmt_rvalid[PORT_POST]),
      .post_mgmt_rdata(mgmt_rdata[PORT_POST])
  );

  chw_spike_emitter u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .seq_lane_start(seq_lane_start),
      .seq_lane_step(seq_lane_step),
      .emit_seq_done(emit_seq_done),
      .emit_seq_flits(emit_seq_flits),
      .lanes_emit_valid(lanes_emit_valid),
      .lanes_emit_row(lanes_emit_row),
      .lanes_emit_fired(lanes_emit_fired),
      .lanes_emit_done(lanes_emit_done),
      .emit_lanes_payload_read_en(emit_lanes_payload_read_en),
      .emit_lanes_payload_read_row(emit_lanes_payload_read_row),
      .lanes_emit_payload_row(lanes_emit_payload_row),
      .emit_lanes_busy(emit_lanes_busy),
      .core_ni_spike_valid(core_ni_spike_valid),
      .core_ni_spike(core_ni_spike),
      .ni_core_spike_ready(ni_core_spike_ready),
      .ni_core_mesh_in_reset(ni_core_mesh_in_reset),
      .mgmt_axon_out_valid(mgmt_valid[PORT_AXON_OUT]),
      .mgmt_axon_out_write(mgmt_write),
      .mgmt_axon_out_addr(mgmt_addr[$clog2(WIN_AXON_OUT_WORDS)-1:0]),
      .mgmt_axon_out_wdata(mgmt_wdata),
      .axon_out_mgmt_ready(mgmt_ready[PORT_AXON_OUT]),
      .axon_out_mgmt_rvalid(mgmt_rvalid[PORT_AXON_OUT]),
      .axon_out_mgmt_rdata(mgmt_rdata[PORT_AXON_OUT])
  );

  // Bookkeeping
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;

  task automatic fail_check(string what);
    errors++;
    if (errors <= 30) $display("ERROR %s", what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Model state
  typedef struct {
    int current;
    int voltage;
    int refractory;
    int profile;
  } neuron_t;

  typedef struct {
    int decay_current;
    int decay_voltage;
    int bias;
    int threshold;
    int period;
    int reset_mode;
    int graded;
    int shift;
  } profile_m_t;

  neuron_t model_state[NEURONS];
  profile_m_t model_profile[PROFILES];
  int model_input[NEURONS][SLOTS];
  chw_target_t model_target[NEURONS][TARGETS];
  bit model_fired[NEURONS];
  int model_payload[NEURONS];

  // Coverage of the corner cases the test must reach
  int cover_refractory_expiry_high = 0;
  int cover_refractory_expiry_low = 0;
  int cover_voltage_high = 0;
  int cover_voltage_low = 0;
  int cover_reset_mode[4] = '{0, 0, 0, 0};
  int cover_graded = 0;
  int cover_binary = 0;
  int cover_graded_clip = 0;
  int cover_decay_zero = 0;
  int cover_decay_full = 0;
  bit cover_profile[PROFILES];

  function automatic int sat24(longint value);
    if (value > 64'sd8388607) return 8388607;
    if (value < -64'sd8388608) return -8388608;
    return int'(value);
  endfunction

  // Truncation toward zero written out on the magnitude
  function automatic int decay(int value, int constant);
    longint product = longint'(value) * longint'(4096 - constant);
    if (product < 0) return -int'((-product) >> 12);
    return int'(product >> 12);
  endfunction

  // One LIF update as the specification orders it
  function automatic void lif_update(int neuron, int slot);
    neuron_t s = model_state[neuron];
    profile_m_t p = model_profile[s.profile];
    int x = model_input[neuron][slot];
    bit refractory = (s.refractory != 0);
    int r_next = refractory ? s.refractory - 1 : 0;
    int u_next;
    int v_next;
    longint v_sum;
    longint u_sum;
    int over;
    int graded_value;

    cover_profile[s.profile] = 1'b1;
    if (p.decay_current == 0 || p.decay_voltage == 0) cover_decay_zero++;
    if (p.decay_current == 4095 || p.decay_voltage == 4095) cover_decay_full++;

    u_sum = longint'(decay(s.current, p.decay_current)) + longint'(x);
    u_next = sat24(u_sum);
    model_fired[neuron] = 1'b0;
    model_payload[neuron] = 0;

    if (refractory) begin
      v_next = s.voltage;
      if (s.refractory == 1 && u_sum > 8388607) cover_refractory_expiry_high++;
      if (s.refractory == 1 && u_sum < -8388608) cover_refractory_expiry_low++;
      s.refractory = r_next;
    end else begin
      v_sum  = longint'(decay(s.voltage, p.decay_voltage)) + longint'(u_next) + longint'(p.bias);
      v_next = sat24(v_sum);
      if (v_sum > 8388607) cover_voltage_high++;
      if (v_sum < -8388608) cover_voltage_low++;
      s.refractory = 0;
      if (v_next >= p.threshold) begin
        over = v_next - p.threshold;
        model_fired[neuron] = 1'b1;
        if (p.graded != 0) begin
          graded_value = over >> p.shift;
          if (graded_value > 255) begin
            graded_value = 255;
            cover_graded_clip++;
          end
          model_payload[neuron] = graded_value;
          cover_graded++;
        end else begin
          model_payload[neuron] = 256;
          cover_binary++;
        end
        cover_reset_mode[p.reset_mode]++;
        case (p.reset_mode)
          0, 3: v_next = 0;
          1: v_next = sat24(longint'(over));
          default: ;
        endcase
        s.refractory = p.period;
      end
    end
    s.current = u_next;
    s.voltage = v_next;
    model_state[neuron] = s;
  endfunction

  // Random values with the rails and zero well represented
  function automatic int pick24();
    case ($urandom_range(
        0, 9
    ))
      0: return 8388607;
      1: return -8388608;
      2: return 0;
      3, 4: return int'($urandom_range(0, 2000)) - 1000;
      5: return int'($urandom_range(0, 200000)) - 100000;
      default: return int'($urandom_range(0, 16777215)) - 8388608;
    endcase
  endfunction

  function automatic int pick16();
    case ($urandom_range(
        0, 7
    ))
      0: return 32767;
      1: return -32768;
      2: return 0;
      3, 4: return int'($urandom_range(0, 2000)) - 1000;
      default: return int'($urandom_range(0, 65535)) - 32768;
    endcase
  endfunction

  function automatic int pick_decay();
    case ($urandom_range(
        0, 5
    ))
      0: return 0;
      1: return 4095;
      2: return int'($urandom_range(0, 64));
      default: return int'($urandom_range(0, 4095));
    endcase
  endfunction

  function automatic void random_profile(int index);
    profile_m_t p;
    p.decay_current = (index == 0) ? 0 : ((index == 1) ? 4095 : pick_decay());
    p.decay_voltage = (index == 0) ? 0 : ((index == 1) ? 4095 : pick_decay());
    p.bias = ($urandom_range(0, 3) == 0) ? pick24() : int'($urandom_range(0, 4000)) - 2000;
    case ($urandom_range(
        0, 5
    ))
      0: p.threshold = 8388607;
      1: p.threshold = -8388608;
      2: p.threshold = int'($urandom_range(0, 20000)) - 5000;
      default: p.threshold = int'($urandom_range(0, 4000000));
    endcase
    p.period = ($urandom_range(0, 2) == 0) ? int'($urandom_range(0, 255)) :
        int'($urandom_range(0, 3));
    p.reset_mode = (index + $urandom_range(0, 1) * 4) % 4;
    p.graded = ((index / 4) % 2 == 0) ? 1 : 0;
    p.shift = ($urandom_range(0, 3) == 0) ? int'($urandom_range(0, 31)) :
        int'($urandom_range(0, 12));
    model_profile[index] = p;
  endfunction

  function automatic void random_neuron(int neuron);
    neuron_t s;
    s.current = pick24();
    s.voltage = pick24();
    case ($urandom_range(
        0, 5
    ))
      0: s.refractory = 1;
      1: s.refractory = int'($urandom_range(2, 255));
      default: s.refractory = 0;
    endcase
    s.profile = $urandom_range(0, PROFILES - 1);
    model_state[neuron] = s;
  endfunction

  // Refractory expiry while the current saturates, at both rails
  function automatic void corner_neuron(int neuron, bit high);
    neuron_t s;
    s.current = high ? 8388607 - int'($urandom_range(0, 3000)) :
        -8388608 + int'($urandom_range(0, 3000));
    s.voltage = pick24();
    s.refractory = 1;
    s.profile = 0;
    model_state[neuron] = s;
    for (int slot = 0; slot < SLOTS; slot++) model_input[neuron][slot] = high ? 32767 : -32768;
  endfunction

  function automatic chw_target_t random_target();
    chw_target_t t;
    t.axon = AXON_W'($urandom());
    t.dest = GROUP_W'($urandom());
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: begin
        t.unicast = 1'b0;
        t.dcount  = '0;
      end
      3, 4, 5: begin
        t.unicast = 1'b1;
        t.dcount  = DCOUNT_W'($urandom_range(1, 511));
      end
      default: begin
        t.unicast = 1'b0;
        t.dcount  = DCOUNT_W'($urandom_range(1, 511));
      end
    endcase
    return t;
  endfunction

  // Management, one access at a time
  int mgmt_wait_max = 0;

  task automatic mgmt_access(mgmt_port_e port, bit write, int addr, logic [63:0] wdata,
                             output logic [63:0] rdata);
    int waited = 0;
    mgmt_valid[port] <= 1'b1;
    mgmt_write <= write;
    mgmt_addr <= 17'(addr);
    mgmt_wdata <= wdata;
    @(posedge clk);
    while (!mgmt_ready[port]) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        fail_check($sformatf("management port %0d never ready", port));
        break;
      end
    end
    if (port == PORT_AXON_OUT && waited > mgmt_wait_max) mgmt_wait_max = waited;
    mgmt_valid[port] <= 1'b0;
    waited = 0;
    while (!mgmt_rvalid[port]) begin
      @(posedge clk);
      if (++waited > 100) begin
        fail_check("management access never answered");
        break;
      end
    end
    rdata = mgmt_rdata[port];
  endtask

  task automatic write_profile(int index);
    logic [63:0] rdata;
    chw_profile_lo_t lo;
    profile_m_t p = model_profile[index];
    lo.decay_current = DECAY_W'(p.decay_current);
    lo.decay_voltage = DECAY_W'(p.decay_voltage);
    lo.bias = STATE_W'(p.bias);
    lo.refractory_period = REFRACT_W'(p.period);
    lo.reset_mode = chw_reset_mode_e'(p.reset_mode);
    lo.graded = p.graded[0];
    lo.payload_shift = SHIFT_W'(p.shift);
    mgmt_access(PORT_PROFILE, 1'b1, 2 * index, lo, rdata);
    mgmt_access(PORT_PROFILE, 1'b1, 2 * index + 1, {40'h0, STATE_W'(p.threshold)}, rdata);
    mgmt_access(PORT_PROFILE, 1'b0, 2 * index, '0, rdata);
    if (rdata !== lo) fail_check($sformatf("profile %0d low word reads %h", index, rdata));
    mgmt_access(PORT_PROFILE, 1'b0, 2 * index + 1, '0, rdata);
    if (rdata !== {40'h0, STATE_W'(p.threshold)})
      fail_check($sformatf("profile %0d high word reads %h", index, rdata));
  endtask

  function automatic logic [63:0] state_word(int neuron);
    chw_neuron_state_t w;
    neuron_t s = model_state[neuron];
    w.spare = '0;
    w.pop = '0;
    w.push = 1'b0;
    w.profile = PROFILE_W'(s.profile);
    w.refractory = REFRACT_W'(s.refractory);
    w.voltage = STATE_W'(s.voltage);
    w.current = STATE_W'(s.current);
    return w;
  endfunction

  task automatic write_state(int neuron);
    logic [63:0] rdata;
    mgmt_access(PORT_STATE, 1'b1, neuron, state_word(neuron), rdata);
  endtask

  task automatic write_targets(int neuron);
    logic [63:0] rdata;
    mgmt_access(PORT_AXON_OUT, 1'b1, 2 * neuron, {model_target[neuron][1], model_target[neuron][0]},
                rdata);
    mgmt_access(PORT_AXON_OUT, 1'b1, 2 * neuron + 1, {
                model_target[neuron][3], model_target[neuron][2]}, rdata);
  endtask

  // Accumulator stand-in: values three cycles after the read, slot cleared behind
  logic acc_stage1_valid;
  logic acc_stage2_valid;
  logic [LANES-1:0][ACC_W-1:0] acc_stage1_value;
  logic [LANES-1:0][ACC_W-1:0] acc_stage2_value;
  int expected_slot;
  int acc_reads[LANE_NEURONS];

  always @(posedge clk) begin
    acc_stage1_valid <= lanes_acc_read_valid;
    acc_stage2_valid <= acc_stage1_valid;
    acc_lanes_read_valid <= acc_stage2_valid;
    acc_stage2_value <= acc_stage1_value;
    acc_lanes_read_value <= acc_stage2_value;
    if (rst_n && lanes_acc_read_valid) begin
      if (int'(lanes_acc_read_slot) != expected_slot) begin
        fail_check($sformatf(
                   "lane read of slot %0d, expected %0d", lanes_acc_read_slot, expected_slot));
      end
      acc_reads[lanes_acc_read_index]++;
      for (int i = 0; i < LANES; i++) begin
        acc_stage1_value[i] <= ACC_W'(model_input[LANES*lanes_acc_read_index+i][lanes_acc_read_slot]);
        model_input[LANES*lanes_acc_read_index+i][lanes_acc_read_slot] = 0;
      end
    end
  end

  // Network interface stand-in
  int ready_percent;
  int flit_expect[longint];
  int flits_accepted;
  bit drop_window;

  always @(posedge clk) begin
    ni_core_spike_ready <= ($urandom_range(1, 100) <= ready_percent) && !ni_core_mesh_in_reset;
    if (rst_n && core_ni_spike_valid && ni_core_spike_ready) begin
      automatic longint key = longint'(core_ni_spike);
      flits_accepted++;
      if (drop_window) fail_check("flit sent while the mesh side was in reset");
      if (!flit_expect.exists(key) || flit_expect[key] == 0) begin
        fail_check($sformatf("unexpected flit %h", core_ni_spike));
      end else begin
        flit_expect[key]--;
      end
    end
  end

  // Expected flits of one neuron
  function automatic void expect_flits(int neuron, int step);
    chw_out_spike_t flit;
    chw_target_t t;
    longint key;
    for (int k = 0; k < TARGETS; k++) begin
      t = model_target[neuron][k];
      if (t.dcount != 0) begin
        flit.dcount = t.unicast ? DCOUNT_W'(1) : t.dcount;
        flit.route.mcast = !t.unicast;
        flit.route.id = t.dest;
        flit.spike.parity = step[0];
        flit.spike.axon = t.axon;
        flit.spike.payload = PAYLOAD_W'(model_payload[neuron]);
        key = longint'(flit);
        if (flit_expect.exists(key)) flit_expect[key]++;
        else flit_expect[key] = 1;
      end
    end
  endfunction

  // One step: update with emission, then every result read back
  int update_cycles_max = 0;
  int expected_flit_count;
  int expected_fired;

  task automatic run_step(int step, bit mesh_reset, bit probe_axon_table);
    int start_cycle;
    int done_cycle = -1;
    int emit_cycle = -1;
    int neuron;
    int word;
    logic [63:0] rdata;
    logic [63:0] expected_word;

    expected_slot = step % SLOTS;
    foreach (acc_reads[j]) acc_reads[j] = 0;
    flit_expect.delete();
    flits_accepted = 0;
    expected_flit_count = 0;
    expected_fired = 0;
    for (int n = 0; n < NEURONS; n++) begin
      lif_update(n, expected_slot);
      if (model_fired[n]) begin
        expected_fired++;
        expect_flits(n, step);
        for (int k = 0; k < TARGETS; k++) begin
          if (model_target[n][k].dcount != 0) expected_flit_count++;
        end
      end
    end

    seq_lane_start <= 1'b1;
    seq_lane_step  <= STEP_W'(step);
    @(posedge clk);
    seq_lane_start <= 1'b0;
    start_cycle = int'(cycle);

    fork
      begin
        while (done_cycle < 0 || emit_cycle < 0) begin
          @(posedge clk);
          if (lanes_seq_done) begin
            if (done_cycle >= 0) fail_check("second lanes_seq_done");
            done_cycle = int'(cycle);
          end
          if (emit_seq_done) begin
            if (emit_cycle >= 0) fail_check("second emit_seq_done");
            if (done_cycle < 0) fail_check("emit_seq_done before lanes_seq_done");
            emit_cycle = int'(cycle);
          end
        end
      end
      begin
        if (mesh_reset) begin
          repeat ($urandom_range(140, 200)) @(posedge clk);
          ni_core_mesh_in_reset <= 1'b1;
          @(posedge clk);
          drop_window = 1'b1;
          repeat ($urandom_range(5, 40)) @(posedge clk);
          ni_core_mesh_in_reset <= 1'b0;
        end
      end
      begin
        if (probe_axon_table) begin
          repeat (20) @(posedge clk);
          for (int k = 0; k < 24; k++) begin
            neuron = $urandom_range(0, NEURONS - 1);
            word   = $urandom_range(0, 1);
            mgmt_access(PORT_AXON_OUT, 1'b0, 2 * neuron + word, '0, rdata);
            expected_word = {model_target[neuron][2*word+1], model_target[neuron][2*word]};
            if (rdata !== expected_word)
              fail_check($sformatf("axon table word %0d reads %h", 2 * neuron + word, rdata));
          end
        end else if (!mesh_reset) begin
          // Window reads made while the update runs wait for their ports. The first of the state
          // and profile reads waits for the update, so they take turns at going first.
          repeat (4) @(posedge clk);
          for (int read = 0; read < 2; read++) begin
            if ((read == 0) == (step % 2 == 0)) begin
              neuron = $urandom_range(0, NEURONS - 1);
              mgmt_access(PORT_STATE, 1'b0, neuron, '0, rdata);
              if (rdata !== state_word(neuron))
                fail_check($sformatf("state of %0d read in the update %h, expected %h", neuron,
                                     rdata, state_word(neuron)));
            end else begin
              neuron = $urandom_range(0, PROFILES - 1);
              mgmt_access(PORT_PROFILE, 1'b0, 2 * neuron + 1, '0, rdata);
              if (rdata !== {40'h0, STATE_W'(model_profile[neuron].threshold)})
                fail_check($sformatf("profile %0d read in the update %h", neuron, rdata));
            end
          end
          neuron = $urandom_range(0, NEURONS - 1);
          mgmt_access(PORT_PAYLOAD, 1'b0, neuron, '0, rdata);
          if (rdata !== 64'(model_payload[neuron]))
            fail_check($sformatf("payload of %0d read in the update %h, expected %0d", neuron,
                                 rdata, model_payload[neuron]));
        end
      end
    join

    if (done_cycle - start_cycle > update_cycles_max) update_cycles_max = done_cycle - start_cycle;
    foreach (acc_reads[j]) begin
      if (acc_reads[j] != 1)
        fail_check($sformatf("index %0d read %0d times from the accumulators", j, acc_reads[j]));
    end
    if (lanes_seq_comp_errors != '0)
      fail_check($sformatf("step %0d: %0d compartment errors among point neurons", step,
                           lanes_seq_comp_errors));
    if (int'(lanes_seq_fired) != expected_fired) begin
      fail_check(
          $sformatf(
          "step %0d: lanes_seq_fired %0d, expected %0d", step, lanes_seq_fired, expected_fired));
    end
    repeat (2) @(posedge clk);
    if (int'(emit_seq_flits) != flits_accepted) begin
      fail_check($sformatf(
                 "step %0d: emit_seq_flits %0d, accepted %0d", step, emit_seq_flits, flits_accepted
                 ));
    end
    if (!mesh_reset) begin
      if (flits_accepted != expected_flit_count) begin
        fail_check($sformatf(
                   "step %0d: %0d flits, expected %0d", step, flits_accepted, expected_flit_count));
      end
      foreach (flit_expect[key]) begin
        if (flit_expect[key] != 0)
          fail_check($sformatf("step %0d: flit %h missing %0d times", step, key, flit_expect[key]));
      end
    end
    drop_window = 1'b0;

    // States, fired bits and payloads
    for (int n = 0; n < NEURONS; n++) begin
      mgmt_access(PORT_STATE, 1'b0, n, '0, rdata);
      if (rdata !== state_word(n)) begin
        fail_check($sformatf(
                   "step %0d neuron %0d state %h, expected %h", step, n, rdata, state_word(n)));
        model_state[n].current = int'($signed(rdata[23:0]));
        model_state[n].voltage = int'($signed(rdata[47:24]));
        model_state[n].refractory = int'(rdata[55:48]);
      end
    end
    for (int w = 0; w < WIN_FIRED_WORDS; w++) begin
      for (int i = 0; i < 64; i++) expected_word[i] = model_fired[64*w+i];
      mgmt_access(PORT_FIRED, 1'b0, w, '0, rdata);
      if (rdata !== expected_word)
        fail_check($sformatf(
                   "step %0d fired word %0d %h, expected %h", step, w, rdata, expected_word));
    end
    for (int k = 0; k < 64; k++) begin
      neuron = (k < 32) ? $urandom_range(0, NEURONS - 1) : k * 16 % NEURONS;
      mgmt_access(PORT_PAYLOAD, 1'b0, neuron, '0, rdata);
      if (rdata !== 64'(model_payload[neuron])) begin
        fail_check(
            $sformatf(
            "step %0d payload of %0d %h, expected %0d", step, neuron, rdata, model_payload[neuron]
            ));
      end
    end
    $display(
        "INFO step %0d: %0d fired, %0d flits, update %0d cycles, emit done %0d cycles after start%s",
        step, expected_fired, flits_accepted, done_cycle - start_cycle, emit_cycle - start_cycle,
        mesh_reset ? " (mesh side reset)" : "");
  endtask

  // Core reset during update and emission: profiles and tables keep their contents, the fired
  // bits restart at zero, and the first access after reset is taken at once
  task automatic run_reset_step(int step);
    logic [63:0] rdata;
    logic [63:0] expected_word;
    int neuron;
    expected_slot = step % SLOTS;
    flit_expect.delete();
    for (int n = 0; n < NEURONS; n++) begin
      lif_update(n, expected_slot);
      if (model_fired[n]) expect_flits(n, step);
    end
    seq_lane_start <= 1'b1;
    seq_lane_step  <= STEP_W'(step);
    @(posedge clk);
    seq_lane_start <= 1'b0;
    repeat ($urandom_range(20, 250)) @(posedge clk);
    #0.4 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int p = 0; p < PROFILES; p++) begin
      mgmt_access(PORT_PROFILE, 1'b0, 2 * p + 1, '0, rdata);
      if (rdata !== {40'h0, STATE_W'(model_profile[p].threshold)}) begin
        fail_check($sformatf("profile %0d threshold reads %h after reset", p, rdata));
      end
    end
    for (int w = 0; w < WIN_FIRED_WORDS; w++) begin
      mgmt_access(PORT_FIRED, 1'b0, w, '0, rdata);
      if (rdata !== '0) fail_check($sformatf("fired word %0d %h after reset", w, rdata));
    end
    for (int k = 0; k < 16; k++) begin
      neuron = $urandom_range(0, NEURONS - 1);
      mgmt_access(PORT_AXON_OUT, 1'b0, 2 * neuron + 1, '0, rdata);
      expected_word = {model_target[neuron][3], model_target[neuron][2]};
      if (rdata !== expected_word)
        fail_check($sformatf("axon table word %0d reads %h after reset", 2 * neuron + 1, rdata));
    end
    if (lanes_seq_fired != '0 || emit_seq_flits != '0) fail_check("counts survive the reset");

    // States programmed again, profiles kept
    for (int n = 0; n < NEURONS; n++) begin
      random_neuron(n);
      write_state(n);
    end
    $display("INFO step %0d: core reset during update", step);
  endtask

  // Sequence
  initial begin
    logic [63:0] rdata;
    int steps;
    int min_wait;
    int one_target;
    if (!$value$plusargs("test=%s", test_name)) test_name = "neuron_lanes";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("steps=%d", steps)) steps = 12;
    if (!$value$plusargs("min_wait=%d", min_wait)) min_wait = 0;
    if (!$value$plusargs("one_target=%d", one_target)) one_target = 0;
    void'($urandom(seed));

    seq_lane_start = 1'b0;
    seq_lane_step = '0;
    ni_core_mesh_in_reset = 1'b0;
    ni_core_spike_ready = 1'b0;
    mgmt_valid = '0;
    mgmt_write = 1'b0;
    mgmt_addr = '0;
    mgmt_wdata = '0;
    mgmt_lanes_init = 1'b0;
    seq_lanes_epoch_pos = '0;
    seq_lanes_learn_active = 1'b0;
    seq_lanes_epoch_len = '0;
    learn_lanes_post_read_valid = '0;
    learn_lanes_post_read_index = '0;
    learn_lanes_close_start = 1'b0;
    mgmt_learn_config = '0;
    acc_lanes_read_valid = 1'b0;
    acc_lanes_read_value = '0;
    acc_stage1_valid = 1'b0;
    acc_stage1_value = '0;
    drop_window = 1'b0;
    flits_accepted = 0;
    foreach (cover_profile[p]) cover_profile[p] = 1'b0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    mgmt_lanes_init <= 1'b1;
    @(posedge clk);
    mgmt_lanes_init <= 1'b0;
    @(posedge clk);
    while (lanes_mgmt_init_busy) @(posedge clk);
    for (int w = 0; w < WIN_FIRED_WORDS; w++) begin
      mgmt_access(PORT_FIRED, 1'b0, w, '0, rdata);
      if (rdata !== '0) fail_check($sformatf("fired word %0d %h after init", w, rdata));
    end
    if (LEARNING) begin
      for (int n = 0; n < NEURONS; n++) begin
        model_post_start[n] = 0;
        model_post_history[n] = 0;
      end
      check_post("after the first init");
      write_post_random();
      check_post("after management writes");
      epoch_len = 3;
      epoch_pos = 0;
      seq_lanes_learn_active <= 1'b1;
    end

    for (int p = 0; p < PROFILES; p++) begin
      random_profile(p);
      write_profile(p);
    end
    for (int n = 0; n < NEURONS; n++) begin
      random_neuron(n);
      write_state(n);
      for (int k = 0; k < TARGETS; k++) model_target[n][k] = random_target();
      write_targets(n);
      for (int s = 0; s < SLOTS; s++) model_input[n][s] = pick16();
      if (n % 64 == 5 || n % 64 == 6) begin
        corner_neuron(n, n % 64 == 5);
        write_state(n);
      end
      if (one_target) begin
        for (int k = 0; k < TARGETS; k++) begin
          if (k != n % TARGETS) model_target[n][k].dcount = '0;
          else if (model_target[n][k].dcount == '0) model_target[n][k].dcount = DCOUNT_W'(1);
        end
        write_targets(n);
      end
    end

    for (int step = 1; step <= steps; step++) begin
      run_step(step, step == steps - 1, step % 3 == 1);
      if (LEARNING) post_epoch_step(step);

      // Fresh inputs, and fresh profiles and states every few steps
      for (int n = 0; n < NEURONS; n++) model_input[n][step%SLOTS] = pick16();
      if (step % 2 == 0) begin
        for (int p = 0; p < PROFILES; p++) begin
          if ($urandom_range(0, 1) == 0) begin
            random_profile(p);
            write_profile(p);
          end
        end
      end
      if (step % 3 == 0) begin
        for (int n = 0; n < NEURONS; n++) begin
          if (n % 64 == 5 || n % 64 == 6) begin
            corner_neuron(n, n % 64 == 5);
            write_state(n);
          end else if ($urandom_range(0, 3) == 0) begin
            random_neuron(n);
            write_state(n);
          end
        end
      end
      if (step % 4 == 0) begin
        for (int n = 0; n < NEURONS; n += $urandom_range(1, 8)) begin
          for (int k = 0; k < TARGETS; k++) begin
            model_target[n][k] = random_target();
            if (one_target && k != n % TARGETS) model_target[n][k].dcount = '0;
          end
          write_targets(n);
        end
      end
    end

    // Reset in mid-step, then a clean step. The update cut short leaves some history bits set,
    // so the post words are written again, and the epoch restarts as the sequencer would.
    run_reset_step(steps + 1);
    if (LEARNING) begin
      write_post_random();
      epoch_len = 2;
      epoch_pos = 0;
      seq_lanes_epoch_pos <= '0;
      seq_lanes_learn_active <= 1'b1;
    end
    run_step(steps + 2, 1'b0, 1'b1);
    if (LEARNING) post_epoch_step(steps + 2);

    // Init after traffic clears the fired bits and payloads
    mgmt_lanes_init <= 1'b1;
    @(posedge clk);
    mgmt_lanes_init <= 1'b0;
    @(posedge clk);
    while (lanes_mgmt_init_busy) @(posedge clk);
    for (int w = 0; w < WIN_FIRED_WORDS; w++) begin
      mgmt_access(PORT_FIRED, 1'b0, w, '0, rdata);
      if (rdata !== '0) fail_check($sformatf("fired word %0d %h after init", w, rdata));
    end
    for (int n = 0; n < NEURONS; n += 7) begin
      mgmt_access(PORT_PAYLOAD, 1'b0, n, '0, rdata);
      if (rdata !== '0) fail_check($sformatf("payload of %0d %h after init", n, rdata));
    end
    if (LEARNING) begin
      for (int n = 0; n < NEURONS; n++) begin
        model_post_start[n] = 0;
        model_post_history[n] = 0;
      end
      check_post("after init");
    end

    // Payload and fired words written by management read back
    for (int k = 0; k < 16; k++) begin
      automatic int n = $urandom_range(0, NEURONS - 1);
      automatic logic [63:0] value = 64'($urandom_range(0, 511));
      mgmt_access(PORT_PAYLOAD, 1'b1, n, value, rdata);
      mgmt_access(PORT_PAYLOAD, 1'b0, n, '0, rdata);
      if (rdata !== value)
        fail_check($sformatf("payload of %0d reads %h after writing %h", n, rdata, value));
      mgmt_access(PORT_FIRED, 1'b1, k, {$urandom(), $urandom()}, rdata);
    end

    if (update_cycles_max > UPDATE_TARGET) begin
      $display("FIGURE neuron_update_cycles%s %0d cycles target <= %0d MISS",
               LEARNING ? "_learning" : "", update_cycles_max, UPDATE_TARGET);
    end else begin
      $display("FIGURE neuron_update_cycles%s %0d cycles target <= %0d",
               LEARNING ? "_learning" : "", update_cycles_max, UPDATE_TARGET);
    end
    if (LEARNING) begin
      $display(
          "INFO post traces: %0d words checked, %0d history bits set, %0d sweep reads, %0d close passes (longest %0d cycles, %0d saturating bumps)",
          post_words_checked, post_bits_set, sweep_reads_checked, closes_run, close_cycles_max,
          close_saturated);
      if (post_bits_set == 0) fail_check("no history bit was set");
      if (closes_run < 2) fail_check("fewer than two close passes");
      if (close_saturated == 0) fail_check("no close pass saturated a trace");
    end
    $display("INFO %s: axon table access waited at most %0d cycles", test_name, mgmt_wait_max);
    $display(
        "INFO cover: expiry at rails %0d/%0d, voltage rails %0d/%0d, resets %0d/%0d/%0d/%0d, graded %0d (clipped %0d), binary %0d, decay 0 %0d, decay 4095 %0d",
        cover_refractory_expiry_high, cover_refractory_expiry_low, cover_voltage_high,
        cover_voltage_low, cover_reset_mode[0], cover_reset_mode[1], cover_reset_mode[2],
        cover_reset_mode[3], cover_graded, cover_graded_clip, cover_binary, cover_decay_zero,
        cover_decay_full);

    if (mgmt_wait_max < min_wait)
      fail_check($sformatf(
                 "axon table access waited only %0d cycles, %0d wanted", mgmt_wait_max, min_wait));
    if (mgmt_wait_max >= MGMT_WAIT_LIMIT)
      fail_check($sformatf("axon table access waited %0d cycles", mgmt_wait_max));
    if (cover_refractory_expiry_high == 0 || cover_refractory_expiry_low == 0)
      fail_check("refractory expiry at a rail not reached");
    if (cover_voltage_high == 0 || cover_voltage_low == 0) fail_check("voltage rail not reached");
    foreach (cover_reset_mode[m])
    if (cover_reset_mode[m] == 0) fail_check($sformatf("reset mode %0d never fired", m));
    if (cover_graded == 0 || cover_binary == 0 || cover_graded_clip == 0)
      fail_check("graded or binary payload not reached");
    if (cover_decay_zero == 0 || cover_decay_full == 0) fail_check("decay 0 or 4095 not used");
    foreach (cover_profile[p])
    if (!cover_profile[p]) fail_check($sformatf("profile %0d never used", p));

    if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1, "mismatches");
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
