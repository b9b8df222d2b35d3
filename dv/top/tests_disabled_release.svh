// Disabled cores slower than the mesh: releases taken late, an enable while behind, runs back to back

  // Bounded wait for the end of a run, with the root's and one core's state in the failure message.
  // A step that cannot close raises the watchdog's cause, so a hang ends here too.
  task automatic lag_wait_run(input string what, input int x, input int y, input longint bound);
    longint start = mesh_cycles;
    longint causes = 0;
    longint step;
    longint data[$];
    logic [1:0] resp[$];
    while (!irq && mesh_cycles - start < bound) @(posedge clk_host);
    if (irq) m_reg_read(REG_IRQ_STATUS, causes);
    if (causes[IRQ_W-1:0] != (1 << IRQ_RUN_DONE)) begin
      m_reg_read(REG_STEP, step);
      m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
      fail($sformatf(
           "%s: interrupt causes %b after %0d mesh cycles (run_done alone expected), REG_STEP %0d, core (%0d,%0d) status %h, %0d input beats not taken",
           what,
           causes[IRQ_W-1:0],
           mesh_cycles - start,
           step,
           x,
           y,
           data[0],
           inputs_pending
           ));
    end
    m_reg_write(REG_IRQ_STATUS, causes);
  endtask

  // Spike beats into the model and the input queue
  function automatic void lag_queue_spike(input int x, input int y, input int axon);
    longint beat = range_beat(range_unicast(x, y, 1'b0), 1, axon, 256);
    model_input_beat(beat);
    input_beats.push_back(beat);
    inputs_pending++;
  endfunction

  task automatic lag_model_step();
    void'(model_run_step());
    if (model_step_status() != 0)
      fail($sformatf("the network cannot close step %0d (status %0d)", model_step(), model_step_status()));
    for (int y = 0; y < MESH_Y; y++)
      for (int x = 0; x < MESH_X; x++) fired += model_step_fired(x, y);
  endtask

  // Enable while behind
  // Core x alone is enabled, at its own slow clock. In step s-1 of a gated run of 9 steps the host
  // sends a spike to each of its axons and clears its enable, so the release of s finds it disabled
  // and it walks that buffer. Steps s and s+1 are markers only. In step s+2, held open, the enable is
  // written again, in force at the release of s+3, and from s+3 on the host sends 8 spikes a step to
  // the core. The node may close s+1 only after the core has taken the release of s+1, so the core's
  // step is at least s+1 once REG_STEP reads s+2, and the run must end with every step as the model
  // gives it.
  task automatic lag_enable_round(input int run_number, input int x, input int y, input int first_step);
    int length = 9;
    int axons;
    int base = model_step();
    longint value;
    longint enable[$];
    longint data[$];
    logic [1:0] resp[$];
    longint start;

    if (!$value$plusargs("gen_axons=%d", axons)) axons = 256;
    void'(model_run_start(length, 1));
    for (int k = 1; k < first_step - 1; k++) begin
      queue_marker();
      lag_model_step();
    end

    // Step s-1: a spike to every axon, then the enable cleared with the step held open
    for (int a = 0; a < axons; a++) lag_queue_spike(x, y, a);
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
    lag_model_step();
    start_run(length);
    wait_inputs_taken("spikes of the step before the disable");
    enable.push_back(0);
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;

    // Steps s and s+1, markers only
    for (int k = 0; k < 2; k++) begin
      queue_marker();
      lag_model_step();
    end

    // Step s+2 held open while the enable is written again
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
    lag_model_step();
    start = mesh_cycles;
    do begin
      m_reg_read(REG_STEP, value);
      if (mesh_cycles - start > 400_000 || irq)
        fail($sformatf("run %0d: REG_STEP never reached %0d (it reads %0d)", run_number, base + first_step + 2,
                       value));
    end while (value != base + first_step + 2);
    enable[0] = 1;
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
    $display("%s: s = %0d, core (%0d,%0d) status %h once the enable is written in step %0d", test_name,
             base + first_step, x, y, data[0], base + first_step + 2);
    if (resp[0] != AXI_RESP_OKAY || data[0][31:0] < base + first_step + 1)
      report_error($sformatf(
                   "core (%0d,%0d) is at step %0d (response %0d) while the root is at step %0d",
                   x,
                   y,
                   data[0][31:0],
                   resp[0],
                   base + first_step + 2
                   ));
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;

    // Steps s+3 to 9: eight spikes a step to the core
    for (int k = first_step + 3; k <= length; k++) begin
      for (int j = 0; j < 8; j++) lag_queue_spike(x, y, (8 * k + j) % axons);
      queue_marker();
      lag_model_step();
    end
    done_steps += length;

    lag_wait_run($sformatf("run %0d with s = %0d", run_number, base + first_step), x, y, 1_000_000);
    start = mesh_cycles;
    while (eos_step != model_step()) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 200_000) fail($sformatf("end of step %0d never reached the output", model_step()));
    end
    wait_inputs_taken("enable run");
    m_check_run(run_number, 1'b1);
  endtask

  // The core of +lag_core alone enabled and slow, with s from +lag_first_step
  task automatic test_enable_while_behind();
    int core;
    int first_step;
    real ratio;
    longint enable[$];

    if (!$value$plusargs("lag_core=%d", core)) core = CORES - 1;
    if (!$value$plusargs("lag_first_step=%d", first_step)) first_step = 4;
    if (!$value$plusargs("lag_ratio=%f", ratio)) ratio = 4.0;
    core_period_own[core] = mesh_period * ratio;
    $display("%s: core (%0d,%0d) at a period of %0.3f ns, the others at %0.3f ns", test_name, core % MESH_X,
             core / MESH_X, core_period_own[core], core_period);

    // Every other core disabled while stopped, so in force at once
    enable.push_back(0);
    for (int other = 0; other < CORES; other++) begin
      if (other != core) m_tile_write(other % MESH_X, other / MESH_X, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    end
    lag_enable_round(0, core % MESH_X, core / MESH_X, first_step);
    m_final_checks();
  endtask

  // Disabled runs back to back
  // Every core disabled, each at its own period between +lag_ratio_min and +lag_ratio_max mesh
  // periods, rotated every run. Runs of 6 steps, gated and ungated in turn, each written a few host
  // cycles after the previous one ended. A step closes only once every disabled core has taken its
  // release, so when the run has ended every core's CREG_STATUS.step is its last step. A disabled
  // core refuses the read, so every +lag_check_every-th run is followed by enables written with the
  // array stopped, the status reads and the enables cleared again, and the others by the next run at
  // once.
  task automatic lag_set_enables(input bit value);
    longint enable[$];
    enable.push_back(longint'(value));
    for (int core = 0; core < CORES; core++)
      m_tile_write(core % MESH_X, core / MESH_X, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
  endtask

  task automatic test_disabled_runs();
    int runs;
    int check_every;
    int length = 6;
    int gaps[4] = '{0, 3, 1, 7};
    real ratio_min;
    real ratio_max;
    longint value;
    longint data[$];
    logic [1:0] resp[$];
    longint start;

    if (!$value$plusargs("lag_runs=%d", runs)) runs = 12;
    if (!$value$plusargs("lag_check_every=%d", check_every)) check_every = 3;
    if (!$value$plusargs("lag_ratio_min=%f", ratio_min)) ratio_min = 3.0;
    if (!$value$plusargs("lag_ratio_max=%f", ratio_max)) ratio_max = 4.0;
    lag_set_enables(1'b0);

    for (int r = 0; r < runs; r++) begin
      bit gating = r % 2 == 0;
      for (int core = 0; core < CORES; core++)
        core_period_own[core] = mesh_period * (ratio_min + (ratio_max - ratio_min) * ((core + r) % CORES) / (CORES - 1));

      void'(model_run_start(length, gating));
      for (int k = 0; k < length; k++) begin
        if (gating) queue_marker();
        lag_model_step();
      end
      done_steps += length;
      start_run(length);
      if (r + 1 < runs) m_reg_write(REG_INPUT_GATING, r % 2);
      lag_wait_run($sformatf("run %0d, gating %0d", r, gating), 0, 0, 200_000);
      if (gating && inputs_pending != 0)
        report_error($sformatf("run %0d ended with %0d end-of-step beats not taken", r, inputs_pending));

      if (r % check_every == check_every - 1 && r + 1 < runs) begin
        lag_set_enables(1'b1);
        for (int core = 0; core < CORES; core++) begin
          m_axi_read(tile_address(core % MESH_X, core / MESH_X, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
          if (resp[0] != AXI_RESP_OKAY || data[0][31:0] != model_step())
            report_error($sformatf(
                         "core (%0d,%0d) status %h (response %0d) after run %0d, whose last step is %0d",
                         core % MESH_X,
                         core / MESH_X,
                         data[0],
                         resp[0],
                         r,
                         model_step()
                         ));
        end
        lag_set_enables(1'b0);
      end else begin
        repeat (gaps[(r / 3) % 4]) @(posedge clk_host);
      end
    end

    // The statuses at once, then every walk ends and the stopped array goes against the model
    lag_set_enables(1'b1);
    for (int core = 0; core < CORES; core++) begin
      m_axi_read(tile_address(core % MESH_X, core / MESH_X, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
      if (resp[0] != AXI_RESP_OKAY || data[0][31:0] != model_step())
        report_error($sformatf("core (%0d,%0d) status %h (response %0d) after the last run, whose last step is %0d",
                               core % MESH_X, core / MESH_X, data[0], resp[0], model_step()));
    end
    for (int core = 0; core < CORES; core++) begin
      start = mesh_cycles;
      do begin
        m_axi_read(tile_address(core % MESH_X, core / MESH_X, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
        if (mesh_cycles - start > 100_000)
          fail($sformatf("core (%0d,%0d) status %h long after the last run", core % MESH_X, core / MESH_X, data[0]));
      end while (data[0][34:33] != CORE_PHASE_WAIT);
    end
    start = mesh_cycles;
    while (eos_step != model_step()) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 200_000) fail($sformatf("end of step %0d never reached the output", model_step()));
    end
    m_reg_read(REG_STEP, value);
    $display("%s: %0d runs of %0d steps, REG_STEP %0d", test_name, runs, length, value);
    m_check_run(runs, 1'b0);
  endtask

  // Scenarios of this file
  initial begin : disabled_release_tests
    automatic string names[] = '{"enable_while_behind", "disabled_runs"};
    automatic bit mine = 1'b0;
    wait (scenario_go);
    foreach (names[i]) mine |= scenario == names[i];
    if (mine) begin
      scenario_takers++;
      recovery_setup();
      m_reg_write(REG_WATCHDOG, 100_000);
      if (scenario == "enable_while_behind") test_enable_while_behind();
      else test_disabled_runs();
      scenario_done = 1'b1;
    end
  end
