// Power-on with accesses in the first cycle of each domain, and the core counters the model leaves open

// Core counters the model cannot predict
// Each lane takes its 128 neurons one a cycle, so update never counts fewer cycles than that, and
// the specification bounds it at 140. Integrate offers at most four events a cycle and a stall is
// one of its cycles, so both are bounded by the integrate count. A disabled core counts nothing.
localparam int unsigned UPDATE_CYCLES_MIN = LANE_NEURONS;
localparam int unsigned UPDATE_CYCLES_MAX = 140;
localparam int unsigned EVENTS_PER_CYCLE_MAX = 4;

longint timing_sums[MESH_X][MESH_Y][CORE_COUNTERS];

// Reads the step counters of every core and holds the three timing counters to their rules.
// With add_to_sums set, the step counters are added up for the later check of the totals.
task automatic check_timing_counters(input string when, input bit add_to_sums);
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      longint count[$];
      logic [1:0] resp[$];
      longint stalls;
      longint events;
      longint integrate;
      longint update;
      bit ran;
      axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT), CORE_COUNTERS, count, resp);
      if (resp[0] != AXI_RESP_OKAY) begin
        report_error($sformatf("step counters of (%0d,%0d) %s answer %0d", x, y, when, resp[0]));
        continue;
      end
      stalls = count[CCNT_STALLS];
      events = count[CCNT_SYN_EVENTS];
      integrate = count[CCNT_INTEGRATE_CYCLES];
      update = count[CCNT_UPDATE_CYCLES];
      ran = gen_core_enabled(x, y) != 0;
      if (!ran) begin
        if (stalls != 0 || integrate != 0 || update != 0)
          report_error($sformatf("disabled core (%0d,%0d) %s counts stalls %0d, integrate %0d, update %0d", x, y,
                                 when, stalls, integrate, update));
      end else begin
        if (update < UPDATE_CYCLES_MIN || update > UPDATE_CYCLES_MAX)
          report_error($sformatf("core (%0d,%0d) %s: update took %0d cycles, outside %0d to %0d", x, y, when,
                                 update, UPDATE_CYCLES_MIN, UPDATE_CYCLES_MAX));
        if (events > EVENTS_PER_CYCLE_MAX * integrate)
          report_error($sformatf("core (%0d,%0d) %s: %0d synapse events in %0d integrate cycles", x, y, when,
                                 events, integrate));
        if (stalls > integrate)
          report_error($sformatf("core (%0d,%0d) %s: %0d stalls in %0d integrate cycles", x, y, when, stalls,
                                 integrate));
        if (events == 0 && stalls != 0)
          report_error($sformatf("core (%0d,%0d) %s: %0d stalls with no synapse event", x, y, when, stalls));
      end
      if (add_to_sums) begin
        for (int k = 0; k < CORE_COUNTERS; k++) timing_sums[x][y][k] += count[k];
      end
      $display("%s: core (%0d,%0d) %s: %0d events, %0d stalls, integrate %0d, update %0d cycles", test_name, x, y,
               when, events, stalls, integrate, update);
    end
  end
endtask

