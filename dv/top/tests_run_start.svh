// Runs written just after a mesh reset or during an array reset

  import "DPI-C" function void model_mesh_reset();

  // End-of-step words of the output stream, by step
  int start_eos_steps[$];

  always @(posedge clk_host) begin
    if (m_axis_tvalid && m_axis_tready && m_axis_tlast) start_eos_steps.push_back(int'(m_axis_tdata[31:0]));
  end

  // Mesh reset of low mesh cycles, the pin rising a fraction of a mesh cycle after an edge
  task automatic start_mesh_pulse(input int low, input real fraction);
    @(posedge clk_mesh);
    #0.1;
    rst_mesh_n = 1'b0;
    repeat (low) @(posedge clk_mesh);
    #(mesh_period * fraction);
    rst_mesh_n = 1'b1;
  endtask

  // The run of one step that a round wrote must end with its marker taken and exactly one
  // end-of-step word for step 1
  task automatic start_check_round(input string what, input bit gating);
    longint start = mesh_cycles;
    longint causes = 0;
    int words = 0;
    while (!irq && mesh_cycles - start < 100_000) @(posedge clk_host);
    if (irq) m_reg_read(REG_IRQ_STATUS, causes);
    if (!causes[IRQ_RUN_DONE] || causes[IRQ_ERROR] || causes[IRQ_TIMEOUT])
      report_error($sformatf("%s: interrupt causes %b, run_done expected", what, causes[IRQ_W-1:0]));
    if (gating && inputs_pending != 0)
      report_error($sformatf("%s: the run ended without taking the end-of-step beat of step 1", what));
    m_reg_write(REG_IRQ_STATUS, causes);

    // The word follows the stop's arrival at the host, a few host cycles after run_done. A second
    // word that came later would be counted in the next round.
    start = mesh_cycles;
    while (start_eos_steps.size() == 0 && mesh_cycles - start < 4000) @(posedge clk_host);
    repeat (50) @(posedge clk_host);
    foreach (start_eos_steps[i]) words += start_eos_steps[i] == 1;
    if (words != 1 || start_eos_steps.size() != 1)
      report_error($sformatf("%s: %0d end-of-step words for step 1 and %0d in all, one expected", what, words,
                             start_eos_steps.size()));
    start_eos_steps.delete();
  endtask

  // Model and input queue for a run of one step; a marker the array has not yet taken stays queued
  function automatic void start_queue_run(input bit gating);
    void'(model_run_start(1, gating));
    if (gating) begin
      model_input_beat(64'(BEAT_END_OF_STEP) << 62);
      if (inputs_pending == 0) begin
        input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
        inputs_pending++;
      end
    end
    void'(model_run_step());
    done_steps++;
  endfunction

  // Run after a mesh reset
  // Every core disabled and the array stopped. rst_mesh_n is held low for 1 to +start_low_max mesh
  // cycles (every count to 6, then in steps of 2 and 3) and rises at a swept point of a mesh cycle, and a REG_RUN = 1 write goes out 0 to 10 host
  // cycles after the pin rises. The write is
  // held and must answer OKAY. With gating on, one marker waits on the input stream and step 1 must
  // wait for it, and with gating off or on exactly one end-of-step word for step 1 must follow.
  // Then the same with the write issued 0 to 40 host cycles after an array reset is written.
  task automatic test_run_after_mesh_reset();
    int low_max;
    int round = 0;
    int array_rounds = 0;
    int refused = 0;
    longint run_data[$];
    logic [1:0] resp;
    longint value;

    int lows[$];

    if (!$value$plusargs("start_low_max=%d", low_max)) low_max = 20;
    for (int low = 1; low <= low_max; low += low < 6 ? 1 : low < 10 ? 2 : 3) lows.push_back(low);
    if (lows[$] != low_max) lows.push_back(low_max);
    run_data.push_back(1);
    m_start_array();
    m_reg_write(REG_WATCHDOG, 20_000);
    for (int gating = 1; gating >= 0; gating--) begin
      m_reg_write(REG_INPUT_GATING, gating);
      foreach (lows[l]) begin
        for (int delay = 0; delay <= 10; delay++) begin
          int low = lows[l];
          string what = $sformatf("mesh reset of %0d mesh cycles, REG_RUN %0d host cycles after, gating %0d",
                                  lows[l], delay, gating);
          int errors_before = errors;
          model_mesh_reset();
          start_queue_run(gating[0]);
          start_mesh_pulse(low, 0.1 * ((3 * low + 7 * delay) % 10) + 0.05);
          repeat (delay) @(posedge clk_host);
          m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), run_data, 8'hFF, resp);
          if (resp != AXI_RESP_OKAY) report_error($sformatf("%s: the write answers %0d", what, resp));
          start_check_round(what, gating[0]);
          if (errors != errors_before) $display("%s: %s failed", test_name, what);
          round++;
        end
      end
    end

    // A run written during an array reset. A write may be refused while the reset has not yet
    // reached every domain, and the run is then written again once the reset has ended.
    for (int gating = 1; gating >= 0; gating--) begin
      m_reg_write(REG_INPUT_GATING, gating);
      for (int delay = 0; delay <= 40; delay += 2) begin
        string what = $sformatf("array reset, REG_RUN %0d host cycles after, gating %0d", delay, gating);
        int errors_before = errors;
        longint start = mesh_cycles;
        m_reg_write(REG_ARRAY_RESET, 1);
        model_array_reset();
        start_queue_run(gating[0]);
        repeat (delay) @(posedge clk_host);
        m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), run_data, 8'hFF, resp);
        if (resp != AXI_RESP_OKAY) begin
          refused++;
          do begin
            m_reg_read(REG_ARRAY_RESET, value);
            if (mesh_cycles - start > 100_000) fail("REG_ARRAY_RESET never returned to 0");
          end while (value[0]);
          m_reg_read(REG_STATUS, value);
          if (value[0] || irq) report_error($sformatf("%s: the refused write started a run", what));
          m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), run_data, 8'hFF, resp);
          if (resp != AXI_RESP_OKAY) report_error($sformatf("%s: the write after the reset answers %0d", what, resp));
        end
        start_check_round(what, gating[0]);
        if (errors != errors_before) $display("%s: %s failed", test_name, what);
        round++;
        array_rounds++;
      end
    end
    $display("%s: %0d rounds, %0d writes refused during an array reset", test_name, round, refused);
    if (refused == array_rounds) report_error("every write during an array reset was refused, so none was held");
  endtask

  // Enable in the first cycle after a mesh reset
  // Core (0,0) alone, the array stopped. rst_mesh_n is pulsed for 1 to +start_low_max mesh cycles, and
  // the enable of (0,0) goes out 0 to 3 host cycles after the pin rises (0 or 1 after a reset longer
  // than 4). It is held and answered OKAY.
  // After a write of REG_INPUT_GATING and a read of REG_IRQ_STATUS, REG_RUN = 2 is written, with 8
  // spikes to (0,0) in step 1. The enable is in force for step 1, so TCTL_DROP_SPIKES reads 0 and
  // the 8 spikes are in the buffer that integrate walks at step 2. Every fourth round and the last
  // also go against the model in full.
  task automatic test_enable_after_mesh_reset();
    int low_max;
    int axons;
    int round = 0;
    longint enable[$];
    longint value;
    longint data[$];
    logic [1:0] resp[$];

    if (!$value$plusargs("start_low_max=%d", low_max)) low_max = 20;
    if (!$value$plusargs("gen_axons=%d", axons)) axons = 256;
    enable.push_back(1);
    for (int low = 1; low <= low_max; low++) begin
      for (int delay = 0; delay <= (low <= 4 ? 3 : 1); delay++) begin
        string what = $sformatf("mesh reset of %0d mesh cycles, enable %0d host cycles after", low, delay);
        int errors_before = errors;

        model_mesh_reset();
        start_mesh_pulse(low, 0.1 * ((3 * low + 7 * delay) % 10) + 0.05);
        repeat (delay) @(posedge clk_host);
        m_tile_write(0, 0, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
        m_reg_write(REG_INPUT_GATING, 1);
        m_reg_read(REG_IRQ_STATUS, value);

        void'(model_run_start(2, 1));
        for (int j = 0; j < 8; j++) lag_queue_spike(0, 0, (8 * round + j) % axons);
        queue_marker();
        lag_model_step();
        queue_marker();
        lag_model_step();
        done_steps += 2;
        start_run(2);
        lag_wait_run(what, 0, 0, 100_000);
        wait_inputs_taken(what);

        m_axi_read(tile_address(0, 0, WIN_TILE_CTRL + TCTL_DROP_SPIKES), 1, data, resp);
        if (resp[0] != AXI_RESP_OKAY || data[0] != 0)
          report_error($sformatf("%s: TCTL_DROP_SPIKES of (0,0) is %0d (response %0d)", what, data[0], resp[0]));
        m_axi_read(tile_address(0, 0, WIN_CORE_REG + CREG_STEP_COUNT + CCNT_SPIKES_IN), 1, data, resp);
        if (resp[0] != AXI_RESP_OKAY || data[0] != 8)
          report_error($sformatf("%s: (0,0) counts %0d spikes in at step 2 (response %0d), 8 sent in step 1", what,
                                 data[0], resp[0]));
        start_eos_steps.delete();
        if (round % 4 == 3 || (low == low_max && delay == 1)) m_check_run(round, 1'b1);
        round++;
        if (errors != errors_before) begin
          $display("%s: %s failed", test_name, what);
          break;
        end
      end
      if (errors != 0) break;
    end
    $display("%s: %0d rounds", test_name, round);
  endtask

  // Scenarios of this file
  initial begin : run_start_tests
    automatic string names[] = '{"run_after_mesh_reset", "enable_after_mesh_reset"};
    automatic bit mine = 1'b0;
    wait (scenario_go);
    foreach (names[i]) mine |= scenario == names[i];
    if (mine) begin
      scenario_takers++;
      if (scenario == "run_after_mesh_reset") begin
        shadow_host_reset();
        test_run_after_mesh_reset();
      end else begin
        recovery_setup();
        test_enable_after_mesh_reset();
      end
      scenario_done = 1'b1;
    end
  end
