// Mesh resets swept over the delivery of a step and over a release's arrival at a core

  int sweep_points;
  longint sweep_reset_end;

  // Mesh reset of a few host cycles, released on a mesh edge
  task automatic sweep_mesh_reset();
    sample_reset(1, 0);
    rst_mesh_n = 1'b0;
    repeat (10) @(posedge clk_host);
    @(posedge clk_mesh);
    rst_mesh_n = 1'b1;
    sweep_reset_end = host_cycles;
  endtask

  task automatic sweep_clear_causes(input string what, input logic [IRQ_W-1:0] must);
    longint value;
    m_reg_read(REG_IRQ_STATUS, value);
    if ((value[IRQ_W-1:0] & must) != must)
      report_error($sformatf("%s: causes %b, %b expected among them", what, value[IRQ_W-1:0], must
                   ));
    m_reg_write(REG_IRQ_STATUS, value);
  endtask

  // Core status words of every tile, read once every core is enabled
  task automatic sweep_read_status(output longint status[MESH_X][MESH_Y], output longint counts[$]);
    longint data[$];
    logic [1:0] resp[$];
    counts.delete();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
        status[x][y] = resp[0] == AXI_RESP_OKAY ? data[0] : -1;
        m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT), CORE_COUNTERS, data, resp);
        foreach (data[i]) counts.push_back(resp[i] == AXI_RESP_OKAY ? data[i] : -1);
      end
    end
  endtask

  // Mesh reset while the cores receive spike flits
  // A one-step run whose marker is withheld, so the step stays open however late the reset falls.
  // The reset sweeps the mesh cycles of a reference step, from its write to its end. After it the
  // run must show as aborted, the tiles' words and counters as a mesh reset leaves them, and no
  // core may start a step: each waits for a release at the aborted step or the one before, and its
  // step counters do not move. Then the enables, the init command, the state and a two-step run
  // from the start of the network, with the beats the port had not taken, must match the model.
  task automatic test_mesh_reset_delivery();
    longint length;
    longint start;
    longint offset;
    longint status[MESH_X][MESH_Y];
    longint later[MESH_X][MESH_Y];
    longint counts[$];
    longint counts_later[$];
    int run_number = 1;
    int aborted_step;
    int ended_early = 0;
    bit enabled[MESH_X][MESH_Y];

    for (int y = 0; y < MESH_Y; y++)
      for (int x = 0; x < MESH_X; x++) enabled[x][y] = gen_core_enabled(x, y) != 0;

    // Reference step: write to run_done in mesh cycles, then the array back at the network's start
    void'(model_run_start(1, 1));
    queue_beats(0, 1'b1);
    void'(model_run_step());
    done_steps++;
    start_run(1);
    start = mesh_cycles;
    wait (irq);
    length = mesh_cycles - start;
    finish_run(0, 1'b1);
    wait_inputs_taken("reference step");
    m_check_run(0, 1'b1);
    $display("%s: the reference step takes %0d mesh cycles from its write to run_done", test_name,
             length);

    for (int point = 0; point < sweep_points; point++) begin
      offset = length * point / sweep_points;
      aborted_step = int'(model_step()) + 1;

      // The open step, its beats not given to the model
      for (int i = 0; i < gen_beat_count(1); i++) begin
        input_beats.push_back(gen_get_beat(1, i));
        inputs_pending++;
      end
      model_output_unchecked(1);
      start_run(1);
      repeat (offset) @(posedge clk_mesh);
      if (irq) ended_early++;
      $display("%s: mesh reset %0d mesh cycles after the write of step %0d", test_name, offset,
               aborted_step);
      sweep_mesh_reset();
      model_array_reset();
      model_output_unchecked(1);

      // The run is aborted, and the mesh's words are those of a reset
      sweep_clear_causes("after the mesh reset", 1 << IRQ_ABORT);
      expect_status_bits("after the mesh reset", 64'h7, 64'h4);
      recovery_expect_word("REG_STEP after the mesh reset", GLOBAL_BASE + REG_STEP, 0);
      recovery_expect_word("REG_STEPS_LEFT after the mesh reset", GLOBAL_BASE + REG_STEPS_LEFT, 0);
      $display("%s: tile words read from %0d host cycles after the mesh reset", test_name,
               host_cycles - sweep_reset_end);
      for (int y = 0; y < MESH_Y; y++) begin
        for (int x = 0; x < MESH_X; x++) begin
          m_tile_check(x, y, WIN_TILE_CTRL, 4, "tile control after the mesh reset");
          m_tile_check(x, y, WIN_ROUTER_COUNT, ROUTER_ERROR_COUNTERS,
                       "router drops after the mesh reset");
        end
      end

      // No core starts a step: twice, a reference step's length apart
      repeat (2 * length) @(posedge clk_mesh);
      enable_cores_now(enabled);
      sweep_read_status(status, counts);
      repeat (length) @(posedge clk_mesh);
      sweep_read_status(later, counts_later);
      for (int y = 0; y < MESH_Y; y++) begin
        for (int x = 0; x < MESH_X; x++) begin
          longint want = {28'd0, 1'b0, CORE_PHASE_WAIT, 1'b1, 32'd0};
          if (!enabled[x][y]) continue;
          if (status[x][y][63:32] != want[63:32] || status[x][y][31:0] + 1 < aborted_step ||
              status[x][y][31:0] > aborted_step || later[x][y] != status[x][y])
            report_error($sformatf(
                         "core (%0d,%0d) status %h and later %h after the mesh reset in step %0d",
                         x,
                         y,
                         status[x][y],
                         later[x][y],
                         aborted_step
                         ));
        end
      end
      foreach (counts[i]) begin
        if (counts_later[i] != counts[i])
          report_error($sformatf(
                       "step counter %0d of core (%0d,%0d) went from %0d to %0d after the reset",
                       i % CORE_COUNTERS,
                       (i / CORE_COUNTERS) % MESH_X,
                       i / CORE_COUNTERS / MESH_X,
                       counts[i],
                       counts_later[i]
                       ));
      end

      // Init, state and a run from the network's start, the beats left at the port going first
      enable_and_init();
      reload_state(-1, -1);
      m_check_every_tile(WIN_INBOX, WIN_INBOX_WORDS, "inbox after the init");
      m_check_every_tile(WIN_ACC, WIN_ACC_WORDS, "accumulators after the init");
      model_output_unchecked(0);
      $display("%s: %0d beats of step %0d not taken before the mesh reset", test_name,
               input_beats.size(), aborted_step);
      foreach (input_beats[i]) model_input_beat(input_beats[i]);
      next_index = 0;
      clean_run(run_number++, 2, 1'b1);
      m_check_every_tile(WIN_ACC, WIN_ACC_WORDS, "accumulators after the run");
      m_check_every_tile(WIN_INBOX, WIN_INBOX_WORDS, "inbox after the run");
    end
    $display("%s: %0d sweep points, the step closed before the reset at %0d of them", test_name,
             sweep_points, ended_early);
    if (ended_early != 0) report_error("an open step closed without its marker");

    // The core totals count the aborted steps, so an array reset brings them back to the model's
    array_reset_and_reload();
    sweep_clear_causes("after the array reset", '0);
    next_index = 0;
    clean_run(run_number, 2, 1'b1);
    m_final_checks();
  endtask

  // Enables written with the array stopped, so in force at once, and mirrored into the model
  task automatic enable_cores_now(input bit enabled[MESH_X][MESH_Y]);
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        longint enable[$];
        enable.push_back(longint'(enabled[x][y]));
        m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
      end
    end
  endtask

  // Release held across a mesh reset, swept
  // As in test_release_held_mesh_reset, core (1,1) walks its buffer after a stop that found it
  // disabled, is enabled again, and a one-step run is written. The mesh reset falls a swept number
  // of host cycles after that write: at the write, halfway to the release's take, and at evenly
  // spread points (+release_points) over the span in which a first round saw the core take it,
  // from 20 cycles before the last read that showed the old step to 20 cycles after the first that
  // showed the new one. None falls late enough for the core's integrate of the empty buffer to end. The core must then wait
  // for a release with the neuron state and fired bitmap of the held step, and its step counters
  // must be those of the held step, or, if it took the release, show nothing counted.
  task automatic sweep_release_round(input longint offset, input bit measure,
                                     output longint earliest, output longint taken);
    int x = 1;
    int y = 1;
    int phase;
    int held;
    longint value;
    longint data[$];
    logic [1:0] resp[$];
    logic [1:0] run_resp;
    longint enable[$];
    longint start;
    longint want;

    // A step to walk, the core disabled in its integrate
    next_index = 0;
    void'(model_run_start(1, 1));
    queue_beats(next_index, 1'b0);
    void'(model_run_step());
    done_steps++;
    next_index++;
    held = int'(model_step());
    start_run(1);
    wait_inputs_taken("held step");
    wait_phase(x, y, held, 1, phase);
    enable.push_back(0);
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;
    start = host_cycles;
    while (!irq) begin
      @(posedge clk_host);
      if (host_cycles - start > 200_000) fail("the run with the disabled core never ended");
    end

    // Enabled again while stopped, a new run, and the reset
    enable[0] = 1;
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    model_output_unchecked(1);
    data.delete();
    data.push_back(1);
    m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), data, 8'hFF, run_resp);
    start = host_cycles;
    if (run_resp != AXI_RESP_OKAY)
      report_error($sformatf("REG_RUN after the stop answers %0d", run_resp));
    earliest = 0;
    if (measure) begin
      longint issued = 0;
      do begin
        earliest = issued;
        issued = host_cycles - start;
        m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
        if (host_cycles - start > 200_000)
          fail($sformatf("core (1,1) never took the release of step %0d", held + 1));
      end while (data[0][31:0] != held + 1);
      taken = host_cycles - start;
    end else begin
      repeat (offset) @(posedge clk_host);
      taken = offset;
    end
    sweep_mesh_reset();

    // The walk ends, and the core waits with the held step's state
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    start = host_cycles;
    do begin
      m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
      if (host_cycles - start > 200_000)
        fail("core (1,1) never ended its walk after the mesh reset");
    end while (data[0][34:33] != CORE_PHASE_WAIT);
    repeat (512) @(posedge clk_core[MESH_X+1]);
    m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
    $display("%s: mesh reset %0d host cycles after the run's write, core (1,1) status %h after it",
             test_name, taken, data[0]);

    // The enable in the status is the one of the last release or stop the core took
    want = {28'd0, 1'b0, CORE_PHASE_WAIT, data[0][31:0] == held + 1, 32'd0};
    if (data[0][63:32] != want[63:32] || (data[0][31:0] != held && data[0][31:0] != held + 1))
      report_error($sformatf(
                   "core (1,1) status %h after a mesh reset %0d host cycles after the run's write",
                   data[0],
                   taken
                   ));
    m_tile_check(x, y, WIN_STATE, WIN_STATE_WORDS, "neuron state of (1,1) after the mesh reset");
    m_tile_check(x, y, WIN_FIRED, WIN_FIRED_WORDS, "fired bitmap of (1,1) after the mesh reset");
    if (data[0][31:0] == held) begin
      m_tile_check(x, y, WIN_CORE_REG + CREG_STEP_COUNT, CORE_COUNTERS,
                   "step counters of (1,1) after the mesh reset");
    end else begin
      m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT), CORE_COUNTERS, data, resp);
      foreach (data[i]) begin
        if (i != CCNT_STALLS && i != CCNT_INTEGRATE_CYCLES && i != CCNT_UPDATE_CYCLES &&
            data[i] != 0)
          report_error(
              $sformatf(
              "step counter %0d of (1,1) is %0d after the release of step %0d", i, data[i], held + 1
              ));
      end
    end
    m_reg_read(REG_STEP, value);
    if (value != 0) report_error($sformatf("REG_STEP is %0d after the mesh reset", value));

    // A run with core (1,1) alone must end
    m_reg_read(REG_IRQ_STATUS, value);
    m_reg_write(REG_IRQ_STATUS, value);
    m_reg_write(REG_INPUT_GATING, 0);
    m_reg_write(REG_RUN, 1);
    start = mesh_cycles;
    while (!irq && mesh_cycles - start < 100_000) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_W-1:0] != (1 << IRQ_RUN_DONE))
      report_error($sformatf(
                   "a run after the mesh reset %0d host cycles after the write gives causes %b",
                   taken,
                   value[IRQ_W-1:0]
                   ));
    m_reg_write(REG_IRQ_STATUS, value);
    m_reg_write(REG_INPUT_GATING, 1);

    array_reset_and_reload();
    sweep_clear_causes("after the array reset", '0);
  endtask

  task automatic test_release_window();
    longint earliest;
    longint taken;
    longint offsets[$];
    int points;

    if (!$value$plusargs("release_points=%d", points)) points = 5;
    sweep_release_round(0, 1'b1, earliest, taken);
    offsets = '{0, earliest / 2};
    for (int i = 0; i < points; i++)
      offsets.push_back(earliest - 20 + (taken - earliest + 40) * i / (points - 1));
    $display(
        "%s: core (1,1) took the release of step 2 %0d to %0d host cycles after the run's write",
        test_name, earliest, taken);
    foreach (offsets[i]) begin
      longint ignored;
      sweep_release_round(offsets[i], 1'b0, ignored, ignored);
    end
    next_index = 0;
    clean_run(1, 2, 1'b1);
    m_final_checks();
  endtask

  // Scenarios of this file
  initial begin : reset_sweep_tests
    string names[] = '{"mesh_reset_delivery", "release_window"};
    bit mine = 1'b0;
    wait (scenario_go);
    foreach (names[i]) mine |= scenario == names[i];
    if (mine) begin
      scenario_takers++;
      if (!$value$plusargs("sweep_points=%d", sweep_points)) sweep_points = 8;
      recovery_setup();
      if (scenario == "mesh_reset_delivery") test_mesh_reset_delivery();
      else test_release_window();
      scenario_done = 1'b1;
    end
  end