// The totals since the core's reset equal the sums of the step counters, for the counters that the
// model checks on its own as well as for the three it cannot
task automatic check_timing_totals();
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      longint total[$];
      logic [1:0] resp[$];
      axi_read(tile_address(x, y, WIN_CORE_REG + CREG_TOTAL_COUNT), CORE_COUNTERS, total, resp);
      for (int k = 0; k < CORE_COUNTERS; k++) begin
        if (resp[k] != AXI_RESP_OKAY || total[k] != (timing_sums[x][y][k] & 64'hFFFF_FFFF))
          report_error($sformatf("total counter %0d of (%0d,%0d) is %0d (answer %0d), the steps add up to %0d", k,
                                 x, y, total[k], resp[k], timing_sums[x][y][k]));
      end
    end
  end
endtask

// First-cycle accesses
// A read and a write issued together, their valid raised in the cycle of the call
task automatic first_cycle_pair(input string what, input logic [31:0] read_addr, input logic [31:0] write_addr,
                                input longint write_data, output longint read_data,
                                output logic [1:0] read_resp, output logic [1:0] write_resp);
  burst_t read = make_burst(read_addr, 0, 3, BURST_INCR);
  burst_t write = make_burst(write_addr, 0, 3, BURST_INCR);
  longint data[$];
  logic [1:0] resps[$];
  write.data.push_back(write_data);
  write.strobe.push_back(8'hFF);
  fork
    begin
      send_ar(read);
      take_r(1, data, resps);
    end
    begin
      fork
        send_aw(write);
        send_w(write);
      join
      take_b(write_resp);
    end
  join
  read_data = data[0];
  read_resp = resps[0];
  $display("%s: %s: read %h answers %0d, write %h answers %0d", test_name, what, read_addr, read_resp, write_addr,
           write_resp);
endtask

task automatic expect_resp(input string what, input logic [1:0] resp, input logic [1:0] want);
  if (resp != want) report_error($sformatf("%s answers %0d, expected %0d", what, resp, want));
endtask

// The first reset after power-on, left one domain at a time: the host, then the mesh, then each core.
// In the first cycle after each, a register or tile read and a tile write go out together, and the
// spike beats of the first step wait on the input stream from the host's first cycle.
task automatic power_on_resets();
  longint value;
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  longint beats[$];

  #0.001;
  rst_host_n = 1'b0;
  #0.001;
  rst_mesh_n = 1'b0;
  rst_core_n = '0;
  #0.008;
  void'($urandom(seed));
  model_reset(MESH_X, MESH_Y, LEARNING);
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) model_core_reset_input(x, y, 1);
  end
  if (gen_build(seed, MESH_X, MESH_Y, steps) < 0) fail("the generator refused its knobs");
  repeat (10) @(posedge clk_host);
  if (s_axi_awready || s_axi_wready || s_axi_bvalid || s_axi_arready || s_axi_rvalid || s_axis_tready ||
      m_axis_tvalid || irq)
    report_error("an output of the host port is high in the power-on reset");

  // Host first, the mesh still held: the register read is served, the tile write waits 3 host
  // cycles and is refused
  @(posedge clk_host);
  rst_host_n = 1'b1;
  step_inputs(0, beats);
  foreach (beats[i]) begin
    model_input_beat(beats[i]);
    input_beats.push_back(beats[i]);
  end
  model_input_beat(64'(BEAT_END_OF_STEP) << 62);
  input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
  inputs_pending += beats.size() + 1;
  first_cycle_pair("host's first cycle", GLOBAL_BASE + AXI_ADDR_W'(REG_ID),
                   tile_address(1, 1, WIN_TILE_CTRL + TCTL_CORE_ENABLE), 64'd1, value, read_resp, write_resp);
  expect_resp("REG_ID read in the host's first cycle", read_resp, AXI_RESP_OKAY);
  if (value[16:0] != model_reg_read(REG_ID)) report_error($sformatf("REG_ID is %h", value));
  expect_resp("tile write with the mesh in reset", write_resp, AXI_RESP_SLVERR);
  reg_read(REG_STATUS, value);
  if (!value[4]) report_error($sformatf("REG_STATUS is %h with the mesh in reset", value));
  if (s_axis_tready) report_error("s_axis_tready high with the mesh in reset");
  repeat (20) @(posedge clk_host);

  // The mesh next, the cores still in reset: a tile read and the enable of core (0,0) are held while
  // the mesh restarts and then served. An enable written while the core is in reset is kept.
  @(posedge clk_mesh);
  rst_mesh_n = 1'b1;
  void'(model_write(0, 0, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 64'd1, 8'hFF));
  first_cycle_pair("mesh's first cycle", tile_address(1, 1, WIN_TILE_CTRL + TCTL_STATUS),
                   tile_address(0, 0, WIN_TILE_CTRL + TCTL_CORE_ENABLE), 64'd1, value, read_resp, write_resp);
  expect_resp("tile read in the mesh's first cycle", read_resp, AXI_RESP_OKAY);
  expect_resp("enable write in the mesh's first cycle", write_resp, AXI_RESP_OKAY);
  begin
    longint expected;
    void'(model_read(1, 1, WIN_TILE_CTRL + TCTL_STATUS, expected));
    if (value != expected) report_error($sformatf("TCTL_STATUS of (1,1) is %h, model %h", value, expected));
  end
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      if (x != 0 || y != 0) begin
        longint enable[$];
        enable.push_back(64'd1);
        tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
      end
    end
  end

  // Each core in turn: a read of a register that its reset clears and a synapse word write, both
  // issued as the reset ends, are served, since the enable was written in the reset
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      int core = y * MESH_X + x;
      int word = $urandom_range(WIN_SYNAPSE_WORDS - 1);
      longint data = {$urandom, $urandom};
      longint expected;
      longint released;
      int refused;
      @(posedge clk_core[core]);
      rst_core_n[core] = 1'b1;
      released = host_cycles;
      model_core_reset_input(x, y, 0);
      first_cycle_pair($sformatf("first cycle of core (%0d,%0d)", x, y),
                       tile_address(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG), tile_address(x, y, WIN_SYNAPSE + word),
                       data, value, read_resp, write_resp);
      expect_resp($sformatf("read of core (%0d,%0d) in its first cycle", x, y), read_resp,
                  expected_resp(model_read(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG, expected)));
      if (read_resp == AXI_RESP_OKAY && value != expected)
        report_error($sformatf("CREG_LEARN_CONFIG of (%0d,%0d) is %h after its reset", x, y, value));
      expect_resp($sformatf("write to core (%0d,%0d) in its first cycle", x, y), write_resp, AXI_RESP_OKAY);
      if (write_resp == AXI_RESP_OKAY) void'(model_write(x, y, WIN_SYNAPSE + word, data, 8'hFF));

      // After a refusal, which is an error reported above, the model is made to refuse and count the
      // same requests, so that the later checks do not report it again, and the first access served
      // is timed
      refused = (read_resp == AXI_RESP_SLVERR) + (write_resp == AXI_RESP_SLVERR);
      if (refused != 0) begin
        longint data_read[$];
        logic [1:0] resp_read[$];
        void'(model_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 64'd0, 8'hFF));
        repeat (refused) void'(model_read(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG, expected));
        void'(model_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 64'd1, 8'hFF));
        do begin
          axi_read(tile_address(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG), 1, data_read, resp_read);
          if (resp_read[0] == AXI_RESP_SLVERR) begin
            void'(model_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 64'd0, 8'hFF));
            void'(model_read(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG, expected));
            void'(model_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 64'd1, 8'hFF));
          end
          if (host_cycles - released > 10_000) fail($sformatf("core (%0d,%0d) never served a request", x, y));
        end while (resp_read[0] != AXI_RESP_OKAY);
        $display("%s: core (%0d,%0d) served its first request %0d host cycles after its reset ended", test_name,
                 x, y, host_cycles - released);
      end
      tile_check(x, y, WIN_SYNAPSE + word, 1, "synapse word written in the core's first cycle");
      tile_check(x, y, WIN_TILE_CTRL, 4, "tile control after the core's reset");
      repeat ($urandom_range(5)) @(posedge clk_host);
    end
  end

  reg_read(REG_STATUS, value);
  if (value[6:4] != 0) report_error($sformatf("REG_STATUS is %h with every domain out of reset", value));
endtask

// A random network after the power-on, one step a run, with the timing counters of every step
task automatic power_on_test();
  configure();
  start_array();
  for (int k = 0; k < steps; k++) begin
    int step;
    void'(model_run_start(1, 1));
    if (k > 0) learn_queue_inputs(k, 1);
    step = model_run_step();
    if (model_step_status() != 0) fail($sformatf("the model cannot close step %0d (status %0d)", step,
                                                 model_step_status()));
    outputs += model_output_count(step);
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) fired += model_step_fired(x, y);
    end
    reg_write(REG_RUN, 1);
    wait_run_done(run);
    learn_wait_output(step);
    wait_inputs_taken("power-on run");
    done_steps++;
    check_run(run, k == steps - 1);
    check_timing_counters($sformatf("in step %0d", step), 1'b1);
    run++;
  end
  check_timing_totals();
  final_checks();
  if (fired == 0) report_error("no neuron fired, so the test checked little");
endtask

initial begin
  wait (scenario_go);
  if (scenario == "power_on") begin
    scenario_takers++;
    power_on_test();
    scenario_done = 1'b1;
  end
end
