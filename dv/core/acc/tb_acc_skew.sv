`timescale 1ns / 1ps

// Accumulator testbench for the skewed bank map, checked against a plain sat16 array

module tb_acc_skew;
  import chw_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam int unsigned ACC_ADDR_W = $clog2(WIN_ACC_WORDS);
  localparam real LANE_RUN_RATE = 3.2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  logic [UNPACK_WIDTH-1:0] syn_acc_valid;
  chw_syn_event_t [UNPACK_WIDTH-1:0] syn_acc_event;
  logic [UNPACK_TAKEN_W-1:0] acc_syn_taken;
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

  // Reference array
  int model[NEURONS][SLOTS];

  function automatic int sat16(int value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return value;
  endfunction

  function automatic int bank_of(int neuron);
    return (neuron + neuron / LANES) % LANES;
  endfunction

  // Neuron in row j that sits in bank b
  function automatic int neuron_in_bank(int bank, int row);
    return LANES * row + (bank - row % LANES + LANES) % LANES;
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
  int first_cycle_checks = 0;
  int lane_values_checked = 0;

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

  // Cover points: the shape of each presented group of four and how much of it was taken
  int cover_banks_hit;
  int cover_same_word;
  int cover_taken;

  covergroup cg_acc_offer;
    banks: coverpoint cover_banks_hit {bins count[] = {[1 : 4]};}
    same_word: coverpoint cover_same_word {bins none = {0}; bins some = {[1 : 3]};}
    taken: coverpoint cover_taken {bins count[] = {[1 : 4]};}
  endgroup

  cg_acc_offer cover_acc_offer = new;

  // Event stream
  chw_syn_event_t stream[$];

  typedef enum int {
    MIX_LANE_RUN,
    MIX_ONE_SKEWED_BANK,
    MIX_SAME_WORD,
    MIX_TWO_WORDS_ONE_BANK,
    MIX_ONE_LANE,
    MIX_RANDOM,
    MIXES
  } mix_e;

  function automatic int random_value(bit big);
    int choice = $urandom_range(0, 9);
    if (big && choice < 4)
      return (choice < 2) ? 32767 - int'($urandom_range(
          0, 3
      )) : -32768 + int'($urandom_range(
          0, 3
      ));
    if (choice < 6) return int'($urandom_range(0, 65535)) - 32768;
    return int'($urandom_range(0, 400)) - 200;
  endfunction

  task automatic build_stream(mix_e mix, int count);
    chw_syn_event_t entry;
    int lane = $urandom_range(0, LANES - 1);
    int row = $urandom_range(0, LANE_NEURONS - 1);
    int bank = $urandom_range(0, LANES - 1);
    int base = $urandom_range(0, NEURONS - 1);
    int other = neuron_in_bank(
        bank_of(base), ($urandom_range(1, LANE_NEURONS - 1) + base / LANES) % LANE_NEURONS
    );
    int run_left = 0;
    int neuron;
    for (int k = 0; k < count; k++) begin
      entry.slot = SLOT_W'($urandom_range(0, SLOTS - 1));
      case (mix)
        // Consecutive compartments of one lane, as a list aimed at a tree
        MIX_LANE_RUN: begin
          if (run_left == 0) begin
            lane = $urandom_range(0, LANES - 1);
            row = $urandom_range(0, LANE_NEURONS - 1);
            run_left = $urandom_range(5, 20);
          end
          neuron = LANES * row + lane;
          row = (row + 1) % LANE_NEURONS;
          run_left--;
        end
        MIX_ONE_SKEWED_BANK: neuron = neuron_in_bank(bank, $urandom_range(0, LANE_NEURONS - 1));
        MIX_SAME_WORD: begin
          neuron = base;
          entry.slot = SLOT_W'(4 * (base % 4) + $urandom_range(0, 1));
        end
        MIX_TWO_WORDS_ONE_BANK: begin
          neuron = ($urandom_range(0, 1) == 0) ? base : other;
          entry.slot = SLOT_W'($urandom_range(0, 3));
        end
        MIX_ONE_LANE: neuron = LANES * $urandom_range(0, LANE_NEURONS - 1) + lane;
        default: neuron = $urandom_range(0, NEURONS - 1);
      endcase
      entry.neuron = NEURON_W'(neuron);
      entry.value  = ACC_W'(random_value(mix == MIX_SAME_WORD || mix == MIX_TWO_WORDS_ONE_BANK));
      stream.push_back(entry);
    end
  endtask

  // Events of a group of four that one bank may take, at most two to a bank
  function automatic int prefix_two_a_bank(int offered);
    int per_bank[LANES];
    foreach (per_bank[b]) per_bank[b] = 0;
    for (int j = 0; j < offered; j++) begin
      int bank = bank_of(int'(stream[j].neuron));
      if (per_bank[bank] == 2) return j;
      per_bank[bank]++;
    end
    return offered;
  endfunction

  // One integrate phase. The first group after idle meets empty FIFOs, so exactly the prefix
  // with at most two events a bank must be taken.
  task automatic run_integrate(int stall_percent, output int cycles, output int taken_total);
    int presented = 0;
    int taken;
    int wanted;
    int sum;
    bit first = 1'b1;
    chw_syn_event_t entry;
    int per_bank[LANES];
    cycles = 0;
    taken_total = 0;

    seq_syn_start <= 1'b1;
    @(posedge clk);
    seq_syn_start <= 1'b0;

    while (stream.size() != 0 || presented != 0) begin
      wanted = (stream.size() < UNPACK_WIDTH) ? stream.size() : UNPACK_WIDTH;
      if (!first && presented == 0 && $urandom_range(1, 100) <= stall_percent) wanted = 0;
      for (int j = 0; j < UNPACK_WIDTH; j++) begin
        syn_acc_valid[j] <= (j < wanted);
        syn_acc_event[j] <= (j < wanted) ? stream[j] : '0;
      end
      presented = wanted;
      @(posedge clk);
      cycles++;
      taken = int'(acc_syn_taken);
      if (taken > presented) begin
        fail_check($sformatf("taken %0d of %0d presented", taken, presented));
        taken = presented;
      end
      if (first && presented != 0) begin
        first_cycle_checks++;
        if (taken != prefix_two_a_bank(presented))
          fail_check(
              $sformatf(
              "first group after idle: %0d taken, %0d expected", taken, prefix_two_a_bank(presented)
              ));
        first = 1'b0;
      end
      foreach (per_bank[b]) per_bank[b] = 0;
      for (int j = 0; j < taken; j++) per_bank[bank_of(int'(stream[j].neuron))]++;
      foreach (per_bank[b]) begin
        if (per_bank[b] > 2)
          fail_check($sformatf("%0d events taken into bank %0d", per_bank[b], b));
      end
      if (presented != 0) begin
        cover_banks_hit = 0;
        foreach (per_bank[b]) per_bank[b] = 0;
        for (int j = 0; j < presented; j++) per_bank[bank_of(int'(stream[j].neuron))]++;
        foreach (per_bank[b]) cover_banks_hit += (per_bank[b] != 0) ? 1 : 0;
        cover_same_word = 0;
        for (int j = 1; j < presented; j++) begin
          if (stream[j].neuron == stream[j-1].neuron &&
              stream[j].slot[3:2] == stream[j-1].slot[3:2])
            cover_same_word++;
        end
        cover_taken = taken;
        cover_acc_offer.sample();
      end
      if (presented != 0 && taken < presented) stall_cycles++;
      for (int j = 0; j < taken; j++) begin
        entry = stream.pop_front();
        sum   = model[entry.neuron][entry.slot] + int'(entry.value);
        if (sum > 32767) saturated_high++;
        if (sum < -32768) saturated_low++;
        model[entry.neuron][entry.slot] = sat16(sum);
      end
      taken_total += taken;
      events_taken += taken;
      presented -= taken;
    end
    syn_acc_valid <= '0;
    syn_seq_done  <= 1'b1;
    @(posedge clk);
    syn_seq_done <= 1'b0;
    while (!acc_seq_idle) @(posedge clk);
  endtask

  // Lane reads: in cycle j lane i must get neuron 8j + i, three cycles after the read
  localparam int unsigned LANE_READ_LATENCY = 3;

  int lane_expect[$];
  int lane_neuron[$];
  logic [LANE_READ_LATENCY-1:0] read_history = '0;

  always @(posedge clk) begin
    read_history <= {read_history[LANE_READ_LATENCY-2:0], lanes_acc_read_valid};
    if (rst_n && acc_lanes_read_valid !== read_history[LANE_READ_LATENCY-1])
      fail_check($sformatf("acc_lanes_read_valid %b, a read %0d cycles earlier %b",
                           acc_lanes_read_valid, LANE_READ_LATENCY,
                           read_history[LANE_READ_LATENCY-1]));
    if (rst_n && acc_lanes_read_valid) begin
      for (int i = 0; i < LANES; i++) begin
        if (lane_expect.size() == 0) begin
          fail_check("lane value with nothing expected");
        end else begin
          automatic int expected = lane_expect.pop_front();
          automatic int neuron = lane_neuron.pop_front();
          lane_values_checked++;
          if (int'($signed(acc_lanes_read_value[i])) != expected)
            fail_check($sformatf(
                       "lane %0d got %0d for neuron %0d (bank %0d), expected %0d",
                       i,
                       $signed(
                           acc_lanes_read_value[i]
                       ),
                       neuron,
                       bank_of(
                           neuron
                       ),
                       expected
                       ));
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
        lane_neuron.push_back(LANES * j + i);
        model[LANES*j+i][slot] = 0;
      end
      @(posedge clk);
    end
    lanes_acc_read_valid <= 1'b0;
    repeat (6) @(posedge clk);
    if (lane_expect.size() != 0)
      fail_check($sformatf("%0d lane values never returned", lane_expect.size()));
    lane_expect.delete();
    lane_neuron.delete();
  endtask

  // Management, one access at a time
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
  endtask

  function automatic logic [63:0] model_word(int word);
    logic [63:0] value;
    for (int j = 0; j < 4; j++) value[16*j+:16] = 16'(model[word/4][4*(word%4)+j]);
    return value;
  endfunction

  task automatic check_words(int count);
    logic [63:0] rdata;
    int word;
    for (int k = 0; k < count; k++) begin
      word = (count >= WIN_ACC_WORDS) ? k : $urandom_range(0, WIN_ACC_WORDS - 1);
      mgmt_access(1'b0, word, '0, rdata);
      if (rdata !== model_word(word))
        fail_check($sformatf(
                   "word %0d (neuron %0d, bank %0d) reads %h, expected %h",
                   word,
                   word / 4,
                   bank_of(
                       word / 4
                   ),
                   rdata,
                   model_word(
                       word
                   )
                   ));
    end
  endtask

  // Every slot of every neuron written with its own value through management
  task automatic write_every_slot();
    logic [63:0] rdata;
    logic [63:0] wdata;
    for (int word = 0; word < WIN_ACC_WORDS; word++) begin
      for (int j = 0; j < 4; j++) begin
        int neuron = word / 4;
        int slot = 4 * (word % 4) + j;
        model[neuron][slot] = int'($signed(16'((neuron * SLOTS + slot) * 40503 + seed)));
        wdata[16*j+:16] = 16'(model[neuron][slot]);
      end
      mgmt_access(1'b1, word, wdata, rdata);
    end
  endtask

  task automatic run_init();
    mgmt_acc_init <= 1'b1;
    @(posedge clk);
    mgmt_acc_init <= 1'b0;
    @(posedge clk);
    while (acc_mgmt_init_busy) @(posedge clk);
    foreach (model[n, s]) model[n][s] = 0;
  endtask

  initial begin
    int stall_percent;
    int phases;
    int cycles;
    int taken;
    real lane_run_rate;
    real one_bank_rate;
    longint lane_run_events;
    longint lane_run_cycles;
    longint one_bank_events;
    longint one_bank_cycles;
    lane_run_events = 0;
    lane_run_cycles = 0;
    one_bank_events = 0;
    one_bank_cycles = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "acc_skew";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("phases=%d", phases)) phases = 30;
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
    run_init();

    // Mapping: management writes by neuron and slot, then every slot read out by the lanes
    write_every_slot();
    check_words(WIN_ACC_WORDS);
    for (int slot = 0; slot < SLOTS; slot++) run_update((slot * 7) % SLOTS);
    check_words(WIN_ACC_WORDS);

    // Event mixes, with the lane-aimed and the one-bank rates measured without stalls
    for (int phase = 0; phase < phases; phase++) begin
      automatic mix_e mix = mix_e'(phase % MIXES);
      build_stream(mix, $urandom_range(300, 1200));
      run_integrate((mix == MIX_LANE_RUN || mix == MIX_ONE_SKEWED_BANK) ? 0 : stall_percent, cycles,
                    taken);
      if (mix == MIX_LANE_RUN) begin
        lane_run_events += taken;
        lane_run_cycles += cycles;
      end else if (mix == MIX_ONE_SKEWED_BANK) begin
        one_bank_events += taken;
        one_bank_cycles += cycles;
      end
      check_words(64);
      if (phase % 3 == 2) run_update($urandom_range(0, SLOTS - 1));
    end
    for (int slot = 0; slot < SLOTS; slot++) run_update(slot);
    check_words(WIN_ACC_WORDS);

    // Mapping again over values the events left
    write_every_slot();
    build_stream(MIX_LANE_RUN, 2000);
    run_integrate(stall_percent, cycles, taken);
    for (int slot = 0; slot < SLOTS; slot++) run_update(slot);
    check_words(WIN_ACC_WORDS);

    lane_run_rate = real'(lane_run_events) / real'(lane_run_cycles);
    one_bank_rate = real'(one_bank_events) / real'(one_bank_cycles);
    $display("INFO %s: %0d events, %0d stall cycles, %0d saturated high, %0d saturated low",
             test_name, events_taken, stall_cycles, saturated_high, saturated_low);
    $display(
        "INFO %s: lane-aimed runs %0.3f events a cycle, one bank %0.3f, %0d lane values, %0d first groups",
        test_name, lane_run_rate, one_bank_rate, lane_values_checked, first_cycle_checks);
    if (lane_run_rate < LANE_RUN_RATE)
      fail_check(
          $sformatf(
          "lane-aimed runs took %0.3f events a cycle, below %0.1f", lane_run_rate, LANE_RUN_RATE));
    if (one_bank_rate > 1.2)
      fail_check(
          $sformatf(
          "one bank took %0.3f events a cycle, more than its one write a cycle", one_bank_rate));
    if (saturated_high == 0 || saturated_low == 0) fail_check("saturation at a rail not reached");
    if (stall_cycles == 0) fail_check("no bank conflict stall");
    if (errors != 0) begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1, "mismatches");
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
