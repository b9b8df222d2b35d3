// Tile and global accesses built from the register header alone

  import "DPI-C" function longint unsigned chw_header_value(input string name, output int found);
  import "DPI-C" function int chw_net_build();
  import "DPI-C" function void chw_net_write(input int index, output int unsigned address, output int x,
                                             output int y, output int word, output longint unsigned data);
  import "DPI-C" function int chw_net_read_count();
  import "DPI-C" function void chw_net_read(input int index, output int unsigned address, output int x,
                                            output int y, output int word);
  import "DPI-C" function int unsigned chw_net_enable_address(input int x, input int y);
  import "DPI-C" function int chw_net_enable_word();
  import "DPI-C" function int unsigned chw_net_init_address(input int x, input int y);
  import "DPI-C" function int chw_net_init_word();
  import "DPI-C" function longint unsigned chw_net_init_value();
  import "DPI-C" function int chw_net_beat_count();
  import "DPI-C" function longint unsigned chw_net_beat(input int step, input int index);
  import "DPI-C" function int unsigned chw_net_global_address(input int unsigned offset);
  import "DPI-C" function int chw_net_source_fired(input longint unsigned fired_word);
  import "DPI-C" function int chw_net_source_word();
  import "DPI-C" function int chw_net_fired_counter_word();
  import "DPI-C" function int chw_net_is_fired_word(input int word);
  import "DPI-C" function int chw_net_steps();
  import "DPI-C" function int chw_net_expect_build(input int step);
  import "DPI-C" function void chw_net_expect(input int index, output int unsigned address, output int x, output int y,
                                              output int word, output longint unsigned value);

  function automatic longint header(input string name);
    int found;
    longint value = longint'(chw_header_value(name, found));
    if (found == 0) $fatal(1, "%s is not in the header table", name);
    return value;
  endfunction

  function automatic logic [31:0] header_global(input string name);
    return chw_net_global_address(32'(header(name)));
  endfunction

  // One tile word written by its header address, into the model as well
  task automatic header_tile_write(input string what, input logic [31:0] address, input int x, input int y,
                                   input int word, input longint value);
    longint data[$];
    logic [1:0] resp;
    logic [1:0] want = expected_resp(model_write(x, y, word, value, 8'hFF));
    data.push_back(value);
    m_axi_write(address, data, 8'hFF, resp);
    if (resp != want)
      report_error($sformatf("%s: write of (%0d,%0d) word %h at %h answers %0d, expected %0d", what, x, y, word,
                             address, resp, want));
  endtask

  task automatic header_global_write(input string name, input longint value);
    longint data[$];
    logic [1:0] resp;
    data.push_back(value);
    m_axi_write(header_global(name), data, 8'hFF, resp);
    if (resp != AXI_RESP_OKAY) report_error($sformatf("%s write answers %0d", name, resp));
  endtask

  task automatic header_global_read(input string name, output longint value);
    longint data[$];
    logic [1:0] resp[$];
    m_axi_read(header_global(name), 1, data, resp);
    if (resp[0] != AXI_RESP_OKAY) report_error($sformatf("%s read answers %0d", name, resp[0]));
    value = data[0];
  endtask

  // Configuration: the enables, every memory word cleared through the backdoor, then the network
  // and the init command through the header's addresses
  task automatic header_configure();
    int writes = chw_net_build();
    int list_x[$];
    int list_y[$];
    int list_word[$];
    longint list_data[$];
    if (writes < 0) fail("the header network overflows its tables");
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++)
        header_tile_write("enable", chw_net_enable_address(x, y), x, y, chw_net_enable_word(), 1);
    end

    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int w = 0; w < WIN_STATE_WORDS; w++) begin
          list_x.push_back(x);
          list_y.push_back(y);
          list_word.push_back(WIN_STATE + w);
          list_data.push_back(0);
        end
        for (int w = 0; w < WIN_AXON_IN_WORDS; w++) begin
          list_x.push_back(x);
          list_y.push_back(y);
          list_word.push_back(WIN_AXON_IN + w);
          list_data.push_back(0);
        end
        for (int w = 0; w < WIN_AXON_OUT_WORDS; w++) begin
          list_x.push_back(x);
          list_y.push_back(y);
          list_word.push_back(WIN_AXON_OUT + w);
          list_data.push_back(0);
        end
        for (int w = 0; w < 64; w++) begin
          list_x.push_back(x);
          list_y.push_back(y);
          list_word.push_back(WIN_SYNAPSE + w);
          list_data.push_back(0);
        end
      end
    end
    m_write_list(list_x, list_y, list_word, list_data);

    for (int i = 0; i < writes; i++) begin
      int unsigned address;
      int x;
      int y;
      int word;
      longint unsigned data;
      chw_net_write(i, address, x, y, word, data);
      header_tile_write("network", address, x, y, word, longint'(data));
    end
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++)
        header_tile_write("init", chw_net_init_address(x, y), x, y, chw_net_init_word(), longint'(chw_net_init_value()));
    end
    $display("%s: %0d network words written through the header's addresses by mesh cycle %0d", test_name, writes,
             mesh_cycles);
  endtask

  // A run of steps from the header network, ended by run_done alone
  task automatic header_run(input int first, input int length);
    longint status;
    longint start = mesh_cycles;
    void'(model_run_start(length, 1));
    for (int k = 0; k < length; k++) begin
      for (int i = 0; i < chw_net_beat_count(); i++) begin
        automatic longint beat = longint'(chw_net_beat(first + k, i));
        model_input_beat(beat);
        input_beats.push_back(beat);
        inputs_pending++;
      end
      void'(model_run_step());
      if (model_step_status() != 0) fail($sformatf("the model cannot close step %0d", model_step()));
      for (int y = 0; y < MESH_Y; y++)
        for (int x = 0; x < MESH_X; x++) fired += model_step_fired(x, y);
      outputs += model_output_count(model_step());
    end
    done_steps += length;
    header_global_write("CHW_REG_RUN", length & header("CHW_COUNT_MASK"));
    while (!irq) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 400_000) fail($sformatf("the run from step %0d never ended", first + 1));
    end
    header_global_read("CHW_REG_IRQ_STATUS", status);
    if (status != header("CHW_IRQ_RUN_DONE"))
      report_error($sformatf("causes %h at the end of the run, expected run_done alone", status));
    header_global_write("CHW_REG_IRQ_STATUS", status);
    start = mesh_cycles;
    while (eos_step != model_step() || inputs_pending != 0) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 200_000) fail($sformatf("end of step %0d never reached the output", model_step()));
    end
  endtask

  // Every listed word against the model, and the network's aims from the words read
  task automatic header_check(input string when);
    longint value;
    longint fired_sum[MESH_X][MESH_Y];
    longint fired_counter[MESH_X][MESH_Y];
    int compared = 0;
    header_global_read("CHW_REG_STEP", value);
    if ((value & header("CHW_COUNT_MASK")) != longint'(model_step()))
      report_error($sformatf("%s: REG_STEP is %0d, model %0d", when, value, model_step()));
    header_global_read("CHW_REG_STATUS", value);
    if ((value & header("CHW_STATUS_RUNNING")) != 0) report_error($sformatf("%s: running after run_done", when));
    header_global_read("CHW_REG_ERROR_COUNT", value);
    if (value != model_reg_read(REG_ERROR_COUNT)) report_error($sformatf("%s: REG_ERROR_COUNT is %0d", when, value));

    fired_sum = '{default: 0};
    for (int i = 0; i < chw_net_read_count(); i++) begin
      int unsigned address;
      int x;
      int y;
      int word;
      int status;
      longint want;
      longint data[$];
      logic [1:0] resp[$];
      chw_net_read(i, address, x, y, word);
      status = model_read(x, y, word, want);
      m_axi_read(address, 1, data, resp);
      if (resp[0] != expected_resp(status))
        report_error($sformatf("%s: read of (%0d,%0d) word %h answers %0d", when, x, y, word, resp[0]));
      else if ((status & 7) == MGMT_OK) begin
        compared++;
        if (data[0] != want)
          report_error($sformatf("%s: (%0d,%0d) word %h at %h is %h, model %h", when, x, y, word, address, data[0],
                                 want));
      end
      if (chw_net_is_fired_word(word) != 0) fired_sum[x][y] += $countones(data[0]);
      if (word == chw_net_fired_counter_word()) fired_counter[x][y] = data[0];
      if (x == 0 && y == 0 && word == chw_net_source_word() && chw_net_source_fired(data[0]) == 0 &&
          model_step() % 2 == 1)
        report_error($sformatf("%s: the source neuron did not fire in step %0d", when, model_step()));
    end
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        if (fired_counter[x][y] != fired_sum[x][y])
          report_error($sformatf("%s: CCNT_FIRED of (%0d,%0d) is %0d, the fired bitmap holds %0d", when, x, y,
                                 fired_counter[x][y], fired_sum[x][y]));
      end
    end

    // Words worked out by hand from the specification
    for (int i = 0; i < chw_net_expect_build(model_step()); i++) begin
      int unsigned address;
      int x;
      int y;
      int word;
      longint unsigned want;
      longint data[$];
      logic [1:0] resp[$];
      chw_net_expect(i, address, x, y, word, want);
      m_axi_read(address, 1, data, resp);
      if (resp[0] != AXI_RESP_OKAY || data[0] != longint'(want))
        report_error($sformatf("%s: (%0d,%0d) word %h is %h (response %0d), worked out by hand as %h", when, x, y,
                               word, data[0], resp[0], want));
    end
    $display("%s: %s: %0d words compared with the model and %0d with hand-worked values", test_name, when, compared,
             chw_net_expect_build(model_step()));
  endtask

  task automatic test_header_network();
    if (MESH_X != 2 || MESH_Y != 2) fail("the header network is built for the 2x2 array");
    header_configure();
    header_global_write("CHW_REG_INPUT_GATING", header("CHW_INPUT_GATING_BIT"));
    header_global_write("CHW_REG_WATCHDOG", 500_000);
    header_global_write("CHW_REG_IRQ_ENABLE", header("CHW_IRQ_RUN_DONE") | header("CHW_IRQ_ERROR") |
                        header("CHW_IRQ_TIMEOUT") | header("CHW_IRQ_ABORT"));
    header_run(0, 1);
    header_check("after step 1");
    header_run(1, chw_net_steps() - 1);
    header_check($sformatf("after step %0d", chw_net_steps()));
    if (fired == 0 || outputs == 0) report_error("the network fired nothing or sent nothing to the host");
  endtask

  initial begin : header_tests
    wait (scenario_go);
    if (scenario == "header_network") begin
      scenario_takers++;
      test_header_network();
      scenario_done = 1'b1;
    end
  end
