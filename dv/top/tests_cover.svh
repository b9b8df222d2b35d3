// Resets in a chosen phase and AXI bursts, for the cover points in Verilator

  // A run with each step held open at the host until the watched core is caught in the phase asked
  // for, which the last steps give up on. Returns the phase the core was seen in.
  task automatic cover_hold_in_phase(input int length, input int target_phase, output int phase);
    int x = MESH_X - 1;
    int y = 0;
    int step;
    int first = model_step();
    void'(model_run_start(length, 1));
    model_output_unchecked(1);
    for (int k = 0; k < length; k++) void'(model_run_step());
    queue_beats(next_index, 1'b1);
    start_run(length);

    // A second run while this one is active is refused
    begin
      longint data[$];
      logic [1:0] resp;
      data.push_back(1);
      m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), data, 8'hFF, resp);
      if (resp != AXI_RESP_SLVERR) report_error($sformatf("REG_RUN during a run answers %0d", resp));
    end
    step = 1;
    forever begin
      queue_beats(next_index + step, 1'b0);
      wait_phase(x, y, first + step + 1, target_phase, phase);
      if (phase == target_phase || step == length - 2) break;
      queue_marker();
      step++;
    end

    if (phase != target_phase)
      $display("%s: core (%0d,%0d) not caught in phase %0d, reset in phase %0d", test_name, x, y, target_phase,
               phase);

    // The beats of the open step go in before the reset, so the model has seen exactly those
    wait_inputs_taken("held step");
  endtask

  // After a mesh or array reset that aborted the run: the abort cause, step 0 and the tile control
  // words, then a clean run from a reloaded state. The model restarts at step 0 and the generator's
  // beats go on from the next index.
  task automatic cover_after_abort(input int length, input string what);
    longint value;
    m_reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_ABORT]) report_error($sformatf("no abort cause after the %s (%b)", what, value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    m_reg_read(REG_STEP, value);
    if (value != 0) report_error($sformatf("REG_STEP is %0d after the %s", value, what));
    for (int y = 0; y < MESH_Y; y++)
      for (int x = 0; x < MESH_X; x++) m_tile_check(x, y, WIN_TILE_CTRL, 4, {"tile control after the ", what});
    array_reset_and_reload();
    next_index += length;
    clean_run(1, 3, 1'b1);
  endtask

  task automatic cover_array_reset_in_phase(input int target_phase);
    int length = 6;
    int phase;
    longint value;
    longint start;
    cover_hold_in_phase(length, target_phase, phase);
    sample_reset(3, phase);
    m_reg_write(REG_ARRAY_RESET, 1);
    start = mesh_cycles;
    do begin
      m_reg_read(REG_ARRAY_RESET, value);
      if (mesh_cycles - start > 100_000) fail("REG_ARRAY_RESET never returned to 0");
    end while (value[0]);
    model_array_reset();
    model_output_unchecked(1);
    shadow_run = 0;
    cover_after_abort(length, "array reset");
  endtask

  task automatic cover_mesh_reset_in_phase(input int target_phase);
    int length = 6;
    int phase;
    cover_hold_in_phase(length, target_phase, phase);
    sample_reset(1, phase);
    rst_mesh_n = 1'b0;
    repeat (30) @(posedge clk_host);

    // Registers are served during the reset
    expect_status_bits("mesh in reset", 64'h10, 64'h10);
    @(posedge clk_mesh);
    rst_mesh_n = 1'b1;
    model_array_reset();
    model_output_unchecked(1);
    shadow_run = 0;
    first_cycle_accesses("mesh reset", 1, 0, WIN_MCAST + 5);
    cover_after_abort(length, "mesh reset");
  endtask

  // Every burst type, size and legal WRAP length on one tile with partial strobes, a hole (DECERR), a
  // disabled core (SLVERR) and twelve reads in flight, each answer against the model. These are the
  // burst checks of the management test without its globals, blocks and meeting writes.
  task automatic cover_axi_bursts();
    void'(gen_build(seed, MESH_X, MESH_Y, 1));
    enable_and_init();
    check_bursts(1, 1);
    write_and_check("hole", tile_address(0, 0, window_holes[0]), 0, 3, BURST_INCR, 1'b0);
    check_disabled(0, 1);
    outstanding_reads(12);
  endtask

  // Scenario reset_in_phase: +reset_domain=core, mesh or array, and +reset_phases lists the phases, one
  // reset and clean run each (12 resets in integrate, then in update and emit). A core reset takes one.
  initial begin : cover_tests
    string domain;
    string phases;
    wait (scenario_go);
    if (scenario == "axi_bursts") begin
      scenario_takers++;
      shadow_host_reset();
      cover_axi_bursts();
      scenario_done = 1'b1;
    end
    if (scenario == "reset_in_phase") begin
      scenario_takers++;
      if (!$value$plusargs("reset_domain=%s", domain)) domain = "array";
      if (!$value$plusargs("reset_phases=%s", phases)) phases = "1";
      shadow_host_reset();
      next_index = 0;
      m_configure();
      m_start_array();
      shadow_gating = 1;
      shadow_watchdog = 500_000;
      shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
      for (int i = 0; i < phases.len(); i++) begin
        automatic int target_phase = phases[i] - "0";
        if (target_phase < 0 || target_phase > 2) fail($sformatf("unknown phase in %s", phases));
        case (domain)
          "core": test_core_reset(target_phase);
          "mesh": cover_mesh_reset_in_phase(target_phase);
          "array": cover_array_reset_in_phase(target_phase);
          default: fail($sformatf("unknown reset domain %s", domain));
        endcase
        if (domain == "core") break;
      end
      if (domain != "core") m_final_checks();
      scenario_done = 1'b1;
    end
  end
