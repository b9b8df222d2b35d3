`timescale 1ns / 1ps

// Accumulator testbench: a synapse event stream against a plain array model with sat16 adds

module tb_dendrite_acc;
  import chw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ACC_ADDR_W = $clog2(WIN_ACC_WORDS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // DUT
  logic [UNPACK_WIDTH-1:0] syn_acc_valid;
  chw_syn_event_t [UNPACK_WIDTH-1:0] syn_acc_event;
  logic [2:0] acc_syn_taken;
  logic seq_syn_start;
  logic syn_seq_done;
  logic acc_seq_idle;
  logic lanes_acc_read_valid;
  logic [LANE_NEURON_W-1:0] lanes_acc_read_index;
  logic [SLOT_W-1:0] lanes_acc_read_slot;
  logic acc_lanes_read_valid;
  logic [LANES-1:0][ACC_W-1:0] acc_lanes_read_value;
  logic mgmt_acc_valid;
  logic mgmt_acc_write;
  logic [ACC_ADDR_W-1:0] mgmt_acc_addr;
  logic [MGMT_DATA_W-1:0] mgmt_acc_wdata;
  logic acc_mgmt_ready;
  logic acc_mgmt_rvalid;
  logic [MGMT_DATA_W-1:0] acc_mgmt_rdata;
  logic mgmt_acc_init;
  logic acc_mgmt_init_busy;

  chw_dendrite_acc dut (
      .clk(clk),
      .rst_n(rst_n),
      .syn_acc_valid(syn_acc_valid),
      .syn_acc_event(syn_acc_event),
      .acc_syn_taken(acc_syn_taken),
      .seq_syn_start(seq_syn_start),
      .syn_seq_done(syn_seq_done),
      .acc_seq_idle(acc_seq_idle),
      .lanes_acc_read_valid(lanes_acc_read_valid),
      .lanes_acc_read_index(lanes_acc_read_index),
      .lanes_acc_read_slot(lanes_acc_read_slot),
      .acc_lanes_read_valid(acc_lanes_read_valid),
      .acc_lanes_read_value(acc_lanes_read_value),
      .mgmt_acc_valid(mgmt_acc_valid),
      .mgmt_acc_write(mgmt_acc_write),
      .mgmt_acc_addr(mgmt_acc_addr),
      .mgmt_acc_wdata(mgmt_acc_wdata),
      .acc_mgmt_ready(acc_mgmt_ready),
      .acc_mgmt_rvalid(acc_mgmt_rvalid),
      .acc_mgmt_rdata(acc_mgmt_rdata),
      .mgmt_acc_init(mgmt_acc_init),
      .acc_mgmt_init_busy(acc_mgmt_init_busy)
  );

  // Reference model
  int model[NEURONS][SLOTS];

  function automatic int sat16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  // Bookkeeping
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint cycle = 0;
  longint events_taken = 0;
  longint stall_cycles = 0;
  longint saturated_high = 0;
  longint saturated_low = 0;

  task automatic fail_check(string what);
    errors++;
    if (errors <= 20) $display("ERROR %s", what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  // Event stream
  chw_syn_event_t stream[$];

  typedef enum int {
    MIX_RANDOM,
    MIX_SAME_WORD,
    MIX_ONE_BANK,
    MIX_NEAR_WORDS,
    MIX_SATURATE
  } mix_e;

  function automatic int random_value(int big);
    int choice = $urandom_range(0, 9);
    if (big != 0 && choice < 3) return (choice == 0) ? 32767 : ((choice == 1) ? -32768 : -32767);
    if (choice < 6) return int'($urandom_range(0, 65535)) - 32768;
    return int'($urandom_range(0, 400)) - 200;
  endfunction

  function automatic int bank_of(int neuron);
    return (neuron + neuron / LANES) % LANES;
  endfunction

  task automatic build_stream(mix_e mix, int count);
    chw_syn_event_t event_entry;
    int neuron;
    int base_neuron = $urandom_range(0, NEURONS - 1);
    int quad = $urandom_range(0, 3);
    int bank = $urandom_range(0, LANES - 1);
    for (int k = 0; k < count; k++) begin
      case (mix)
        MIX_SAME_WORD: begin
          neuron = base_neuron;
          event_entry.slot = SLOT_W'(4 * quad + $urandom_range(0, 3));
        end
        MIX_ONE_BANK: begin
          int row = $urandom_range(0, LANE_NEURONS - 1);
          neuron = LANES * row + (bank + LANES - row % LANES) % LANES;
          event_entry.slot = SLOT_W'($urandom_range(0, SLOTS - 1));
        end
        MIX_NEAR_WORDS: begin
          neuron = (base_neuron + LANES * $urandom_range(0, 1) + $urandom_range(0, 1)) % NEURONS;
          event_entry.slot = SLOT_W'(4 * $urandom_range(0, 1) + $urandom_range(0, 3));
        end
        MIX_SATURATE: begin
          neuron = (base_neuron + $urandom_range(0, 3)) % NEURONS;
          event_entry.slot = SLOT_W'(4 * quad + $urandom_range(0, 1));
        end
        default: begin
          neuron = $urandom_range(0, NEURONS - 1);
          event_entry.slot = SLOT_W'($urandom_range(0, SLOTS - 1));
        end
      endcase
      event_entry.neuron = NEURON_W'(neuron);
      if (mix == MIX_SATURATE) begin
        // long runs of one sign drive the slots into both rails
        event_entry.value = ((k / 16) % 2 == 0) ? ACC_W'(30000 + $urandom_range(0, 2767)) :
            ACC_W'(-30000 - int'($urandom_range(0, 2768)));
      end else begin
        event_entry.value = ACC_W'(random_value(mix == MIX_RANDOM ? 0 : 1));
      end
      stream.push_back(event_entry);
    end
  endtask

  // One integrate phase: present up to four entries, apply the taken prefix to the model
  task automatic run_integrate(int stall_percent);
    int presented = 0;
    int taken;
    int wanted;
    int bank_count[LANES];
    int sum;
    chw_syn_event_t event_entry;

    seq_syn_start <= 1'b1;
    @(posedge clk);
    seq_syn_start <= 1'b0;
    repeat ($urandom_range(0, 3)) @(posedge clk);

    while (stream.size() != 0 || presented != 0) begin
      wanted = (stream.size() < 4) ? stream.size() : 4;
      if (presented == 0 && $urandom_range(1, 100) <= stall_percent) begin
        wanted = 0;
      end else if (wanted > presented && $urandom_range(1, 100) <= stall_percent) begin
        wanted = $urandom_range(presented == 0 ? 1 : presented, wanted);
      end
      for (int j = 0; j < UNPACK_WIDTH; j++) begin
        syn_acc_valid[j] <= (j < wanted);
        syn_acc_event[j] <= (j < wanted) ? stream[j] : '0;
      end
      presented = wanted;
      @(posedge clk);
      taken = int'(acc_syn_taken);
      if (taken > presented) begin
        fail_check($sformatf("taken %0d of %0d presented", taken, presented));
        taken = presented;
      end
      foreach (bank_count[b]) bank_count[b] = 0;
      for (int j = 0; j < taken; j++) begin
        bank_count[bank_of(stream[j].neuron)]++;
      end
      foreach (bank_count[b]) begin
        if (bank_count[b] > 2)
          fail_check($sformatf("%0d entries to bank %0d in a cycle", bank_count[b], b));
      end
      if (presented != 0 && taken < presented) stall_cycles++;
      for (int j = 0; j < taken; j++) begin
        event_entry = stream.pop_front();
        sum = model[event_entry.neuron][event_entry.slot] + int'(event_entry.value);
        if (sum > 32767) saturated_high++;
        if (sum < -32768) saturated_low++;
        model[event_entry.neuron][event_entry.slot] = sat16(sum);
      end
      events_taken += taken;
      presented -= taken;
    end
    syn_acc_valid <= '0;
    syn_seq_done  <= 1'b1;
    @(posedge clk);
    syn_seq_done <= 1'b0;
    while (!acc_seq_idle) @(posedge clk);
  endtask

  // Read-and-clear of one slot through the lane port
  int lane_expect[$];

  always @(posedge clk) begin
    if (rst_n && acc_lanes_read_valid) begin
      for (int i = 0; i < LANES; i++) begin
        if (lane_expect.size() == 0) begin
          fail_check("lane value with nothing expected");
        end else begin
          automatic int expected = lane_expect.pop_front();
          if (int'($signed(acc_lanes_read_value[i])) != expected) begin
            fail_check(
                $sformatf(
                "lane %0d value %0d, expected %0d", i, $signed(acc_lanes_read_value[i]), expected));
          end
        end
      end
    end
  end

  task automatic run_update(int slot);
    for (int j = 0; j < LANE_NEURONS; j++) begin
      lanes_acc_read_valid <= 1'b1;
      lanes_acc_read_index <= LANE_NEURON_W'(j);
      lanes_acc_read_slot  <= SLOT_W'(slot);
      for (int i = 0; i < LANES; i++) begin
        lane_expect.push_back(model[LANES*j+i][slot]);
        model[LANES*j+i][slot] = 0;
      end
      @(posedge clk);
    end
    lanes_acc_read_valid <= 1'b0;
    repeat (4) @(posedge clk);
    if (lane_expect.size() != 0)
      fail_check($sformatf("%0d lane values never returned", lane_expect.size()));
    lane_expect.delete();
  endtask

  // Management access, one at a time
  task automatic mgmt_access(bit write, int word, logic [63:0] wdata, output logic [63:0] rdata);
    int waited = 0;
    mgmt_acc_valid <= 1'b1;
    mgmt_acc_write <= write;
    mgmt_acc_addr  <= ACC_ADDR_W'(word);
    mgmt_acc_wdata <= wdata;
    @(posedge clk);
    while (!acc_mgmt_ready) begin
      @(posedge clk);
      if (++waited > 2000) begin
        fail_check("management access never accepted");
        break;
      end
    end
    mgmt_acc_valid <= 1'b0;
    waited = 0;
    while (!acc_mgmt_rvalid) begin
      @(posedge clk);
      if (++waited > 100) begin
        fail_check("management access never answered");
        break;
      end
    end
    rdata = acc_mgmt_rdata;
    @(posedge clk);
    if (acc_mgmt_rvalid) fail_check("second response to one access");
  endtask

  function automatic logic [63:0] model_word(int word);
    int neuron = word / 4;
    int quad = word % 4;
    logic [63:0] value;
    for (int j = 0; j < 4; j++) value[16*j+:16] = 16'(model[neuron][4*quad+j]);
    return value;
  endfunction

  task automatic check_words(int count);
    logic [63:0] rdata;
    int word;
    for (int k = 0; k < count; k++) begin
      word = (count >= WIN_ACC_WORDS) ? k : $urandom_range(0, WIN_ACC_WORDS - 1);
      mgmt_access(1'b0, word, '0, rdata);
      if (rdata !== model_word(word)) begin
        fail_check($sformatf("word %0d reads %h, expected %h", word, rdata, model_word(word)));
      end
    end
  endtask

  task automatic write_words(int count);
    logic [63:0] rdata;
    logic [63:0] wdata;
    int word;
    for (int k = 0; k < count; k++) begin
      word  = $urandom_range(0, WIN_ACC_WORDS - 1);
      wdata = {$urandom(), $urandom()};
      mgmt_access(1'b1, word, wdata, rdata);
      for (int j = 0; j < 4; j++) begin
        model[word/4][4*(word%4)+j] = int'($signed(wdata[16*j+:16]));
      end
    end
  endtask

  // Init clears everything
  task automatic run_init();
    mgmt_acc_init <= 1'b1;
    @(posedge clk);
    mgmt_acc_init <= 1'b0;
    @(posedge clk);
    while (acc_mgmt_init_busy) @(posedge clk);
    foreach (model[n, s]) model[n][s] = 0;
  endtask

  // Core reset in mid-integrate, then a write and a read in the first cycles after it
  task automatic run_reset();
    logic [63:0] rdata;
    logic [63:0] wdata = {$urandom(), $urandom()};
    int word = $urandom_range(0, WIN_ACC_WORDS - 1);
    build_stream(MIX_RANDOM, 2000);
    fork
      begin
        run_integrate_until_reset();
      end
      begin
        repeat ($urandom_range(30, 300)) @(posedge clk);
        #0.4 rst_n = 1'b0;
      end
    join
    syn_acc_valid <= '0;
    seq_syn_start <= 1'b0;
    syn_seq_done  <= 1'b0;
    stream.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    if (!acc_seq_idle) fail_check("accumulators not idle after reset");
    mgmt_access(1'b1, word, wdata, rdata);
    mgmt_access(1'b0, word, '0, rdata);
    if (rdata !== wdata)
      fail_check($sformatf("word %0d reads %h after reset, written %h", word, rdata, wdata));
    run_init();
    check_words(WIN_ACC_WORDS);
  endtask

  // The integrate loop of run_integrate, left when the reset arrives
  task automatic run_integrate_until_reset();
    int presented = 0;
    seq_syn_start <= 1'b1;
    @(posedge clk);
    seq_syn_start <= 1'b0;
    while (rst_n && stream.size() != 0) begin
      for (int j = 0; j < UNPACK_WIDTH; j++) begin
        syn_acc_valid[j] <= (j < stream.size());
        syn_acc_event[j] <= (j < stream.size()) ? stream[j] : '0;
      end
      @(posedge clk);
      if (!rst_n) break;
      for (int j = 0; j < int'(acc_syn_taken); j++) void'(stream.pop_front());
    end
  endtask

  // Sequence
  initial begin
    int stall_percent;
    int phases;
    if (!$value$plusargs("test=%s", test_name)) test_name = "dendrite_acc";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 30;
    if (!$value$plusargs("phases=%d", phases)) phases = 24;
    void'($urandom(seed));

    syn_acc_valid = '0;
    syn_acc_event = '0;
    seq_syn_start = 1'b0;
    syn_seq_done = 1'b0;
    lanes_acc_read_valid = 1'b0;
    lanes_acc_read_index = '0;
    lanes_acc_read_slot = '0;
    mgmt_acc_valid = 1'b0;
    mgmt_acc_write = 1'b0;
    mgmt_acc_addr = '0;
    mgmt_acc_wdata = '0;
    mgmt_acc_init = 1'b0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // The RAM starts unknown, so init first
    run_init();
    check_words(WIN_ACC_WORDS);

    for (int phase = 0; phase < phases; phase++) begin
      build_stream(mix_e'(phase % 5), $urandom_range(200, 1500));
      run_integrate(stall_percent);
      if (phase % 3 == 2) write_words(16);
      check_words(64);
      if (phase % 4 == 3) run_update($urandom_range(0, SLOTS - 1));
    end

    // Every slot read and cleared, then the whole window checked
    for (int slot = 0; slot < SLOTS; slot++) begin
      build_stream(MIX_RANDOM, 300);
      run_integrate(stall_percent);
      run_update(slot);
    end
    check_words(WIN_ACC_WORDS);

    // Reset in mid-traffic, then normal traffic again
    run_reset();
    build_stream(MIX_NEAR_WORDS, 800);
    run_integrate(stall_percent);
    check_words(WIN_ACC_WORDS);

    // Init after traffic
    build_stream(MIX_ONE_BANK, 400);
    run_integrate(0);
    run_init();
    check_words(WIN_ACC_WORDS);

    $display("INFO %s: %0d events, %0d stall cycles, %0d saturated high, %0d saturated low",
             test_name, events_taken, stall_cycles, saturated_high, saturated_low);
    if (saturated_high == 0 || saturated_low == 0)
      fail_check("saturation at a rail was never reached");
    if (stall_cycles == 0) fail_check("no conflict stall was exercised");
    if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1, "mismatches");
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
