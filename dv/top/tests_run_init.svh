// Init command written to a core during a run

  import "DPI-C" function longint model_lif_update(
    input longint state,
    input longint profile_lo,
    input longint profile_hi,
    input int slot_value,
    output int fired,
    output int payload
  );

  // Releases seen at the host: each rise of s_axis_tready in a gated run
  int host_releases = 0;
  longint host_release_cycle;
  bit tready_before = 1'b0;

  always @(posedge clk_host) begin
    if (s_axis_tready && !tready_before) begin
      host_releases <= host_releases + 1;
      host_release_cycle <= host_cycles;
    end
    tready_before <= s_axis_tready;
  end

  // Core x (the sink) and the core left disabled
  int init_x;
  int init_y;
  int off_x;
  int off_y;
  int init_spikes;
  int init_generator_index;
  string init_points[$];

  // Spikes from the host to core x in the current step, in the order sent
  int sink_axons[$];
  int sink_payloads[$];

  // Outcomes seen, for the summary
  int outcome_counts[string];

  function automatic void split_points(input string list);
    string token = "";
    init_points.delete();
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        if (token.len() != 0) init_points.push_back(token);
        token = "";
      end else begin
        token = {token, string'(list[i])};
      end
    end
  endfunction

  // Spikes to x that the host sends only at the init write and after its answer
  longint held_beats[$];

  function automatic void send_held(input int count);
    for (int i = 0; i < count && held_beats.size() != 0; i++) begin
      input_beats.push_back(held_beats.pop_front());
      inputs_pending++;
    end
  endfunction

  // Beats of one step: the unicast spikes to x first, then the generator's beats, which never reach x.
  // In the step of the init (marker 0) the host holds back the last two thirds of the spikes to x.
  task automatic queue_init_step(input bit marker);
    sink_axons.delete();
    sink_payloads.delete();
    while (sink_axons.size() < init_spikes) begin
      int axon = $urandom_range(gen_knob_axons - 1);
      bit seen = 1'b0;
      foreach (sink_axons[i]) seen |= sink_axons[i] == axon;
      if (!seen) begin
        sink_axons.push_back(axon);
        sink_payloads.push_back($urandom_range(1) != 0 ? 256 : int'($urandom_range(255)));
      end
    end
    held_beats.delete();
    foreach (sink_axons[i]) begin
      longint beat = (64'd1 << 32) | (longint'(16 * init_y + init_x) << 21) | (longint'(sink_axons[i]) << 9) |
          longint'(sink_payloads[i]);
      model_input_beat(beat);
      if (!marker && i >= init_spikes / 3) begin
        held_beats.push_back(beat);
      end else begin
        input_beats.push_back(beat);
        inputs_pending++;
      end
    end
    queue_beats(init_generator_index, marker);
    init_generator_index++;
  endtask

  task automatic model_init_step();
    void'(model_run_step());
    if (model_step_status() != 0)
      fail($sformatf("the model cannot close step %0d (status %0d)", model_step(), model_step_status()));
    outputs += model_output_count(model_step());
    for (int y = 0; y < MESH_Y; y++)
      for (int x = 0; x < MESH_X; x++) fired += model_step_fired(x, y);
  endtask

  // Waits for the run's end, or reports where it stopped. A step of these networks closes within a
  // few thousand mesh cycles, so a step number that stands for 40,000 is a hang.
  task automatic wait_init_run(input int run);
    longint start = mesh_cycles;
    longint status;
    longint step = -1;
    while (!irq) begin
      longint now;
      repeat (500) @(posedge clk_host);
      if (irq) break;
      m_reg_read(REG_STEP, now);
      if (now != step) begin
        step = now;
        start = mesh_cycles;
      end else if (mesh_cycles - start > 40_000) begin
        int core_step;
        int phase;
        bit done;
        m_reg_read(REG_STATUS, status);
        core_phase(init_x, init_y, core_step, phase, done);
        fail($sformatf({"run %0d hung: REG_STEP stayed %0d for %0d mesh cycles, REG_STATUS %h, core ",
                        "(%0d,%0d) reads step %0d phase %0d done %0d, s_axis_tready %0d with %0d beats queued"},
                       run, step, mesh_cycles - start, status, init_x, init_y, core_step, phase, done,
                       s_axis_tready, inputs_pending));
      end
    end
    m_reg_read(REG_IRQ_STATUS, status);
    if ((status & IRQ_FAILURES) != 0)
      fail($sformatf("run %0d raised interrupt causes %b", run, status[IRQ_W-1:0]));
    if (!status[IRQ_RUN_DONE]) fail($sformatf("run %0d: interrupt without run_done (%b)", run, status[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, status);
    start = mesh_cycles;
    while (eos_step != model_step() || inputs_pending != 0) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 200_000) fail($sformatf("end of step %0d never reached the output", model_step()));
    end
  endtask

  // Polls core x until it has reported done for step
  task automatic wait_sink_done(input int step, input string what);
    int core_step;
    int phase;
    bit done;
    longint start = mesh_cycles;
    forever begin
      core_phase(init_x, init_y, core_step, phase, done);
      if (core_step == step && done) return;
      if (mesh_cycles - start > 200_000)
        fail($sformatf("core (%0d,%0d) never finished step %0d %s: it reads step %0d phase %0d done %0d", init_x,
                       init_y, step, what, core_step, phase, done));
    end
  endtask

  // One run with the init command written to x in its step k. A point dN writes it N host cycles after
  // the release of step s has reached the host, and pN once x reads phase N of s (3: done).
  task automatic init_run(input int run, input int length, input int k, input string point);
    int s = model_step() + k;
    int base;
    int delay = -1;
    int target_phase = -1;
    int seen_step;
    int seen_phase;
    bit seen_done;
    longint state_before[NEURONS];
    longint plain[NEURONS];
    longint empty[NEURONS];
    longint profile[32];
    longint issued;
    longint value[$];
    longint data[$];
    logic [1:0] resp[$];
    int as_plain = 0;
    int as_empty = 0;
    int first_kept = -1;
    string outcome;
    int parity = s % 2;

    if (point.len() < 2 || (point[0] != "d" && point[0] != "p")) fail($sformatf("bad init point %s", point));
    if (point[0] == "d") delay = point.substr(1, point.len() - 1).atoi();
    else target_phase = point.substr(1, point.len() - 1).atoi();

    // Steps up to s in the model, with x's state before s kept
    void'(model_run_start(length, 1));
    for (int i = 1; i < k; i++) begin
      queue_init_step(1'b1);
      model_init_step();
    end
    for (int n = 0; n < NEURONS; n++) void'(model_read(init_x, init_y, WIN_STATE + n, state_before[n]));
    for (int w = 0; w < 32; w++) void'(model_read(init_x, init_y, WIN_PROFILE + w, profile[w]));
    queue_init_step(1'b0);
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
    model_init_step();

    // The two states of x the init can leave after step s: the update of s as the model has it, or
    // an update of s that found its slot cleared
    for (int n = 0; n < NEURONS; n++) begin
      int fired_bit;
      int payload;
      longint state = state_before[n];
      if (state[62:60] != 0) fail("core x must hold point neurons only");
      void'(model_read(init_x, init_y, WIN_STATE + n, plain[n]));
      empty[n] = model_lif_update(state, profile[2*state[59:56]], profile[2*state[59:56]+1], 0, fired_bit, payload);
    end

    // The run, and the init at its point of step s
    base = host_releases;
    start_run(length);
    begin
      longint start = mesh_cycles;
      while (host_releases < base + k) begin
        @(posedge clk_host);
        if (mesh_cycles - start > 60_000 * k)
          fail($sformatf("run %0d: the release of step %0d never reached the host", run, s));
      end
    end
    if (delay >= 0) begin
      while (host_cycles < host_release_cycle + delay) @(posedge clk_host);
    end else begin
      longint start = mesh_cycles;
      do begin
        core_phase(init_x, init_y, seen_step, seen_phase, seen_done);
        if (mesh_cycles - start > 200_000)
          fail($sformatf("core x never reached phase %0d of step %0d: it reads step %0d phase %0d done %0d",
                         target_phase, s, seen_step, seen_phase, seen_done));
      end while (!(seen_step == s && (target_phase == 3 ? seen_done : seen_phase == target_phase || seen_done)));
    end
    issued = host_cycles - host_release_cycle;
    value.push_back(1);
    send_held(init_spikes / 3);
    m_tile_write(init_x, init_y, WIN_CORE_REG + CREG_COMMAND, value);
    send_held(init_spikes);

    // Step s held open until every spike to x has landed and x is done
    wait_inputs_taken($sformatf("step %0d before its marker", s));
    wait_sink_done(s, "after the init");
    repeat (500) @(posedge clk_mesh);

    // x's state must be one of the two, for every neuron alike. x is idle, so the state is read
    // through the backdoor where it serves the core, since the window takes about 26 mesh cycles a
    // word at 1:4.
    if (backdoor != 0 && backdoor_serves_core(init_x, init_y)) begin
      backdoor_fetch();
      for (int n = 0; n < NEURONS; n++) begin
        logic [MGMT_DATA_W-1:0] word = backdoor_peek(init_x, init_y, WIN_STATE + n);
        as_plain += int'(word === plain[n]);
        as_empty += int'(word === empty[n]);
      end
    end else begin
      for (int n = 0; n < NEURONS; n += 256) begin
        m_axi_read(tile_address(init_x, init_y, WIN_STATE + n), 256, data, resp);
        foreach (data[i]) begin
          if (resp[i] != AXI_RESP_OKAY) report_error($sformatf("state read of neuron %0d answers %0d", n + i, resp[i]));
          as_plain += int'(data[i] == plain[n+i]);
          as_empty += int'(data[i] == empty[n+i]);
        end
      end
    end
    if (as_plain == NEURONS && as_empty == NEURONS) begin
      outcome = "the same with the init before or after the update";
    end else if (as_plain == NEURONS) begin
      outcome = "of an init after the update";
    end else if (as_empty == NEURONS) begin
      outcome = "of an init before the update";
      for (int n = 0; n < NEURONS; n++) void'(model_write(init_x, init_y, WIN_STATE + n, empty[n], 8'hFF));
    end else begin
      outcome = "of neither";
      report_error($sformatf({"run %0d: after the init in step %0d core x's state matches the update of the step ",
                              "in %0d neurons and an update with its slot cleared in %0d, of %0d"}, run, s, as_plain,
                             as_empty, NEURONS));
    end

    // The init clears what the inbox had taken before it, so the spikes of step s to x that are left
    // must be the last ones sent
    foreach (sink_axons[i]) begin
      m_axi_read(tile_address(init_x, init_y, WIN_INBOX + WIN_INBOX_WORDS / 2 * parity + sink_axons[i]), 1, data,
                 resp);
      if (data[0] == longint'(10'h200 | sink_payloads[i])) begin
        if (first_kept < 0) first_kept = i;
      end else if (data[0] != 0 || first_kept >= 0) begin
        report_error($sformatf("run %0d: inbox entry of axon %0d, spike %0d of %0d to core x in step %0d, is %h",
                               run, sink_axons[i], i, sink_axons.size(), s, data[0]));
      end
    end
    if (first_kept < 0) first_kept = sink_axons.size();
    for (int i = first_kept; i < sink_axons.size(); i++)
      void'(model_write(init_x, init_y, WIN_INBOX + WIN_INBOX_WORDS / 2 * parity + sink_axons[i],
                        longint'(10'h200 | sink_payloads[i]), 8'hFF));
    $display("%s", $sformatf({"%s: run %0d of %0d steps, init in step %0d at %s, %0d host cycles after the ",
                              "release%s, state %s, %0d of %0d spikes kept, mesh cycle %0d"}, test_name, run, length, s, point,
                             issued, target_phase >= 0 ? $sformatf(" with x in phase %0d done %0d", seen_phase,
                                                                   seen_done) : "", outcome,
                             sink_axons.size() - first_kept, sink_axons.size(), mesh_cycles));
    if (!outcome_counts.exists(outcome)) outcome_counts[outcome] = 0;
    outcome_counts[outcome]++;

    // The rest of the run
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;
    for (int i = k + 1; i <= length; i++) begin
      queue_init_step(1'b1);
      model_init_step();
    end
    done_steps += length;
    wait_init_run(run);
    m_check_run(run, 1'b1);
  endtask

  int gen_knob_axons;

  task automatic test_init_during_run();
    string list;
    int init_core;
    int off_core;
    int total = 0;
    longint value[$];
    if (!$value$plusargs("init_core=%d", init_core)) init_core = CORES - 1;
    if (!$value$plusargs("off_core=%d", off_core)) off_core = 1;
    if (!$value$plusargs("init_spikes=%d", init_spikes)) init_spikes = 24;
    if (!$value$plusargs("init_points=%s", list)) list = "d0,d100,d200,d400";
    if (!$value$plusargs("gen_axons=%d", gen_knob_axons)) gen_knob_axons = 256;
    split_points(list);
    init_x = init_core % MESH_X;
    init_y = init_core / MESH_X;
    off_x = off_core % MESH_X;
    off_y = off_core / MESH_X;
    if (init_core == off_core || init_core >= CORES || off_core >= CORES) fail("bad init_core or off_core");
    foreach (init_points[i]) total += 6 + i % 4;

    // A network in which no spike but the host's reaches x, and x's neurons send none
    void'(gen_set_knob("sink_tile", init_core));
    steps = total;
    shadow_host_reset();
    next_index = 0;
    init_generator_index = 0;
    m_configure();
    m_start_array();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
    value.push_back(0);
    m_tile_write(off_x, off_y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);

    foreach (init_points[i]) begin
      int length = 6 + i % 4;
      init_run(i, length, 2 + (3 * i) % (length - 2), init_points[i]);
    end
    foreach (outcome_counts[name]) $display("%s: %0d runs with x's state %s", test_name, outcome_counts[name], name);

    // Every memory against the model. x's total counters hold the free steps, so only the others' are read.
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        if (x != init_x || y != init_y) m_tile_check(x, y, WIN_CORE_REG + CREG_TOTAL_COUNT, CORE_COUNTERS,
                                                     "total counters");
      end
    end
`ifndef CHW_GATE_NETLIST
    if (backdoor != 0) backdoor_check_memories("at the end");
`endif
    m_reg_read(REG_ERROR_COUNT, value[0]);
    if (value[0] != model_reg_read(REG_ERROR_COUNT)) report_error($sformatf("REG_ERROR_COUNT is %0d", value[0]));
  endtask

  initial begin : run_init_tests
    wait (scenario_go);
    if (scenario == "init_during_run") begin
      scenario_takers++;
      test_init_during_run();
      scenario_done = 1'b1;
    end
  end
