// Management path, resets and host interface tests at the top level

  import "DPI-C" function void model_output_unchecked(input int on);
  import "DPI-C" function void model_host_reset();

  localparam logic [1:0] BURST_FIXED = 2'd0;
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [1:0] BURST_WRAP = 2'd2;
  localparam logic [1:0] BURST_RESERVED = 2'd3;

  // Core counters added for the rate figures
  localparam int unsigned CCNT_INTEGRATE_CYCLES = 6;
  localparam int unsigned CCNT_UPDATE_CYCLES = 7;

  // Reset during phase
  // Domain 0 core, 1 mesh, 2 host, 3 array; phase as CREG_STATUS gives it for the core watched.
  int reset_cover_domain;
  int reset_cover_phase;

  covergroup reset_phase_cg;
    reset_domain: coverpoint reset_cover_domain {
      bins core = {0};
      bins mesh = {1};
      bins host = {2};
      bins array = {3};
    }
    reset_phase: coverpoint reset_cover_phase {
      bins waiting = {0};
      bins integrate = {1};
      bins update_emit = {2};
    }
    reset_during_phase: cross reset_domain, reset_phase;
  endgroup

  reset_phase_cg reset_phase_cover = new();

  function automatic void sample_reset(input int domain, input int phase);
    reset_cover_domain = domain;
    reset_cover_phase = phase;
    reset_phase_cover.sample();
    $display("%s: %s reset during phase %0d", test_name,
             domain == 0 ? "core" : domain == 1 ? "mesh" : domain == 2 ? "host" : "array", phase);
  endfunction

  // Global register shadow, for the registers whose value the testbench sets
  longint shadow_gating;
  longint shadow_watchdog;
  longint shadow_irq_enable;
  longint shadow_run;

  function automatic void shadow_host_reset();
    shadow_gating = 0;
    shadow_watchdog = 0;
    shadow_irq_enable = 0;
    shadow_run = 0;
  endfunction

  function automatic longint merge_bytes(input longint old_value, input longint new_value,
                                         input logic [7:0] strobe);
    longint result = old_value;
    for (int i = 0; i < 8; i++) if (strobe[i]) result[8*i+:8] = new_value[8*i+:8];
    return result;
  endfunction

  // Address of each beat, as AXI gives it. WRAP uses the block mask ((len + 1) << size) - 1.
  function automatic logic [31:0] beat_address(input logic [31:0] addr, input int len, input int size,
                                               input logic [1:0] burst, input int beat);
    longint bytes = longint'(1) << size;
    longint aligned = longint'(addr) & ~(bytes - 1);
    longint mask = ((longint'(len) + 1) << size) - 1;
    case (burst)
      BURST_FIXED: return addr;
      BURST_WRAP: return 32'((aligned & ~mask) | ((aligned + beat * bytes) & mask));
      default: return beat == 0 ? addr : 32'(aligned + beat * bytes);
    endcase
  endfunction

  function automatic bit wrap_length_legal(input int len);
    return len == 1 || len == 3 || len == 7 || len == 15;
  endfunction

  // Byte lanes of one beat
  function automatic logic [7:0] beat_lanes(input logic [31:0] addr, input int size);
    int bytes = 1 << size;
    int first = addr % 8;
    int last = (addr / bytes) * bytes % 8 + bytes - 1;
    logic [7:0] lanes = '0;
    for (int i = first; i <= last && i < 8; i++) lanes[i] = 1'b1;
    return lanes;
  endfunction

  function automatic logic [1:0] worse_resp(input logic [1:0] a, input logic [1:0] b);
    if (a == AXI_RESP_DECERR || b == AXI_RESP_DECERR) return AXI_RESP_DECERR;
    if (a == AXI_RESP_SLVERR || b == AXI_RESP_SLVERR) return AXI_RESP_SLVERR;
    return AXI_RESP_OKAY;
  endfunction

  // Expected outcome of one beat
  // A tile beat goes to the model, in the order the array does the requests. A global beat goes
  // to the shadow, and mask gives the bits that can be predicted.
  function automatic bit tile_of(input logic [31:0] addr, output int x, output int y, output int word);
    int window = int'(addr[27:20]);
    x = window % 16;
    y = window / 16;
    word = int'(addr[19:3]);
    return addr[31:28] == 4'h1;
  endfunction

  function automatic void expect_read_beat(input logic [31:0] addr, output logic [1:0] resp,
                                           output longint data, output longint mask);
    int x;
    int y;
    int word;
    data = 0;
    mask = 0;
    resp = AXI_RESP_DECERR;
    if (tile_of(addr, x, y, word)) begin
      if (x < MESH_X && y < MESH_Y) begin
        int status = model_read(x, y, word, data);
        resp = expected_resp(status);
        mask = (status & 7) == MGMT_OK ? -1 : 0;
        if (resp != AXI_RESP_OKAY) data = 0;
      end
    end else if (addr < GLOBAL_SIZE) begin
      resp = AXI_RESP_OKAY;
      mask = -1;
      case (addr[11:3])
        REG_ID[11:3]: data = model_reg_read(REG_ID);
        REG_RUN[11:3]: data = shadow_run;
        REG_STOP[11:3]: data = 0;
        REG_STATUS[11:3]: mask = 0;
        REG_STEP[11:3]: data = model_reg_read(REG_STEP);
        REG_INPUT_GATING[11:3]: data = shadow_gating & 1;
        REG_WATCHDOG[11:3]: data = shadow_watchdog & 64'hFFFF_FFFF;
        REG_ARRAY_RESET[11:3]: data = 0;
        REG_IRQ_STATUS[11:3]: mask = 0;
        REG_IRQ_ENABLE[11:3]: data = shadow_irq_enable & ((1 << IRQ_W) - 1);
        REG_ERROR_COUNT[11:3]: data = model_reg_read(REG_ERROR_COUNT);
        REG_STEPS_LEFT[11:3]: data = model_reg_read(REG_STEPS_LEFT);
        REG_LEARN_EPOCH[11:3], REG_LEARN_REWARD[11:3]: begin
          if (LEARNING) begin
            data = model_reg_read(int'(addr[11:0]));
          end else begin
            resp = AXI_RESP_DECERR;
            mask = 0;
          end
        end
        default: begin
          resp = AXI_RESP_DECERR;
          mask = 0;
        end
      endcase
    end
  endfunction

  function automatic logic [1:0] expect_write_beat(input logic [31:0] addr, input longint data,
                                                   input logic [7:0] strobe);
    int x;
    int y;
    int word;
    if (tile_of(addr, x, y, word)) begin
      if (x >= MESH_X || y >= MESH_Y) return AXI_RESP_DECERR;
      return expected_resp(model_write(x, y, word, data, strobe));
    end
    if (addr >= GLOBAL_SIZE) return AXI_RESP_DECERR;
    case (addr[11:3])
      REG_INPUT_GATING[11:3]: shadow_gating = merge_bytes(shadow_gating, data, strobe);
      REG_WATCHDOG[11:3]: shadow_watchdog = merge_bytes(shadow_watchdog, data, strobe);
      REG_IRQ_ENABLE[11:3]: shadow_irq_enable = merge_bytes(shadow_irq_enable, data, strobe);
      REG_STOP[11:3], REG_IRQ_STATUS[11:3]: ;
      default: return AXI_RESP_DECERR;
    endcase
    return AXI_RESP_OKAY;
  endfunction

  // Burst descriptor
  typedef struct {
    logic [31:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    longint data[$];
    logic [7:0] strobe[$];
  } burst_t;

  // A burst that is refused whole answers SLVERR on every beat and accesses nothing
  function automatic bit burst_refused(input burst_t b);
    return b.burst == BURST_RESERVED || b.size > 3 || (b.burst == BURST_WRAP && !wrap_length_legal(b.len));
  endfunction

  function automatic logic [1:0] expect_write_burst(input burst_t b);
    logic [1:0] want = AXI_RESP_OKAY;
    if (burst_refused(b)) return AXI_RESP_SLVERR;
    for (int i = 0; i <= b.len; i++)
      want = worse_resp(want, expect_write_beat(beat_address(b.addr, b.len, b.size, b.burst, i), b.data[i],
                                                b.strobe[i]));
    return want;
  endfunction

  // Each beat's response, data and predictable bits
  typedef struct {
    logic [1:0] resp[$];
    longint data[$];
    longint mask[$];
  } read_expect_t;

  function automatic read_expect_t expect_read_burst(input burst_t b);
    read_expect_t e;
    for (int i = 0; i <= b.len; i++) begin
      logic [1:0] resp;
      longint data;
      longint mask;
      if (burst_refused(b)) begin
        resp = AXI_RESP_SLVERR;
        data = 0;
        mask = -1;
      end else begin
        expect_read_beat(beat_address(b.addr, b.len, b.size, b.burst, i), resp, data, mask);
      end
      e.resp.push_back(resp);
      e.data.push_back(data);
      e.mask.push_back(mask);
    end
    return e;
  endfunction

  // AXI channels, one transaction each
  task automatic send_aw(input burst_t b);
    // One simulator commits two nonblocking writes of one variable in one time step in source order, not
    // in the order they ran, so a valid dropped by the previous call and raised here would stay low.
    // We leave one idle cycle between back-to-back calls instead.
    if (s_axi_awvalid) @(posedge clk_host);
    s_axi_awid <= AXI_ID_W'($urandom);
    s_axi_awaddr <= b.addr;
    s_axi_awlen <= 8'(b.len);
    s_axi_awsize <= 3'(b.size);
    s_axi_awburst <= b.burst;
    s_axi_awvalid <= 1'b1;
    do @(posedge clk_host); while (!s_axi_awready);
    s_axi_awvalid <= 1'b0;
  endtask

  task automatic send_w(input burst_t b);
    if (s_axi_wvalid) @(posedge clk_host);
    for (int i = 0; i <= b.len; i++) begin
      while (stall()) begin
        s_axi_wvalid <= 1'b0;
        @(posedge clk_host);
      end
      s_axi_wdata  <= b.data[i];
      s_axi_wstrb  <= b.strobe[i];
      s_axi_wlast  <= i == b.len;
      s_axi_wvalid <= 1'b1;
      do @(posedge clk_host); while (!s_axi_wready);
    end
    s_axi_wvalid <= 1'b0;
    s_axi_wlast  <= 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp);
    // As in send_aw, a ready dropped by the previous call would stay low while this call counts a
    // response the slave never gave up.
    if (s_axi_bready) @(posedge clk_host);
    s_axi_bready <= 1'b1;
    do @(posedge clk_host); while (!s_axi_bvalid);
    resp = s_axi_bresp;
    s_axi_bready <= 1'b0;
  endtask

  task automatic send_ar(input burst_t b);
    if (s_axi_arvalid) @(posedge clk_host);
    s_axi_arid <= AXI_ID_W'($urandom);
    s_axi_araddr <= b.addr;
    s_axi_arlen <= 8'(b.len);
    s_axi_arsize <= 3'(b.size);
    s_axi_arburst <= b.burst;
    s_axi_arvalid <= 1'b1;
    do @(posedge clk_host); while (!s_axi_arready);
    s_axi_arvalid <= 1'b0;
  endtask

  task automatic take_r(input int beats, output longint data[$], output logic [1:0] resp[$]);
    data.delete();
    resp.delete();
    while (data.size() < beats) begin
      s_axi_rready <= !stall();
      @(posedge clk_host);
      if (s_axi_rvalid && s_axi_rready) begin
        data.push_back(s_axi_rdata);
        resp.push_back(s_axi_rresp);
        if (s_axi_rlast != (data.size() == beats))
          report_error($sformatf("rlast wrong on beat %0d of %0d", data.size(), beats));
      end
    end
    s_axi_rready <= 1'b0;
  endtask

  task automatic compare_read(input string what, input burst_t b, input read_expect_t e,
                              input longint data[$], input logic [1:0] resp[$]);
    for (int i = 0; i <= b.len; i++) begin
      logic [31:0] addr = beat_address(b.addr, b.len, b.size, b.burst, i);
      if (resp[i] != e.resp[i])
        report_error($sformatf("%s: read beat %0d at %h answers %0d, expected %0d", what, i, addr, resp[i],
                               e.resp[i]));
      else if (((data[i] ^ e.data[i]) & e.mask[i]) != 0)
        report_error($sformatf("%s: read beat %0d at %h is %h, expected %h", what, i, addr, data[i], e.data[i]));
    end
  endtask

  // One burst each way, checked against the model
  task automatic serve_check_write(input string what, input burst_t b);
    logic [1:0] want = expect_write_burst(b);
    logic [1:0] resp;
    @(posedge clk_host);
    fork
      send_aw(b);
      send_w(b);
    join
    take_b(resp);
    if (resp != want) report_error($sformatf("%s: write at %h answers %0d, expected %0d", what, b.addr, resp, want));
  endtask

  task automatic serve_check_read(input string what, input burst_t b);
    read_expect_t e = expect_read_burst(b);
    longint data[$];
    logic [1:0] resp[$];
    @(posedge clk_host);
    send_ar(b);
    take_r(b.len + 1, data, resp);
    compare_read(what, b, e, data, resp);
  endtask

  function automatic burst_t make_burst(input logic [31:0] addr, input int len, input int size,
                                        input logic [1:0] burst);
    burst_t b;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.burst = burst;
    return b;
  endfunction

  // Data and strobes for a write: each beat's own lanes, masked to the bits a block keeps
  function automatic void fill_burst(ref burst_t b, input bit partial);
    b.data.delete();
    b.strobe.delete();
    for (int i = 0; i <= b.len; i++) begin
      logic [31:0] addr = beat_address(b.addr, b.len, b.size, b.burst, i);
      logic [7:0] lanes = b.size > 3 ? 8'hFF : beat_lanes(addr, b.size);
      logic [7:0] strobe = partial ? lanes & 8'($urandom) : lanes;
      b.data.push_back(longint'({$urandom, $urandom}) & field_mask(addr));
      b.strobe.push_back(strobe);
    end
  endfunction

  // Bits a block keeps, so that spare bits are written 0
  function automatic longint field_mask(input logic [31:0] addr);
    int x;
    int y;
    int word;
    if (!tile_of(addr, x, y, word)) return -1;
    if (word >= WIN_AXON_IN && word < WIN_AXON_IN + WIN_AXON_IN_WORDS) return 64'h003F_FFFF_FFFF_FFFF;
    if (word >= WIN_STATE && word < WIN_STATE + WIN_STATE_WORDS) return 64'h0FFF_FFFF_FFFF_FFFF;
    if (word >= WIN_PROFILE && word < WIN_PROFILE + WIN_PROFILE_WORDS) return word[0] ? 64'hFF_FFFF : -1;
    if (word >= WIN_FIRED_PAYLOAD && word < WIN_FIRED_PAYLOAD + WIN_FIRED_PAYLOAD_WORDS) return 64'h1FF;
    if (word >= WIN_INBOX && word < WIN_INBOX + WIN_INBOX_WORDS) return 64'h3FF;
    if (word >= WIN_MCAST && word < WIN_MCAST + WIN_MCAST_WORDS) return 64'hFFFF_FFFF_FFFF;
    if (word == WIN_TILE_CTRL + TCTL_CORE_ENABLE) return 64'h1;
    return -1;
  endfunction

  // Writes a burst and reads it back
  task automatic write_and_check(input string what, input logic [31:0] addr, input int len, input int size,
                                 input logic [1:0] burst, input bit partial);
    burst_t b = make_burst(addr, len, size, burst);
    fill_burst(b, partial);
    check_write(what, b);
    check_read(what, b);
  endtask

  // Eight and more in flight: addresses first, then data, then the answers in order
  task automatic serve_outstanding_reads(input int count);
    burst_t bursts[$];
    read_expect_t expects[$];
    for (int i = 0; i < count; i++) begin
      int x = $urandom_range(MESH_X - 1);
      int y = $urandom_range(MESH_Y - 1);
      int word = $urandom_range(3) == 0 ? WIN_MCAST + $urandom_range(WIN_MCAST_WORDS - 1)
                                       : WIN_SYNAPSE + $urandom_range(255);
      burst_t b = make_burst(tile_address(x, y, word), $urandom_range(1) * 3, 3, BURST_INCR);
      bursts.push_back(b);
      expects.push_back(expect_read_burst(b));
    end
    @(posedge clk_host);
    fork
      foreach (bursts[i]) send_ar(bursts[i]);
      foreach (bursts[i]) begin
        longint data[$];
        logic [1:0] resp[$];
        take_r(bursts[i].len + 1, data, resp);
        compare_read($sformatf("outstanding read %0d", i), bursts[i], expects[i], data, resp);
      end
    join
  endtask

  task automatic serve_outstanding_writes(input int count);
    burst_t bursts[$];
    logic [1:0] wants[$];
    for (int i = 0; i < count; i++) begin
      int x = $urandom_range(MESH_X - 1);
      int y = $urandom_range(MESH_Y - 1);
      burst_t b = make_burst(tile_address(x, y, WIN_SYNAPSE + 256 + $urandom_range(255)), $urandom_range(3), 3,
                             BURST_INCR);
      fill_burst(b, $urandom_range(1));
      bursts.push_back(b);
      wants.push_back(expect_write_burst(b));
    end
    @(posedge clk_host);
    fork
      foreach (bursts[i]) send_aw(bursts[i]);
      foreach (bursts[i]) send_w(bursts[i]);
      foreach (bursts[i]) begin
        logic [1:0] resp;
        take_b(resp);
        if (resp != wants[i])
          report_error($sformatf("outstanding write %0d answers %0d, expected %0d", i, resp, wants[i]));
      end
    join
  endtask

  // Enables every core the generator enables (all of them by default) and runs the init command
  task automatic enable_and_init();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        longint value[$];
        value.push_back(longint'(gen_core_enabled(x, y)));
        m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
        if (value[0] != 0) begin
          value[0] = 1;
          m_tile_write(x, y, WIN_CORE_REG + CREG_COMMAND, value);
        end
      end
    end
  endtask

  // Every block of the window
  typedef struct {
    string name;
    int base;
    int words;
  } block_t;

  block_t window_blocks[] = '{
      '{"synapse memory", WIN_SYNAPSE, WIN_SYNAPSE_WORDS},
      '{"input axon table", WIN_AXON_IN, WIN_AXON_IN_WORDS},
      '{"output axon table", WIN_AXON_OUT, WIN_AXON_OUT_WORDS},
      '{"neuron state", WIN_STATE, WIN_STATE_WORDS},
      '{"profiles", WIN_PROFILE, WIN_PROFILE_WORDS},
      '{"core registers", WIN_CORE_REG, WIN_CORE_REG_WORDS},
      '{"fired bitmap", WIN_FIRED, WIN_FIRED_WORDS},
      '{"fired payloads", WIN_FIRED_PAYLOAD, WIN_FIRED_PAYLOAD_WORDS},
      '{"accumulators", WIN_ACC, WIN_ACC_WORDS},
      '{"inbox", WIN_INBOX, WIN_INBOX_WORDS},
      '{"pre traces", WIN_PRE_TRACE, WIN_PRE_TRACE_WORDS},
      '{"post traces", WIN_POST_TRACE, WIN_POST_TRACE_WORDS},
      '{"multicast table", WIN_MCAST, WIN_MCAST_WORDS},
      '{"router counters", WIN_ROUTER_COUNT, WIN_ROUTER_COUNT_WORDS},
      '{"tile control", WIN_TILE_CTRL, WIN_TILE_CTRL_WORDS}
  };

  // Words that lie in no block
  int window_holes[] = '{
      WIN_PROFILE + WIN_PROFILE_WORDS,
      WIN_CORE_REG - 1,
      WIN_CORE_REG + WIN_CORE_REG_WORDS,
      WIN_FIRED + WIN_FIRED_WORDS,
      WIN_FIRED_PAYLOAD - 1,
      WIN_FIRED_PAYLOAD + WIN_FIRED_PAYLOAD_WORDS,
      WIN_ACC - 1,
      WIN_POST_TRACE + WIN_POST_TRACE_WORDS,
      WIN_MCAST - 1,
      WIN_MCAST + WIN_MCAST_WORDS,
      WIN_ROUTER_COUNT + WIN_ROUTER_COUNT_WORDS,
      WIN_TILE_CTRL + WIN_TILE_CTRL_WORDS,
      (1 << MGMT_ADDR_W) - 1
  };

  // Reads the whole of a small block, and for every block the first, the last and a middle word,
  // each written whole, then with a partial strobe, then with no strobe
  task automatic check_block(input int x, input int y, input block_t block);
    int words[$];
    string what = $sformatf("%s of (%0d,%0d)", block.name, x, y);
    if (block.words <= 32) begin
      check_read(what, make_burst(tile_address(x, y, block.base), block.words - 1, 3, BURST_INCR));
    end
    words.push_back(block.base);
    words.push_back(block.base + block.words - 1);
    words.push_back(block.base + $urandom_range(block.words - 1));
    foreach (words[i]) begin
      // The init command clears the run-time memories, so it is written on its own
      if (words[i] == WIN_CORE_REG + CREG_COMMAND) continue;
      write_and_check(what, tile_address(x, y, words[i]), 0, 3, BURST_INCR, 1'b0);
      write_and_check(what, tile_address(x, y, words[i]), 0, 3, BURST_INCR, 1'b1);
    end
    begin
      burst_t b = make_burst(tile_address(x, y, words[2]), 0, 3, BURST_INCR);
      b.data.push_back(-1);
      b.strobe.push_back(8'h00);
      check_write({what, ", no strobe"}, b);
      check_read({what, ", no strobe"}, b);
    end
    if (block.words >= 4) begin
      write_and_check({what, ", burst"}, tile_address(x, y, block.base + block.words - 4), 3, 3, BURST_INCR, 1'b0);
    end
  endtask

  // Every burst type and size, on the synapse memory of one tile
  task automatic check_bursts(input int x, input int y);
    logic [31:0] base = tile_address(x, y, WIN_SYNAPSE + 1024 + 64 * $urandom_range(15));
    int lengths[] = '{0, 1, 2, 3, 7, 15, 255};

    // INCR and FIXED of every size and several lengths
    for (int size = 0; size <= 3; size++) begin
      foreach (lengths[i]) begin
        if (lengths[i] == 255 && size != 3) continue;
        write_and_check($sformatf("INCR size %0d len %0d", size, lengths[i]), base + 32'($urandom_range(7)),
                        lengths[i], size, BURST_INCR, 1'b0);
        write_and_check($sformatf("FIXED size %0d len %0d", size, lengths[i]), base + 32'($urandom_range(7)),
                        lengths[i] > 15 ? 15 : lengths[i], size, BURST_FIXED, 1'b1);
      end
    end
    write_and_check("INCR partial", base, 31, 3, BURST_INCR, 1'b1);
    write_and_check("INCR size 2 partial", base + 2, 15, 2, BURST_INCR, 1'b1);

    // WRAP of every legal length and size, starting inside the block
    for (int size = 0; size <= 3; size++) begin
      for (int len = 1; len <= 15; len = 2 * len + 1) begin
        logic [31:0] start = base + 32'(($urandom_range(len) + 1) << size);
        write_and_check($sformatf("WRAP size %0d len %0d", size, len), start, len, size, BURST_WRAP, 1'b0);
      end
    end

    // Refused whole: reserved type, oversize beats, and WRAP of an illegal length
    begin
      burst_t b = make_burst(base, 3, 3, BURST_RESERVED);
      fill_burst(b, 1'b0);
      check_write("reserved burst type", b);
      check_read("reserved burst type", b);
      b = make_burst(base, 1, 4, BURST_INCR);
      fill_burst(b, 1'b0);
      check_write("16-byte beats", b);
      check_read("16-byte beats", b);
      for (int len = 2; len <= 6; len += 2) begin
        b = make_burst(base + 8, len, 3, BURST_WRAP);
        fill_burst(b, 1'b0);
        check_write($sformatf("WRAP of %0d beats", len + 1), b);
        check_read($sformatf("WRAP of %0d beats", len + 1), b);
      end
    end
  endtask

  // Global registers: every offset, strobes, holes, the learning registers and unmapped space
  task automatic check_globals();
    for (int offset = 0; offset < 'h80; offset += 8)
      check_read($sformatf("global %h", offset), make_burst(32'(offset), 0, 3, BURST_INCR));
    write_and_check("REG_WATCHDOG", REG_WATCHDOG, 0, 3, BURST_INCR, 1'b0);
    write_and_check("REG_WATCHDOG bytes", REG_WATCHDOG, 0, 3, BURST_INCR, 1'b1);
    write_and_check("REG_WATCHDOG half", REG_WATCHDOG + 4, 0, 2, BURST_INCR, 1'b0);
    write_and_check("REG_IRQ_ENABLE", REG_IRQ_ENABLE, 0, 3, BURST_INCR, 1'b1);
    write_and_check("REG_INPUT_GATING", REG_INPUT_GATING, 0, 0, BURST_INCR, 1'b0);
    write_and_check("gating and watchdog", REG_INPUT_GATING, 1, 3, BURST_INCR, 1'b1);
    if (!LEARNING) begin
      write_and_check("REG_LEARN_EPOCH", REG_LEARN_EPOCH, 0, 3, BURST_INCR, 1'b0);
      write_and_check("REG_LEARN_REWARD", REG_LEARN_REWARD, 0, 3, BURST_INCR, 1'b0);
    end
    write_and_check("global hole", 32'h78, 0, 3, BURST_INCR, 1'b0);
    write_and_check("global hole", 32'hFF8, 0, 3, BURST_INCR, 1'b0);
    write_and_check("unmapped", 32'h0000_1000, 1, 3, BURST_INCR, 1'b0);
    write_and_check("unmapped", 32'h0FFF_FFF8, 0, 3, BURST_INCR, 1'b0);
    write_and_check("unmapped", 32'h2000_0000, 3, 3, BURST_INCR, 1'b0);
    write_and_check("unmapped", 32'hFFFF_FFF8, 0, 3, BURST_INCR, 1'b0);
    for (int y = 0; y < 2; y++) begin
      write_and_check("tile outside the mesh", tile_address(MESH_X + y, y, WIN_SYNAPSE), 1, 3, BURST_INCR, 1'b0);
      write_and_check("tile outside the mesh", tile_address(y, MESH_Y + y, WIN_MCAST), 0, 3, BURST_INCR, 1'b0);
    end
    write_and_check("tile 15,15", 32'h1FF0_0000, 0, 3, BURST_INCR, 1'b0);
  endtask

  // Requests that meet on one address
  task automatic serve_check_meeting(input int x, input int y);
    logic [31:0] addr = tile_address(x, y, WIN_SYNAPSE + 4000 + $urandom_range(95));
    burst_t first = make_burst(addr, 0, 3, BURST_INCR);
    burst_t second = make_burst(addr, 0, 3, BURST_INCR);
    logic [1:0] want_first;
    logic [1:0] want_second;
    longint old_value;
    longint new_value;
    longint data[$];
    logic [1:0] resp[$];
    logic [1:0] resp_first;
    logic [1:0] resp_second;

    // The word is written whole first, because RAM contents are undefined after power-up and the
    // two partial writes below leave two of its bytes as they were.
    first.data.push_back(longint'({$urandom, $urandom}));
    first.strobe.push_back(8'hFF);
    serve_check_write("word under two writes", first);
    first.data.delete();
    first.strobe.delete();

    // Two writes to one address, the second issued before the first is answered: the later strobed
    // bytes win
    first.data.push_back(64'h1111_1111_1111_1111);
    first.strobe.push_back(8'h0F);
    second.data.push_back(64'h2222_2222_2222_2222);
    second.strobe.push_back(8'h3C);
    want_first = expect_write_burst(first);
    want_second = expect_write_burst(second);
    @(posedge clk_host);
    fork
      begin
        send_aw(first);
        send_aw(second);
      end
      begin
        send_w(first);
        send_w(second);
      end
      begin
        take_b(resp_first);
        take_b(resp_second);
      end
    join
    if (resp_first != want_first || resp_second != want_second)
      report_error($sformatf("two writes to one address answer %0d and %0d", resp_first, resp_second));
    serve_check_read("two writes to one address", first);

    // A read and a write on the two channels: the read sees the old or the new word
    void'(model_read(x, y, (addr - tile_address(x, y, 0)) / 8, old_value));
    fill_burst(first, 1'b0);
    want_first = expect_write_burst(first);
    void'(model_read(x, y, (addr - tile_address(x, y, 0)) / 8, new_value));
    @(posedge clk_host);
    fork
      begin
        fork
          send_aw(first);
          send_w(first);
        join
        take_b(resp_first);
      end
      begin
        send_ar(first);
        take_r(1, data, resp);
      end
    join
    if (resp_first != want_first || resp[0] != AXI_RESP_OKAY)
      report_error($sformatf("read and write to %h at once answer %0d (data %h) and %0d, expected OKAY and %0d",
                             addr, resp[0], data[0], resp_first, want_first));
    if (data[0] != old_value && data[0] != new_value)
      report_error($sformatf("read beside a write returns %h, neither %h nor %h", data[0], old_value, new_value));
  endtask

  // A disabled core refuses its blocks and still serves the router blocks
  task automatic check_disabled(input int x, input int y);
    longint value[$];
    value.push_back(0);
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
    write_and_check("disabled core", tile_address(x, y, WIN_SYNAPSE + 7), 1, 3, BURST_INCR, 1'b0);
    write_and_check("disabled core", tile_address(x, y, WIN_STATE), 0, 3, BURST_INCR, 1'b0);
    write_and_check("disabled core router", tile_address(x, y, WIN_MCAST + 3), 0, 3, BURST_INCR, 1'b1);
    check_read("disabled core drops", make_burst(tile_address(x, y, WIN_TILE_CTRL), 3, 3, BURST_INCR));
    value[0] = 1;
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
  endtask

  // The backdoor's map of every memory against the window: words written through the window are
  // compared by the backdoor, and words written by the backdoor are read through the window, both
  // against the model. In the far tile each block takes its first 32 words, which cover every lane,
  // half, row word and bank of the low five bits, its last word and 16 random ones for the high
  // bits. Every other tile takes 8 random words a block, for the tile's part of the map. Runs of
  // words go out in bursts of up to 16 beats.
  function automatic void map_check_words(input int base, input int words, input bit thorough,
                                          output int picked[$]);
    int seen[int];
    picked.delete();
    if (thorough) begin
      for (int i = 0; i < 32 && i < words; i++) seen[base+i] = 1;
      seen[base+words-1] = 1;
    end
    for (int i = 0; i < (thorough ? 16 : 8); i++) seen[base+$urandom_range(words-1)] = 1;
    foreach (seen[word]) picked.push_back(word);
  endfunction

  task automatic serve_backdoor_map_check();
`ifndef CHW_GATE_NETLIST
    int list_x[$];
    int list_y[$];
    int list_word[$];
    longint list_data[$];
    int checked = 0;
    int mismatches = 0;
    int saved_bulk_beats = bulk_beats;

    bulk_beats = 16;

    // Window writes, backdoor reads
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int b = 0; b < BACKDOOR_BLOCKS; b++) begin
          int picked[$];
          if (!backdoor_serves(x, y, backdoor_block_base[b])) continue;
          map_check_words(backdoor_block_base[b], backdoor_block_words[b], x == MESH_X - 1 && y == MESH_Y - 1,
                          picked);
          foreach (picked[i]) begin
            list_x.push_back(x);
            list_y.push_back(y);
            list_word.push_back(picked[i]);
            list_data.push_back(longint'({$urandom, $urandom}));
          end
        end
      end
    end
    queue_write_list(list_x, list_y, list_word, list_data);
    run_segments();
    backdoor_fetch();
    foreach (list_word[i]) mismatches += backdoor_compare(list_x[i], list_y[i], list_word[i], 1, "window write");
    checked = list_word.size();

    // Backdoor writes, window reads
    list_x.delete();
    list_y.delete();
    list_word.delete();
    list_data.delete();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int b = 0; b < BACKDOOR_BLOCKS; b++) begin
          int picked[$];
          if (!backdoor_serves(x, y, backdoor_block_base[b])) continue;
          map_check_words(backdoor_block_base[b], backdoor_block_words[b], x == MESH_X - 1 && y == MESH_Y - 1,
                          picked);
          foreach (picked[i]) begin
            list_x.push_back(x);
            list_y.push_back(y);
            list_word.push_back(picked[i]);
            list_data.push_back(longint'({$urandom, $urandom}));
          end
        end
      end
    end
    backdoor_fetch();
    foreach (list_word[i]) begin
      if (model_write(list_x[i], list_y[i], list_word[i], list_data[i], 8'hFF) != MGMT_OK)
        report_error($sformatf("the model refuses word %h of (%0d,%0d)", list_word[i], list_x[i], list_y[i]));
      backdoor_poke(list_x[i], list_y[i], list_word[i], list_data[i]);
    end
    chw_backdoor_pkg::store();
    begin
      int first = 0;
      while (first < list_word.size()) begin
        int words = 1;
        while (first + words < list_word.size() && list_x[first+words] == list_x[first] &&
               list_y[first+words] == list_y[first] && list_word[first+words] == list_word[first] + words)
          words++;
        queue_tile_check(list_x[first], list_y[first], list_word[first], words, "backdoor write", bulk_beats);
        first += words;
      end
    end
    run_segments();
    checked += list_word.size();
    bulk_beats = saved_bulk_beats;

    // Every memory word against the model
    backdoor_check_memories("after the map check");
    $display("%s: backdoor map checked on %0d words, %0d backdoor mismatches", test_name, checked, mismatches);
`else
    fail("the netlist has no backdoor");
`endif
  endtask

  task automatic test_mgmt_all_memories();
    void'(gen_build(seed, MESH_X, MESH_Y, 1));
    enable_and_init();
    check_globals();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        foreach (window_blocks[i]) check_block(x, y, window_blocks[i]);
        foreach (window_holes[i])
          write_and_check("hole", tile_address(x, y, window_holes[i]), 0, 3, BURST_INCR, 1'b0);
        write_and_check("across a block end", tile_address(x, y, WIN_FIRED_PAYLOAD + WIN_FIRED_PAYLOAD_WORDS - 2), 3,
                        3, BURST_INCR, 1'b0);

        // The tile control block may have left the core disabled
        begin
          longint value[$];
          value.push_back(1);
          m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
        end
      end
    end
    check_bursts(1, 1);
    check_bursts(0, 0);
    check_meeting(1, 0);
    check_disabled(0, 1);
    outstanding_reads(20);
    outstanding_writes(12);
    outstanding_reads(12);
    backdoor_map_check();

    // The init command, last, and the blocks it clears read back as zeros
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        write_and_check("init command", tile_address(x, y, WIN_CORE_REG + CREG_COMMAND), 0, 3, BURST_INCR, 1'b0);
        check_read("after init", make_burst(tile_address(x, y, WIN_FIRED), 15, 3, BURST_INCR));
        check_read("after init", make_burst(tile_address(x, y, WIN_ACC + 4092), 3, 3, BURST_INCR));
      end
    end
  endtask

  // Runs
  // Beats of generator step index, into the model and the input queue. The end-of-step marker is
  // queued only if asked, so a test can hold the step open at the host.
  task automatic queue_beats(input int index, input bit marker);
    for (int i = 0; i < gen_beat_count(index); i++) begin
      automatic longint beat = gen_get_beat(index, i);
      model_input_beat(beat);
      input_beats.push_back(beat);
      inputs_pending++;
    end
    if (marker) queue_marker();
  endtask

  task automatic queue_marker();
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;
  endtask

  task automatic wait_inputs_taken(input string what);
    longint start = mesh_cycles;
    while (inputs_pending != 0) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 400_000) fail($sformatf("%s: input beats never taken", what));
    end
  endtask

  // Waits for the end of the run and its last end-of-step word
  task automatic finish_run(input int run, input bit wait_output);
    longint start;
    m_wait_run_done(run);
    start = mesh_cycles;
    while (wait_output && eos_step != model_step()) begin
      @(posedge clk_host);
      if (mesh_cycles - start > 200_000) fail($sformatf("end of step %0d never reached the output", model_step()));
    end
  endtask

  task automatic start_run(input int length);
    shadow_run = length;
    m_reg_write(REG_RUN, length);
  endtask

  task automatic setup_host();
    m_start_array();
  endtask

  // A run of the next steps of the generator, every step against the model
  int next_index;

  task automatic clean_run(input int run, input int length, input bit gating);
    m_reg_write(REG_INPUT_GATING, gating);
    void'(model_run_start(length, gating));
    for (int k = 0; k < length; k++) begin
      if (gating) queue_beats(next_index + k, 1'b1);
      void'(model_run_step());
      if (model_step_status() != 0) fail($sformatf("the network cannot close step %0d", model_step()));
      for (int y = 0; y < MESH_Y; y++)
        for (int x = 0; x < MESH_X; x++) fired += model_step_fired(x, y);
    end
    done_steps += length;
    start_run(length);
    finish_run(run, 1'b1);
    if (gating) wait_inputs_taken("clean run");
    next_index += length;
    m_check_run(run, 1'b1);
  endtask

  // Phase of a core from its status register
  task automatic core_phase(input int x, input int y, output int step, output int phase, output bit done);
    longint data[$];
    logic [1:0] resp[$];
    m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
    step = int'(data[0][31:0]);
    phase = int'(data[0][34:33]);
    done = data[0][35];
    if (resp[0] != AXI_RESP_OKAY) phase = -1;
  endtask

  // Polls a core in step until it is in the phase asked for or has finished the step
  task automatic wait_phase(input int x, input int y, input int step, input int phase, output int seen);
    int core_step;
    bit done;
    longint start = mesh_cycles;
    forever begin
      core_phase(x, y, core_step, seen, done);
      if (core_step == step && (seen == phase || done)) return;
      if (mesh_cycles - start > 400_000) fail($sformatf("core (%0d,%0d) never reached step %0d", x, y, step));
    end
  endtask

  // The array reset and a reload, after which the model and the array agree again
  task automatic array_reset_and_reload();
    longint value;
    longint start = mesh_cycles;
    sample_reset(3, 0);
    m_reg_write(REG_ARRAY_RESET, 1);
    do begin
      m_reg_read(REG_ARRAY_RESET, value);
      if (mesh_cycles - start > 100_000) fail("REG_ARRAY_RESET never returned to 0");
    end while (value[0]);
    model_array_reset();
    model_output_unchecked(0);
    shadow_run = 0;

    // Enables and init, then the neuron state from the generator
    enable_and_init();
    reload_state(-1, -1);
  endtask

  // Writes the generator's neuron state again, of one tile or of all (x < 0)
  task automatic reload_state(input int only_x, input int only_y);
    int list_x[$];
    int list_y[$];
    int list_word[$];
    longint list_data[$];
    for (int index = 0; index < gen_write_count(); index++) begin
      int x;
      int y;
      int word;
      longint data;
      gen_get_write(index, x, y, word, data);
      if (word >= WIN_STATE && word < WIN_STATE + WIN_STATE_WORDS && (only_x < 0 || (x == only_x && y == only_y)))
      begin
        list_x.push_back(x);
        list_y.push_back(y);
        list_word.push_back(word);
        list_data.push_back(data);
      end
    end
    m_write_list(list_x, list_y, list_word, list_data);
  endtask

  // Host-side traffic in the first host cycle after a reset ends: a tile read, a tile write and a
  // global read at once, each against the expected outcome
  task automatic serve_first_cycle_accesses(input string what, input int x, input int y, input int word);
    burst_t read = make_burst(tile_address(x, y, word), 0, 3, BURST_INCR);
    burst_t write = make_burst(tile_address(x, y, WIN_MCAST + $urandom_range(WIN_MCAST_WORDS - 1)), 0, 3,
                               BURST_INCR);
    read_expect_t e = expect_read_burst(read);
    logic [1:0] want;
    logic [1:0] resp;
    longint data[$];
    logic [1:0] read_resp[$];
    longint current;
    int status;

    // The row is written with the value it holds, so a run going on is not disturbed
    status = model_read(x, y, int'(write.addr[19:3]), current);
    write.data.push_back(current);
    write.strobe.push_back(status == MGMT_OK ? 8'hFF : 8'h00);
    want = expect_write_burst(write);
    fork
      begin
        send_ar(read);
        take_r(1, data, read_resp);
      end
      begin
        fork
          send_aw(write);
          send_w(write);
        join
        take_b(resp);
      end
    join
    compare_read({what, ", first-cycle read"}, read, e, data, read_resp);
    if (resp != want) report_error($sformatf("%s, first-cycle write answers %0d, expected %0d", what, resp, want));
    serve_check_read({what, ", first-cycle write"}, write);
  endtask

  // Reads of state words of one core, issued back to back and answered in any legal way
  task automatic serve_reads_at_core(input int x, input int y, input int count, input logic [1:0] allowed[$],
                               output int refused);
    burst_t bursts[$];
    refused = 0;
    for (int i = 0; i < count; i++) bursts.push_back(make_burst(tile_address(x, y, WIN_STATE + i), 0, 3, BURST_INCR));
    fork
      foreach (bursts[i]) send_ar(bursts[i]);
      foreach (bursts[i]) begin
        longint data[$];
        logic [1:0] resp[$];
        bit legal = 1'b0;
        take_r(1, data, resp);
        foreach (allowed[k]) legal |= resp[0] == allowed[k];
        if (!legal)
          report_error($sformatf("read %0d of core (%0d,%0d) answers %0d", i, x, y, resp[0]));
        if (resp[0] != AXI_RESP_OKAY) refused++;
      end
    join
  endtask

  task automatic expect_status_bits(input string what, input longint mask, input longint want);
    longint value;
    m_reg_read(REG_STATUS, value);
    if ((value & mask) != want) report_error($sformatf("%s: REG_STATUS is %h", what, value));
  endtask

  // Core reset during integrate or during update and emit, with reads held at the core, then the run
  // completing without it
  task automatic test_core_reset(input int target_phase);
    int x = MESH_X - 1;
    int y = 0;
    int phase;
    int refused;
    int step;
    logic [1:0] either[$] = '{AXI_RESP_OKAY, AXI_RESP_SLVERR};
    logic [1:0] slverr[$] = '{AXI_RESP_SLVERR};
    int length = 6;
    longint drops_before;
    longint drops_after;

    void'(model_run_start(length, 1));
    model_output_unchecked(1);
    for (int k = 0; k < length; k++) void'(model_run_step());
    queue_beats(0, 1'b1);
    start_run(length);

    // Hold each step at the host until the core is caught in update and emit
    step = 1;
    forever begin
      queue_beats(step, 1'b0);
      wait_phase(x, y, step + 1, target_phase, phase);
      if (phase == target_phase || step == length - 2) break;
      queue_marker();
      step++;
    end
    fork
      reads_at_core(x, y, 8, either, refused);
      begin
        repeat (20) @(posedge clk_host);
        sample_reset(0, phase);
        rst_core_n[y*MESH_X+x] = 1'b0;
        model_core_reset_input(x, y, 1);
      end
    join
    $display("%s: %0d of 8 reads outstanding at the reset were refused", test_name, refused);

    // In reset: refused and counted, the outstanding reads refused at the reset included
    drops_before = refused;
    reads_at_core(x, y, 4, slverr, refused);
    check_read("core in reset, router window", make_burst(tile_address(x, y, WIN_MCAST), 3, 3, BURST_INCR));
    begin
      longint data[$];
      logic [1:0] resp[$];
      m_axi_read(tile_address(x, y, WIN_TILE_CTRL + TCTL_DROP_REQUESTS), 1, data, resp);
      drops_after = data[0];
      if (drops_after != drops_before + refused)
        report_error($sformatf("TCTL_DROP_REQUESTS is %0d after %0d refused requests", drops_after,
                               drops_before + refused));
    end

    // First cycle after the reset: the core is disabled, so its blocks answer SLVERR, and the step
    // goes on with a beat and the marker
    repeat (5) @(posedge clk_core[y*MESH_X+x]);
    @(posedge clk_host);
    rst_core_n[y*MESH_X+x] = 1'b1;
    model_core_reset_input(x, y, 0);
    queue_marker();
    first_cycle_accesses("core reset", x, y, WIN_SYNAPSE + 3);
    m_tile_check(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 1, "enable after the reset");
    for (int k = step + 1; k < length; k++) queue_beats(k, 1'b1);
    finish_run(0, 1'b0);
    wait_inputs_taken("core reset run");
    begin
      longint value;
      m_reg_read(REG_STEP, value);
      if (value != length) report_error($sformatf("REG_STEP is %0d after the run, %0d expected", value, length));
    end

    // A clean run after the array reset
    array_reset_and_reload();
    next_index = length;
    clean_run(1, 3, 1'b1);
  endtask

  // Host reset with reads outstanding while the array is stopped, then first-cycle accesses
  task automatic test_host_reset_reads();
    int refused;
    logic [1:0] any[$] = '{AXI_RESP_OKAY, AXI_RESP_SLVERR};
    burst_t bursts[$];
    read_expect_t e;
    longint data[$];
    logic [1:0] resp[$];

    clean_run(0, 2, 1'b1);

    // Reads in flight to every core, then the host reset while they are answered
    for (int i = 0; i < 8; i++)
      bursts.push_back(make_burst(tile_address(i % MESH_X, (i / MESH_X) % MESH_Y, WIN_SYNAPSE + i), 0, 3, BURST_INCR));
    @(posedge clk_host);
    foreach (bursts[i]) send_ar(bursts[i]);
    repeat ($urandom_range(4)) @(posedge clk_host);
    sample_reset(2, 0);
    rst_host_n = 1'b0;
    s_axi_rready <= 1'b0;
    s_axi_arvalid <= 1'b0;
    repeat (30) @(posedge clk_host);
    if (s_axi_rvalid || s_axi_bvalid || s_axi_arready || s_axi_awready || s_axi_wready || s_axis_tready ||
        m_axis_tvalid || irq)
      report_error("an output of the host port is high in reset");

    // First cycle: a tile read, a tile write and a register read; old answers never show
    model_host_reset();
    shadow_host_reset();
    @(posedge clk_host);
    rst_host_n = 1'b1;
    first_cycle_accesses("host reset", 1, 1, WIN_SYNAPSE + 2);
    check_read("after host reset", make_burst(REG_STATUS, 0, 3, BURST_INCR));
    setup_host();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
    outstanding_reads(10);

    // The run after it: the first word repeats the last step with count 0
    clean_run(1, 2, 1'b1);
    m_final_checks();
  endtask

  // Host reset in mid-step with input beats taken, the run going on without the host
  task automatic test_host_reset_mid_step();
    int length = 5;
    int phase;
    int step;
    bit done;

    clean_run(0, 1, 1'b1);
    void'(model_run_start(length, 1));

    // Beats for the first steps; the marker of step 3 is held back, then the host is reset, so the
    // model gets no beats after step 3
    for (int k = 0; k < 3; k++) begin
      queue_beats(next_index + k, k < 2);
      void'(model_run_step());
    end
    start_run(length);
    wait_inputs_taken("host reset run");

    // +reset_phase waits for that phase of core (0,0) in the open step, for the cover points
    if ($value$plusargs("reset_phase=%d", phase)) begin
      wait_phase(0, 0, next_index + 3, phase, phase);
    end else begin
      repeat (200) @(posedge clk_host);
      core_phase(0, 0, step, phase, done);
    end
    sample_reset(2, phase);
    model_host_reset();
    rst_host_n = 1'b0;
    repeat (20) @(posedge clk_host);
    rst_host_n = 1'b1;
    shadow_host_reset();

    // The error count starts again at the reset, so the model runs the later steps only now
    for (int k = 3; k < length; k++) void'(model_run_step());

    // The withheld marker is never sent: after the reset the host is done at every release
    first_cycle_accesses("host reset in a run", 0, 1, WIN_SYNAPSE + 5);
    setup_host();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
    finish_run(1, 1'b1);
    next_index += length;
    m_check_run(1, 1'b1);
    clean_run(2, 2, 1'b1);
    m_final_checks();
  endtask

  // Mesh reset during a run with requests held in cores, then a clean run
  task automatic test_mesh_reset_mgmt();
    int length = 6;
    int phase;
    int refused;
    logic [1:0] either[$] = '{AXI_RESP_OKAY, AXI_RESP_SLVERR};
    logic [1:0] slverr[$] = '{AXI_RESP_SLVERR};
    longint value;
    logic [1:0] resp;
    longint data[$];

    void'(model_run_start(length, 1));
    model_output_unchecked(1);
    for (int k = 0; k < length; k++) void'(model_run_step());
    queue_beats(0, 1'b1);
    queue_beats(1, 1'b1);
    queue_beats(2, 1'b0);
    start_run(length);
    wait_phase(0, 0, 3, 1, phase);
    fork
      reads_at_core(1, 1, 8, either, refused);
      begin
        repeat (15) @(posedge clk_host);
        sample_reset(1, phase);
        rst_mesh_n = 1'b0;
      end
    join
    $display("%s: %0d of 8 reads outstanding at the mesh reset were refused", test_name, refused);

    // During the reset: tile accesses refused, registers served, no run accepted
    reads_at_core(0, 1, 3, slverr, refused);
    expect_status_bits("mesh in reset", 64'h10, 64'h10);
    data.push_back(3);
    m_axi_write(GLOBAL_BASE + AXI_ADDR_W'(REG_RUN), data, 8'hFF, resp);
    if (resp != AXI_RESP_SLVERR) report_error($sformatf("REG_RUN during a mesh reset answers %0d", resp));
    if (s_axis_tready) report_error("s_axis_tready high during a mesh reset");

    // First cycle after it: accesses served, enables cleared, step 0, abort seen
    @(posedge clk_mesh);
    rst_mesh_n = 1'b1;
    model_array_reset();
    model_output_unchecked(1);
    first_cycle_accesses("mesh reset", 1, 0, WIN_MCAST + 5);
    m_reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_ABORT]) report_error($sformatf("no abort cause after the mesh reset (%b)", value[IRQ_W-1:0]));
    m_reg_write(REG_IRQ_STATUS, value);
    expect_status_bits("after the mesh reset", 64'h5, 64'h4);
    m_reg_read(REG_STEP, value);
    if (value != 0) report_error($sformatf("REG_STEP is %0d after the mesh reset", value));
    for (int y = 0; y < MESH_Y; y++)
      for (int x = 0; x < MESH_X; x++)
        m_tile_check(x, y, WIN_TILE_CTRL, 4, "tile control after the mesh reset");

    // Beats of step 3 that the port had not taken when the mesh went down stay queued at the host,
    // and the clean run's first step takes them ahead of its own. How many are left depends on the
    // stalls of the stream, so the model is given them again after the array reset.
    array_reset_and_reload();
    $display("%s: %0d beats of the aborted run were not taken before the mesh reset", test_name,
             input_beats.size());
    foreach (input_beats[i]) model_input_beat(input_beats[i]);
    next_index = length;
    clean_run(1, 3, 1'b1);
  endtask

  // Enable cleared in mid-step: it comes into force at the next release, and the model follows
  task automatic test_disable_mid_step();
    int length = 5;
    int x = MESH_X - 1;
    int y = MESH_Y - 1;
    int phase;
    longint value[$];
    longint status;

    void'(model_run_start(length, 1));
    queue_beats(next_index, 1'b1);
    void'(model_run_step());
    queue_beats(next_index + 1, 1'b0);
    start_run(length);

    // Step 2 stays open at the host until the write has landed, so the release of step 3 is the
    // boundary. The model runs step 2, whose release came before the write, ahead of it.
    wait_phase(x, y, 2, 1, phase);
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
    void'(model_run_step());
    value.push_back(0);
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
    $display("%s: enable cleared in phase %0d", test_name, phase);
    m_tile_check(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, 1, "enable before the boundary");
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending++;
    for (int k = 2; k < length; k++) begin
      queue_beats(next_index + k, 1'b1);
      void'(model_run_step());
    end
    finish_run(0, 1'b1);
    wait_inputs_taken("disable run");
    next_index += length;
    m_check_run(0, 1'b1);

    // Enabled again while stopped, in force at once
    value[0] = 1;
    m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
    m_tile_write(x, y, WIN_CORE_REG + CREG_COMMAND, value);
    clean_run(1, 2, 1'b1);
    m_final_checks();
  endtask

  // Input gating: beats queued behind every marker, a gap between runs and a run with gating off
  task automatic test_gating_eos();
    int length = 3;
    int pending;

    // The second run's beats wait behind the first run's last marker
    void'(model_run_start(length, 1));
    for (int k = 0; k < length; k++) begin
      queue_beats(next_index + k, 1'b1);
      void'(model_run_step());
    end
    pending = inputs_pending;
    for (int k = length; k < 2 * length; k++) queue_beats(next_index + k, 1'b1);
    pending = inputs_pending - pending;
    start_run(length);
    finish_run(0, 1'b1);
    repeat (300) @(posedge clk_host);
    if (inputs_pending != pending)
      report_error($sformatf("%0d beats of the next run taken outside it", pending - inputs_pending));
    m_check_run(0, 1'b1);
    void'(model_run_start(length, 1));
    for (int k = 0; k < length; k++) void'(model_run_step());
    start_run(length);
    finish_run(1, 1'b1);
    wait_inputs_taken("second run");
    next_index += 2 * length;
    m_check_run(1, 1'b1);

    // Gating off: the stream is not read and the host is done at every release
    queue_beats(next_index, 1'b1);
    pending = inputs_pending;
    void'(model_run_start(2, 0));
    void'(model_run_step());
    void'(model_run_step());
    m_reg_write(REG_INPUT_GATING, 0);
    start_run(2);
    fork
      finish_run(2, 1'b1);
      while (!irq) begin
        @(posedge clk_host);
        if (s_axis_tready) report_error("s_axis_tready high with gating off");
      end
    join
    m_check_run(2, 1'b1);
    if (inputs_pending != pending) report_error("beats taken with gating off");

    // The waiting beats open the next run with gating on
    m_reg_write(REG_INPUT_GATING, 1);
    void'(model_run_start(2, 1));
    void'(model_run_step());
    queue_beats(next_index + 1, 1'b1);
    void'(model_run_step());
    start_run(2);
    finish_run(3, 1'b1);
    wait_inputs_taken("gating on again");
    next_index += 2;
    m_check_run(3, 1'b1);
    m_final_checks();
  endtask

  // Barrier closing with management traffic in flight
  // Writes put back the value the model holds, or carry no strobe, so the network is unchanged and
  // the model stays exact.
  bit traffic_stop;

  task automatic serve_mgmt_traffic(output int count);
    count = 0;
    while (!traffic_stop) begin
      int x = $urandom_range(MESH_X - 1);
      int y = $urandom_range(MESH_Y - 1);
      int kind = $urandom_range(3);
      int word = kind == 0 ? WIN_MCAST + $urandom_range(WIN_MCAST_WORDS - 1)
               : kind == 1 ? WIN_SYNAPSE + $urandom_range(WIN_SYNAPSE_WORDS - 1)
               : kind == 2 ? WIN_AXON_IN + $urandom_range(255)
               : WIN_AXON_OUT + $urandom_range(WIN_AXON_OUT_WORDS - 1);
      burst_t b = make_burst(tile_address(x, y, word), 0, 3, BURST_INCR);
      if ($urandom_range(4) == 0) begin
        int n = $urandom_range(15);
        longint data[$];
        logic [1:0] resp[$];
        axi_read(tile_address(x, y, WIN_STATE + n), 1, data, resp);
        if (resp[0] != AXI_RESP_OKAY)
          report_error($sformatf("state read of (%0d,%0d) during the run answers %0d", x, y, resp[0]));
        else if (!state_was_seen((x * 16 + y) * 4096 + n, data[0]))
          report_error($sformatf("state word %0d of (%0d,%0d) reads %h during the run, no step's value", n, x,
                                 y, data[0]));
      end else if ($urandom_range(1)) begin
        longint current;
        void'(model_read(x, y, word, current));
        b.data.push_back(current);
        b.strobe.push_back($urandom_range(3) == 0 ? 8'h00 : 8'hFF);
        serve_check_write("traffic at the barrier", b);
      end else begin
        serve_check_read("traffic at the barrier", b);
      end
      count++;
    end
  endtask

  // Neuron state words read during the run may show any step's value, so each must be one the
  // model held at a step boundary of the run
  longint state_seen[int][$];

  function automatic void snapshot_states(input int x, input int y);
    for (int n = 0; n < 16; n++) begin
      longint value;
      int key = (x * 16 + y) * 4096 + n;
      void'(model_read(x, y, WIN_STATE + n, value));
      state_seen[key].push_back(value);
    end
  endfunction

  function automatic bit state_was_seen(input int key, input longint value);
    foreach (state_seen[key][i]) if (state_seen[key][i] == value) return 1'b1;
    return 1'b0;
  endfunction

  task automatic test_barrier_mgmt();
    int length = 4;
    int count;
    state_seen.delete();
    for (int y = 0; y < MESH_Y; y++)
      for (int x = 0; x < MESH_X; x++) snapshot_states(x, y);
    void'(model_run_start(length, 1));
    for (int k = 0; k < length; k++) begin
      queue_beats(next_index + k, 1'b1);
      void'(model_run_step());
      for (int y = 0; y < MESH_Y; y++)
        for (int x = 0; x < MESH_X; x++) snapshot_states(x, y);
    end
    traffic_stop = 1'b0;
    start_run(length);
    // The traffic owns the AXI channels until the run has ended, so the end is seen on irq alone
    fork
      mgmt_traffic(count);
      begin
        wait (irq);
        repeat (50) @(posedge clk_host);
        traffic_stop = 1'b1;
      end
    join
    finish_run(0, 1'b1);
    $display("%s: %0d management accesses during the run", test_name, count);
    next_index += length;
    m_check_run(0, 1'b1);
    clean_run(1, 2, 1'b1);
    m_final_checks();
  endtask

  // Synapse and update figures of one core, from its step counters
  task automatic test_core_figures();
    int x = 1;
    int y = 1;
    real rate;
    longint events = 0;
    longint cycles = 0;
    longint worst_update = 0;
    bit measured = 1'b0;
    for (int run = 0; run < steps; run++) begin
      longint data[$];
      logic [1:0] resp[$];
      void'(model_run_start(1, 1));
      queue_beats(next_index, 1'b1);
      void'(model_run_step());
      start_run(1);
      finish_run(run, 1'b1);
      next_index++;
      m_axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STEP_COUNT), 8, data, resp);
      if (resp[CCNT_INTEGRATE_CYCLES] != AXI_RESP_OKAY || resp[CCNT_UPDATE_CYCLES] != AXI_RESP_OKAY) begin
        report_error($sformatf("the integrate and update cycle counters answer %0d and %0d",
                               resp[CCNT_INTEGRATE_CYCLES], resp[CCNT_UPDATE_CYCLES]));
        break;
      end
      if (data[CCNT_INTEGRATE_CYCLES] != 0) begin
        $display("%s: step %0d: %0d spikes, %0d events in %0d integrate cycles with %0d stalls, update %0d cycles",
                 test_name, model_step(), data[CCNT_SPIKES_IN], data[CCNT_SYN_EVENTS], data[CCNT_INTEGRATE_CYCLES],
                 data[CCNT_STALLS], data[CCNT_UPDATE_CYCLES]);
        events += data[CCNT_SYN_EVENTS];
        cycles += data[CCNT_INTEGRATE_CYCLES];
        measured = 1'b1;
      end
      if (data[CCNT_UPDATE_CYCLES] > worst_update) worst_update = data[CCNT_UPDATE_CYCLES];
      m_tile_check(x, y, WIN_CORE_REG + CREG_STEP_COUNT + CCNT_SYN_EVENTS, 1, "synapse events");
    end
    if (!measured || worst_update == 0) begin
      report_error("no step gave a rate to measure");
    end else begin
      // Every step's events over every step's integrate cycles
      rate = real'(events) / real'(cycles);
      $display("FIGURE top_synapse_events_per_cycle %0.3f events/cycle target >= 3.2%s", rate,
               rate >= 3.2 ? "" : " MISS");
      $display("FIGURE top_neuron_update_cycles %0d cycles target <= 140%s", worst_update,
               worst_update <= 140 ? "" : " MISS");
      if (rate < 3.2) report_error($sformatf("synapse rate %0.3f below 3.2", rate));
      if (worst_update > 140) report_error($sformatf("update takes %0d cycles", worst_update));
    end
  endtask

  // Neuron state changes only by update in a run or by management writes, so no enable written
  // after an array reset may move it. Every written enable is 0 after the reset and a core refuses
  // management until its enable is written, so the cores are enabled first (the state must then
  // still be the run's), the state of tile (0,1) is written one word per burst and the others' in
  // bursts, and then tile (0,1) alone is disabled and enabled again with the array stopped. The array
  // reset follows the end of a run after a few host cycles, a different number each round, because
  // what it meets in flight depends on that.
  task automatic test_array_reset_enable();
    int waits[] = '{0, 2, 5, 9};
    int lengths[] = '{4, 2, 2, 2};
    int alone_x = 0;
    int alone_y = 1;
    foreach (waits[round]) begin
      longint value;
      longint enable[$];
      void'(model_run_start(lengths[round], 1));
      for (int k = 0; k < lengths[round]; k++) begin
        queue_beats(next_index + k, 1'b1);
        void'(model_run_step());
      end
      next_index += lengths[round];
      start_run(lengths[round]);
      wait (irq);
      repeat (waits[round]) @(posedge clk_host);
      sample_reset(3, 0);
      m_reg_write(REG_ARRAY_RESET, 1);
      do m_reg_read(REG_ARRAY_RESET, value); while (value[0]);
      model_array_reset();
      model_output_unchecked(1);
      wait_inputs_taken("array reset round");

      // Enables first, with the state left as the run ended
      for (int y = 0; y < MESH_Y; y++)
        for (int x = 0; x < MESH_X; x++) begin
          enable.delete();
          enable.push_back(longint'(gen_core_enabled(x, y)));
          m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
        end
      repeat (2000) @(posedge clk_host);
      m_check_every_tile(WIN_STATE, WIN_STATE_WORDS, $sformatf("state after the enables, round %0d", round));

      // State reloaded, tile (0,1) one word per burst as in the sequence that once moved it
      for (int y = 0; y < MESH_Y; y++)
        for (int x = 0; x < MESH_X; x++)
          if (x != alone_x || y != alone_y) reload_state(x, y);
      for (int index = 0; index < gen_write_count(); index++) begin
        int x;
        int y;
        int word;
        longint data;
        gen_get_write(index, x, y, word, data);
        if (x == alone_x && y == alone_y && word >= WIN_STATE && word < WIN_STATE + WIN_STATE_WORDS) begin
          enable.delete();
          enable.push_back(data);
          m_tile_write(x, y, word, enable);
        end
      end
      m_check_every_tile(WIN_STATE, WIN_STATE_WORDS, $sformatf("state written after the array reset, round %0d",
                                                               round));

      // The enable of tile (0,1) alone, cleared and written again while stopped
      enable.delete();
      enable.push_back(0);
      m_tile_write(alone_x, alone_y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
      enable[0] = 1;
      m_tile_write(alone_x, alone_y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
      repeat (2000) @(posedge clk_host);
      m_tile_check(alone_x, alone_y, WIN_TILE_CTRL, 4, $sformatf("tile control after the enable alone, round %0d", round));
      m_tile_check(alone_x, alone_y, WIN_STATE, WIN_STATE_WORDS, $sformatf("state after the enable alone, round %0d",
                                                                         round));

      // Then the init command of every core
      enable_and_init();
      repeat (200) @(posedge clk_host);
      m_check_every_tile(WIN_STATE, WIN_STATE_WORDS, $sformatf("state after enable and init, round %0d", round));
      m_reg_write(REG_IRQ_STATUS, -1);
      shadow_run = 0;
    end
  endtask

  // Action server
  // Each call of a task that waits is inlined in Verilator with everything it calls, so the tests post
  // actions to one thread that calls each waiting task from a single place.
  typedef enum int {
    ACT_CHECK_WRITE,
    ACT_CHECK_READ,
    ACT_OUTSTANDING_READS,
    ACT_OUTSTANDING_WRITES,
    ACT_MEETING,
    ACT_FIRST_CYCLE,
    ACT_READS_AT_CORE,
    ACT_TRAFFIC,
    ACT_TILE_WRITE,
    ACT_TILE_CHECK,
    ACT_CHECK_TILES,
    ACT_AXI_READ,
    ACT_AXI_WRITE,
    ACT_REG_READ,
    ACT_REG_WRITE,
    ACT_CHECK_RUN,
    ACT_FINAL_CHECKS,
    ACT_CONFIGURE,
    ACT_START_ARRAY,
    ACT_WAIT_RUN_DONE,
    ACT_WRITE_LIST,
    ACT_BACKDOOR_MAP
  } action_kind_e;

  typedef struct {
    action_kind_e kind;
    string what;
    burst_t burst;
    int x;
    int y;
    int word;
    int count;
    logic [31:0] addr;
    longint value;
    longint values[$];
    logic [1:0] allowed[$];
    int list_x[$];
    int list_y[$];
    int list_word[$];
  } action_t;

  action_t action;
  int actions_posted = 0;
  int actions_done = 0;

  // Results of the last action
  longint action_value;
  longint action_data[$];
  logic [1:0] action_resps[$];
  logic [1:0] action_resp;
  int action_count;

  task automatic act(input action_t next);
    if ($test$plusargs("trace_actions")) $display("%0t: action %s %s", $realtime, next.kind.name(), next.what);
    action = next;
    actions_posted++;
    wait (actions_done == actions_posted);
  endtask

  initial begin
    forever begin
      wait (actions_posted != actions_done);
      case (action.kind)
        ACT_CHECK_WRITE: serve_check_write(action.what, action.burst);
        ACT_CHECK_READ: serve_check_read(action.what, action.burst);
        ACT_OUTSTANDING_READS: serve_outstanding_reads(action.count);
        ACT_OUTSTANDING_WRITES: serve_outstanding_writes(action.count);
        ACT_MEETING: serve_check_meeting(action.x, action.y);
        ACT_FIRST_CYCLE: serve_first_cycle_accesses(action.what, action.x, action.y, action.word);
        ACT_READS_AT_CORE: serve_reads_at_core(action.x, action.y, action.count, action.allowed, action_count);
        ACT_TRAFFIC: serve_mgmt_traffic(action_count);
        ACT_TILE_WRITE: tile_write(action.x, action.y, action.word, action.values);
        ACT_TILE_CHECK: tile_check(action.x, action.y, action.word, action.count, action.what);
        ACT_CHECK_TILES: check_every_tile(action.word, action.count, action.what);
        ACT_AXI_READ: axi_read(action.addr, action.count, action_data, action_resps);
        ACT_AXI_WRITE: axi_write(action.addr, action.values, 8'(action.value), action_resp);
        ACT_REG_READ: reg_read(action.addr[11:0], action_value);
        ACT_REG_WRITE: reg_write(action.addr[11:0], action.value);
        ACT_CHECK_RUN: check_run(action.count, action.value != 0);
        ACT_FINAL_CHECKS: final_checks();
        ACT_CONFIGURE: configure();
        ACT_START_ARRAY: start_array();
        ACT_WAIT_RUN_DONE: wait_run_done(action.count);
        ACT_WRITE_LIST: write_list(action.list_x, action.list_y, action.list_word, action.values);
        ACT_BACKDOOR_MAP: serve_backdoor_map_check();
        default: fail($sformatf("unknown action %0d", action.kind));
      endcase
      actions_done++;
    end
  end

  // Posting side, one small task per action
  task automatic check_write(input string what, input burst_t b);
    action_t a;
    a.kind = ACT_CHECK_WRITE;
    a.what = what;
    a.burst = b;
    act(a);
  endtask

  task automatic check_read(input string what, input burst_t b);
    action_t a;
    a.kind = ACT_CHECK_READ;
    a.what = what;
    a.burst = b;
    act(a);
  endtask

  task automatic outstanding_reads(input int count);
    action_t a;
    a.kind = ACT_OUTSTANDING_READS;
    a.count = count;
    act(a);
  endtask

  task automatic outstanding_writes(input int count);
    action_t a;
    a.kind = ACT_OUTSTANDING_WRITES;
    a.count = count;
    act(a);
  endtask

  task automatic check_meeting(input int x, input int y);
    action_t a;
    a.kind = ACT_MEETING;
    a.x = x;
    a.y = y;
    act(a);
  endtask

  task automatic first_cycle_accesses(input string what, input int x, input int y, input int word);
    action_t a;
    a.kind = ACT_FIRST_CYCLE;
    a.what = what;
    a.x = x;
    a.y = y;
    a.word = word;
    act(a);
  endtask

  task automatic reads_at_core(input int x, input int y, input int count, input logic [1:0] allowed[$],
                               output int refused);
    action_t a;
    a.kind = ACT_READS_AT_CORE;
    a.x = x;
    a.y = y;
    a.count = count;
    a.allowed = allowed;
    act(a);
    refused = action_count;
  endtask

  task automatic mgmt_traffic(output int count);
    action_t a;
    a.kind = ACT_TRAFFIC;
    act(a);
    count = action_count;
  endtask

  task automatic m_tile_write(input int x, input int y, input int word, input longint values[$]);
    action_t a;
    a.kind = ACT_TILE_WRITE;
    a.x = x;
    a.y = y;
    a.word = word;
    a.values = values;
    act(a);
  endtask

  task automatic m_tile_check(input int x, input int y, input int word, input int words, input string what);
    action_t a;
    a.kind = ACT_TILE_CHECK;
    a.x = x;
    a.y = y;
    a.word = word;
    a.count = words;
    a.what = what;
    act(a);
  endtask

  task automatic m_check_every_tile(input int word, input int words, input string what);
    action_t a;
    a.kind = ACT_CHECK_TILES;
    a.word = word;
    a.count = words;
    a.what = what;
    act(a);
  endtask

  task automatic m_axi_read(input logic [31:0] addr, input int beats, output longint data[$],
                            output logic [1:0] resp[$]);
    action_t a;
    a.kind = ACT_AXI_READ;
    a.addr = addr;
    a.count = beats;
    act(a);
    data = action_data;
    resp = action_resps;
  endtask

  task automatic m_axi_write(input logic [31:0] addr, input longint data[$], input logic [7:0] strobe,
                             output logic [1:0] resp);
    action_t a;
    a.kind = ACT_AXI_WRITE;
    a.addr = addr;
    a.values = data;
    a.value = longint'(strobe);
    act(a);
    resp = action_resp;
  endtask

  task automatic m_reg_read(input logic [11:0] offset, output longint value);
    action_t a;
    a.kind = ACT_REG_READ;
    a.addr = 32'(offset);
    act(a);
    value = action_value;
  endtask

  task automatic m_reg_write(input logic [11:0] offset, input longint value);
    action_t a;
    a.kind = ACT_REG_WRITE;
    a.addr = 32'(offset);
    a.value = value;
    act(a);
  endtask

  task automatic m_check_run(input int run, input bit dump_state);
    action_t a;
    a.kind = ACT_CHECK_RUN;
    a.count = run;
    a.value = longint'(dump_state);
    act(a);
  endtask

  task automatic m_final_checks();
    action_t a;
    a.kind = ACT_FINAL_CHECKS;
    act(a);
  endtask

  task automatic m_configure();
    action_t a;
    a.kind = ACT_CONFIGURE;
    act(a);
  endtask

  task automatic m_start_array();
    action_t a;
    a.kind = ACT_START_ARRAY;
    act(a);
  endtask

  task automatic m_wait_run_done(input int run);
    action_t a;
    a.kind = ACT_WAIT_RUN_DONE;
    a.count = run;
    act(a);
  endtask

  task automatic backdoor_map_check();
    action_t a;
    a.kind = ACT_BACKDOOR_MAP;
    act(a);
  endtask

  task automatic m_write_list(input int list_x[$], input int list_y[$], input int list_word[$],
                              input longint list_data[$]);
    action_t a;
    a.kind = ACT_WRITE_LIST;
    a.list_x = list_x;
    a.list_y = list_y;
    a.list_word = list_word;
    a.values = list_data;
    act(a);
  endtask

  // Scenarios of this file
  string mgmt_scenarios[] = '{
      "mgmt_all_memories",
      "core_reset_integrate",
      "core_reset_emit",
      "host_reset_reads",
      "host_reset_mid_step",
      "mesh_reset_mgmt",
      "disable_mid_step",
      "array_reset_enable",
      "gating_eos",
      "barrier_mgmt",
      "core_figures"
  };

  task automatic mgmt_test();
    shadow_host_reset();
    next_index = 0;
    if (scenario == "mgmt_all_memories") begin
      test_mgmt_all_memories();
      return;
    end

    // A dense network for the rate figures: long lists of 8-bit weights and 4-bit delays
    if (scenario == "core_figures") begin
      void'(gen_set_knob("axons", 1024));
      void'(gen_set_knob("list_percent", 100));
      void'(gen_set_knob("share_percent", 0));
      void'(gen_set_knob("groups_max", 2));
      void'(gen_set_knob("entries_max", 40));
      void'(gen_set_knob("weight_w_min", 8));
      void'(gen_set_knob("weight_w_max", 8));
      void'(gen_set_knob("delay_w_min", 4));
      void'(gen_set_knob("delay_w_max", 4));
      void'(gen_set_knob("reserved_delay_percent", 0));
      void'(gen_set_knob("wrap_list", 0));
      void'(gen_set_knob("beats_per_step", 200));
      void'(gen_set_knob("target_percent", 2));
    end
    m_configure();
    m_start_array();
    shadow_gating = 1;
    shadow_watchdog = 500_000;
    shadow_irq_enable = (1 << IRQ_RUN_DONE) | IRQ_FAILURES;
    case (scenario)
      "core_reset_integrate": test_core_reset(1);
      "core_reset_emit": test_core_reset(2);
      "host_reset_reads": test_host_reset_reads();
      "host_reset_mid_step": test_host_reset_mid_step();
      "mesh_reset_mgmt": test_mesh_reset_mgmt();
      "disable_mid_step": test_disable_mid_step();
      "array_reset_enable": test_array_reset_enable();
      "gating_eos": test_gating_eos();
      "barrier_mgmt": test_barrier_mgmt();
      default: test_core_figures();
    endcase
  endtask

  initial begin
    automatic bit mine = 1'b0;
    wait (scenario_go);
    foreach (mgmt_scenarios[i]) mine |= scenario == mgmt_scenarios[i];
    if (mine) begin
      scenario_takers++;
      mgmt_test();
      scenario_done = 1'b1;
    end
  end
