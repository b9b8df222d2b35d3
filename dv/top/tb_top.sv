// Top-level tests: configuration over AXI4, spikes over AXI4-Stream, every step checked against the model
`timescale 1ns / 1ps

module tb_top;
  import chw_pkg::*;

  parameter int unsigned MESH_X = 2;
  parameter int unsigned MESH_Y = 2;
  parameter bit LEARNING = 1'b0;
  localparam int unsigned CORES = MESH_X * MESH_Y;

  // Reference model
  import "DPI-C" function void model_reset(
    input int mesh_x,
    input int mesh_y,
    input int learning
  );
  import "DPI-C" function int model_write(
    input int tile_x,
    input int tile_y,
    input int word_addr,
    input longint data,
    input int strobe
  );
  import "DPI-C" function int model_read(
    input int tile_x,
    input int tile_y,
    input int word_addr,
    output longint data
  );
  import "DPI-C" function longint model_reg_read(input int offset);
  import "DPI-C" function int model_run_start(
    input int steps,
    input int gating
  );
  import "DPI-C" function void model_input_beat(input longint beat);
  import "DPI-C" function int model_run_step();
  import "DPI-C" function int model_step();
  import "DPI-C" function int model_step_status();
  import "DPI-C" function int model_step_fired(
    input int tile_x,
    input int tile_y
  );
  import "DPI-C" function int model_get_fired(
    input int tile_x,
    input int tile_y,
    input int neuron
  );
  import "DPI-C" function int model_output_count(input int step);
  import "DPI-C" function void model_observe_output(input longint beat);
  import "DPI-C" function int model_check_output(input longint eos_beat);
  import "DPI-C" function int model_check_deliveries();
  import "DPI-C" function void model_discard_deliveries();
  import "DPI-C" function longint model_delivery_digest();

  // Random network generator
  import "DPI-C" function int gen_set_knob(
    input string name,
    input int value
  );
  import "DPI-C" function int gen_build(
    input int seed,
    input int mesh_x,
    input int mesh_y,
    input int steps
  );
  import "DPI-C" function void gen_get_write(
    input int index,
    output int tile_x,
    output int tile_y,
    output int word_addr,
    output longint data
  );
  import "DPI-C" function int gen_beat_count(input int step_index);
  import "DPI-C" function longint gen_get_beat(
    input int step_index,
    input int index
  );
  import "DPI-C" function int gen_core_enabled(
    input int tile_x,
    input int tile_y
  );

  // Knobs
  string test_name;
  string scenario;
  int seed;
  int steps;
  int steps_per_run;
  int state_every;
  int stall_percent;
  int stall_burst;
  int router_monitor;
  int full_payloads;
  int bulk_beats;
  int backdoor;
  longint max_mesh_cycles;
  realtime mesh_period;
  realtime core_period;
  int ratio_code;
  realtime host_period;

  // Clocks and resets
  logic clk_mesh = 1'b0;
  logic rst_mesh_n = 1'b1;
  logic [CORES-1:0] clk_core = '0;
  logic [CORES-1:0] rst_core_n = '1;
  logic clk_host = 1'b0;
  logic rst_host_n = 1'b1;

  // AXI4 slave
  logic [AXI_ID_W-1:0] s_axi_awid;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awvalid;
  logic s_axi_awready;
  logic [AXI_DATA_W-1:0] s_axi_wdata;
  logic [AXI_STRB_W-1:0] s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  logic [AXI_ID_W-1:0] s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  logic [AXI_ID_W-1:0] s_axi_arid;
  logic [AXI_ADDR_W-1:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arvalid;
  logic s_axi_arready;
  logic [AXI_ID_W-1:0] s_axi_rid;
  logic [AXI_DATA_W-1:0] s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  // Spike streams
  logic [AXI_DATA_W-1:0] s_axis_tdata;
  logic s_axis_tvalid;
  logic s_axis_tready;
  logic [AXI_DATA_W-1:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tlast;
  logic m_axis_tready;
  logic irq;

  // A gate-level netlist is built for one size and has no parameters
`ifdef CHW_GATE_NETLIST
  chw_top dut (
`else
  chw_top #(
      .MESH_X  (MESH_X),
      .MESH_Y  (MESH_Y),
      .LEARNING(LEARNING)
  ) dut (
`endif
      .clk_mesh     (clk_mesh),
      .rst_mesh_n   (rst_mesh_n),
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .clk_host     (clk_host),
      .rst_host_n   (rst_host_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tready(m_axis_tready),
      .irq          (irq)
  );

  `include "top_coverage.svh"

  // Failure handling
  int errors;

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "%s failed", test_name);
  endtask

  function automatic void report_error(input string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $realtime, what);
  endfunction

  // Generator knobs, given as +gen_<knob>=<value>
  string generator_knobs[] = '{
      "axons",
      "list_percent",
      "share_percent",
      "groups_max",
      "entries_max",
      "weight_w_min",
      "weight_w_max",
      "delay_w_min",
      "delay_w_max",
      "reserved_delay_percent",
      "exponent_max",
      "wrap_list",
      "target_percent",
      "mcast_percent",
      "host_percent",
      "local_percent",
      "trees_per_source",
      "tree_tile_percent",
      "unicast_count_percent",
      "beats_per_step",
      "graded_percent",
      "over_payload_percent",
      "decay_mode",
      "disable_percent",
      "threshold_min",
      "threshold_max",
      "edge_payload_percent",
      "extreme_profiles",
      "dendrites",
      "dendrite_max",
      "dendrite_shape",
      "dendrite_break",
      "dendrite_learn_percent",
      "dendrite_order"
  };

  // Core to mesh frequency ratio, so 1:4 is a core clock four times slower
  string ratio_names[5] = '{"1_4", "1_3", "1_2", "2_3", "1_1"};
  real ratio_periods[5] = '{4.0, 3.0, 2.0, 1.5, 1.0};

  task automatic set_ratio(input string ratio);
    ratio_code = -1;
    foreach (ratio_names[i]) begin
      if (ratio == ratio_names[i]) begin
        ratio_code  = i;
        core_period = mesh_period * ratio_periods[i];
      end
    end
    if (ratio_code < 0) fail($sformatf("unknown ratio %s", ratio));
  endtask

  // Knobs from plusargs
  task automatic read_knobs();
    string ratio;
    int value;
    real mesh_ps;
    real host_ps;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top";
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "network";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("steps=%d", steps)) steps = 8;
    if (!$value$plusargs("steps_per_run=%d", steps_per_run)) steps_per_run = 1;
    if (!$value$plusargs("state_every=%d", state_every)) state_every = 4;
    if (!$value$plusargs("stall_percent=%d", stall_percent)) stall_percent = 20;
    if (!$value$plusargs("stall_burst=%d", stall_burst)) stall_burst = 0;
    if (!$value$plusargs("router_monitor=%d", router_monitor)) router_monitor = 1;
    if (!$value$plusargs("full_payloads=%d", full_payloads)) full_payloads = 0;
    if (!$value$plusargs("bulk_beats=%d", bulk_beats)) bulk_beats = 2;
`ifdef CHW_GATE_NETLIST
    if (!$value$plusargs("backdoor=%d", backdoor)) backdoor = 0;
    if (backdoor != 0) fail("the netlist has no backdoor");
`else
    if (!$value$plusargs("backdoor=%d", backdoor)) backdoor = 1;
`endif
    if (!$value$plusargs("max_mesh_cycles=%d", max_mesh_cycles)) max_mesh_cycles = 6_000_000;
    if (!$value$plusargs("max_idle_cycles=%d", max_idle_cycles)) max_idle_cycles = 1_000_000;
    if (!$value$plusargs("mesh_ps=%f", mesh_ps)) mesh_ps = 1667.0;
    if (!$value$plusargs("host_ps=%f", host_ps)) host_ps = 2500.0;
    if (!$value$plusargs("ratio=%s", ratio)) ratio = "2_3";
    mesh_period = mesh_ps / 1000.0;
    host_period = host_ps / 1000.0;
    set_ratio(ratio);

    foreach (generator_knobs[i]) begin
      if ($value$plusargs({"gen_", generator_knobs[i], "=%d"}, value)) begin
        void'(gen_set_knob(generator_knobs[i], value));
      end
    end
    $display("%s: %s, seed %0d, %0dx%0d, ratio %s, %0d steps in runs of %0d, stalls %0d%%, %s", test_name, scenario,
             seed, MESH_X, MESH_Y, ratio, steps, steps_per_run, stall_percent,
             backdoor != 0 ? "memories by the backdoor" : "memories by the window");
  endtask


  // Clocks
  initial begin
    read_knobs();
    forever #(mesh_period / 2.0) clk_mesh = ~clk_mesh;
  end

  initial begin
    #0.001;
    forever #(host_period / 2.0) clk_host = ~clk_host;
  end

  // Each core gets its own small period offset and phase, so no two cores share edges.
  // The period is read every half cycle, so a test can change the ratio between runs, and a
  // directed test can give one core a period of its own (0 keeps the ratio's).
  realtime core_period_own[CORES] = '{default: 0.0};

  for (genvar i = 0; i < CORES; i++) begin : gen_core_clock
    initial begin
      #0.002;
      #(0.013 * i);
      forever
        #(((core_period_own[i] > 0.0 ? core_period_own[i] : core_period) + 0.007 * i) / 2.0)
          clk_core[i] = ~clk_core[i];
    end
  end

  // Watchdogs
  // A hung array moves no AXI response and no stream beat, so the idle watchdog ends the test long
  // before the wall-clock time-out in either simulator. The total budget ends a test that keeps
  // moving but never finishes (+max_mesh_cycles and +max_idle_cycles set them).
  longint mesh_cycles = 0;
  longint last_transfer = 0;
  longint max_idle_cycles;

  always @(posedge clk_host) begin
    if ((s_axi_bvalid && s_axi_bready) || (s_axi_rvalid && s_axi_rready) ||
        (s_axis_tvalid && s_axis_tready) || (m_axis_tvalid && m_axis_tready))
      last_transfer <= mesh_cycles;
  end

  always @(posedge clk_mesh) begin
    mesh_cycles <= mesh_cycles + 1;
    if (mesh_cycles > max_mesh_cycles)
      fail($sformatf("watchdog after %0d mesh cycles", mesh_cycles));
    if (mesh_cycles - last_transfer > max_idle_cycles)
      fail($sformatf("watchdog: no AXI response or stream beat for %0d mesh cycles",
                     mesh_cycles - last_transfer));
  end

  // Random stalls
  // With stall_burst set, every stream also stops for stall_burst host cycles in every 4 * stall_burst.
  longint host_cycles = 0;
  always @(posedge clk_host) host_cycles <= host_cycles + 1;

  function automatic bit stall();
    if (stall_burst > 0 && (host_cycles / stall_burst) % 4 == 3) return 1'b1;
    return $urandom_range(99) < stall_percent;
  endfunction

  // AXI4 master
  // Each channel runs in its own process, so bursts follow each other without waiting for answers.
  // A burst is posted to the address queue and the data queue at once, its data may go out ahead of
  // its address, and its answer is matched in the order the slave accepted the addresses.

  // Checks of tile words, each a run of words of one tile
  class check_group;
    string what;
    int x;
    int y;
    int open;
    int mismatches;
  endclass

  class axi_transfer;
    int number;
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    int beats;
    longint data[$];
    logic [7:0] strobe;
    logic [1:0] resp;
    logic [1:0] resps[$];

    // Tile bursts of the bulk helpers, checked against the model when answered
    bit checked;
    int x;
    int y;
    int word;
    check_group group;
    logic [1:0] want;
  endclass

  axi_transfer aw_queue[$];
  axi_transfer w_queue[$];
  axi_transfer b_queue[$];
  axi_transfer ar_queue[$];
  axi_transfer r_queue[$];
  int writes_posted = 0;
  int writes_done = 0;
  int reads_posted = 0;
  int reads_done = 0;

  initial begin
    s_axi_awvalid = 1'b0;
    s_axi_wvalid = 1'b0;
    s_axi_bready = 1'b0;
    s_axi_arvalid = 1'b0;
    s_axi_rready = 1'b0;
    s_axi_awid = '0;
    s_axi_awaddr = '0;
    s_axi_awlen = '0;
    s_axi_awsize = 3'd3;
    s_axi_awburst = AXI_BURST_INCR;
    s_axi_wdata = '0;
    s_axi_wstrb = '0;
    s_axi_wlast = 1'b0;
    s_axi_arid = '0;
    s_axi_araddr = '0;
    s_axi_arlen = '0;
    s_axi_arsize = 3'd3;
    s_axi_arburst = AXI_BURST_INCR;
  end

  function automatic axi_transfer post_write(input logic [AXI_ADDR_W-1:0] addr, input longint data[$],
                                             input logic [7:0] strobe);
    axi_transfer t = new();
    t.number = writes_posted++;
    t.id = AXI_ID_W'($urandom);
    t.addr = addr;
    t.beats = data.size();
    t.data = data;
    t.strobe = strobe;
    aw_queue.push_back(t);
    w_queue.push_back(t);
    return t;
  endfunction

  function automatic axi_transfer post_read(input logic [AXI_ADDR_W-1:0] addr, input int beats);
    axi_transfer t = new();
    t.number = reads_posted++;
    t.id = AXI_ID_W'($urandom);
    t.addr = addr;
    t.beats = beats;
    ar_queue.push_back(t);
    return t;
  endfunction

  // The directed tests drive the channels themselves at times, so a channel process drives its
  // signals only while it has bursts of its own. Each process makes at most one nonblocking write
  // of a signal in a time step, because one simulator commits two of them in source order.
  bit aw_active = 1'b0;
  bit w_active = 1'b0;
  bit b_active = 1'b0;
  bit ar_active = 1'b0;
  bit r_active = 1'b0;
  int w_beat = 0;

  // A burst whose address the slave took is lost in a host reset, so the test would hang.
  always @(posedge clk_host) begin
    if (!rst_host_n && (b_queue.size() != 0 || r_queue.size() != 0 || w_active))
      fail($sformatf("host reset with %0d writes and %0d reads of the testbench in flight",
                     b_queue.size(), r_queue.size()));
  end

  // Write address
  always @(posedge clk_host) begin
    automatic bit free = !aw_active;
    if (aw_active && s_axi_awready) begin
      b_queue.push_back(aw_queue.pop_front());
      free = 1'b1;
    end
    if (free) begin
      if (aw_queue.size() != 0 && rst_host_n) begin
        s_axi_awid <= aw_queue[0].id;
        s_axi_awaddr <= aw_queue[0].addr;
        s_axi_awlen <= 8'(aw_queue[0].beats - 1);
        s_axi_awsize <= 3'd3;
        s_axi_awburst <= AXI_BURST_INCR;
        s_axi_awvalid <= 1'b1;
        aw_active = 1'b1;
      end else if (aw_active) begin
        s_axi_awvalid <= 1'b0;
        aw_active = 1'b0;
      end
    end
  end

  // Write data, in the order of the addresses, with random gaps between beats
  always @(posedge clk_host) begin
    automatic bit free = !w_active;
    if (w_active && s_axi_wready) begin
      w_beat++;
      if (w_beat == w_queue[0].beats) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
      free = 1'b1;
    end
    if (free) begin
      if (w_queue.size() != 0 && rst_host_n && !stall()) begin
        s_axi_wdata <= w_queue[0].data[w_beat];
        s_axi_wstrb <= w_queue[0].strobe;
        s_axi_wlast <= w_beat == w_queue[0].beats - 1;
        s_axi_wvalid <= 1'b1;
        w_active = 1'b1;
      end else if (w_active) begin
        s_axi_wvalid <= 1'b0;
        s_axi_wlast <= 1'b0;
        w_active = 1'b0;
      end
    end
  end

  // Write responses, in the order of the addresses
  always @(posedge clk_host) begin
    if (b_active && s_axi_bready && s_axi_bvalid) begin
      if (b_queue.size() == 0) begin
        report_error("write response with no write outstanding");
      end else begin
        automatic axi_transfer t = b_queue.pop_front();
        t.resp = s_axi_bresp;
        if (s_axi_bid != t.id)
          report_error($sformatf("write response for %h has ID %h, address ID %h", t.addr, s_axi_bid, t.id));
        finish_write(t);
        writes_done++;
      end
    end
    if (b_queue.size() != 0) begin
      s_axi_bready <= !stall();
      b_active = 1'b1;
    end else if (b_active) begin
      s_axi_bready <= 1'b0;
      b_active = 1'b0;
    end
  end

  // Read address
  always @(posedge clk_host) begin
    automatic bit free = !ar_active;
    if (ar_active && s_axi_arready) begin
      r_queue.push_back(ar_queue.pop_front());
      free = 1'b1;
    end
    if (free) begin
      if (ar_queue.size() != 0 && rst_host_n) begin
        s_axi_arid <= ar_queue[0].id;
        s_axi_araddr <= ar_queue[0].addr;
        s_axi_arlen <= 8'(ar_queue[0].beats - 1);
        s_axi_arsize <= 3'd3;
        s_axi_arburst <= AXI_BURST_INCR;
        s_axi_arvalid <= 1'b1;
        ar_active = 1'b1;
      end else if (ar_active) begin
        s_axi_arvalid <= 1'b0;
        ar_active = 1'b0;
      end
    end
  end

  // Read data, in the order of the addresses
  always @(posedge clk_host) begin
    if (r_active && s_axi_rready && s_axi_rvalid) begin
      if (r_queue.size() == 0) begin
        report_error("read data with no read outstanding");
      end else begin
        automatic axi_transfer t = r_queue[0];
        t.data.push_back(s_axi_rdata);
        t.resps.push_back(s_axi_rresp);
        if (s_axi_rid != t.id)
          report_error($sformatf("read data for %h has ID %h, address ID %h", t.addr, s_axi_rid, t.id));
        if (s_axi_rlast != (t.data.size() == t.beats))
          report_error($sformatf("rlast wrong on beat %0d of %0d", t.data.size(), t.beats));
        if (t.data.size() == t.beats) begin
          void'(r_queue.pop_front());
          finish_read(t);
          reads_done++;
        end
      end
    end
    if (r_queue.size() != 0) begin
      s_axi_rready <= !stall();
      r_active = 1'b1;
    end else if (r_active) begin
      s_axi_rready <= 1'b0;
      r_active = 1'b0;
    end
  end

  // One INCR burst of 64-bit beats; returns the write response
  task automatic axi_write(input logic [AXI_ADDR_W-1:0] addr, input longint data[$],
                           input logic [7:0] strobe, output logic [1:0] resp);
    axi_transfer t = post_write(addr, data, strobe);
    int number = t.number;
    wait (writes_done > number);
    resp = t.resp;
  endtask

  task automatic axi_read(input logic [AXI_ADDR_W-1:0] addr, input int beats,
                          output longint data[$], output logic [1:0] resp[$]);
    axi_transfer t = post_read(addr, beats);
    int number = t.number;
    wait (reads_done > number);
    data = t.data;
    resp = t.resps;
  endtask
  // Global registers
  task automatic reg_write(input logic [11:0] offset, input longint value);
    longint data[$];
    logic [1:0] resp;
    data.push_back(value);
    axi_write(GLOBAL_BASE + AXI_ADDR_W'(offset), data, 8'hFF, resp);
    if (resp != AXI_RESP_OKAY)
      report_error($sformatf("register %h write answers %0d", offset, resp));
  endtask

  task automatic reg_read(input logic [11:0] offset, output longint value);
    longint data[$];
    logic [1:0] resp[$];
    axi_read(GLOBAL_BASE + AXI_ADDR_W'(offset), 1, data, resp);
    if (resp[0] != AXI_RESP_OKAY)
      report_error($sformatf("register %h read answers %0d", offset, resp[0]));
    value = data[0];
  endtask

  // Tile windows
  function automatic logic [AXI_ADDR_W-1:0] tile_address(input int x, input int y, input int word);
    return TILE_BASE + AXI_ADDR_W'((16 * y + x) * 32'h10_0000 + 8 * word);
  endfunction

  function automatic logic [1:0] expected_resp(input int status);
    case (status & 3)
      MGMT_OK: return AXI_RESP_OKAY;
      MGMT_ERR_ADDR: return AXI_RESP_DECERR;
      default: return AXI_RESP_SLVERR;
    endcase
  endfunction

  // Largest burst from a word: at most 256 beats, never across a 4 KiB boundary
  function automatic int burst_beats(input int word, input int words);
    int room = 512 - (word % 512);
    int beats = words < 256 ? words : 256;
    return beats < room ? beats : room;
  endfunction

  // Words read by the checks of the fired state and the neuron state, kept while capture_reads is set,
  // so a test can compare the rasters of two runs of one network with each other
  bit capture_reads = 1'b0;
  longint captured[$];

  // Tile accesses
  // A helper queues runs of words of one or more tiles as segments, and run_segments issues them as
  // bursts of at most max_beats, the tiles in turn, so that every core serves requests at once. Every
  // burst is compared with the model when it is answered, and a check reports its mismatches when its
  // last burst is answered.
  class tile_segment;
    bit write;
    int x;
    int y;
    int word;
    int words;
    longint values[$];
    int max_beats;
    check_group group;
  endclass

  tile_segment segments[$];

  function automatic void queue_tile_write(input int x, input int y, input int word, input longint values[$],
                                           input int max_beats);
    tile_segment s = new();
    s.write = 1'b1;
    s.x = x;
    s.y = y;
    s.word = word;
    s.words = values.size();
    s.values = values;
    s.max_beats = max_beats;
    segments.push_back(s);
  endfunction

  function automatic void queue_tile_check(input int x, input int y, input int word, input int words,
                                           input string what, input int max_beats);
    tile_segment s = new();
    s.write = 1'b0;
    s.x = x;
    s.y = y;
    s.word = word;
    s.words = words;
    s.max_beats = max_beats;
    s.group = new();
    s.group.what = what;
    s.group.x = x;
    s.group.y = y;
    segments.push_back(s);
  endfunction

  // Posts one burst of a segment; a write goes to the model now, so the model sees the writes of a
  // tile in the order the tile will apply them
  function automatic void post_piece(input tile_segment s, input int offset, input int beats);
    axi_transfer t;
    int word = s.word + offset;
    if (s.write) begin
      longint data[$];
      logic [1:0] want = AXI_RESP_OKAY;
      for (int i = 0; i < beats; i++) begin
        logic [1:0] beat_resp = expected_resp(model_write(s.x, s.y, word + i, s.values[offset+i], 8'hFF));
        data.push_back(s.values[offset+i]);
        if (beat_resp == AXI_RESP_DECERR || (beat_resp == AXI_RESP_SLVERR && want == AXI_RESP_OKAY))
          want = beat_resp;
      end
      t = post_write(tile_address(s.x, s.y, word), data, 8'hFF);
      t.want = want;
    end else begin
      t = post_read(tile_address(s.x, s.y, word), beats);
      t.group = s.group;
      s.group.open++;
    end
    t.checked = 1'b1;
    t.x = s.x;
    t.y = s.y;
    t.word = word;
  endfunction

  // Bursts of the queued segments, the first of every tile, then the second of every tile, and so on
  function automatic void post_segments();
    int rank[256];
    int order[longint];
    int piece_segment[$];
    int piece_offset[$];
    int piece_beats[$];
    foreach (segments[s]) begin
      int tile = 16 * segments[s].y + segments[s].x;
      int done = 0;
      while (done < segments[s].words) begin
        int left = segments[s].words - done;
        int beats = burst_beats(segments[s].word + done, left < segments[s].max_beats ? left
                                                                                      : segments[s].max_beats);
        order[longint'(rank[tile])*256+tile] = piece_segment.size();
        piece_segment.push_back(s);
        piece_offset.push_back(done);
        piece_beats.push_back(beats);
        rank[tile]++;
        done += beats;
      end
    end
    foreach (order[key]) begin
      int p = order[key];
      post_piece(segments[piece_segment[p]], piece_offset[p], piece_beats[p]);
    end
    segments.delete();
  endfunction

  // Issues the queued segments and waits for every answer. Reads and writes of one batch could pass
  // each other on the two channels, so a batch holds one kind only.
  task automatic run_segments();
    int writes_end;
    int reads_end;
    foreach (segments[s]) begin
      if (segments[s].write != segments[0].write) fail("a batch of tile accesses mixes reads and writes");
    end
    post_segments();
    writes_end = writes_posted;
    reads_end  = reads_posted;
    wait (writes_done >= writes_end && reads_done >= reads_end);
  endtask

  // Answers of the tile bursts against the model
  task automatic finish_write(input axi_transfer t);
    if (t.checked && t.resp != t.want) begin
      report_error($sformatf(
                   "write of %0d words at (%0d,%0d) %h answers %0d, model %0d",
                   t.beats,
                   t.x,
                   t.y,
                   t.word,
                   t.resp,
                   t.want
                   ));
    end
  endtask

  task automatic finish_read(input axi_transfer t);
    check_group group = t.group;
    if (!t.checked) return;
    if (capture_reads && (group.what.substr(0, 4) == "fired" || group.what == "neuron state")) begin
      foreach (t.data[i]) captured.push_back(t.data[i]);
    end
    for (int i = 0; i < t.beats; i++) begin
      longint expected;
      int status = model_read(t.x, t.y, t.word + i, expected);
      if (t.resps[i] != expected_resp(status)) begin
        group.mismatches++;
        report_error($sformatf(
                     "%s (%0d,%0d) word %h answers %0d, model status %0d",
                     group.what,
                     t.x,
                     t.y,
                     t.word + i,
                     t.resps[i],
                     status & 3
                     ));
      end else if ((status & 7) == MGMT_OK && t.data[i] != expected) begin
        group.mismatches++;
        report_error($sformatf(
                     "%s (%0d,%0d) word %h is %h, model %h", group.what, t.x, t.y, t.word + i, t.data[i], expected
                     ));
      end
    end
    group.open--;
    if (group.open == 0 && group.mismatches != 0)
      $display("%s: %s of (%0d,%0d): %0d mismatches", test_name, group.what, group.x, group.y, group.mismatches);
  endtask

  // Writes consecutive words of one tile, mirrored into the model; a burst's answer is its worst beat's
  task automatic tile_write(input int x, input int y, input int word, input longint values[$]);
    queue_tile_write(x, y, word, values, 256);
    run_segments();
  endtask

  // Reads words of one tile and compares each with the model
  task automatic tile_check(input int x, input int y, input int word, input int words,
                            input string what);
    queue_tile_check(x, y, word, words, what, 256);
    run_segments();
  endtask

  // A check of memory words with the array stopped: by the backdoor at once when it is on and serves
  // the core (images fetched by the caller), or queued for the window
  task automatic queue_memory_check(input int x, input int y, input int word, input int words, input string what);
    bit window = 1'b1;
    if (backdoor != 0) backdoor_check_words(x, y, word, words, what, window);
    if (window) queue_tile_check(x, y, word, words, what, bulk_beats);
  endtask

  // Backdoor of the memories, none in a netlist
`ifndef CHW_GATE_NETLIST
  `include "top_backdoor.svh"
`else
  task automatic backdoor_fetch();
    fail("the netlist has no backdoor");
  endtask

  function automatic bit backdoor_serves(input int x, input int y, input int word);
    return 1'b0;
  endfunction

  function automatic bit backdoor_serves_core(input int x, input int y);
    return 1'b0;
  endfunction

  task automatic backdoor_check_words(input int x, input int y, input int word, input int words, input string what,
                                      output bit window);
    window = 1'b1;
  endtask

  function automatic logic [MGMT_DATA_W-1:0] backdoor_peek(input int x, input int y, input int word);
    return 'x;
  endfunction

  function automatic int backdoor_compare(input int x, input int y, input int word, input int words,
                                          input string what);
    $fatal(1, "the netlist has no backdoor");
    return 0;
  endfunction

  task automatic backdoor_write_list(input int list_x[$], input int list_y[$], input int list_word[$],
                                     input longint list_data[$], output int front_x[$], output int front_y[$],
                                     output int front_word[$], output longint front_data[$]);
    fail("the netlist has no backdoor");
  endtask

  task automatic backdoor_check_memories(input string when);
    fail("the netlist has no backdoor");
  endtask
`endif

  // Spike input stream
  longint input_beats[$];
  int inputs_pending;

  initial begin
    s_axis_tvalid  = 1'b0;
    s_axis_tdata   = '0;
    inputs_pending = 0;
    forever begin
      @(posedge clk_host);
      if (s_axis_tvalid && s_axis_tready) begin
        void'(input_beats.pop_front());
        inputs_pending--;
      end
      if (input_beats.size() != 0 && !stall()) begin
        s_axis_tvalid <= 1'b1;
        s_axis_tdata  <= input_beats[0];
      end else if (!(s_axis_tvalid && !s_axis_tready)) begin
        s_axis_tvalid <= 1'b0;
      end
    end
  end

  // Spike output stream, checked per step as a multiset by the model
  int eos_step;

  initial begin
    m_axis_tready = 1'b0;
    eos_step = 0;
    forever begin
      @(posedge clk_host);
      if (m_axis_tvalid && m_axis_tready) begin
        if (m_axis_tlast) begin
          automatic int mismatches = model_check_output(m_axis_tdata);
          if (mismatches != 0)
            report_error($sformatf(
                         "output stream of step %0d: %0d mismatches", m_axis_tdata[31:0], mismatches
                         ));
          eos_step = int'(m_axis_tdata[31:0]);
        end else begin
          model_observe_output(m_axis_tdata);
        end
      end
      m_axis_tready <= !stall();
    end
  end

  // Interrupt causes of a run
  localparam logic [IRQ_W-1:0] IRQ_FAILURES = (1 << IRQ_ERROR) | (1 << IRQ_TIMEOUT) | (1 << IRQ_ABORT);

  task automatic wait_run_done(input int run);
    longint status;
    longint start = mesh_cycles;
    while (!irq) begin
      @(posedge clk_host);
      if (mesh_cycles - start > max_mesh_cycles / 4) fail($sformatf("run %0d never ended", run));
    end
    reg_read(REG_IRQ_STATUS, status);
    if ((status & IRQ_FAILURES) != 0)
      fail($sformatf("run %0d raised interrupt causes %b", run, status[IRQ_W-1:0]));
    if (!status[IRQ_RUN_DONE])
      fail($sformatf("run %0d: interrupt without run_done (%b)", run, status[IRQ_W-1:0]));
    reg_write(REG_IRQ_STATUS, status);
  endtask

  // Bulk helpers
  // These queue the accesses of every tile and issue them in one batch, in bursts of +bulk_beats.
  function automatic void queue_write_list(input int list_x[$], input int list_y[$], input int list_word[$],
                                           input longint list_data[$]);
    int index = 0;
    while (index < list_data.size()) begin
      int x = list_x[index];
      int y = list_y[index];
      int word = list_word[index];
      longint values[$];
      values.push_back(list_data[index]);
      index++;
      while (index < list_data.size()) begin
        if (list_x[index] != x || list_y[index] != y || list_word[index] != word + values.size())
          break;
        values.push_back(list_data[index]);
        index++;
      end
      queue_tile_write(x, y, word, values, bulk_beats);
    end
  endfunction

  function automatic void queue_enables(input bit enabled[MESH_X][MESH_Y]);
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        longint enable[$];
        enable.push_back(longint'(enabled[x][y]));
        queue_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable, bulk_beats);
      end
    end
  endfunction

  // Configuration done: every core takes its new settings
  function automatic void queue_commit();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        longint command[$];
        command.push_back(64'd1);
        queue_tile_write(x, y, WIN_CORE_REG + CREG_COMMAND, command, bulk_beats);
      end
    end
  endfunction

  // Writes a list of (tile, word, data) writes, each tile's in its own order. With the backdoor on,
  // the memory words go straight into the memories and the rest through the window.
  task automatic write_list(input int list_x[$], input int list_y[$], input int list_word[$],
                            input longint list_data[$]);
    queue_list(list_x, list_y, list_word, list_data);
    run_segments();
  endtask

  task automatic queue_list(input int list_x[$], input int list_y[$], input int list_word[$],
                            input longint list_data[$]);
    if (backdoor != 0) begin
      int front_x[$];
      int front_y[$];
      int front_word[$];
      longint front_data[$];
      backdoor_write_list(list_x, list_y, list_word, list_data, front_x, front_y, front_word, front_data);
      queue_write_list(front_x, front_y, front_word, front_data);
    end else begin
      queue_write_list(list_x, list_y, list_word, list_data);
    end
  endtask

  task automatic enable_cores(input bit enabled[MESH_X][MESH_Y]);
    queue_enables(enabled);
    run_segments();
  endtask

  task automatic commit_configuration();
    queue_commit();
    run_segments();
  endtask

  // One run of words of every tile against the model, with the array stopped
  task automatic check_every_tile(input int word, input int words, input string what);
    if (backdoor != 0) backdoor_fetch();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) queue_memory_check(x, y, word, words, what);
    end
    run_segments();
  endtask

  // Configuration from the generator
  task automatic configure();
    int writes = gen_build(seed, MESH_X, MESH_Y, steps);
    bit enabled[MESH_X][MESH_Y];
    int list_x[$];
    int list_y[$];
    int list_word[$];
    longint list_data[$];
    if (writes < 0) fail("the generator refused its knobs");
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) enabled[x][y] = gen_core_enabled(x, y) != 0;
    end
    queue_enables(enabled);

    // The backdoor serves a core's words only once its enable is written
    if (backdoor != 0) run_segments();
    for (int index = 0; index < writes; index++) begin
      int x;
      int y;
      int word;
      longint data;
      gen_get_write(index, x, y, word, data);
      list_x.push_back(x);
      list_y.push_back(y);
      list_word.push_back(word);
      list_data.push_back(data);
    end
    queue_list(list_x, list_y, list_word, list_data);
    queue_commit();
    run_segments();
    $display("%s: %0d configuration words written by mesh cycle %0d", test_name, writes, mesh_cycles);
  endtask

  // Input beats of each step: from the generator, or queued by a directed test
  bit inputs_from_generator = 1'b1;
  longint directed_beats[$];
  int directed_step_of_beat[$];

  task automatic queue_input(input int step_index, input longint beat);
    directed_beats.push_back(beat);
    directed_step_of_beat.push_back(step_index);
  endtask

  function automatic void step_inputs(input int step_index, output longint beats[$]);
    beats.delete();
    if (inputs_from_generator) begin
      for (int i = 0; i < gen_beat_count(step_index); i++) beats.push_back(gen_get_beat(step_index, i));
    end else begin
      foreach (directed_beats[i]) begin
        if (directed_step_of_beat[i] == step_index) beats.push_back(directed_beats[i]);
      end
    end
  endfunction

  // Checks after a run, with the array stopped
  task automatic check_run(input int run, input bit dump_state);
    longint value;
    reg_read(REG_STEP, value);
    if (value != longint'(model_step()))
      report_error($sformatf("REG_STEP is %0d, model %0d", value, model_step()));
    reg_read(REG_STATUS, value);
    if (value[0]) report_error("REG_STATUS.running after run_done");

    if (backdoor != 0) backdoor_fetch();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        queue_memory_check(x, y, WIN_FIRED, WIN_FIRED_WORDS, "fired bitmap");
        if (full_payloads != 0 || (backdoor != 0 && backdoor_serves_core(x, y))) begin
          queue_memory_check(x, y, WIN_FIRED_PAYLOAD, WIN_FIRED_PAYLOAD_WORDS, "fired payloads");
        end else begin
          for (int n = 0; n < NEURONS; n++) begin
            if (model_get_fired(x, y, n) >= 0)
              queue_tile_check(x, y, WIN_FIRED_PAYLOAD + n, 1, "fired payload", bulk_beats);
          end
        end
        queue_tile_check(x, y, WIN_CORE_REG + CREG_STATUS, 1, "core status", bulk_beats);
        queue_tile_check(x, y, WIN_CORE_REG + CREG_STEP_COUNT, CORE_COUNTERS, "step counters", bulk_beats);
        queue_tile_check(x, y, WIN_CORE_REG + CREG_STEP_COMP_ERRORS, 2, "compartment errors", bulk_beats);
        queue_tile_check(x, y, WIN_ROUTER_COUNT, ROUTER_ERROR_COUNTERS, "router drop counters", bulk_beats);
        queue_tile_check(x, y, WIN_TILE_CTRL, 4, "tile control", bulk_beats);
        if (dump_state) queue_memory_check(x, y, WIN_STATE, WIN_STATE_WORDS, "neuron state");
      end
    end
    run_segments();

    if (router_monitor != 0) begin
      int mismatches = model_check_deliveries();
      if (mismatches != 0)
        report_error($sformatf("router delivery sets of run %0d: %0d mismatches", run, mismatches));
    end
  endtask

  // With the backdoor on, every memory of every tile is compared with the model, and with it off the
  // window reads the state, the accumulators and the inbox, and the backdoor then compares every
  // memory too
  task automatic final_checks();
    longint value;
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        queue_tile_check(x, y, WIN_CORE_REG + CREG_TOTAL_COUNT, CORE_COUNTERS, "total counters", bulk_beats);
        queue_tile_check(x, y, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS, 1, "total compartment errors", bulk_beats);
        if (backdoor == 0 || !backdoor_serves_core(x, y)) begin
          queue_tile_check(x, y, WIN_STATE, WIN_STATE_WORDS, "neuron state", bulk_beats);
          queue_tile_check(x, y, WIN_ACC, WIN_ACC_WORDS, "accumulators", bulk_beats);
          queue_tile_check(x, y, WIN_INBOX, WIN_INBOX_WORDS, "inbox", bulk_beats);
        end
      end
    end
    run_segments();
`ifndef CHW_GATE_NETLIST
    backdoor_check_memories("at the end");
`endif
    reg_read(REG_ERROR_COUNT, value);
    if (value != model_reg_read(REG_ERROR_COUNT))
      report_error($sformatf("REG_ERROR_COUNT is %0d", value));
  endtask

  // Resets
  task automatic reset_array();
    longint value;
    // Resets fall before the first clock edge, so two-state simulation sees an edge on them.
    // The host's goes first, because it clears the array-reset request that joins the others.
    #0.001;
    rst_host_n = 1'b0;
    #0.001;
    rst_mesh_n = 1'b0;
    rst_core_n = '0;
    #0.008;
    void'($urandom(seed));
    model_reset(MESH_X, MESH_Y, LEARNING);

    // Resets leave in different orders of domain
    repeat (10) @(posedge clk_host);
    rst_mesh_n = 1'b1;
    repeat (3) @(posedge clk_host);
    rst_core_n = '1;
    repeat (2) @(posedge clk_host);
    rst_host_n = 1'b1;
    repeat (20) @(posedge clk_host);

    reg_read(REG_ID, value);
    if (value[16:0] != model_reg_read(REG_ID)) fail($sformatf("REG_ID is %h", value));
  endtask

  task automatic start_array();
    reg_write(REG_INPUT_GATING, 1);
    reg_write(REG_WATCHDOG, 500_000);
    reg_write(REG_IRQ_ENABLE, (1 << IRQ_RUN_DONE) | IRQ_FAILURES);
  endtask

  // Runs of steps, each step checked against the model
  int run = 0;
  int done_steps = 0;
  int fired = 0;
  int outputs = 0;

  task automatic run_steps(input int count, input int per_run, input int dump_every);
    int last = done_steps + count;
    while (done_steps < last) begin
      automatic int length = last - done_steps < per_run ? last - done_steps : per_run;
      void'(model_run_start(length, 1));
      for (int k = 0; k < length; k++) begin
        int step;
        longint beats[$];
        step_inputs(done_steps + k, beats);
        foreach (beats[i]) begin
          model_input_beat(beats[i]);
          input_beats.push_back(beats[i]);
        end
        model_input_beat(64'(BEAT_END_OF_STEP) << 62);
        input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
        inputs_pending += beats.size() + 1;
        step = model_run_step();
        if (model_step_status() != 0)
          fail($sformatf(
               "the model cannot close step %0d (status %0d)", step, model_step_status()
               ));
        outputs += model_output_count(step);
        for (int y = 0; y < MESH_Y; y++) begin
          for (int x = 0; x < MESH_X; x++) begin
            fired += model_step_fired(x, y);
          end
        end
      end

      reg_write(REG_RUN, length);
      wait_run_done(run);
      begin
        automatic longint start = mesh_cycles;
        while (eos_step != model_step() || inputs_pending != 0) begin
          @(posedge clk_host);
          if (mesh_cycles - start > 200_000)
            fail($sformatf("end of step %0d never reached the output", model_step()));
        end
      end
      done_steps += length;
      check_run(run, dump_every > 0 && (run % dump_every) == dump_every - 1);
      sample_step_coverage(ratio_code);
      run++;
    end
  endtask

  // Random network
  task automatic network_test();
    configure();
    start_array();
    run_steps(steps, steps_per_run, state_every);
    $display("%s: %0d steps run and checked by mesh cycle %0d", test_name, steps, mesh_cycles);
    final_checks();
    if (fired == 0) report_error("no neuron fired, so the test checked little");
  endtask

  // Directed tests
  // Each area keeps its own in an include file. A file's initial block waits for scenario_go,
  // and when scenario names one of its tests it adds one to scenario_takers, runs the test
  // after the resets and sets scenario_done.
  bit scenario_go = 1'b0;
  bit scenario_done = 1'b0;
  int scenario_takers = 0;

  `include "tests_range.svh"
  `include "tests_mgmt.svh"
  `include "tests_learning.svh"
  `include "tests_first_cycle.svh"
  `include "tests_recovery.svh"
  `include "tests_cover.svh"
  `include "tests_status.svh"
  `include "tests_host_port.svh"
  `include "tests_header.svh"
`ifdef CHW_SYNC_JITTER
  `include "tests_jitter.svh"
`endif
  `include "tests_reset_sweep.svh"
  `include "tests_trees.svh"
  `include "tests_disabled_release.svh"
  `include "tests_run_start.svh"

  task automatic run_scenario();
    scenario_go = 1'b1;
    repeat (2) @(posedge clk_host);
    if (scenario_takers != 1)
      fail($sformatf("%0d test files take scenario %s", scenario_takers, scenario));
    wait (scenario_done);
  endtask

  // Test sequence
  initial begin
    errors = 0;
    if ($test$plusargs("scenario=power_on")) power_on_resets();
    else reset_array();
    if (scenario == "network") network_test();
    else run_scenario();

    $display("%s: %0d steps, %0d neurons fired, %0d output spikes, %0d mesh cycles", test_name,
             done_steps, fired, outputs, mesh_cycles);
    sample_port_coverage();
    check_comp_error_aim();
    if (errors != 0) fail($sformatf("%0d errors", errors));
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
