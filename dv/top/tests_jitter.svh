// Release held across a mesh reset, under the synchronizer model

  // Synchronizers of core (1,1) in its own clock: the release from its barrier node, and the four
  // FIFOs of its NI whose flush state is the core's mesh-reset flag
  string jitter_release_sync = "g_row[1].g_column[1].u_tile.u_leaf.u_release.u_src_to_dst_sync";
  string jitter_flag_syncs[4] = '{
      "g_row[1].g_column[1].u_tile.u_ni.u_spike_in.u_wr_to_rd_sync",
      "g_row[1].g_column[1].u_tile.u_ni.u_spike_out.u_rd_to_wr_sync",
      "g_row[1].g_column[1].u_tile.u_ni.g_core_role.u_req_in.u_wr_to_rd_sync",
      "g_row[1].g_column[1].u_tile.u_ni.g_core_role.u_rsp_out.u_rd_to_wr_sync"
  };

  // Knobs of the sweep: the extra delays forced on the two sides, and the reset offsets in mesh
  // cycles after the release's request first reaches the core's synchronizer
  int jitter_release_extra = 0;
  int jitter_flag_extra = 1;
  int jitter_points = 8;
  int jitter_offset_step = 2;
  int jitter_failed_points = 0;
  int jitter_points_through = 0;

  // Every pattern must name exactly one instance, or the forces would miss their aim
  function automatic string jitter_force(input string pattern, input int extra);
    string path = chw_sync_jitter_pkg::find(pattern);
    if (path == "") begin
      report_error($sformatf("'%s' names %0d synchronizers, not one", pattern,
                             chw_sync_jitter_pkg::count_matches(pattern)));
    end else begin
      chw_sync_jitter_pkg::set_force(pattern, extra);
    end
    return path;
  endfunction

  // One point of the sweep
  // Core (1,1) is disabled in the second step of a run, so the stop finds it disabled and it walks
  // that step's buffer. It is enabled again, a new run is written, and the mesh reset falls a
  // chosen number of mesh cycles after the release of step 3 reaches the core's synchronizer. The
  // core must run no step of that run, and a run after the reset alone must end.
  task automatic jitter_held_point(input int point, input int offset, input string release_path,
                                   inout int run, inout longint integrate_cycles);
    int x = 1;
    int y = 1;
    int phase;
    int errors_before = errors;
    longint value;
    longint data[$];
    logic [1:0] resp[$];
    logic [1:0] run_resp;
    longint enable[$];
    longint start;
    longint released = 0;
    longint reset_at = 0;
    longint unsigned changes;
    longint unsigned outputs;
    bit through;
    string where = $sformatf("point %0d, reset %0d mesh cycles after the release", point, offset);

    // A clean step, then the held one
    clean_run(run, 1, 1'b1);
    run++;
    if (integrate_cycles == 0) begin
      m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT + CCNT_INTEGRATE_CYCLES), 1,
                 data, resp);
      integrate_cycles = data[0];
    end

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
    queue_marker();
    start = mesh_cycles;
    while (!irq) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 200_000)
        fail($sformatf("%s: the run with the disabled core never ended", where));
    end

    // The new run, and the reset at its offset from the release
    enable[0] = 1;
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    model_output_unchecked(1);
    changes = chw_sync_jitter_pkg::changes_of(release_path);
    outputs = chw_sync_jitter_pkg::outputs_of(release_path);
    data.delete();
    data.push_back(1);
    fork
      begin
        m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), data, 8'hFF, run_resp);
        if (run_resp != AXI_RESP_OKAY)
          report_error($sformatf("%s: REG_RUN answers %0d", where, run_resp));
      end
      begin
        start = mesh_cycles;
        while (chw_sync_jitter_pkg::changes_of(release_path) == changes) begin
          @(posedge clk_mesh);
          if (mesh_cycles - start > 200_000)
            fail($sformatf("%s: the release of step 3 never reached core (1,1)", where));
        end
        released = mesh_cycles;
        repeat (offset) @(posedge clk_mesh);
        #0.1;
        sample_reset(1, 0);
        reset_at = mesh_cycles;
        through = chw_sync_jitter_pkg::outputs_of(release_path) != outputs;
        rst_mesh_n = 1'b0;
      end
    join
    repeat (10) @(posedge clk_host);
    rst_mesh_n = 1'b1;
    $display("%s: %s, release at mesh cycle %0d, reset at %0d, %s the synchronizer", test_name,
             where, released, reset_at, through ? "through" : "still in");
    jitter_points_through += through;

    // No step of the aborted run once the walk has ended
    repeat (int'(20 * integrate_cycles) + 2000) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    m_reg_write(REG_IRQ_STATUS, value);
    m_reg_read(REG_STEP, value);
    if (value != 0)
      report_error($sformatf("%s: REG_STEP is %0d after the mesh reset", where, value));
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
    start = mesh_cycles;
    do begin
      m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
      if (mesh_cycles - start > 200_000)
        fail($sformatf("%s: core (1,1) never ended its walk", where));
    end while (data[0][34:33] != CORE_PHASE_WAIT && data[0][31:0] == 2);
    if (data[0] != {28'd0, 1'b0, CORE_PHASE_WAIT, 1'b0, 32'd2})
      report_error($sformatf("%s: core (1,1) status %h after the reset, expected %h", where,
                             data[0], {28'd0, 1'b0, CORE_PHASE_WAIT, 1'b0, 32'd2}));
    m_tile_check(x, y, WIN_STATE, WIN_STATE_WORDS, $sformatf("%s: neuron state of (1,1)", where));
    m_tile_check(x, y, WIN_FIRED, WIN_FIRED_WORDS, $sformatf("%s: fired bitmap of (1,1)", where));
    m_tile_check(x, y, WIN_CORE_REG + CREG_STEP_COUNT, CORE_COUNTERS,
                 $sformatf("%s: step counters of (1,1)", where));

    // A run of core (1,1) alone after the reset must end
    m_reg_write(REG_INPUT_GATING, 0);
    m_reg_write(REG_RUN, 1);
    start = mesh_cycles;
    while (!irq && mesh_cycles - start < 100_000) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_W-1:0] != (1 << IRQ_RUN_DONE))
      report_error($sformatf("%s: a run after the reset gives causes %b in 100,000 mesh cycles",
                             where, value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    m_reg_write(REG_INPUT_GATING, 1);
    if (errors != errors_before) jitter_failed_points++;

    // The array reset clears what the point left, and the model checks the next clean run
    array_reset_and_reload();
    m_reg_read(REG_IRQ_STATUS, value);
    m_reg_write(REG_IRQ_STATUS, value);
  endtask

  task automatic test_jitter_release_held();
    string release_path;
    int run = 0;
    longint integrate_cycles = 0;
    void'($value$plusargs("release_extra=%d", jitter_release_extra));
    void'($value$plusargs("flag_extra=%d", jitter_flag_extra));
    void'($value$plusargs("sweep_points=%d", jitter_points));
    void'($value$plusargs("sweep_step=%d", jitter_offset_step));
    // Every other request synchronizer of a four-phase crossing passes its changes on time. With an
    // extra edge, a crossing whose destination is reset can deliver a record twice (the record
    // crossings of the leaves at the mesh reset), and the checkers end the run before the sweep.
    if (chw_sync_jitter_pkg::count_matches("u_src_to_dst_sync") == 0)
      fail("no request synchronizer found");
    chw_sync_jitter_pkg::set_force("u_src_to_dst_sync", 0);
    release_path = jitter_force(jitter_release_sync, jitter_release_extra);
    foreach (jitter_flag_syncs[i]) void'(jitter_force(jitter_flag_syncs[i], jitter_flag_extra));
    if (release_path == "") fail("the release synchronizer of core (1,1) is not found");
    chw_sync_jitter_pkg::watch(release_path);
    $display("%s: release synchronizer %0d extra, mesh-reset flag synchronizers %0d extra",
             test_name, jitter_release_extra, jitter_flag_extra);
    $display("%s: %0d reset offsets %0d mesh cycles apart", test_name, jitter_points,
             jitter_offset_step);

    for (int point = 0; point < jitter_points; point++)
      jitter_held_point(point, point * jitter_offset_step, release_path, run, integrate_cycles);
    clean_run(run, 2, 1'b1);
    m_final_checks();
    $display("%s: %0d of %0d points failed", test_name, jitter_failed_points, jitter_points);

    // The sweep must find the release both still in the synchronizer and through it
    if (jitter_points_through == 0 || jitter_points_through == jitter_points)
      report_error($sformatf("the release was through the synchronizer at %0d of %0d resets",
                             jitter_points_through, jitter_points));
  endtask

  initial begin : jitter_tests
    wait (scenario_go);
    if (scenario == "jitter_release_held") begin
      scenario_takers++;
      recovery_setup();
      test_jitter_release_held();
      scenario_done = 1'b1;
    end
  end
