// Error recovery, stops, repeated resets and the widest multicast tree at the top level

  // Setup shared with the management tests
  task automatic recovery_setup();
    shadow_host_reset();
    next_index = 0;
    m_configure();
    m_start_array();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
  endtask

  task automatic recovery_reset_host(input int low_cycles);
    model_host_reset();
    rst_host_n = 1'b0;
    s_axi_arvalid <= 1'b0;
    s_axi_rready <= 1'b0;
    repeat (low_cycles) @(posedge clk_host);
    rst_host_n = 1'b1;
    shadow_host_reset();
  endtask

  task automatic recovery_restore_host();
    setup_host();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
  endtask

  task automatic recovery_expect_word(input string what, input logic [31:0] addr, input longint want);
    longint data[$];
    logic [1:0] resp[$];
    m_axi_read(addr, 1, data, resp);
    if (resp[0] != AXI_RESP_OKAY || data[0] != want)
      report_error($sformatf("%s is %0d (response %0d), expected %0d", what, data[0], resp[0], want));
  endtask

  // Illegal mask and watchdog
  // A host spike into a group whose entry at (0,0) asks for S, a missing neighbour there. The router
  // drops it, so the step never closes and the watchdog fires. The array reset is the way out.
  task automatic test_watchdog_array_reset();
    int group = -1;
    longint row;
    longint old_row;
    longint values[$];
    longint status;
    longint start;
    chw_mcast_entry_t entry;

    clean_run(0, 2, 1'b1);

    // A group the generator left unprogrammed at (0,0)
    for (int g = 0; g < MCAST_ROWS * MCAST_ROW_ENTRIES && group < 0; g++) begin
      void'(model_read(0, 0, WIN_MCAST + g / 8, row));
      if (!row[6*(g%8)+5]) group = g;
    end
    if (group < 0) fail("no free multicast group at (0,0)");
    void'(model_read(0, 0, WIN_MCAST + group / 8, old_row));
    entry.valid = 1'b1;
    entry.mask = range_ports(1, 0, 0, 1, 0);
    row = old_row;
    row[6*(group%8)+:6] = 6'(entry);
    values.push_back(row);
    m_tile_write(0, 0, WIN_MCAST + group / 8, values);
    m_reg_write(REG_WATCHDOG, 3000);
    m_reg_write(REG_IRQ_ENABLE, (1 << IRQ_ERROR) | (1 << IRQ_TIMEOUT));

    // The step with the bad flit runs only in the array
    model_output_unchecked(1);
    input_beats.push_back(range_beat(range_group_route(group), 1, 5, 256));
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending += 2;
    m_reg_write(REG_RUN, 1);
    start = mesh_cycles;
    do begin
      @(posedge clk_host);
      if (irq) m_reg_read(REG_IRQ_STATUS, status);
      else status = 0;
      if (mesh_cycles - start > 100_000) fail("the error and timeout causes never both came");
    end while (!(status[IRQ_ERROR] && status[IRQ_TIMEOUT]));
    $display("%s: error and timeout causes by mesh cycle %0d", test_name, mesh_cycles);
    wait_inputs_taken("bad step");
    if (status[IRQ_RUN_DONE]) report_error("run_done with a step that cannot close");
    expect_status_bits("after the timeout", 64'h9, 64'h9);
    recovery_expect_word("REG_ERROR_COUNT", GLOBAL_BASE + REG_ERROR_COUNT, 1);
    recovery_expect_word("RCNT_ILLEGAL_MASK of (0,0)", tile_address(0, 0, WIN_ROUTER_COUNT + RCNT_ILLEGAL_MASK), 1);
    m_reg_write(REG_IRQ_STATUS, status);
    m_reg_write(REG_WATCHDOG, 500_000);
    m_reg_write(REG_IRQ_ENABLE, shadow_irq_enable);

    // Array reset: the run aborts, counters and step clear, then the old row and a reload
    array_reset_and_reload();
    m_reg_read(REG_IRQ_STATUS, status);
    if (!status[IRQ_ABORT]) report_error($sformatf("no abort cause after the array reset (%b)", status[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, status);
    expect_status_bits("after the array reset", 64'h5, 64'h4);
    recovery_expect_word("REG_STEP after the array reset", GLOBAL_BASE + REG_STEP, 0);
    recovery_expect_word("REG_ERROR_COUNT after the array reset", GLOBAL_BASE + REG_ERROR_COUNT, 0);
    recovery_expect_word("RCNT_ILLEGAL_MASK after the array reset",
                         tile_address(0, 0, WIN_ROUTER_COUNT + RCNT_ILLEGAL_MASK), 0);
    values[0] = old_row;
    m_tile_write(0, 0, WIN_MCAST + group / 8, values);

    next_index = 2;
    clean_run(1, 3, 1'b1);
    m_final_checks();
  endtask

  // First core access after an array reset
  // Each round resets the array, enables one core once the mesh is up again (the enable is kept
  // while the core's crossing reopens), and as soon as REG_ARRAY_RESET reads 0 writes and reads back
  // one of the core's synapse words, while its crossing may still be reopening.
  task automatic test_array_reset_first_access();
    for (int round = 0; round < MESH_X * MESH_Y; round++) begin
      int x = round % MESH_X;
      int y = round / MESH_X;
      longint value;
      longint enable[$];
      bit mesh_seen_down = 1'b0;
      longint start = mesh_cycles;
      m_reg_write(REG_ARRAY_RESET, 1);
      model_array_reset();
      do begin
        m_reg_read(REG_STATUS, value);
        mesh_seen_down |= value[4];
        if (mesh_cycles - start > 100_000) fail("the mesh never restarted after the array reset");
      end while (value[5] && !(mesh_seen_down && !value[4]));
      enable.push_back(1);
      m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
      do begin
        m_reg_read(REG_ARRAY_RESET, value);
        if (mesh_cycles - start > 100_000) fail("REG_ARRAY_RESET never returned to 0");
      end while (value[0]);
      write_and_check("first access after an array reset", tile_address(x, y, WIN_SYNAPSE + round), 0, 3,
                      BURST_INCR, 1'b0);
    end
  endtask

  // Core reset while stopped
  // The core chosen holds spikes in its inbox from the last step, so its mesh side had counted
  // deliveries that the reset throws away.
  task automatic test_reset_stopped_core();
    int x = -1;
    int y = -1;
    int best = 0;
    int core;
    longint value[$];
    longint word;

    clean_run(0, 2, 1'b1);
    for (int ty = 0; ty < MESH_Y; ty++) begin
      for (int tx = 0; tx < MESH_X; tx++) begin
        int pending = 0;
        for (int a = 0; a < WIN_INBOX_WORDS; a++) begin
          void'(model_read(tx, ty, WIN_INBOX + a, word));
          pending += int'(word[9]);
        end
        if (pending > best && gen_core_enabled(tx, ty) != 0) begin
          best = pending;
          x = tx;
          y = ty;
        end
      end
    end
    if (x < 0) fail("no enabled core holds a spike after the first run");
    $display("%s: core (%0d,%0d) reset while stopped with %0d inbox entries", test_name, x, y, best);

    // Reset between edges of the core's clock, held over a few of them
    core = y * MESH_X + x;
    sample_reset(0, 0);
    while (clk_core[core]) #0.01;
    rst_core_n[core] = 1'b0;
    model_core_reset_input(x, y, 1);
    repeat (20) @(posedge clk_host);
    m_tile_check(x, y, WIN_STATE, 2, "neuron state in reset");
    while (clk_core[core]) #0.01;
    rst_core_n[core] = 1'b1;
    model_core_reset_input(x, y, 0);
    repeat (5) @(posedge clk_host);
    m_tile_check(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 1, "enable after the reset");

    // Enable, init, reload, then runs that must close and match
    value.push_back(1);
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
    m_tile_write(x, y, WIN_CORE_REG + CREG_COMMAND, value);
    reload_state(x, y);
    next_index = 2;
    clean_run(1, 3, 1'b1);
    m_final_checks();
  endtask

  // Two host resets with a read held in a busy core
  // The held read is to a between-phases block of core (1,1) while it integrates a dense step. After
  // the second reset eight reads go out at once, so one of them takes the held read's tag whatever the
  // tag order, and each must return its own word.
  task automatic test_host_double_reset();
    int x = 1;
    int y = 1;
    int phase;
    int held_word = -1;
    int read_words[$];
    longint held_value;
    burst_t held;
    burst_t reads[$];
    longint status;

    clean_run(0, 1, 1'b1);

    // The held word differs from every word read after the resets
    for (int w = 0; w < WIN_PROFILE_WORDS && held_word < 0; w++) begin
      void'(model_read(x, y, WIN_PROFILE + w, held_value));
      if (held_value != 0) held_word = w;
    end
    if (held_word < 0) fail("every profile word of (1,1) is 0");
    for (int w = 0; read_words.size() < 8; w = (w + 1) % WIN_PROFILE_WORDS) begin
      longint other;
      void'(model_read(x, y, WIN_PROFILE + w, other));
      if (other != held_value) read_words.push_back(w);
    end

    // A step held open at the host, so core (1,1) integrates with the host quiet
    void'(model_run_start(1, 1));
    queue_beats(next_index, 1'b1);
    void'(model_run_step());
    start_run(1);
    wait_inputs_taken("double reset run");
    wait_phase(x, y, 2, 1, phase);
    if (phase != 1) fail("core (1,1) finished step 2 before it was seen in integrate");
    held = make_burst(tile_address(x, y, WIN_PROFILE + held_word), 0, 3, BURST_INCR);
    send_ar(held);
    repeat (3) @(posedge clk_host);

    // First reset; the old read must still be outstanding after it
    sample_reset(2, phase);
    recovery_reset_host(4);
    repeat (4) @(posedge clk_host);
    m_reg_read(REG_STATUS, status);
    if (!status[6]) fail($sformatf("the held read was answered before the second reset (REG_STATUS %h)", status));
    recovery_reset_host(4);

    // First cycle after the second reset: eight reads, all held until the old answer has drained
    foreach (read_words[i]) reads.push_back(make_burst(tile_address(x, y, WIN_PROFILE + read_words[i]), 0, 3, BURST_INCR));
    fork
      foreach (reads[i]) send_ar(reads[i]);
      foreach (reads[i]) begin
        longint data[$];
        logic [1:0] resp[$];
        longint want;
        void'(model_read(x, y, WIN_PROFILE + read_words[i], want));
        take_r(1, data, resp);
        if (resp[0] != AXI_RESP_OKAY || data[0] != want)
          report_error($sformatf("read %0d after the second host reset gives %h (response %0d), expected %h",
                                 i, data[0], resp[0], want));
      end
    join

    // The run went on without the host; its end-of-step word has count 0
    recovery_restore_host();
    finish_run(1, 1'b1);
    next_index += 1;
    m_check_run(1, 1'b1);
    clean_run(2, 2, 1'b1);
    m_final_checks();
  endtask

  // Stop at random points
  // The model cannot close the steps ahead of the array here, so the stopped runs' output words go
  // unchecked and each stopped run is checked at its end. The run after them is checked in full.
  task automatic test_stop_during_run();
    int length = 4;
    int queued = 0;
    int last;
    for (int round = 0; round < 3; round++) begin
      int delay = $urandom_range(round == 0 ? 40 : 1500);
      longint step_seen;
      longint step_later;
      longint status;
      longint stopped;
      longint first = model_step();

      model_output_unchecked(1);
      for (int k = 0; k < length; k++) queue_beats(next_index + k, 1'b1);
      queued += length;
      start_run(length);
      repeat (delay) @(posedge clk_host);
      m_reg_read(REG_STEP, step_seen);
      m_reg_write(REG_STOP, 1);
      m_reg_read(REG_STEP, step_later);
      m_reg_read(REG_STATUS, status);
      if (status[0] && !status[1]) report_error($sformatf("stop_pending is 0 with the run active (%h)", status));
      m_wait_run_done(round);
      m_reg_read(REG_STEP, stopped);
      $display("%s: stop written %0d host cycles into the run, REG_STEP %0d then %0d, the run ended after step %0d",
               test_name, delay, step_seen, step_later, stopped);

      // Boundaries: the step in progress at the stop or the one after it
      if (stopped < step_seen || stopped > step_later + 1 || stopped > first + length || stopped <= first)
        report_error($sformatf("run from step %0d stopped after step %0d, steps %0d to %0d seen at the stop",
                               first, stopped, step_seen, step_later + 1));
      recovery_expect_word("REG_STEPS_LEFT after the stop", GLOBAL_BASE + REG_STEPS_LEFT, 0);

      // The model runs as many steps; the beats of the later steps wait in both queues
      void'(model_run_start(length, 1));
      while (model_step() < stopped) begin
        void'(model_run_step());
        if (model_step_status() != 0) fail($sformatf("the network cannot close step %0d", model_step()));
        for (int ty = 0; ty < MESH_Y; ty++)
          for (int tx = 0; tx < MESH_X; tx++) fired += model_step_fired(tx, ty);
      end
      model_run_stop();
      done_steps = model_step();
      begin
        longint wait_start = mesh_cycles;
        while (eos_step != model_step()) begin
          @(posedge clk_host);
          if (mesh_cycles - wait_start > 200_000) fail($sformatf("end of step %0d never reached the output", model_step()));
        end
      end
      model_output_unchecked(0);
      m_check_run(round, 1'b1);
      next_index += length;
    end

    // A run through the steps whose beats wait, and two more
    for (int k = 0; k < 2; k++) queue_beats(next_index + k, 1'b1);
    last = queued + 2 - model_step();
    void'(model_run_start(last, 1));
    for (int k = 0; k < last; k++) begin
      void'(model_run_step());
      if (model_step_status() != 0) fail($sformatf("the network cannot close step %0d", model_step()));
    end
    done_steps = model_step();
    $display("%s: the last run takes %0d steps", test_name, last);
    start_run(last);
    finish_run(3, 1'b1);
    wait_inputs_taken("last run");
    m_check_run(3, 1'b1);
    m_final_checks();
  endtask

  // Release held across a mesh reset
  // Core (1,1) is disabled in the last step of a run, so the stop that ends the run finds it disabled
  // and it walks the buffer of that step's spikes. It is enabled again while stopped, a new run is
  // written, and once the root has released the run's step the mesh is reset. The documents give no
  // step after the reset, so the core's state, fired bitmap and counters must still be those of the
  // last step of the first run when it is read well after the walk has ended.
  task automatic test_release_held_mesh_reset();
    int x = 1;
    int y = 1;
    int phase;
    longint value;
    longint integrate_cycles;
    longint data[$];
    logic [1:0] resp[$];
    logic [1:0] run_resp;
    longint enable[$];
    longint start;
    longint stop_seen;
    longint walk_end;

    clean_run(0, 1, 1'b1);
    m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT + CCNT_INTEGRATE_CYCLES), 1, data, resp);
    integrate_cycles = data[0];

    // Step 2 held open at the host while the enable is cleared, so the stop after it finds the core disabled
    void'(model_run_start(1, 1));
    queue_beats(next_index, 1'b0);
    void'(model_run_step());
    done_steps++;
    next_index++;
    start_run(1);
    wait_inputs_taken("held step");
    wait_phase(x, y, 2, 1, phase);
    enable.push_back(0);
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;
    start = mesh_cycles;
    while (!irq) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 200_000) fail("the run with the disabled core never ended");
    end

    // Enabled again while stopped, and a new run whose release meets the walk
    start = mesh_cycles;
    stop_seen = mesh_cycles;
    enable[0] = 1;
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    model_output_unchecked(1);
    data.delete();
    data.push_back(1);
    m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), data, 8'hFF, run_resp);
    if (run_resp != AXI_RESP_OKAY) report_error($sformatf("REG_RUN after the stop answers %0d", run_resp));
    do begin
      m_reg_read(REG_STEP, value);
      if (mesh_cycles - start > 200_000) fail("the root never released step 3");
    end while (value != 3);
    m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
    $display("%s: step 3 released by mesh cycle %0d, %0d after the stop's irq, core (1,1) status %h (response %0d)",
             test_name, mesh_cycles, mesh_cycles - start, data[0], resp[0]);

    // Mesh reset, then a wait of many walks. The core had not taken the release of step 3 when its
    // status was read, and an update takes at least 128 core cycles, so no update can end before the reset.
    if (data[0][31:0] != 2) fail($sformatf("core (1,1) took the release of step 3 before the mesh reset (%h)", data[0]));

    // The discard walk after the stop reads as integrate, with done kept for step 2 and the enable of the stop
    if (data[0] != {28'd0, 1'b1, CORE_PHASE_INTEGRATE, 1'b0, 32'd2})
      report_error($sformatf("core (1,1) status %h in its walk after the stop, expected %h", data[0],
                             {28'd0, 1'b1, CORE_PHASE_INTEGRATE, 1'b0, 32'd2}));
    @(posedge clk_host);
    sample_reset(1, 0);
    $display("%s: mesh reset at mesh cycle %0d", test_name, mesh_cycles);
    rst_mesh_n = 1'b0;
    repeat (10) @(posedge clk_host);
    rst_mesh_n = 1'b1;
    repeat (int'(20 * integrate_cycles) + 2000) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    m_reg_write(REG_IRQ_STATUS, value);
    m_reg_read(REG_STEP, value);
    if (value != 0) report_error($sformatf("REG_STEP is %0d after the mesh reset", value));

    // The core's words against the model, which has run no step since step 2
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
    $display("%s: core (1,1) status %h after the mesh reset", test_name, data[0]);
    if (data[0][31:0] != 2)
      report_error($sformatf("core (1,1) is at step %0d after the mesh reset, where the last it took was the stop of step 2",
                             data[0][31:0]));

    // Once the walk ends the core waits for a release, still at the stop of step 2 and with done
    // cleared by the mesh reset
    while (data[0][34:33] != CORE_PHASE_WAIT) begin
      if (mesh_cycles - stop_seen > 200_000) fail("core (1,1) never ended its walk after the mesh reset");
      m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
    end
    walk_end = mesh_cycles;
    $display("%s: core (1,1) waits for a release by mesh cycle %0d, %0d after the stop's irq, status %h", test_name,
             walk_end, walk_end - stop_seen, data[0]);
    if (data[0] != {28'd0, 1'b0, CORE_PHASE_WAIT, 1'b0, 32'd2})
      report_error($sformatf("core (1,1) status %h once its walk has ended, expected %h", data[0],
                             {28'd0, 1'b0, CORE_PHASE_WAIT, 1'b0, 32'd2}));
    m_tile_check(x, y, WIN_STATE, WIN_STATE_WORDS, "neuron state of (1,1) after the mesh reset");
    m_tile_check(x, y, WIN_FIRED, WIN_FIRED_WORDS, "fired bitmap of (1,1) after the mesh reset");
    m_tile_check(x, y, WIN_CORE_REG + CREG_STEP_COUNT, CORE_COUNTERS, "step counters of (1,1) after the mesh reset");

    // A run after the mesh reset alone must end, with core (1,1) the only one enabled
    m_reg_write(REG_INPUT_GATING, 0);
    m_reg_write(REG_RUN, 1);
    start = mesh_cycles;
    while (!irq && mesh_cycles - start < 100_000) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    $display("%s: a run after the mesh reset gives causes %b by mesh cycle %0d", test_name, value[IRQ_W-1:0],
             mesh_cycles);
    if (value[IRQ_W-1:0] != (1 << IRQ_RUN_DONE))
      report_error($sformatf("a run after the mesh reset gives causes %b in 100,000 mesh cycles", value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    m_reg_write(REG_INPUT_GATING, 1);

    // The array reset aborts that run if it hung
    array_reset_and_reload();
    m_reg_read(REG_IRQ_STATUS, value);
    m_reg_write(REG_IRQ_STATUS, value);
    clean_run(1, 2, 1'b1);
    m_final_checks();
  endtask

  // Broadcast
  // One tree from the far corner core to every core and the host, X then Y, and one from the host to
  // every core. Each receiving core's axon feeds its own neuron, so a missed copy shows in the state.
  function automatic void recovery_broadcast();
    bit enabled[MESH_X][MESH_Y] = '{default: 1'b1};
    chw_group_desc_t one = range_desc(1, 4, 0, 1'b0, 0, 0);
    chw_target_t targets[TARGETS];
    int top = MESH_Y - 1;
    int right = MESH_X - 1;
    range_tiles(enabled);

    // Group 5 from (right, top): west along the top row, then south down each column, W to the host at (0,0)
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        range_mcast(x, y, 5, range_ports(1, 1'b0, 1'b0, y > 0, (y == top && x > 0) || (x == 0 && y == 0)));
      end
    end
    // Group 6 from the host: east along row 0, then north up each column
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        range_mcast(x, y, 6, range_ports(1, y < top, y == 0 && x < right, 1'b0, 1'b0));
      end
    end

    // The source neuron fires every step
    range_profile(right, top, 1, range_profile_lo(0, 0, 1000, 0, RESET_ZERO, 1'b0, 0), 500);
    targets = '{default: '0};
    targets[1] = range_target(CORES + 1, 1'b0, 5, 12);
    range_targets(right, top, 1, targets);
    range_word(right, top, WIN_STATE + 1, range_state(1, 0, 0, 0));

    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int axon = 12; axon <= 13; axon++) begin
          range_cursor = 64 * (200 + axon);
          range_axon(x, y, axon, 1'b1, 1, range_cursor, one);
          range_entry(x, y, one, 30 + axon, 0, axon - 8);
        end
      end
    end

    for (int step = 0; step < 3; step++) range_input(step, range_beat(range_group_route(6), CORES, 13, 200));
    range_run(3, 1, 3);
    range_push(RANGE_OUTPUTS, 0, 0, 0, 1, 2, 0, "one spike of the tree at the host in step 2");
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) range_check_neurons(x, y, 42, 2);
    end
  endfunction

  // Every core's two neurons got their copies, or the stimulus missed
  function automatic void recovery_broadcast_aim();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int n = 42; n <= 43; n++) begin
          longint word;
          void'(model_read(x, y, WIN_STATE + n, word));
          if (word == 0)
            range_refuse($sformatf("the stimulus misses its aim: neuron %0d of (%0d,%0d) got nothing", n, x, y));
        end
      end
    end
  endfunction

  // Scenarios of this file
  initial begin : recovery_tests
    string names[] = '{"watchdog_array_reset", "reset_stopped_core", "host_double_reset", "stop_during_run",
                       "broadcast", "array_reset_first_access", "release_held_mesh_reset"};
    bit mine = 1'b0;
    wait (scenario_go);
    foreach (names[i]) mine |= scenario == names[i];
    if (mine) begin
      scenario_takers++;
      if (scenario == "broadcast") begin
        // The range file looks for its own script at scenario_go, so this one is built a cycle later
        @(posedge clk_host);
        recovery_broadcast();
        range_play();
        recovery_broadcast_aim();
      end else if (scenario == "array_reset_first_access") begin
        test_array_reset_first_access();
      end else begin
        recovery_setup();
        case (scenario)
          "watchdog_array_reset": test_watchdog_array_reset();
          "reset_stopped_core": test_reset_stopped_core();
          "host_double_reset": test_host_double_reset();
          "release_held_mesh_reset": test_release_held_mesh_reset();
          default: test_stop_during_run();
        endcase
      end
      scenario_done = 1'b1;
    end
  end
