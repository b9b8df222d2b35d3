// Runs written just after a mesh reset, at the host and at a core enabled after the reset

  // REG_STATUS.draining, and its bound after rst_mesh_n rises (Interface, Ports during and after reset)
  localparam int RUN_HOLD_DRAINING_BIT = 6;
  localparam int RUN_HOLD_DRAINING_MESH_CYCLES = 25;
  localparam int RUN_HOLD_DRAINING_HOST_CYCLES = 23;

  // End-of-step words by step number
  int run_hold_eos[int];

  initial begin : run_hold_eos_count
    forever begin
      @(posedge clk_host);
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) run_hold_eos[int'(m_axis_tdata[31:0])]++;
    end
  end

  task automatic run_hold_pulse(input int low_cycles);
    @(posedge clk_mesh);
    rst_mesh_n = 1'b0;
    repeat (low_cycles) @(posedge clk_mesh);
    rst_mesh_n = 1'b1;
  endtask

  // Reads REG_STATUS back to back from the rise until the bound has passed, and fails a read issued
  // after the bound that still shows draining. Returns the issue time of the last read that did.
  task automatic run_hold_poll_draining(input realtime rise, output realtime last_draining);
    realtime bound = rise + RUN_HOLD_DRAINING_MESH_CYCLES * mesh_period +
        RUN_HOLD_DRAINING_HOST_CYCLES * host_period;
    last_draining = rise;
    while ($realtime < bound + 10 * host_period) begin
      realtime issued = $realtime;
      longint value;
      reg_read(REG_STATUS, value);
      if (value[RUN_HOLD_DRAINING_BIT]) begin
        last_draining = issued;
        if (issued > bound)
          report_error($sformatf("draining read %0.1f host cycles after rst_mesh_n rose, past the bound",
                                 (issued - rise) / host_period));
      end
    end
  endtask

  // Waits for the run's end and for its end-of-step words, then checks that each step of the run
  // sent exactly one
  task automatic run_hold_finish(input string what, input int run, input int length);
    longint start;
    longint value;
    wait_run_done(run);
    start = host_cycles;
    while (!run_hold_eos.exists(length) && host_cycles - start < 2000) @(posedge clk_host);
    repeat (100) @(posedge clk_host);
    for (int step = 1; step <= length; step++) begin
      int words = run_hold_eos.exists(step) ? run_hold_eos[step] : 0;
      if (words != 1) fail($sformatf("%s: %0d end-of-step words of step %0d", what, words, step));
    end
    if (run_hold_eos.size() != length)
      fail($sformatf("%s: end-of-step words of %0d steps in a run of %0d", what, run_hold_eos.size(), length));
    reg_read(REG_STEP, value);
    if (value != length) fail($sformatf("%s: REG_STEP is %0d after the run", what, value));
  endtask

  // The host: REG_RUN 0 to 10 host cycles after the pin rises, with gating on and off, and one
  // end-of-step beat queued for step 1 when gating is on. Step 1 must wait for that beat.
  task automatic run_hold_host_round(input int round, input int low_cycles, input int delay, input bit gating);
    string what = $sformatf("round %0d (reset %0d mesh cycles, REG_RUN %0d host cycles after, gating %0d)",
                            round, low_cycles, delay, gating);
    realtime rise;
    realtime answered;
    realtime last_draining;
    longint data[$];
    logic [1:0] resp;

    reg_write(REG_INPUT_GATING, gating);
    if (gating) begin
      input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
      inputs_pending++;
    end
    run_hold_eos.delete();
    run_hold_pulse(low_cycles);
    rise = $realtime;
    fork
      begin
        repeat (delay) @(posedge clk_host);
        data.push_back(1);
        axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), data, 8'hFF, resp);
        answered = $realtime;
        if (resp != AXI_RESP_OKAY) fail($sformatf("%s: REG_RUN answers %0d", what, resp));
      end
      run_hold_poll_draining(rise, last_draining);
    join
    run_hold_finish(what, round, 1);
    if (inputs_pending != 0) fail($sformatf("%s: the end-of-step beat was not taken in step 1", what));
    $display("%s: %s: REG_RUN answered after %0.1f, draining last read 1 at %0.1f host cycles", test_name, what,
             (answered - rise) / host_period, (last_draining - rise) / host_period);
  endtask

  // A core: enable written in the first host cycle after the pin rises, then a run of two steps with
  // eight binary spikes to distinct axons of the core in step 1. The enable is in force for step 1,
  // so none is dropped and integrate of step 2 walks all eight. The test's network gives no neuron a
  // target, so no other spike reaches the core.
  task automatic run_hold_core_round(input int round, input int x, input int y);
    string what = $sformatf("round %0d (core (%0d,%0d) enabled after the reset)", round, x, y);
    longint data[$];
    logic [1:0] resp;
    logic [1:0] resps[$];
    longint value;

    run_hold_eos.delete();
    run_hold_pulse(4);
    data.push_back(1);
    axi_write(tile_address(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE), data, 8'hFF, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("%s: the enable write answers %0d", what, resp));
    reg_write(REG_INPUT_GATING, 1);
    reg_read(REG_IRQ_STATUS, value);
    for (int axon = 0; axon < 8; axon++) input_beats.push_back(range_beat(range_unicast(x, y, 1'b0), 1, axon, 256));
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending += 10;
    reg_write(REG_RUN, 2);
    run_hold_finish(what, round, 2);
    if (inputs_pending != 0) fail($sformatf("%s: %0d input beats not taken", what, inputs_pending));
    axi_read(tile_address(x, y, WIN_TILE_CTRL + TCTL_DROP_SPIKES), 1, data, resps);
    if (resps[0] != AXI_RESP_OKAY || data[0] != 0)
      fail($sformatf("%s: TCTL_DROP_SPIKES reads %0d (response %0d)", what, data[0], resps[0]));
    axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT + CCNT_SPIKES_IN), 1, data, resps);
    if (resps[0] != AXI_RESP_OKAY || data[0] != 8)
      fail($sformatf("%s: %0d spikes in at step 2 (response %0d)", what, data[0], resps[0]));
    $display("%s: %s: %0d spikes in at step 2, none dropped", test_name, what, data[0]);
  endtask

  task automatic test_run_hold();
    int round = 0;
    configure();
    start_array();
    reg_write(REG_IRQ_ENABLE, (1 << IRQ_RUN_DONE) | IRQ_FAILURES);
    model_output_unchecked(1);
    for (int delay = 0; delay <= 10; delay++) begin
      run_hold_host_round(round, 1 + (7 * round) % 20, delay, 1'b1);
      round++;
      run_hold_host_round(round, 1 + (7 * round) % 20, delay, 1'b0);
      round++;
    end
    for (int k = 0; k < 4; k++) begin
      run_hold_core_round(round, 0, 0);
      round++;
    end
  endtask

  // Scenarios of this file
  initial begin
    wait (scenario_go);
    if (scenario == "run_hold") begin
      scenario_takers++;
      test_run_hold();
      scenario_done = 1'b1;
    end
  end
