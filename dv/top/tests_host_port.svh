// Host port at the top level: AXI write rates and order, resets with the write buffer full, output and interrupts

  // Write channel monitor
  // The slave holds s_axi_wready low until the write's address is taken and again from a burst's last
  // beat until the next address is taken, so while port_watch is set every cycle with wready high must
  // have beats of a taken address still to come.
  bit port_watch = 1'b0;
  int port_beats_open = 0;
  int port_w_taken = 0;
  int port_full_cycles = 0;
  longint port_aw_cycles[$];
  longint port_w_cycles[$];

  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      port_beats_open = 0;
      port_full_cycles = 0;
    end else if (port_watch) begin
      if (s_axi_wready && port_beats_open == 0)
        report_error($sformatf("s_axi_wready high at host cycle %0d with no write address open", host_cycles));
      if (s_axi_wvalid && s_axi_wready) begin
        port_w_cycles.push_back(host_cycles);
        port_w_taken++;
        port_beats_open--;
      end
      if (s_axi_awvalid && s_axi_awready) begin
        port_aw_cycles.push_back(host_cycles);
        port_beats_open += int'(s_axi_awlen) + 1;
      end

      // Beats of an open burst offered and refused: the two-entry buffer is full
      if (s_axi_wvalid && !s_axi_wready && port_beats_open > 0 && port_w_taken > 0) port_full_cycles++;
      else port_full_cycles = 0;
    end
  end

  // Output stream monitor
  int port_out_beats = 0;
  longint port_out_first;
  bit port_out_first_last;

  always @(posedge clk_host) begin
    if (rst_host_n && m_axis_tvalid && m_axis_tready) begin
      if (port_out_beats == 0) begin
        port_out_first = m_axis_tdata;
        port_out_first_last = m_axis_tlast;
      end
      port_out_beats++;
    end
  end

  // Write driver
  // Addresses back to back with AWVALID held high, data beats back to back with WVALID held high, and
  // BREADY high throughout. A positive lead offers the first address that many cycles ahead of the
  // first beat, a negative one the first beat ahead of the address. port_abort ends every channel at
  // once, for a host reset.
  burst_t port_bursts[$];
  logic [1:0] port_resps[$];
  int port_lead;
  bit port_abort = 1'b0;

  task automatic port_drive_writes();
    port_resps.delete();
    @(posedge clk_host);
    fork
      begin
        if (port_lead < 0) repeat (-port_lead) @(posedge clk_host);
        foreach (port_bursts[i]) begin
          if (!port_abort) begin
            s_axi_awid <= AXI_ID_W'(i);
            s_axi_awaddr <= port_bursts[i].addr;
            s_axi_awlen <= 8'(port_bursts[i].len);
            s_axi_awsize <= 3'(port_bursts[i].size);
            s_axi_awburst <= port_bursts[i].burst;
            s_axi_awvalid <= 1'b1;
            do @(posedge clk_host); while (!s_axi_awready && !port_abort);
          end
        end
        s_axi_awvalid <= 1'b0;
      end
      begin
        if (port_lead > 0) repeat (port_lead) @(posedge clk_host);
        foreach (port_bursts[i]) begin
          for (int beat = 0; beat <= port_bursts[i].len && !port_abort; beat++) begin
            s_axi_wdata <= port_bursts[i].data[beat];
            s_axi_wstrb <= port_bursts[i].strobe[beat];
            s_axi_wlast <= beat == port_bursts[i].len;
            s_axi_wvalid <= 1'b1;
            do @(posedge clk_host); while (!s_axi_wready && !port_abort);
          end
        end
        s_axi_wvalid <= 1'b0;
        s_axi_wlast <= 1'b0;
      end
      begin
        s_axi_bready <= 1'b1;
        while (port_resps.size() < port_bursts.size() && !port_abort) begin
          @(posedge clk_host);
          if (s_axi_bvalid && !port_abort) begin
            if (s_axi_bid != AXI_ID_W'(port_resps.size()))
              report_error($sformatf("write response %0d has ID %0d", port_resps.size(), s_axi_bid));
            port_resps.push_back(s_axi_bresp);
          end
        end
        s_axi_bready <= 1'b0;
      end
    join
  endtask

  // A full-strobe INCR burst of random words, masked to the bits the block keeps
  function automatic burst_t port_burst(input logic [31:0] addr, input int beats);
    burst_t b = make_burst(addr, beats - 1, 3, BURST_INCR);
    fill_burst(b, 1'b0);
    return b;
  endfunction

  function automatic void port_clear_monitor();
    port_aw_cycles.delete();
    port_w_cycles.delete();
    port_w_taken = 0;
  endfunction

  task automatic port_setup();
    shadow_host_reset();
    next_index = 0;
    m_configure();
    m_start_array();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
  endtask

  task automatic port_restore_host();
    setup_host();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
  endtask

  // W beats of each burst after its address, and the first beat one cycle after it at the earliest
  task automatic port_check_order(input string what, input int first_burst);
    int beat = 0;
    for (int i = 0; i < port_bursts.size(); i++) begin
      if (first_burst + i >= port_aw_cycles.size() || beat + port_bursts[i].len >= port_w_cycles.size()) begin
        report_error($sformatf("%s: burst %0d was not taken whole", what, i));
        return;
      end
      if (port_w_cycles[beat] <= port_aw_cycles[first_burst+i])
        report_error($sformatf("%s: burst %0d's first beat taken at host cycle %0d, its address at %0d", what, i,
                               port_w_cycles[beat], port_aw_cycles[first_burst+i]));
      beat += port_bursts[i].len + 1;
    end
  endtask

  // Write rates
  // Sixteen beats to the global registers take no tag, so the buffer must pass one a cycle. The
  // strobes are 0, so the registers keep their values, and the two beats past REG_STEPS_LEFT make
  // the burst DECERR. Sixteen beats to a synapse memory need a tag each and may wait for one, so
  // that rate is only measured. Pairs of bursts back to back, to the registers and to the memory,
  // measure when the second address is taken. The interface document gives no bound for that.
  task automatic test_axi_write_rate();
    burst_t globals = make_burst(GLOBAL_BASE, 15, 3, BURST_INCR);
    longint span;
    longint tile_span;
    longint address_gap;
    longint data_gap;
    string miss = "";
    int x = 1;
    int y = 0;

    for (int i = 0; i < 16; i++) begin
      globals.data.push_back(longint'({$urandom, $urandom}));
      globals.strobe.push_back(8'h00);
    end
    port_watch = 1'b1;

    // Registers
    port_clear_monitor();
    port_bursts.delete();
    port_bursts.push_back(globals);
    port_lead = 0;
    port_drive_writes();
    port_check_order("register burst", 0);
    if (port_w_cycles.size() != 16 || port_resps.size() != 1) fail("the register burst was not taken whole");
    if (port_resps[0] != AXI_RESP_DECERR)
      report_error($sformatf("register burst answers %0d, expected DECERR", port_resps[0]));
    span = port_w_cycles[15] - port_w_cycles[0] + 1;
    $display("%s: 16 register beats taken in %0d host cycles, address at cycle %0d, first beat at %0d", test_name,
             span, port_aw_cycles[0], port_w_cycles[0]);
    if (span != 16) begin
      report_error($sformatf("16 register beats took %0d host cycles", span));
      miss = " MISS";
    end
    $display("FIGURE top_axi_write_beats_per_cycle %0.3f beats/cycle target == 1.0%s", 16.0 / real'(span), miss);

    // Two register bursts back to back, which wait for no tag
    port_clear_monitor();
    port_bursts.push_back(globals);
    port_drive_writes();
    port_check_order("two register bursts", 0);
    if (port_w_cycles.size() != 32 || port_aw_cycles.size() != 2 || port_resps.size() != 2)
      fail("the two register bursts were not taken whole");
    address_gap = port_aw_cycles[1] - port_w_cycles[15];
    data_gap = port_w_cycles[16] - port_w_cycles[15];
    $display("%s: second register address taken %0d host cycles after the first burst's last beat, its beat %0d",
             test_name, address_gap, data_gap);
    $display("FIGURE top_axi_next_address_cycles %0d host_cycles", address_gap);
    $display("FIGURE top_axi_burst_to_burst_cycles %0d host_cycles", data_gap);
    check_read("watchdog after the register bursts", make_burst(REG_WATCHDOG, 0, 3, BURST_INCR));
    check_read("interrupt enable after the register bursts", make_burst(REG_IRQ_ENABLE, 0, 3, BURST_INCR));

    // Synapse memory
    port_clear_monitor();
    port_bursts.delete();
    port_bursts.push_back(port_burst(tile_address(x, y, WIN_SYNAPSE + 512), 16));
    if (expect_write_burst(port_bursts[0]) != AXI_RESP_OKAY) fail("the synapse burst is not expected to pass");
    port_drive_writes();
    port_check_order("synapse burst", 0);
    if (port_w_cycles.size() != 16 || port_resps.size() != 1) fail("the synapse burst was not taken whole");
    if (port_resps[0] != AXI_RESP_OKAY)
      report_error($sformatf("synapse burst answers %0d, expected OKAY", port_resps[0]));
    tile_span = port_w_cycles[15] - port_w_cycles[0] + 1;
    $display("FIGURE top_axi_write_tile_beats_per_cycle %0.3f beats/cycle", 16.0 / real'(tile_span));
    check_read("synapse burst read back", port_bursts[0]);

    // Two bursts back to back
    port_clear_monitor();
    port_bursts.delete();
    port_bursts.push_back(port_burst(tile_address(x, y, WIN_SYNAPSE + 1024), 16));
    port_bursts.push_back(port_burst(tile_address(x, y, WIN_SYNAPSE + 1040), 16));
    foreach (port_bursts[i]) void'(expect_write_burst(port_bursts[i]));
    port_drive_writes();
    port_check_order("two bursts", 0);
    if (port_w_cycles.size() != 32 || port_aw_cycles.size() != 2 || port_resps.size() != 2)
      fail("the two bursts were not taken whole");
    foreach (port_resps[i])
      if (port_resps[i] != AXI_RESP_OKAY) report_error($sformatf("burst %0d of two answers %0d", i, port_resps[i]));
    address_gap = port_aw_cycles[1] - port_w_cycles[15];
    data_gap = port_w_cycles[16] - port_w_cycles[15];
    $display("%s: second synapse address taken %0d host cycles after the first burst's last beat, its beat %0d",
             test_name, address_gap, data_gap);
    $display("FIGURE top_axi_tile_next_address_cycles %0d host_cycles", address_gap);
    $display("FIGURE top_axi_tile_burst_to_burst_cycles %0d host_cycles", data_gap);
    foreach (port_bursts[i]) check_read($sformatf("burst %0d of two read back", i), port_bursts[i]);
    port_watch = 1'b0;
  endtask

  // Write data ahead of its address
  // Each burst's data is offered lead cycles before its address, or in the address's cycle. The slave
  // must leave wready low until the address is taken, then take every beat and write it.
  task automatic test_axi_data_before_address();
    int leads[] = '{0, 1, 3, 20};
    int lengths[] = '{1, 4, 16, 2};
    burst_t watchdog_write = make_burst(REG_WATCHDOG, 0, 3, BURST_INCR);
    port_watch = 1'b1;
    foreach (leads[i]) begin
      port_clear_monitor();
      port_bursts.delete();
      port_bursts.push_back(port_burst(tile_address(i % MESH_X, 1, WIN_SYNAPSE + 64 * i), lengths[i]));
      if (expect_write_burst(port_bursts[0]) != AXI_RESP_OKAY) fail("a synapse burst is not expected to pass");
      port_lead = -leads[i];
      port_drive_writes();
      port_check_order($sformatf("data %0d cycles ahead", leads[i]), 0);
      if (port_resps[0] != AXI_RESP_OKAY)
        report_error($sformatf("burst with data %0d cycles ahead answers %0d", leads[i], port_resps[0]));
      $display("%s: %0d beats offered %0d cycles ahead, address taken at cycle %0d, beats at %0d to %0d", test_name,
               lengths[i], leads[i], port_aw_cycles[0], port_w_cycles[0], port_w_cycles[port_w_cycles.size()-1]);
      check_read($sformatf("burst with data %0d cycles ahead", leads[i]), port_bursts[0]);
    end

    // A register, and two bursts whose data all goes out ahead of the first address
    port_clear_monitor();
    watchdog_write.data.push_back(64'd123_456);
    watchdog_write.strobe.push_back(8'hFF);
    port_bursts.delete();
    port_bursts.push_back(watchdog_write);
    port_bursts.push_back(port_burst(tile_address(1, 1, WIN_STATE + 40), 3));
    foreach (port_bursts[i]) void'(expect_write_burst(port_bursts[i]));
    port_lead = -8;
    port_drive_writes();
    port_check_order("register and state ahead", 0);
    foreach (port_resps[i])
      if (port_resps[i] != AXI_RESP_OKAY)
        report_error($sformatf("burst %0d with data ahead answers %0d", i, port_resps[i]));
    check_read("watchdog written with data ahead", make_burst(REG_WATCHDOG, 0, 3, BURST_INCR));
    check_read("state written with data ahead", port_bursts[1]);
    port_watch = 1'b0;
    shadow_watchdog = 500_000;
    m_reg_write(REG_WATCHDOG, shadow_watchdog);
    clean_run(0, 2, 1'b1);
    m_final_checks();
  endtask

  // Reset with the write data buffer full
  // A long burst to a synapse memory at 1:4 runs out of tags, and the buffer then holds two beats with
  // wready low. The reset falls after three such cycles. Beats the port never took, and the last one it
  // took, which is still in the buffer, must leave the memory alone. Earlier beats may have landed.
  localparam int unsigned PORT_RESET_BEATS = 64;
  localparam int unsigned PORT_RESET_WORD = 2048;

  // Registers that a host reset returns to their reset values
  logic [11:0] port_reset_registers[] = '{REG_RUN, REG_INPUT_GATING, REG_WATCHDOG, REG_IRQ_ENABLE, REG_ERROR_COUNT,
                                          REG_STEPS_LEFT};

  task automatic port_check_reset_words(input string what, input int x, input int y, input burst_t b,
                                        input longint old_words[$], input int taken);
    longint data[$];
    logic [1:0] resp[$];
    int landed = 0;
    m_axi_read(tile_address(x, y, WIN_SYNAPSE + PORT_RESET_WORD), PORT_RESET_BEATS, data, resp);
    for (int i = 0; i < PORT_RESET_BEATS; i++) begin
      if (resp[i] != AXI_RESP_OKAY) begin
        report_error($sformatf("%s: synapse word %0d answers %0d", what, PORT_RESET_WORD + i, resp[i]));
      end else if (data[i] == b.data[i] && data[i] != old_words[i]) begin
        landed++;
        if (i >= taken - 1)
          report_error($sformatf("%s: beat %0d landed, but the port had taken %0d beats at the reset", what, i,
                                 taken));
      end else if (data[i] != old_words[i]) begin
        report_error($sformatf("%s: synapse word %0d is %h, neither old %h nor written %h", what,
                               PORT_RESET_WORD + i, data[i], old_words[i], b.data[i]));
      end
      void'(model_write(x, y, WIN_SYNAPSE + PORT_RESET_WORD + i, data[i], 8'hFF));
    end
    $display("%s: %0d beats taken before the reset, %0d of them landed", what, taken, landed);
  endtask

  // Write data offered with its address held back, and the reset 20 cycles into it. The slave takes no
  // beat before the address, so nothing is buffered. After a mesh reset the same beats, still offered,
  // go with their address to the router counters, which answer OKAY and ignore writes. A host reset
  // takes the master down with the slave, so its beats are dropped.
  task automatic port_reset_before_address(input bit host_domain);
    port_clear_monitor();
    port_bursts.delete();
    port_bursts.push_back(port_burst(tile_address(0, 0, WIN_ROUTER_COUNT), 4));
    port_watch = 1'b1;
    port_lead = -60;
    port_abort = 1'b0;
    fork
      port_drive_writes();
      begin
        repeat (20) @(posedge clk_host);
        @(negedge clk_host);
        if (port_w_taken != 0) report_error($sformatf("%0d beats taken before their address", port_w_taken));
        if (host_domain) begin
          sample_reset(2, 0);
          port_abort = 1'b1;
          rst_host_n = 1'b0;
          model_host_reset();
          shadow_host_reset();
          repeat (20) @(posedge clk_host);
          rst_host_n = 1'b1;
        end else begin
          sample_reset(1, 0);
          rst_mesh_n = 1'b0;
          repeat (30) @(posedge clk_host);
          @(posedge clk_mesh);
          rst_mesh_n = 1'b1;
        end
      end
    join
    port_abort = 1'b0;
    port_watch = 1'b0;
    if (host_domain) begin
      if (port_w_taken != 0) report_error($sformatf("%0d beats taken across the host reset", port_w_taken));
      repeat (50) @(posedge clk_host);
      if (s_axi_bvalid) report_error("a write response after the host reset with no address sent");
      port_restore_host();
    end else begin
      port_check_order("data ahead across the mesh reset", 0);
      if (port_resps.size() != 1 || port_resps[0] != AXI_RESP_OKAY)
        report_error($sformatf("router counter burst after the mesh reset answers %0d, expected OKAY",
                               port_resps.size() != 0 ? port_resps[0] : 2'bxx));
      array_reset_and_reload();
    end
  endtask

  task automatic test_write_buffer_reset(input bit host_domain);
    int x = 1;
    int y = 1;
    int taken;
    longint old_words[$];
    longint value;
    longint start;
    string what = host_domain ? "host reset" : "mesh reset";

    clean_run(0, 1, 1'b1);
    port_reset_before_address(host_domain);
    for (int i = 0; i < PORT_RESET_BEATS; i++) begin
      longint word;
      void'(model_read(x, y, WIN_SYNAPSE + PORT_RESET_WORD + i, word));
      old_words.push_back(word);
    end

    // Words the network leaves unwritten would read X, so they are written with the model's value first
    m_tile_write(x, y, WIN_SYNAPSE + PORT_RESET_WORD, old_words);
    port_bursts.delete();
    port_bursts.push_back(port_burst(tile_address(x, y, WIN_SYNAPSE + PORT_RESET_WORD), PORT_RESET_BEATS));
    foreach (old_words[i])
      if (port_bursts[0].data[i] == old_words[i]) port_bursts[0].data[i] = ~old_words[i];
    port_clear_monitor();
    port_watch = 1'b1;
    port_lead = 0;
    port_abort = 1'b0;
    fork
      port_drive_writes();
      begin
        start = host_cycles;
        while (port_full_cycles < 3) begin
          @(posedge clk_host);
          if (host_cycles - start > 5000 || port_w_taken == PORT_RESET_BEATS)
            fail("the write data buffer never filled");
        end
        @(negedge clk_host);
        taken = port_w_taken;
        $display("%s: %s with the write buffer full, %0d of %0d beats taken", test_name, what, taken,
                 PORT_RESET_BEATS);
        if (host_domain) begin
          sample_reset(2, 0);
          port_abort = 1'b1;
          rst_host_n = 1'b0;
          model_host_reset();
          shadow_host_reset();
          repeat (20) @(posedge clk_host);
          rst_host_n = 1'b1;
        end else begin
          sample_reset(1, 0);
          rst_mesh_n = 1'b0;
          repeat (30) @(posedge clk_host);
          @(posedge clk_mesh);
          rst_mesh_n = 1'b1;
        end
      end
    join
    port_abort = 1'b0;

    if (host_domain) begin
      // The burst is gone with the reset: no response, and nothing else from the slave
      start = host_cycles;
      s_axi_bready <= 1'b1;
      s_axi_rready <= 1'b1;
      repeat (300) begin
        @(posedge clk_host);
        if (s_axi_bvalid || s_axi_rvalid) begin
          report_error($sformatf("a response %s at host cycle %0d after the host reset",
                                 s_axi_bvalid ? "on B" : "on R", host_cycles - start));
          break;
        end
      end
      s_axi_bready <= 1'b0;
      s_axi_rready <= 1'b0;
      port_watch = 1'b0;

      // Draining ends, and the registers read their reset values
      do begin
        m_reg_read(REG_STATUS, value);
        if (host_cycles - start > 20_000) fail("REG_STATUS.draining never cleared after the host reset");
      end while (value[6]);
      foreach (port_reset_registers[i])
        check_read("register after the host reset", make_burst(32'(port_reset_registers[i]), 0, 3, BURST_INCR));
      m_reg_read(REG_IRQ_STATUS, value);
      if (value != 0) report_error($sformatf("REG_IRQ_STATUS is %h after the host reset", value));
      port_check_reset_words(what, x, y, port_bursts[0], old_words, taken);
      port_restore_host();
    end else begin
      // Refused beats make the burst SLVERR, and the mesh reset clears the step and the enables
      port_watch = 1'b0;
      if (port_resps.size() != 1 || port_resps[0] != AXI_RESP_SLVERR)
        report_error($sformatf("burst across the mesh reset answers %0d, expected SLVERR",
                               port_resps.size() != 0 ? port_resps[0] : 2'bxx));
      if (port_w_taken != PORT_RESET_BEATS)
        report_error($sformatf("%0d of %0d beats taken across the mesh reset", port_w_taken, PORT_RESET_BEATS));
      model_array_reset();
      expect_status_bits("after the mesh reset", 64'h3F, 64'h00);
      m_reg_read(REG_STEP, value);
      if (value != 0) report_error($sformatf("REG_STEP is %0d after the mesh reset", value));
      m_reg_read(REG_IRQ_STATUS, value);
      if (value[IRQ_ABORT]) report_error("abort cause from a mesh reset with no run active");
      for (int ty = 0; ty < MESH_Y; ty++)
        for (int tx = 0; tx < MESH_X; tx++)
          m_tile_check(tx, ty, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 1, "enable after the mesh reset");
      array_reset_and_reload();
      port_check_reset_words(what, x, y, port_bursts[0], old_words, taken);
    end

    // The port works again
    write_and_check({what, ", write after it"}, tile_address(x, y, WIN_SYNAPSE + PORT_RESET_WORD), 15, 3,
                    BURST_INCR, 1'b0);
    clean_run(1, 2, 1'b1);
    m_final_checks();
  endtask

  // Output stream across a mesh reset
  // The host holds m_axis_tready low from before the run of a step that sends at least three spikes to
  // the host, so the output register offers one and the buffer behind it fills. The mesh reset falls
  // with the step stuck. The offered beat must stay offered and unchanged, leave once tready rises, and
  // be the only beat until the next run.
  task automatic test_out_stream_mesh_reset();
    int stuck_count = -1;
    int run_number = 0;
    longint offered;
    longint value;
    longint start;

    for (int k = 0; k < 8 && stuck_count < 0; k++) begin
      void'(model_run_start(1, 1));
      queue_beats(next_index, 1'b1);
      void'(model_run_step());
      if (model_step_status() != 0) fail($sformatf("the network cannot close step %0d", model_step()));
      if (model_output_count(model_step()) >= 3) begin
        stuck_count = model_output_count(model_step());
      end else begin
        for (int ty = 0; ty < MESH_Y; ty++)
          for (int tx = 0; tx < MESH_X; tx++) fired += model_step_fired(tx, ty);
        done_steps++;
        start_run(1);
        finish_run(run_number, 1'b1);
        wait_inputs_taken("run ahead of the stuck step");
        m_check_run(run_number, 1'b1);
        run_number++;
        next_index++;
      end
    end
    if (stuck_count < 0) fail("no step of the network sends three spikes to the host");
    $display("%s: step %0d sends %0d spikes to the host, held with tready low", test_name, model_step(),
             stuck_count);

    // The stuck step
    model_output_unchecked(1);
    @(posedge clk_host);
    force m_axis_tready = 1'b0;
    start_run(1);
    start = host_cycles;
    while (!m_axis_tvalid) begin
      @(posedge clk_host);
      if (host_cycles - start > 100_000) fail("no output beat was offered in the stuck step");
    end
    offered = m_axis_tdata;
    if (m_axis_tlast) report_error("the first beat offered in the stuck step is an end-of-step word");
    wait_inputs_taken("stuck step");
    repeat (400) @(posedge clk_host);
    m_reg_read(REG_STATUS, value);
    if (!value[0]) report_error($sformatf("the run ended with the output held (REG_STATUS %h)", value));

    // Mesh reset, the offered beat held throughout
    sample_reset(1, 0);
    rst_mesh_n = 1'b0;
    repeat (40) begin
      @(posedge clk_host);
      if (!m_axis_tvalid || m_axis_tdata != offered) begin
        report_error($sformatf("the offered beat %h changed to %h (valid %b) in the mesh reset", offered,
                               m_axis_tdata, m_axis_tvalid));
        break;
      end
    end
    @(posedge clk_mesh);
    rst_mesh_n = 1'b1;
    model_array_reset();
    model_output_unchecked(1);
    repeat (100) begin
      @(posedge clk_host);
      if (!m_axis_tvalid || m_axis_tdata != offered) begin
        report_error($sformatf("the offered beat %h changed to %h (valid %b) after the mesh reset", offered,
                               m_axis_tdata, m_axis_tvalid));
        break;
      end
    end
    m_reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_ABORT]) report_error($sformatf("no abort cause after the mesh reset (%b)", value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    expect_status_bits("after the mesh reset", 64'h15, 64'h04);

    // tready rises: one beat, the one offered, and then nothing until the next run
    @(posedge clk_host);
    port_out_beats = 0;
    release m_axis_tready;
    repeat (3000) @(posedge clk_host);
    $display("%s: %0d beats left after the mesh reset, the first %h", test_name, port_out_beats, port_out_first);
    if (port_out_beats != 1)
      report_error($sformatf("%0d beats of the aborted run left after the mesh reset, expected 1", port_out_beats));
    else if (port_out_first != offered || port_out_first_last)
      report_error($sformatf("the beat that left after the mesh reset is %h (last %b), the one offered %h",
                             port_out_first, port_out_first_last, offered));

    // The next run's output is checked against the model, so no beat of the aborted step may follow
    array_reset_and_reload();
    if (port_out_beats != 1) report_error($sformatf("%0d beats left before the next run", port_out_beats));
    next_index++;
    clean_run(run_number, 2, 1'b1);
    m_final_checks();
  endtask

  // Interrupt causes across a host reset
  // The causes are read before REG_IRQ_ENABLE is written again, and irq must follow the enable. A run
  // that ends around a host reset sends the end-of-step word of its last step when the host sees the
  // stop, or at the first release of the next run if the stop came in the reset, so the tests wait
  // for it only at the end of the next run.
  task automatic port_expect_causes(input string what, input logic [IRQ_W-1:0] want);
    longint value;
    longint start = host_cycles;
    repeat (10) @(posedge clk_host);
    do begin
      m_reg_read(REG_IRQ_STATUS, value);
      if (host_cycles - start > 4000) break;
    end while ((value[IRQ_W-1:0] & want) != want);

    // Nothing more may follow
    repeat (300) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    $display("%s: %s: causes %b, expected %b", test_name, what, value[IRQ_W-1:0], want);
    if (value[IRQ_W-1:0] != want) report_error($sformatf("%s: causes %b, expected %b", what, value[IRQ_W-1:0], want));
    if (irq) report_error($sformatf("%s: irq high with the enables at their reset value", what));

    m_reg_write(REG_IRQ_ENABLE, (1 << IRQ_RUN_DONE) | IRQ_FAILURES);
    repeat (3) @(posedge clk_host);
    if (irq != (want != 0)) report_error($sformatf("%s: irq is %b once enabled", what, irq));
    m_reg_write(REG_IRQ_STATUS, value);
    repeat (3) @(posedge clk_host);
    if (irq) report_error($sformatf("%s: irq still high after the causes were cleared", what));
  endtask

  task automatic port_host_reset(input int low_cycles);
    sample_reset(2, 0);
    model_host_reset();
    rst_host_n = 1'b0;
    repeat (low_cycles) @(posedge clk_host);
    rst_host_n = 1'b1;
    shadow_host_reset();
  endtask

  task automatic port_wait_eos(input string what);
    longint start = host_cycles;
    while (eos_step != model_step()) begin
      @(posedge clk_host);
      if (host_cycles - start > 200_000) fail($sformatf("%s: end of step %0d never reached the output", what,
                                                        model_step()));
    end
  endtask

  // A run of one step with its end-of-step marker held back, so it stays open until the host reset
  task automatic port_open_step();
    void'(model_run_start(1, 1));
    queue_beats(next_index, 1'b0);
    void'(model_run_step());
    done_steps++;
    next_index++;
    start_run(1);
    wait_inputs_taken("open step");
  endtask

  // A run of four steps with gating off, checked against the model, whose length in host cycles
  // sets the resets below
  task automatic port_gated_off_run(inout int run_number, output longint length);
    longint start;
    m_reg_write(REG_INPUT_GATING, 0);
    void'(model_run_start(4, 0));
    for (int k = 0; k < 4; k++) void'(model_run_step());
    done_steps += 4;
    start_run(4);
    start = host_cycles;
    wait (irq);
    length = host_cycles - start;
    m_wait_run_done(run_number);
    port_wait_eos("gated-off run");
    m_check_run(run_number++, 1'b1);
    $display("%s: runs of four steps take %0d host cycles", test_name, length);
  endtask

  // The same run with a host reset falling a quarter into it and held for three times its length,
  // so the run ends inside the reset
  task automatic port_run_ends_in_reset(input longint length, output longint last_step);
    void'(model_run_start(4, 0));
    for (int k = 0; k < 4; k++) void'(model_run_step());
    done_steps += 4;
    last_step = model_step();
    start_run(4);
    repeat (length / 4) @(posedge clk_host);
    if (irq) fail("the gated-off run ended before the host reset");
  endtask

  task automatic test_irq_host_reset();
    int run_number = 1;
    longint value;
    longint start;
    longint length;
    longint last_step;
    status_expect_t wanted;
    string status_case;

    status_header();
    if (!$value$plusargs("status_case=%s", status_case)) status_case = "runs";
    clean_run(0, 1, 1'b1);
    if (status_case == "double") begin
      port_status_double(run_number);
      return;
    end
    if (status_case == "mesh_down") begin
      port_status_mesh_down(run_number);
      return;
    end

    // Run ending after the reset fell: the host is done at every release once it is over
    port_open_step();
    repeat (50) @(posedge clk_host);
    status_reset_and_poll(20, status_running("open step", model_step(), model_step()));
    port_expect_causes("run ended after the reset", 1 << IRQ_RUN_DONE);
    port_restore_host();
    m_check_run(run_number++, 1'b1);

    // Run ending inside the reset, so the last report before the reset shows it running
    port_gated_off_run(run_number, length);
    port_run_ends_in_reset(length, last_step);
    status_reset_and_poll(int'(3 * length), status_stopped("run ended in the reset", last_step));
    port_expect_causes("run ended in the reset", 1 << IRQ_RUN_DONE);
    port_restore_host();
    m_check_run(run_number++, 1'b1);

    // Run going on through the reset: sixteen steps with gating off, the reset falling after about
    // two and held for about eight. The last report before the reset shows at most one step past
    // the step read just before it, so every report after it must be two past that.
    m_reg_write(REG_INPUT_GATING, 0);
    void'(model_run_start(16, 0));
    for (int k = 0; k < 16; k++) void'(model_run_step());
    done_steps += 16;
    start_run(16);
    repeat (length / 2) @(posedge clk_host);
    m_reg_read(REG_STEP, value);
    if (irq || value + 2 > model_step())
      fail($sformatf("the sixteen-step run is at step %0d before the reset", value));
    wanted = status_running("run going on", value + 2, model_step());
    status_reset_and_poll(int'(2 * length), wanted);
    port_restore_host();
    m_wait_run_done(run_number);
    m_check_run(run_number++, 1'b1);

    // Earlier causes are cleared: run_done 300 host cycles before the reset
    void'(model_run_start(1, 1));
    queue_beats(next_index, 1'b1);
    void'(model_run_step());
    done_steps++;
    next_index++;
    start_run(1);
    wait (irq);
    port_wait_eos("run before the reset");
    wait_inputs_taken("run before the reset");
    repeat (300) @(posedge clk_host);
    status_reset_and_poll(20, status_stopped("stopped array", model_step()));
    port_expect_causes("run ended 300 cycles before the reset", '0);
    port_restore_host();
    m_check_run(run_number++, 1'b1);

    // Watchdog expiring 300 host cycles before the reset: cleared, and the run ends after the reset
    m_reg_write(REG_WATCHDOG, 1000);
    port_open_step();
    start = host_cycles;
    do begin
      @(posedge clk_host);
      if (host_cycles - start > 20_000) fail("the watchdog never fired in the open step");
    end while (!irq);
    m_reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_W-1:0] != (1 << IRQ_TIMEOUT))
      report_error($sformatf("the open step raised causes %b, expected the timeout alone", value[IRQ_W-1:0]));
    repeat (300) @(posedge clk_host);
    wanted = status_running("watchdog expired before the reset", model_step(), model_step());
    wanted.timeout_while_running = 1'b1;
    status_reset_and_poll(20, wanted);
    port_expect_causes("watchdog expired 300 cycles before the reset", 1 << IRQ_RUN_DONE);
    port_restore_host();
    m_check_run(run_number++, 1'b1);

    clean_run(run_number, 2, 1'b1);

    // Watchdog expiring in the reset. A step held open only by the host's missing marker can close
    // while the host is in reset, so here a unicast spike whose dcount is one too high holds it. The
    // reset is held past the limit of 3000 mesh cycles, and the value sent to the root after it is 0,
    // so the step cannot expire again. The run never ends, and an array reset takes the array out of it.
    m_reg_write(REG_WATCHDOG, 3000);
    model_output_unchecked(1);
    input_beats.push_back(range_beat(range_unicast(1, 1, 1'b0), 2, 5, 256));
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending += 2;
    start_run(1);
    wait_inputs_taken("step with a wrong count");
    repeat (50) @(posedge clk_host);
    if (irq) fail("the watchdog fired before the host reset");
    wanted = status_running("step held by a wrong count", model_step() + 1, model_step() + 1);
    wanted.must_run = 1'b1;
    wanted.timeout_while_running = 1'b1;
    status_reset_and_poll(4000, wanted);
    port_expect_causes("watchdog expired in the reset", 1 << IRQ_TIMEOUT);
    port_restore_host();
    array_reset_and_reload();
    m_reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_W-1:0] != (1 << IRQ_ABORT))
      report_error($sformatf("causes %b after the array reset, expected the abort alone", value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    m_final_checks();
  endtask

  // A second host reset before the first one's answer: three times with the array stopped, the
  // second 1, 3 and 6 host cycles after the first, and once after a run that ended in the first
  task automatic port_status_double(inout int run_number);
    int gaps[] = '{1, 3, 6};
    status_expect_t wanted;
    longint length;
    longint last_step;
    foreach (gaps[i]) begin
      wanted = status_stopped($sformatf("stopped, second reset %0d cycles later", gaps[i]),
                              model_step());
      status_double_reset(gaps[i], 20, wanted);
      port_expect_causes("two host resets, array stopped", '0);
      port_restore_host();
    end

    port_gated_off_run(run_number, length);
    port_run_ends_in_reset(length, last_step);
    wanted = status_stopped("run ended in the first of two resets", last_step);
    status_double_reset(2, int'(3 * length), wanted);
    port_expect_causes("run ended in the first of two resets", 1 << IRQ_RUN_DONE);
    port_restore_host();
    m_check_run(run_number++, 1'b1);
    clean_run(run_number, 2, 1'b1);
    m_final_checks();
  endtask

  // The mesh in reset when the host leaves its own, once in a run and once with the array stopped.
  // The root is reset with the mesh, so the status after it is step 0 with no run. Whether the host
  // still shows the abort that came before its own reset is not given, so aborted is not checked.
  task automatic port_status_mesh_down(inout int run_number);
    status_expect_t wanted = status_stopped("mesh in reset, run aborted", 0);
    wanted.host_mask &= ~header("CHW_STATUS_ABORTED");
    m_reg_write(REG_INPUT_GATING, 0);
    model_output_unchecked(1);
    start_run(16);
    repeat (500) @(posedge clk_host);
    if (irq) fail("the sixteen-step run ended before the mesh reset");
    status_mesh_down_reset(300, wanted);
    port_restore_host();
    wanted.what = "mesh in reset, array stopped";
    status_mesh_down_reset(300, wanted);
    port_restore_host();
    array_reset_and_reload();
    clean_run(run_number, 2, 1'b1);
    m_final_checks();
  endtask

  // Host reset, then array reset, then a run
  // After the array reset the step is 0, for which no end-of-step word is sent, so the first word
  // of the next run counts its spikes. The reset falls once with the array stopped and once in an
  // open step, and each time the first step after the array reset must send spikes to the host.
  task automatic port_host_then_array_reset(input string what, input bit in_run, inout int run_number);
    longint value;
    if (in_run) port_open_step();
    port_host_reset(20);
    port_restore_host();
    array_reset_and_reload();
    m_reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_W-1:0] != (in_run ? IRQ_W'(1 << IRQ_ABORT) : IRQ_W'(0)))
      report_error($sformatf("%s: causes %b after the array reset", what, value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    clean_run(run_number++, 2, 1'b1);
    if (model_output_count(1) == 0)
      report_error($sformatf("%s: step 1 after the array reset sends no spike to the host, so the test checks little",
                             what));
    $display("%s: %s: step 1 after the array reset sent %0d spikes to the host", test_name, what,
             model_output_count(1));
  endtask

  task automatic test_host_reset_array_reset();
    int run_number = 1;
    clean_run(0, 1, 1'b1);
    port_host_then_array_reset("stopped", 1'b0, run_number);
    port_host_then_array_reset("in a run", 1'b1, run_number);
    m_final_checks();
  endtask

  // A run's end and a watchdog around a host reset
  // A one-step run is held open at the host, and the host reset falls a swept number of host cycles
  // after the end-of-step marker was taken (the run's end) or after the run was written (the
  // watchdog). The offsets run from well after the cause must come past the reset to past the point
  // where irq shows it before the reset. A cause seen on irq before the reset must not come again,
  // one not seen may come once, and the reset must not disturb the run or the registers.
  localparam int PORT_WINDOW_REACH = 40;
  localparam int PORT_WATCHDOG_LIMIT = 600;

  // A step with no spike beats, held open until the marker is sent
  task automatic port_empty_step();
    void'(model_run_start(1, 1));
    void'(model_run_step());
    done_steps++;
    start_run(1);
  endtask

  task automatic port_marker_now(output longint taken);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;
    wait_inputs_taken("end-of-step marker");
    taken = host_cycles;
  endtask

  // Host reset at a host cycle, a fraction after the edge so the stream monitor has seen the edge
  task automatic port_reset_at(input longint cycle, output bit seen);
    seen = 1'b0;
    while (host_cycles < cycle) begin
      @(posedge clk_host);
      seen |= irq;
    end
    #(host_period / 4.0);
    seen |= irq;
    port_host_reset(20);
  endtask

  // Causes after the reset: those in must, and those in may at most once; nothing comes twice
  task automatic port_window_causes(input string what, input logic [IRQ_W-1:0] must, input logic [IRQ_W-1:0] may,
                                    output logic [IRQ_W-1:0] seen_after);
    longint value;
    longint start = host_cycles;
    do begin
      repeat (10) @(posedge clk_host);
      m_reg_read(REG_IRQ_STATUS, value);
      if (host_cycles - start > 4000) break;
    end while ((value[IRQ_W-1:0] & must) != must);
    repeat (100) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    if ((value[IRQ_W-1:0] & must) != must || (value[IRQ_W-1:0] & ~(must | may)) != 0)
      report_error($sformatf("%s: causes %b, %b required and %b allowed", what, value[IRQ_W-1:0], must, may));
    seen_after = value[IRQ_W-1:0];
    m_reg_write(REG_IRQ_STATUS, value);
    repeat (100) @(posedge clk_host);
    m_reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_W-1:0] != 0) report_error($sformatf("%s: causes %b came again after the clear", what, value[IRQ_W-1:0]));

    // Registers once the run is over
    m_reg_read(REG_STATUS, value);
    if ((value & 64'h3F) != 0) report_error($sformatf("%s: REG_STATUS %h after the reset", what, value));
    m_reg_read(REG_STEP, value);
    if (value != longint'(model_step())) report_error($sformatf("%s: REG_STEP %0d, model %0d", what, value, model_step()));
    m_reg_read(REG_STEPS_LEFT, value);
    if (value != 0) report_error($sformatf("%s: REG_STEPS_LEFT %0d after the run", what, value));
  endtask

  task automatic test_host_reset_window();
    longint value;
    longint taken;
    longint latency;
    bit seen;
    int rounds = 0;
    int seen_rounds = 0;
    logic [IRQ_W-1:0] after;
    string outcomes;

    clean_run(0, 1, 1'b1);

    // Run's end: the host cycles from the marker to irq, then the sweep
    port_empty_step();
    repeat (600) @(posedge clk_host);
    port_marker_now(taken);
    while (!irq) begin
      @(posedge clk_host);
      if (host_cycles - taken > 20_000) fail("the held step never ended after its marker");
    end
    latency = host_cycles - taken;
    m_wait_run_done(0);
    $display("%s: irq %0d host cycles after the marker was taken", test_name, latency);
    for (longint offset = 0; offset <= latency + 3; offset++) begin
      if (offset == 2 && latency - PORT_WINDOW_REACH > 2) offset = latency - PORT_WINDOW_REACH;
      port_empty_step();
      repeat (600) @(posedge clk_host);
      port_marker_now(taken);
      port_reset_at(taken + offset, seen);
      port_window_causes($sformatf("run's end, reset %0d host cycles after the marker%s", offset,
                                   seen ? ", irq seen before it" : ""),
                         (seen || offset > 1) ? IRQ_W'(0) : IRQ_W'(1 << IRQ_RUN_DONE),
                         seen ? IRQ_W'(0) : IRQ_W'(1 << IRQ_RUN_DONE), after);
      outcomes = {outcomes, seen ? "b" : after[IRQ_RUN_DONE] ? "a" : "-"};
      port_restore_host();
      rounds++;
      seen_rounds += int'(seen);
    end
    $display("%s: %0d run's-end rounds, irq seen before the reset in %0d, by offset (b before, a after, - cleared): %s",
             test_name, rounds, seen_rounds, outcomes);
    if (seen_rounds == 0 || seen_rounds == rounds) report_error("the run's-end sweep missed the window");

    // Watchdog: the host cycles from the run's write to irq, then the sweep. The held step closes
    // once the host reset makes the host done, so run_done comes after every reset.
    m_reg_write(REG_WATCHDOG, PORT_WATCHDOG_LIMIT);
    port_empty_step();
    taken = host_cycles;
    while (!irq) begin
      @(posedge clk_host);
      if (host_cycles - taken > 20_000) fail("the watchdog never fired in the held step");
    end
    latency = host_cycles - taken;
    m_reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_W-1:0] != (1 << IRQ_TIMEOUT))
      report_error($sformatf("the held step raised causes %b, expected the timeout alone", value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    port_marker_now(taken);
    m_wait_run_done(0);
    $display("%s: the watchdog's irq %0d host cycles after the run's write", test_name, latency);
    rounds = 0;
    seen_rounds = 0;
    outcomes = "";
    for (longint offset = latency - PORT_WINDOW_REACH; offset <= latency + 3; offset++) begin
      m_reg_write(REG_WATCHDOG, PORT_WATCHDOG_LIMIT);
      port_empty_step();
      port_reset_at(host_cycles + offset, seen);
      port_window_causes($sformatf("watchdog, reset %0d host cycles after the run's write%s", offset,
                                   seen ? ", irq seen before it" : ""), IRQ_W'(1 << IRQ_RUN_DONE),
                         seen ? IRQ_W'(0) : IRQ_W'(1 << IRQ_TIMEOUT), after);
      outcomes = {outcomes, seen ? "b" : after[IRQ_TIMEOUT] ? "a" : "-"};
      port_restore_host();
      rounds++;
      seen_rounds += int'(seen);
    end
    $display("%s: %0d watchdog rounds, irq seen before the reset in %0d, by offset (b before, a after, - cleared): %s",
             test_name, rounds, seen_rounds, outcomes);
    if (seen_rounds == 0 || seen_rounds == rounds) report_error("the watchdog sweep missed the window");

    m_check_run(1, 1'b1);
    clean_run(2, 2, 1'b1);
    m_final_checks();
  endtask

  // Scenarios of this file
  initial begin : host_port_tests
    string names[] = '{"axi_write_rate", "axi_data_before_address", "write_buffer_mesh_reset",
                       "write_buffer_host_reset", "out_stream_mesh_reset", "irq_host_reset",
                       "host_reset_array_reset", "host_reset_window"};
    bit mine = 1'b0;
    wait (scenario_go);
    foreach (names[i]) mine |= scenario == names[i];
    if (mine) begin
      scenario_takers++;
      if (scenario == "out_stream_mesh_reset" || scenario == "host_reset_array_reset") begin
        void'(gen_set_knob("target_percent", 40));
        void'(gen_set_knob("host_percent", 60));
      end
      port_setup();
      case (scenario)
        "axi_write_rate": test_axi_write_rate();
        "axi_data_before_address": test_axi_data_before_address();
        "write_buffer_mesh_reset": test_write_buffer_reset(1'b0);
        "write_buffer_host_reset": test_write_buffer_reset(1'b1);
        "out_stream_mesh_reset": test_out_stream_mesh_reset();
        "host_reset_array_reset": test_host_reset_array_reset();
        "host_reset_window": test_host_reset_window();
        default: test_irq_host_reset();
      endcase
      scenario_done = 1'b1;
    end
  end
