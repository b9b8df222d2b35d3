`timescale 1ns / 1ps

// Host interface testbench: the host interface alone, with models of the host network interface,
// the barrier root and the host leaf. Expected values follow the interface document: AXI beats
// are checked against a shadow memory kept by AXI address rules, register values against the
// register map, and the streams against the beats and spikes the models produced.

module tb_host_if #(
    parameter bit LEARNING = 1'b0,
    parameter int unsigned ERROR_INC_W = 9
);
  import chw_pkg::*;

  localparam int unsigned MESH_X = 2;
  localparam int unsigned MESH_Y = 2;
  localparam int unsigned WATCHDOG_CYCLES = 2000000;
  localparam logic [MGMT_ADDR_W-1:0] ERR_ADDR_FIRST = 17'h1F000;
  localparam logic [1:0] CMD_RUN = 2'd0;
  localparam logic [1:0] CMD_STOP = 2'd1;
  localparam logic [1:0] CMD_WATCHDOG = 2'd2;
  localparam logic [1:0] CMD_LEARN = 2'd3;

  // Knobs
  int unsigned seed;
  real mesh_period;
  real host_period;
  string test_name;
  int unsigned errors = 0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "host_if";
    if (!$value$plusargs("mesh_period=%f", mesh_period)) mesh_period = 1.667;
    if (!$value$plusargs("host_period=%f", host_period)) host_period = 2.5;
    void'($urandom(seed));
  end

  // Clocks and resets
  logic clk_mesh = 1'b0;
  logic clk_host = 1'b0;
  logic rst_host_n = 1'b1;
  logic ext_mesh_rst_n = 1'b1;
  logic array_mesh_rst_n = 1'b1;
  logic rst_mesh_n;

  initial begin
    #0.1;
    forever #(mesh_period / 2.0) clk_mesh = ~clk_mesh;
  end
  initial begin
    #0.73;
    forever #(host_period / 2.0) clk_host = ~clk_host;
  end

  assign rst_mesh_n = ext_mesh_rst_n && array_mesh_rst_n;

  // Resets are asserted by an edge, so the asynchronous resets act before the first clock.
  initial begin
    #0.01;
    rst_host_n = 1'b0;
    ext_mesh_rst_n = 1'b0;
  end

  task automatic fail(input string message);
    errors++;
    $error("FAIL %s: %s", test_name, message);
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk_host);
    $fatal(1, "FAIL %s: watchdog expired", test_name);
  end

  // DUT
  logic [AXI_ID_W-1:0] awid, arid, bid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid = 1'b0, awready, wvalid = 1'b0, wready, wlast, bvalid, bready;
  logic arvalid = 1'b0, arready, rvalid, rready, rlast;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic [AXI_DATA_W-1:0] s_axis_tdata;
  logic s_axis_tvalid = 1'b0, s_axis_tready;
  logic [AXI_DATA_W-1:0] m_axis_tdata;
  logic m_axis_tvalid, m_axis_tlast, m_axis_tready;
  logic irq;

  logic host_ni_spike_valid, ni_host_spike_ready;
  chw_out_spike_t host_ni_spike;
  logic ni_host_spike_valid = 1'b0, host_ni_spike_ready;
  chw_spike_t ni_host_spike;
  logic host_ni_req_valid, ni_host_req_ready;
  chw_dest_t host_ni_req_dest;
  chw_mgmt_req_t host_ni_req;
  logic ni_host_rsp_valid = 1'b0, host_ni_rsp_ready;
  chw_mgmt_rsp_t ni_host_rsp;
  logic ni_host_draining = 1'b0;
  chw_leaf_rec_t host_leaf_record;
  logic leaf_host_release_valid = 1'b0, host_leaf_release_ready;
  chw_release_t leaf_host_release;
  logic host_array_reset;
  logic array_host_all_in_reset = 1'b0;
  logic array_host_all_running = 1'b1;
  logic host_root_cmd_valid, root_host_cmd_ready;
  logic [1:0] host_root_cmd_kind;
  logic [STEP_W-1:0] host_root_cmd_value;
  logic root_host_status_valid = 1'b0, host_root_status_ready;
  logic root_host_status_running;
  logic [STEP_W-1:0] root_host_status_step, root_host_status_steps_left;
  logic [7:0] root_host_status_runs, root_host_status_timeouts;
  logic root_host_status_answer = 1'b0, host_root_status_request;
  logic root_host_timeout;
  logic [ERROR_INC_W-1:0] mesh_host_errors = '0;
  logic mesh_host_reopening = 1'b0;

  chw_host_if #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .LEARNING(LEARNING),
      .ERROR_INC_W(ERROR_INC_W)
  ) dut (
      .clk_host(clk_host),
      .rst_host_n(rst_host_n),
      .s_axi_awid(awid),
      .s_axi_awaddr(awaddr),
      .s_axi_awlen(awlen),
      .s_axi_awsize(awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(awready),
      .s_axi_wdata(wdata),
      .s_axi_wstrb(wstrb),
      .s_axi_wlast(wlast),
      .s_axi_wvalid(wvalid),
      .s_axi_wready(wready),
      .s_axi_bid(bid),
      .s_axi_bresp(bresp),
      .s_axi_bvalid(bvalid),
      .s_axi_bready(bready),
      .s_axi_arid(arid),
      .s_axi_araddr(araddr),
      .s_axi_arlen(arlen),
      .s_axi_arsize(arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(arready),
      .s_axi_rid(rid),
      .s_axi_rdata(rdata),
      .s_axi_rresp(rresp),
      .s_axi_rlast(rlast),
      .s_axi_rvalid(rvalid),
      .s_axi_rready(rready),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tready(m_axis_tready),
      .irq(irq),
      .host_ni_spike_valid(host_ni_spike_valid),
      .host_ni_spike(host_ni_spike),
      .ni_host_spike_ready(ni_host_spike_ready),
      .ni_host_spike_valid(ni_host_spike_valid),
      .ni_host_spike(ni_host_spike),
      .host_ni_spike_ready(host_ni_spike_ready),
      .host_ni_req_valid(host_ni_req_valid),
      .host_ni_req_dest(host_ni_req_dest),
      .host_ni_req(host_ni_req),
      .ni_host_req_ready(ni_host_req_ready),
      .ni_host_rsp_valid(ni_host_rsp_valid),
      .ni_host_rsp(ni_host_rsp),
      .host_ni_rsp_ready(host_ni_rsp_ready),
      .ni_host_draining(ni_host_draining),
      .host_leaf_record(host_leaf_record),
      .leaf_host_release_valid(leaf_host_release_valid),
      .leaf_host_release(leaf_host_release),
      .host_leaf_release_ready(host_leaf_release_ready),
      .host_array_reset(host_array_reset),
      .array_host_all_in_reset(array_host_all_in_reset),
      .array_host_all_running(array_host_all_running),
      .mesh_reset_pin_n(rst_mesh_n),
      .clk_mesh(clk_mesh),
      .rst_mesh_n(rst_mesh_n),
      .host_root_cmd_valid(host_root_cmd_valid),
      .host_root_cmd_kind(host_root_cmd_kind),
      .host_root_cmd_value(host_root_cmd_value),
      .root_host_cmd_ready(root_host_cmd_ready),
      .root_host_status_valid(root_host_status_valid),
      .root_host_status_running(root_host_status_running),
      .root_host_status_steps_left(root_host_status_steps_left),
      .root_host_status_step(root_host_status_step),
      .root_host_status_runs(root_host_status_runs),
      .root_host_status_timeouts(root_host_status_timeouts),
      .root_host_status_answer(root_host_status_answer),
      .host_root_status_ready(host_root_status_ready),
      .host_root_status_request(host_root_status_request),
      .root_host_timeout(root_host_timeout),
      .mesh_host_errors(mesh_host_errors),
      .mesh_host_reopening(mesh_host_reopening)
  );

  // Array contents as the tiles hold them
  // Words never written read as a hash of their address, so every read has a known value.
  function automatic logic [63:0] initial_word(input logic [3:0] x, input logic [3:0] y,
                                               input logic [MGMT_ADDR_W-1:0] addr);
    logic [63:0] value;
    value = {8'hA5, 4'(x), 4'(y), 15'(0), addr, 16'h3C00} ^ (64'(addr) * 64'h9E37_79B9_7F4A_7C15);
    return value;
  endfunction

  function automatic logic [31:0] word_key(input logic [3:0] x, input logic [3:0] y,
                                           input logic [MGMT_ADDR_W-1:0] addr);
    return {7'd0, x, y, addr};
  endfunction

  logic [63:0] ni_memory[logic [31:0]];
  logic [63:0] shadow[logic [31:0]];

  function automatic logic [63:0] ni_read(input logic [31:0] key);
    if (ni_memory.exists(key)) return ni_memory[key];
    return initial_word(key[24:21], key[20:17], key[16:0]);
  endfunction

  function automatic logic [63:0] shadow_read(input logic [31:0] key);
    if (shadow.exists(key)) return shadow[key];
    return initial_word(key[24:21], key[20:17], key[16:0]);
  endfunction

  // Status a tile gives for a word: tile (1,1) has its core in reset, and the top of each window
  // names nothing.
  function automatic chw_mgmt_status_e tile_status(input logic [3:0] x, input logic [3:0] y,
                                                   input logic [MGMT_ADDR_W-1:0] addr);
    if (addr >= ERR_ADDR_FIRST) return MGMT_ERR_ADDR;
    if ((x == 4'd1) && (y == 4'd1) && (addr < WIN_ROUTER)) return MGMT_ERR_CORE;
    return MGMT_OK;
  endfunction

  // Host network interface model: requests and responses
  typedef struct {
    chw_mgmt_req_t req;
    chw_dest_t dest;
    longint ready_time;
  } pending_t;

  pending_t pending[$];
  chw_mgmt_rsp_t stale_responses[$];
  bit stale_hold = 1'b0;
  int unsigned in_flight = 0;
  int unsigned max_in_flight = 0;
  int unsigned latency_max = 30;
  int unsigned latency_min = 0;
  bit drop_responses = 1'b0;
  longint host_cycle = 0;
  int unsigned ni_req_ready_percent = 80;
  bit [MGMT_TAGS-1:0] tags_in_array = '0;

  always @(posedge clk_host) host_cycle <= host_cycle + 1;

  always @(posedge clk_host) begin
    ni_host_req_ready <= rst_host_n && !ni_host_draining && (($urandom % 100) < ni_req_ready_percent);
  end

  // Requests
  always @(posedge clk_host) begin
    if (rst_host_n && host_ni_req_valid && ni_host_req_ready) begin
      pending_t entry;
      if (tags_in_array[host_ni_req.tag])
        fail($sformatf("tag %0d reused while in the array", host_ni_req.tag));
      tags_in_array[host_ni_req.tag] = 1'b1;
      if ($test$plusargs("trace"))
        $display(
            "%t request tag %0d op %0d dest %h addr %h in flight %0d",
            $time,
            host_ni_req.tag,
            host_ni_req.op,
            host_ni_req_dest,
            host_ni_req.addr,
            in_flight
        );
      entry.req = host_ni_req;
      entry.dest = host_ni_req_dest;
      entry.ready_time = host_cycle + 1 + latency_min + ($urandom % latency_max);
      pending.push_back(entry);
      in_flight++;
      if (in_flight > max_in_flight) max_in_flight = in_flight;
      if (in_flight > MGMT_TAGS)
        fail($sformatf(
             "more than eight management requests in the array (tag %0d addr %h)",
             host_ni_req.tag,
             host_ni_req.addr
             ));
      if (host_ni_req_dest.host || host_ni_req_dest.spare)
        fail("request destination names the host");
      if (host_ni_req.op == MGMT_READ && host_ni_req.strobe != '0) fail("read with strobes");
    end
  end

  // Responses, once their latency has passed
  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      ni_host_rsp_valid <= 1'b0;
    end else if (!ni_host_rsp_valid || host_ni_rsp_ready) begin
      ni_host_rsp_valid <= 1'b0;
      if (stale_responses.size() > 0 && !stale_hold && ($urandom % 2 == 0)) begin
        ni_host_rsp <= stale_responses.pop_front();
        ni_host_rsp_valid <= 1'b1;
      end else if (!drop_responses && pending.size() > 0) begin
        int candidates[$];
        candidates.delete();
        // Each tile answers in arrival order, and tiles in any order among themselves.
        for (int i = 0; i < pending.size(); i++) begin
          bit older_same_tile;
          older_same_tile = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (pending[j].dest == pending[i].dest) older_same_tile = 1'b1;
          end
          if (pending[i].ready_time <= host_cycle && !older_same_tile) candidates.push_back(i);
        end
        if (candidates.size() > 0) begin
          int pick;
          pending_t entry;
          chw_mgmt_rsp_t rsp;
          chw_mgmt_status_e status;
          logic [31:0] key;
          pick  = candidates[$urandom%candidates.size()];
          entry = pending[pick];
          pending.delete(pick);
          key = word_key(entry.dest.x, entry.dest.y, entry.req.addr);
          status = tile_status(entry.dest.x, entry.dest.y, entry.req.addr);
          rsp = '0;
          rsp.generation = entry.req.generation;
          rsp.tag = entry.req.tag;
          rsp.status = status;
          rsp.src_x = entry.dest.x;
          rsp.src_y = entry.dest.y;
          if (status == MGMT_OK) begin
            if (entry.req.op == MGMT_WRITE) begin
              logic [63:0] word;
              word = ni_read(key);
              for (int b = 0; b < 8; b++) begin
                if (entry.req.strobe[b]) word[8*b+:8] = entry.req.data[8*b+:8];
              end
              ni_memory[key] = word;
            end else begin
              rsp.data = ni_read(key);
            end
          end
          tags_in_array[entry.req.tag] = 1'b0;
          in_flight--;
          ni_host_rsp <= rsp;
          ni_host_rsp_valid <= 1'b1;
        end
      end
    end
  end

  // A mesh reset loses every request and response in the array.
  always @(negedge rst_mesh_n) begin
    pending.delete();
    in_flight = 0;
    tags_in_array = '0;
  end

  // Root model
  logic root_running = 1'b0;
  logic [STEP_W-1:0] root_step = '0;
  logic [STEP_W-1:0] root_steps_left = '0;
  logic [7:0] root_runs = '0;
  logic [7:0] root_timeouts = '0;
  logic [STEP_W-1:0] root_watchdog = '0;
  logic root_timed_out = 1'b0;
  logic [STEP_W-1:0] run_request = '0;
  int unsigned watchdog_count = 0;
  logic [STEP_W-1:0] commands_seen[$];

  // Learning registers as the interface document defines them, and the values the root holds
  logic [EPOCH_W-1:0] model_epoch = '0;
  logic [REWARD_W-1:0] model_reward = '0;
  logic [EPOCH_W-1:0] root_epoch = '0;
  logic [REWARD_W-1:0] root_reward = '0;
  int unsigned learn_commands = 0;
  int unsigned runs_checked = 0;

  assign root_host_timeout = root_timed_out;

  always @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      root_host_cmd_ready <= 1'b0;
      root_running <= 1'b0;
      root_step <= '0;
      root_steps_left <= '0;
      root_runs <= '0;
      root_timeouts <= '0;
      root_watchdog <= '0;
      root_timed_out <= 1'b0;
      run_request <= '0;
      root_epoch <= '0;
      root_reward <= '0;
    end else begin
      root_host_cmd_ready <= ($urandom % 4) != 0;
      if (host_root_cmd_valid && root_host_cmd_ready) begin
        case (host_root_cmd_kind)
          CMD_RUN: begin
            if (root_running || run_request != 0) fail("run command while a run is active");
            else if (host_root_cmd_value == 0) fail("run command of zero steps");
            else run_request <= host_root_cmd_value;
            commands_seen.push_back(host_root_cmd_value);
            // A run written after a learning register write starts with the written values
            if ({root_epoch, root_reward} != {model_epoch, model_reward}) begin
              fail($sformatf("run starts with epoch %0d reward %0d at the root, registers hold %0d and %0d",
                             root_epoch, root_reward, model_epoch, model_reward));
            end
            runs_checked++;
          end
          CMD_STOP: root_steps_left <= '0;
          CMD_WATCHDOG: root_watchdog <= host_root_cmd_value;
          CMD_LEARN: begin
            if (!LEARNING) fail("learning command from the inference build");
            if (host_root_cmd_value[STEP_W-1:EPOCH_W+REWARD_W] != '0) fail("learning command with spare bits set");
            root_epoch <= host_root_cmd_value[EPOCH_W-1:0];
            root_reward <= host_root_cmd_value[EPOCH_W+:REWARD_W];
            learn_commands++;
          end
          default: fail("reserved command");
        endcase
      end
    end
  end

  // Status publication: a record of the present state in every cycle. From a cycle in which the
  // host asks, records are marked as answers until a marked one is taken. While answer_mute is
  // set the model hears no request, which stands for a root that is slow to answer.
  bit answer_mute = 1'b0;
  int unsigned requests_heard = 0;

  always @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      root_host_status_valid <= 1'b0;
      root_host_status_answer <= 1'b0;
      root_host_status_running <= 1'b0;
      root_host_status_step <= '0;
      root_host_status_steps_left <= '0;
      root_host_status_runs <= '0;
      root_host_status_timeouts <= '0;
    end else begin
      if (host_root_status_request && !answer_mute) begin
        root_host_status_answer <= 1'b1;
        requests_heard++;
      end else if (root_host_status_valid && host_root_status_ready) begin
        root_host_status_answer <= 1'b0;
      end
      root_host_status_valid <= 1'b1;
      root_host_status_running <= root_running;
      root_host_status_step <= root_step;
      root_host_status_steps_left <= root_steps_left;
      root_host_status_runs <= root_runs;
      root_host_status_timeouts <= root_timeouts;
    end
  end

  // Barrier model
  // The step closes when the host's record is done at the step with every spike it sent seen,
  // and the spikes planned for the host in the step were delivered.
  chw_release_t release_queue[$];
  int unsigned step_sent = 0;
  int unsigned step_delivered = 0;
  int unsigned spikes_per_step = 4;
  chw_spike_t inbound_queue[$];
  typedef struct {
    logic [STEP_W-1:0] step;
    int unsigned count;
    logic [AXON_W+PAYLOAD_W-1:0] spikes[$];
  } out_step_t;
  out_step_t expected_out[$];
  int unsigned eos_words = 0;
  chw_out_spike_t expected_in[$];

  task automatic root_release(input chw_release_kind_e kind, input logic [STEP_W-1:0] step);
    chw_release_t release_record;
    release_record.kind = kind;
    release_record.step = step;
    release_record.delivered = step_delivered;
    release_record.enabled = 1'b1;
    release_record.learn_epoch = EPOCH_W'($urandom);
    release_record.learn_reward = REWARD_W'($urandom);
    release_queue.push_back(release_record);
    if ($test$plusargs("trace"))
      $display("%t release kind %0d step %0d delivered %0d", $time, kind, step, step_delivered);
    step_delivered = 0;
    step_sent = 0;
  endtask

  // Spikes toward the host for the step: the output checker expects exactly these.
  task automatic inject_spikes(input logic [STEP_W-1:0] step);
    out_step_t   planned;
    int unsigned count;
    planned.step = step;
    count = $urandom % (spikes_per_step + 1);
    planned.count = count;
    for (int i = 0; i < count; i++) begin
      chw_spike_t spike;
      spike.parity = step[0];
      spike.axon = AXON_W'($urandom);
      spike.payload = PAYLOAD_W'($urandom % 257);
      inbound_queue.push_back(spike);
      planned.spikes.push_back({spike.axon, spike.payload});
      step_delivered++;
    end
    expected_out.push_back(planned);
  endtask

  initial begin
    forever begin
      @(posedge clk_mesh);
      if (rst_mesh_n && run_request != 0) begin
        root_running = 1'b1;
        root_steps_left = run_request - 1;
        run_request = '0;
        root_step = root_step + 1;
        root_release(REL_RELEASE, root_step);
        inject_spikes(root_step);
        watchdog_count = 0;
        root_timed_out = 1'b0;
        while (root_running && rst_mesh_n) begin
          @(posedge clk_mesh);
          watchdog_count++;
          if (root_watchdog != 0 && watchdog_count > root_watchdog && !root_timed_out) begin
            root_timed_out = 1'b1;
            root_timeouts  = root_timeouts + 1;
          end
          if (release_queue.size() == 0 && host_leaf_record.step == root_step &&
              host_leaf_record.done && host_leaf_record.sent == step_sent) begin
            repeat (4) @(posedge clk_mesh);
            if (!rst_mesh_n) break;
            if (host_leaf_record.sent != step_sent) fail("host sent a spike after reporting done");
            watchdog_count = 0;
            root_timed_out = 1'b0;
            if (root_steps_left != 0) begin
              root_steps_left = root_steps_left - 1;
              root_step = root_step + 1;
              root_release(REL_RELEASE, root_step);
              inject_spikes(root_step);
            end else begin
              root_release(REL_STOP, root_step);
              root_running = 1'b0;
              root_runs = root_runs + 1;
            end
          end
        end
      end
    end
  end

  always @(negedge rst_mesh_n) begin
    release_queue.delete();
    inbound_queue.delete();
    step_delivered = 0;
    step_sent = 0;
  end

  // Host leaf model: releases in the host clock
  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      leaf_host_release_valid <= 1'b0;
    end else if (leaf_host_release_valid && host_leaf_release_ready) begin
      leaf_host_release_valid <= 1'b0;
    end else if (!leaf_host_release_valid && release_queue.size() > 0 && ($urandom % 3 == 0)) begin
      leaf_host_release <= release_queue.pop_front();
      leaf_host_release_valid <= 1'b1;
    end
  end

  // Spikes into the host's inbound port
  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      ni_host_spike_valid <= 1'b0;
    end else if (!ni_host_spike_valid || host_ni_spike_ready) begin
      ni_host_spike_valid <= 1'b0;
      if (inbound_queue.size() > 0 && ($urandom % 4 != 0)) begin
        ni_host_spike <= inbound_queue.pop_front();
        ni_host_spike_valid <= 1'b1;
      end
    end
  end

  // Spikes from the host's input stream
  always @(posedge clk_host) begin
    ni_host_spike_ready <= ($urandom % 3) != 0;
    if (rst_host_n && host_ni_spike_valid && ni_host_spike_ready) begin
      chw_out_spike_t expected;
      if (expected_in.size() == 0) begin
        fail("spike from the input stream that was never sent");
      end else begin
        expected = expected_in.pop_front();
        expected.spike.parity = root_step[0];
        if (host_ni_spike !== expected) begin
          fail($sformatf("input spike %h, expected %h", host_ni_spike, expected));
        end
      end
      step_sent++;
    end
  end

  // Output stream checker
  bit out_stall_enable = 1'b1;
  bit out_check_enable = 1'b1;

  always @(posedge clk_host) begin
    m_axis_tready <= !out_stall_enable || (($urandom % 4) != 0);
    if (rst_host_n && out_check_enable && m_axis_tvalid && m_axis_tready) begin
      if (expected_out.size() == 0) begin
        fail($sformatf("output beat %h with nothing expected", m_axis_tdata));
      end else if (m_axis_tdata[63:62] == 2'd1) begin
        chw_out_eos_beat_t eos;
        eos = chw_out_eos_beat_t'(m_axis_tdata);
        if (!m_axis_tlast) fail("end-of-step word without TLAST");
        if (eos.step != expected_out[0].step)
          fail($sformatf(
               "end-of-step word for step %0d, expected %0d", eos.step, expected_out[0].step));
        if (expected_out[0].spikes.size() != 0)
          fail($sformatf(
               "end-of-step word for step %0d with %0d spikes missing",
               eos.step,
               expected_out[0].spikes.size()
               ));
        if (eos.count != 30'(expected_out[0].count))
          fail($sformatf("end-of-step count %0d for step %0d", eos.count, eos.step));
        void'(expected_out.pop_front());
        eos_words++;
        if ($test$plusargs("trace"))
          $display("%t end of step %0d count %0d", $time, eos.step, eos.count);
      end else begin
        chw_out_spike_beat_t beat;
        int found;
        beat  = chw_out_spike_beat_t'(m_axis_tdata);
        found = -1;
        if (m_axis_tlast) fail("spike beat with TLAST");
        if (beat.kind != BEAT_SPIKE || beat.spare != '0)
          fail($sformatf("malformed spike beat %h", m_axis_tdata));
        foreach (expected_out[0].spikes[i]) begin
          if (found < 0 && expected_out[0].spikes[i] == {beat.axon, beat.payload}) found = i;
        end
        if (found < 0)
          fail($sformatf("spike beat %h is not one of step %0d", m_axis_tdata, expected_out[0].step
               ));
        else expected_out[0].spikes.delete(found);
      end
    end
  end

  // Input stream TREADY rule: low from the end-of-step beat until the next release
  bit host_done_seen = 1'b0;
  always @(posedge clk_host) begin
    if (!rst_host_n) begin
      host_done_seen <= 1'b0;
    end else begin
      if (s_axis_tready && host_done_seen) fail("TREADY high after the end-of-step beat");
      if (s_axis_tvalid && s_axis_tready && s_axis_tdata[63:62] == 2'd1) host_done_seen <= 1'b1;
      else if (leaf_host_release_valid && host_leaf_release_ready) host_done_seen <= 1'b0;
    end
  end

  bit gating_off_run = 1'b0;
  always @(posedge clk_host) begin
    if (gating_off_run && s_axis_tready) fail("TREADY high with input gating off");
  end

  // AXI master
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
    bit check_data;
  } read_beat_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
  } write_reply_t;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  burst_t w_queue[$];
  read_beat_t r_expected[$];
  write_reply_t b_expected[$];
  bit axi_stall_enable = 1'b1;
  read_beat_t r_log[$];
  write_reply_t b_log[$];

  // Beat addresses by the AXI rules
  function automatic logic [AXI_ADDR_W-1:0] beat_address(input burst_t burst, input int n);
    logic [AXI_ADDR_W-1:0] bytes;
    logic [AXI_ADDR_W-1:0] aligned;
    logic [AXI_ADDR_W-1:0] total;
    logic [AXI_ADDR_W-1:0] lower;
    logic [AXI_ADDR_W-1:0] address;
    bytes   = 1 << burst.size;
    aligned = (burst.addr / bytes) * bytes;
    if (n == 0 || burst.burst == 2'b00) return burst.addr;
    if (burst.burst == 2'b10) begin
      total   = bytes * (burst.len + 1);
      lower   = (burst.addr / total) * total;
      address = aligned + n * bytes;
      if (address >= lower + total) address = address - total;
      return address;
    end
    return aligned + n * bytes;
  endfunction

  // Expected outcome of one beat on a tile or unmapped address
  function automatic logic [1:0] beat_outcome(input logic [AXI_ADDR_W-1:0] address,
                                              input burst_t burst, output logic [31:0] key);
    logic [3:0] x;
    logic [3:0] y;
    chw_mgmt_status_e status;
    key = '0;
    if (burst.burst == 2'b11 || burst.size > 3) return AXI_RESP_SLVERR;
    if (burst.burst == 2'b10 && !(burst.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return AXI_RESP_SLVERR;
    if (address[31:28] != 4'h1) return AXI_RESP_DECERR;
    x = address[23:20];
    y = address[27:24];
    if (x >= MESH_X || y >= MESH_Y) return AXI_RESP_DECERR;
    key = word_key(x, y, address[19:3]);
    status = tile_status(x, y, address[19:3]);
    if (status == MGMT_OK) return AXI_RESP_OKAY;
    if (status == MGMT_ERR_ADDR) return AXI_RESP_DECERR;
    return AXI_RESP_SLVERR;
  endfunction

  // Queue a read burst and its expected beats
  task automatic queue_read(input burst_t burst);
    for (int n = 0; n <= burst.len; n++) begin
      read_beat_t beat;
      logic [31:0] key;
      beat.id = burst.id;
      beat.resp = beat_outcome(beat_address(burst, n), burst, key);
      beat.data = (beat.resp == AXI_RESP_OKAY) ? shadow_read(key) : '0;
      beat.last = (n == burst.len);
      beat.check_data = 1'b1;
      r_expected.push_back(beat);
    end
    ar_queue.push_back(burst);
  endtask

  // Queue a write burst, update the shadow and expect the worst response of its beats
  task automatic queue_write(input burst_t burst);
    write_reply_t reply;
    reply.id   = burst.id;
    reply.resp = AXI_RESP_OKAY;
    for (int n = 0; n <= burst.len; n++) begin
      logic [31:0] key;
      logic [ 1:0] resp;
      resp = beat_outcome(beat_address(burst, n), burst, key);
      if (resp > reply.resp) reply.resp = resp;
      if (resp == AXI_RESP_OKAY) begin
        logic [63:0] word;
        word = shadow_read(key);
        for (int b = 0; b < 8; b++) begin
          if (burst.strb[n][b]) word[8*b+:8] = burst.data[n][8*b+:8];
        end
        shadow[key] = word;
      end
    end
    b_expected.push_back(reply);
    aw_queue.push_back(burst);
    w_queue.push_back(burst);
  endtask

  // Channel drivers
  always @(posedge clk_host) begin
    if (arvalid && arready) arvalid <= 1'b0;
    if ((!arvalid || arready) && ar_queue.size() > 0 && (!axi_stall_enable || $urandom % 3 != 0)) begin
      burst_t burst;
      burst = ar_queue.pop_front();
      arid <= burst.id;
      araddr <= burst.addr;
      arlen <= burst.len;
      arsize <= burst.size;
      arburst <= burst.burst;
      arvalid <= 1'b1;
    end
  end

  always @(posedge clk_host) begin
    if (awvalid && awready) awvalid <= 1'b0;
    if ((!awvalid || awready) && aw_queue.size() > 0 && (!axi_stall_enable || $urandom % 3 != 0)) begin
      burst_t burst;
      burst = aw_queue.pop_front();
      awid <= burst.id;
      awaddr <= burst.addr;
      awlen <= burst.len;
      awsize <= burst.size;
      awburst <= burst.burst;
      awvalid <= 1'b1;
    end
  end

  int unsigned w_beat = 0;
  always @(posedge clk_host) begin
    if (wvalid && wready) begin
      wvalid <= 1'b0;
      if (wlast) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end
    if ((!wvalid || wready) && w_queue.size() > 0 && (!axi_stall_enable || $urandom % 3 != 0)) begin
      if (!(wvalid && wready && wlast && w_queue.size() == 0)) begin
        wdata  <= w_queue[0].data[w_beat];
        wstrb  <= w_queue[0].strb[w_beat];
        wlast  <= (w_beat == w_queue[0].len);
        wvalid <= 1'b1;
      end
    end
  end

  always @(posedge clk_host) begin
    rready <= !axi_stall_enable || ($urandom % 4 != 0);
    bready <= !axi_stall_enable || ($urandom % 4 != 0);
    if (rst_host_n && rvalid && rready) begin
      read_beat_t beat;
      beat.id   = rid;
      beat.data = rdata;
      beat.resp = rresp;
      beat.last = rlast;
      r_log.push_back(beat);
    end
    if (rst_host_n && bvalid && bready) begin
      write_reply_t reply;
      reply.id   = bid;
      reply.resp = bresp;
      b_log.push_back(reply);
    end
  end

  // Compare what came back with what was expected, in order
  task automatic check_replies(input string what);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while ((r_log.size() < r_expected.size() || b_log.size() < b_expected.size()) &&
           wait_cycles < 200000) begin
      @(posedge clk_host);
      wait_cycles++;
    end
    if (r_log.size() != r_expected.size())
      fail($sformatf("%s: %0d read beats, expected %0d", what, r_log.size(), r_expected.size()));
    if (b_log.size() != b_expected.size())
      fail($sformatf("%s: %0d write responses, expected %0d", what, b_log.size(), b_expected.size()
           ));
    for (int i = 0; i < r_log.size() && i < r_expected.size(); i++) begin
      if (r_log[i].id != r_expected[i].id || r_log[i].resp != r_expected[i].resp ||
          r_log[i].last != r_expected[i].last ||
          (r_expected[i].check_data && r_log[i].data != r_expected[i].data)) begin
        fail($sformatf(
             "%s: read beat %0d id %0d resp %0d last %0d data %h, expected id %0d resp %0d last %0d data %h",
             what,
             i,
             r_log[i].id,
             r_log[i].resp,
             r_log[i].last,
             r_log[i].data,
             r_expected[i].id,
             r_expected[i].resp,
             r_expected[i].last,
             r_expected[i].data
             ));
      end
    end
    for (int i = 0; i < b_log.size() && i < b_expected.size(); i++) begin
      if (b_log[i].id != b_expected[i].id || b_log[i].resp != b_expected[i].resp) begin
        fail($sformatf(
             "%s: write response %0d id %0d resp %0d, expected id %0d resp %0d",
             what,
             i,
             b_log[i].id,
             b_log[i].resp,
             b_expected[i].id,
             b_expected[i].resp
             ));
      end
    end
    r_log.delete();
    r_expected.delete();
    b_log.delete();
    b_expected.delete();
  endtask

  // Single-beat register access
  task automatic reg_write(input logic [11:0] offset, input logic [63:0] data,
                           input logic [7:0] strb, input logic [1:0] resp);
    burst_t burst;
    write_reply_t reply;
    burst.id = 4'(offset >> 3);
    burst.addr = 32'(offset);
    burst.len = 0;
    burst.size = 3;
    burst.burst = AXI_BURST_INCR;
    burst.data = {data};
    burst.strb = {strb};
    reply.id = burst.id;
    reply.resp = resp;
    b_expected.push_back(reply);
    aw_queue.push_back(burst);
    w_queue.push_back(burst);
    check_replies($sformatf("register write %h", offset));
  endtask

  // Learning register write, with the register model updated by the interface document's rules
  task automatic learn_write(input logic [11:0] offset, input logic [63:0] data,
                             input logic [7:0] strb);
    reg_write(offset, data, strb, AXI_RESP_OKAY);
    if (strb[0] && offset == REG_LEARN_EPOCH) begin
      model_epoch = (data[3:0] > 4'(EPOCH_MAX)) ? EPOCH_W'(EPOCH_MAX) : data[3:0];
    end
    if (strb[0] && offset == REG_LEARN_REWARD) model_reward = data[7:0];
    reg_expect(REG_LEARN_EPOCH, '1, 64'(model_epoch), "epoch length read back");
    reg_expect(REG_LEARN_REWARD, '1, 64'(model_reward), "reward read back");
  endtask

  // The root holds the register values within a bound of host cycles
  task automatic wait_root_learn(input string what);
    int unsigned cycles = 0;
    while ({root_epoch, root_reward} != {model_epoch, model_reward} && cycles < 200) begin
      @(posedge clk_host);
      cycles++;
    end
    if ({root_epoch, root_reward} != {model_epoch, model_reward}) begin
      fail($sformatf("%s: root holds epoch %0d reward %0d, registers %0d and %0d", what,
                     root_epoch, root_reward, model_epoch, model_reward));
    end
  endtask

  always @(negedge rst_host_n) begin
    model_epoch  = '0;
    model_reward = '0;
  end

  task automatic reg_read(input logic [11:0] offset, output logic [63:0] data,
                          input logic [1:0] resp);
    burst_t burst;
    read_beat_t beat;
    burst.id = 4'(offset >> 3);
    burst.addr = 32'(offset);
    burst.len = 0;
    burst.size = 3;
    burst.burst = AXI_BURST_INCR;
    beat.id = burst.id;
    beat.resp = resp;
    beat.last = 1'b1;
    beat.data = '0;
    beat.check_data = 1'b0;
    r_expected.push_back(beat);
    ar_queue.push_back(burst);
    data = '0;
    while (r_log.size() == 0) @(posedge clk_host);
    data = r_log[0].data;
    if (resp != AXI_RESP_OKAY && data != '0) fail("failed read returned data");
    check_replies($sformatf("register read %h", offset));
  endtask

  task automatic reg_expect(input logic [11:0] offset, input logic [63:0] mask,
                            input logic [63:0] value, input string what);
    logic [63:0] data;
    reg_read(offset, data, AXI_RESP_OKAY);
    if ((data & mask) != value)
      fail($sformatf(
           "%s: register %h reads %h, expected %h under mask %h", what, offset, data, value, mask));
  endtask

  // Random tile burst
  function automatic burst_t random_burst(input bit write, input bit legal_only);
    burst_t burst;
    logic [3:0] x;
    logic [3:0] y;
    logic [MGMT_ADDR_W-1:0] word;
    int unsigned lens[] = '{0, 1, 3, 7, 15};
    burst.id = AXI_ID_W'($urandom);
    burst.size = 3'($urandom % 4);
    burst.burst = ($urandom % 4 == 0) ? 2'b00 : (($urandom % 3 == 0) ? 2'b10 : 2'b01);
    burst.len = 8'(lens[$urandom%lens.size()]);
    if (burst.burst == 2'b10 && burst.len == 0) burst.len = 1;
    x = 4'($urandom % (legal_only ? MESH_X : MESH_X + 1));
    y = 4'($urandom % MESH_Y);
    case ($urandom % 5)
      0: word = ERR_ADDR_FIRST - 17'($urandom % 4);
      1: word = WIN_ROUTER + 17'($urandom % 64);
      2: word = WIN_ROUTER - 17'($urandom % 4);
      default: word = 17'($urandom % 2048);
    endcase
    burst.addr = 32'h1000_0000 + {y, x, 20'd0} + {word, 3'd0};
    burst.addr = (burst.addr >> burst.size) << burst.size;
    if (burst.burst == 2'b01) burst.addr = burst.addr + 32'($urandom % 8);
    if (!legal_only && $urandom % 16 == 0) burst.burst = 2'b11;
    if (!legal_only && $urandom % 16 == 0) burst.size = 3'd4;
    if (write) begin
      for (int n = 0; n <= burst.len; n++) begin
        burst.data.push_back({$urandom, $urandom});
        burst.strb.push_back(($urandom % 4 == 0) ? 8'hFF : 8'($urandom));
      end
    end
    return burst;
  endfunction

  // Input stream driver: beats for each step, an end-of-step marker, and beats of the next
  // step queued straight behind it.
  logic [AXI_DATA_W-1:0] in_stream[$];
  int unsigned planned_in_per_step = 3;

  task automatic push_spike_beat();
    chw_in_beat_t   beat;
    chw_out_spike_t expected;
    beat = '0;
    beat.kind = BEAT_SPIKE;
    beat.dcount = DCOUNT_W'(1 + $urandom % 300);
    beat.route = chw_route_t'($urandom);
    beat.axon = AXON_W'($urandom);
    beat.payload = PAYLOAD_W'($urandom);
    beat.spare = 21'($urandom);
    in_stream.push_back(beat);
    expected.dcount = beat.dcount;
    expected.route = beat.route;
    expected.spike.parity = 1'b0;
    expected.spike.axon = beat.axon;
    expected.spike.payload = beat.payload;
    expected_in.push_back(expected);
  endtask

  task automatic plan_input_steps(input int unsigned steps);
    for (int s = 0; s < steps; s++) begin
      int unsigned count;
      count = $urandom % (planned_in_per_step + 1);
      for (int i = 0; i < count; i++) begin
        push_spike_beat();
        if ($urandom % 4 == 0) begin
          chw_in_beat_t reserved;
          reserved = chw_in_beat_t'({$urandom, $urandom});
          reserved.kind = chw_beat_kind_e'(2 + $urandom % 2);
          in_stream.push_back(reserved);
        end
      end
      begin
        chw_in_beat_t marker;
        marker = chw_in_beat_t'({$urandom, $urandom});
        marker.kind = BEAT_END_OF_STEP;
        in_stream.push_back(marker);
      end
    end
  endtask

  always @(posedge clk_host) begin
    if (s_axis_tvalid && s_axis_tready) begin
      s_axis_tvalid <= 1'b0;
      void'(in_stream.pop_front());
    end
    if ((!s_axis_tvalid || s_axis_tready) && in_stream.size() > 0 && ($urandom % 3 != 0)) begin
      s_axis_tdata  <= in_stream[0];
      s_axis_tvalid <= 1'b1;
    end
  end

  // Run helpers
  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk_host);
  endtask

  task automatic wait_run_end(input string what);
    logic [63:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      wait_cycles(50);
      reg_read(REG_STATUS, status, AXI_RESP_OKAY);
      polls++;
    end while (status[0] && polls < 2000);
    if (status[0]) fail($sformatf("%s: run did not end", what));
  endtask

  // Directed: WRAP bursts of every length from 1 to 16 beats and every size, written then read
  // back. Lengths other than 2, 4, 8 and 16 answer SLVERR on every beat and access nothing.
  task automatic run_wrap_lengths();
    for (int size = 0; size <= 4; size++) begin
      for (int len = 0; len < 16; len++) begin
        burst_t burst;
        logic [MGMT_ADDR_W-1:0] word;
        burst.id = AXI_ID_W'(len);
        burst.size = 3'(size);
        burst.burst = 2'b10;
        burst.len = 8'(len);
        word = 17'(64 + 32 * len + $urandom % 16);
        burst.addr = 32'h1000_0000 + {4'd0, 4'(size % MESH_X), 20'd0} + {word, 3'd0} +
            32'($urandom % 8);
        burst.addr = (burst.addr >> burst.size) << burst.size;
        for (int n = 0; n <= len; n++) begin
          burst.data.push_back({$urandom, $urandom});
          burst.strb.push_back(8'hFF);
        end
        queue_write(burst);
        check_replies($sformatf("WRAP write of %0d beats, size %0d", len + 1, size));
        burst.data.delete();
        burst.strb.delete();
        burst.id = ~burst.id;
        queue_read(burst);
        for (int n = 0; n < r_expected.size(); n++) begin
          logic [1:0] expected;
          expected = (size <= 3 && len inside {1, 3, 7, 15}) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
          if (r_expected[n].resp != expected)
            fail($sformatf("WRAP model: beat %0d of %0d beats, size %0d, expects response %0d",
                           n, len + 1, size, r_expected[n].resp));
        end
        check_replies($sformatf("WRAP read of %0d beats, size %0d", len + 1, size));
      end
    end
  endtask

  // Directed: an interrupt cause in the same host cycle as the write-one-to-clear of its bit. The
  // bit must stay set. A cause after the clear leaves it set, and one before it is cleared. The
  // cycles of cause and clear are taken from the register block, and the sweep must make them
  // meet at least once.
  int unsigned irq_cycle = 0;
  int unsigned error_set_cycle = 0;
  int unsigned error_clear_cycle = 0;

  always @(posedge clk_host) begin
    irq_cycle++;
    if (dut.u_regs.irq_set[IRQ_ERROR]) error_set_cycle = irq_cycle;
    if (dut.u_regs.irq_clear[IRQ_ERROR]) error_clear_cycle = irq_cycle;
  end

  task automatic run_irq_clear_race();
    int unsigned same_cycle = 0;
    int unsigned cause_later = 0;
    int unsigned cause_earlier = 0;
    int unsigned boundary = 0;
    axi_stall_enable = 1'b0;
    reg_write(REG_IRQ_ENABLE, 64'hF, 8'hFF, AXI_RESP_OKAY);

    // A first error, so the loop below starts from a known count
    @(posedge clk_mesh);
    mesh_host_errors <= ERROR_INC_W'(1);
    @(posedge clk_mesh);
    mesh_host_errors <= '0;
    wait_cycles(100);

    // The first 80 attempts sweep the clear across the cause. The crossing's phase drifts from
    // one attempt to the next, so a single pass can step over the meeting cycle, and the rest
    // of the attempts stay on the cycles around the point where the order changed.
    for (int attempt = 0; attempt < 240; attempt++) begin
      logic [63:0] expected;
      int unsigned offset;
      offset = (attempt < 80 || boundary == 0) ? attempt % 80 : boundary + attempt % 3 - 1;
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      wait_cycles(40);
      error_set_cycle = 0;
      error_clear_cycle = 0;
      fork
        begin
          @(posedge clk_mesh);
          mesh_host_errors <= ERROR_INC_W'(1);
          @(posedge clk_mesh);
          mesh_host_errors <= '0;
        end
        begin
          wait_cycles(offset);
          reg_write(REG_IRQ_STATUS, 64'(1 << IRQ_ERROR), 8'hFF, AXI_RESP_OKAY);
        end
      join
      wait_cycles(120);
      if (error_set_cycle == 0 || error_clear_cycle == 0) begin
        fail($sformatf("attempt %0d: no error cause or no clear seen", attempt));
        continue;
      end
      if (error_set_cycle == error_clear_cycle) same_cycle++;
      else if (error_set_cycle > error_clear_cycle) cause_later++;
      else cause_earlier++;
      if (attempt < 80 && boundary == 0 && error_set_cycle <= error_clear_cycle) boundary = offset;
      expected = (error_set_cycle >= error_clear_cycle) ? 64'(1 << IRQ_ERROR) : '0;
      reg_expect(REG_IRQ_STATUS, 64'(1 << IRQ_ERROR), expected,
                 $sformatf("error bit, cause at cycle %0d, clear at cycle %0d", error_set_cycle,
                           error_clear_cycle));
      if (expected != 0 && !irq) fail("irq low with the error bit set and enabled");
    end
    $display("INFO cause and clear: %0d in the same cycle, %0d cause later, %0d cause earlier",
             same_cycle, cause_later, cause_earlier);
    if (same_cycle == 0) fail("the sweep never put a cause and its clear in one cycle");
    axi_stall_enable = 1'b1;
  endtask

  // Directed: drops across a host reset. Drops while the host is in reset are cleared with the
  // count, and every drop from the fourth mesh clock edge after the reset ends is counted and
  // raises the error cause, also before the first report from the mesh after the reset.
  task automatic drive_drops(input int unsigned cycles, inout int unsigned total);
    for (int i = 0; i < cycles; i++) begin
      int unsigned drops;
      drops = ($urandom % 2 == 0) ? 1 + $urandom % 7 : 0;
      @(posedge clk_mesh);
      mesh_host_errors <= ERROR_INC_W'(drops);
      total += drops;
    end
    @(posedge clk_mesh);
    mesh_host_errors <= '0;
  endtask

  int unsigned error_takes = 0;

  always @(posedge clk_host) begin
    if (dut.u_regs.error_valid && dut.u_regs.mesh_up) error_takes++;
  end

  // Directed: 0x7000_0000 drops in one mesh cycle, four times, through a drop input wide enough
  // for them. Every change of the total fits in 32 bits, and the count must stop at 2^32 - 1.
  task automatic run_error_saturation();
    longint unsigned total;
    longint unsigned expected;
    if (ERROR_INC_W < 31) begin
      fail($sformatf("the saturation test needs a drop input of 31 bits, not %0d", ERROR_INC_W));
      return;
    end
    total = 0;
    repeat (4) @(posedge clk_mesh);
    for (int k = 0; k < 4; k++) begin
      @(posedge clk_mesh);
      mesh_host_errors <= ERROR_INC_W'(32'h7000_0000);
      @(posedge clk_mesh);
      mesh_host_errors <= '0;
      total += 64'h7000_0000;
      expected = (total > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : total;
      wait_cycles(100);
      reg_expect(REG_ERROR_COUNT, '1, 64'(expected),
                 $sformatf("error count after %0d large drops", k + 1));
    end
  endtask

  task automatic run_errors_across_reset();
    int unsigned total;
    int unsigned lost;
    int unsigned early_drops = 0;
    total = 0;
    // Drops count from the fourth mesh edge after the reset, so the first ones wait for it
    repeat (4) @(posedge clk_mesh);
    drive_drops(40, total);
    wait_cycles(100);
    reg_expect(REG_ERROR_COUNT, '1, 64'(total), "error count before the host resets");
    for (int attempt = 0; attempt < 12; attempt++) begin
      int unsigned takes_at_release;
      int unsigned takes_at_first_drop;
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      // Drops just before and during the reset are cleared with the count
      lost = 0;
      fork
        drive_drops(3 + attempt, lost);
        begin
          wait_cycles(1 + attempt % 3);
          @(negedge clk_host);
          rst_host_n = 1'b0;
        end
      join
      drive_drops(5, lost);
      @(negedge clk_host);
      rst_host_n = 1'b1;
      takes_at_release = error_takes;

      // Drops from the fourth mesh edge after the release, before and after the first report
      repeat (3 + attempt % 4) @(posedge clk_mesh);
      mesh_host_errors <= ERROR_INC_W'(1);
      total = 1;
      takes_at_first_drop = error_takes;
      if (takes_at_first_drop == takes_at_release) early_drops++;
      drive_drops(6 + attempt, total);
      wait_cycles(100);
      reg_expect(REG_ERROR_COUNT, '1, 64'(total),
                 $sformatf("attempt %0d: drops after the host reset (%0d lost before it)", attempt,
                           lost));
      reg_expect(REG_IRQ_STATUS, 64'(1 << IRQ_ERROR), 64'(1 << IRQ_ERROR),
                 $sformatf("attempt %0d: error cause after the host reset", attempt));
    end
    $display("INFO %0d of 12 attempts had drops ahead of the first report after the reset",
             early_drops);
    if (early_drops == 0) fail("no attempt put a drop ahead of the first report after the reset");
  endtask

  // Directed: REG_RUN while the mesh restarts. A write while the reset pin holds the mesh is
  // refused. A write issued after the pin has risen is held while the mesh restarts and then
  // starts the run. In an array reset a write is refused until every domain has entered the
  // reset, and held in the same way after that.
  int unsigned run_restart_holds = 0;

  always @(posedge clk_host) begin
    if (rst_host_n && dut.u_regs.axi_regs_write_valid && dut.u_regs.write_run &&
        !dut.u_regs.regs_axi_write_ready && dut.u_regs.settled && !dut.u_regs.mesh_up)
      run_restart_holds++;
  end

  task automatic run_one_step(input string what);
    logic [63:0] step_before;
    logic [63:0] step_after;
    reg_read(REG_STEP, step_before, AXI_RESP_OKAY);
    reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_OKAY);
    wait_run_end(what);
    reg_read(REG_STEP, step_after, AXI_RESP_OKAY);
    if (step_after != step_before + 1) fail($sformatf("%s: step %0d after a run of one from %0d",
                                                      what, step_after, step_before));
  endtask

  task automatic run_restart_writes();
    logic [63:0] step;
    axi_stall_enable = 1'b0;
    out_check_enable = 1'b0;
    reg_write(REG_INPUT_GATING, 64'h0, 8'hFF, AXI_RESP_OKAY);
    gating_off_run = 1'b1;

    // Mesh reset pin: refused while held, held and served when written after the release
    for (int offset = 0; offset < 8; offset++) begin
      @(negedge clk_mesh);
      ext_mesh_rst_n = 1'b0;
      wait_cycles(10);
      reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_SLVERR);
      @(negedge clk_mesh);
      ext_mesh_rst_n = 1'b1;
      repeat (offset / 2) @(posedge clk_mesh);
      if (offset % 2 == 1) @(negedge clk_host);
      reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_OKAY);
      wait_run_end($sformatf("run written %0d after the mesh reset", offset));
      reg_read(REG_STEP, step, AXI_RESP_OKAY);
      if (step != 1)
        fail($sformatf("offset %0d: step %0d after a run of one from reset", offset, step));
    end

    // Array reset: refused while a domain has not yet entered it, then held and served
    for (int offset = 0; offset < 6; offset++) begin
      array_enter_cycles = 60;
      reg_write(REG_ARRAY_RESET, 64'h1, 8'h01, AXI_RESP_OKAY);
      reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_SLVERR);
      wait (!host_array_reset);
      repeat (offset) @(posedge clk_mesh);
      reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_OKAY);
      wait_run_end($sformatf("run written %0d after the array reset was seen", offset));
      reg_read(REG_STEP, step, AXI_RESP_OKAY);
      if (step != 1) fail($sformatf("array offset %0d: step %0d after a run of one", offset, step));
      wait_cycles(400);
      reg_expect(REG_ARRAY_RESET, 64'h1, 64'h0, "array reset over");
      run_one_step($sformatf("run after array reset %0d", offset));
    end
    array_enter_cycles = 2;

    $display("INFO %0d host cycles of REG_RUN held while the mesh restarted", run_restart_holds);
    if (run_restart_holds == 0) fail("no REG_RUN write met the mesh restarting");
    wait_cycles(200);
    gating_off_run = 1'b0;
    expected_out.delete();
    axi_stall_enable = 1'b1;
  endtask

  // Directed: run-done and timeout causes across a host reset. A root event after rst_host_n has
  // fallen sets its cause once the reset is over, also during the reset and before the root's
  // answer has landed. One more than a mesh cycle before the fall is cleared by the reset. The
  // root is driven by hand here, so each event lands on a chosen mesh edge.
  realtime first_take_time = 0;

  always @(posedge clk_host) begin
    if (rst_host_n && dut.u_regs.status_land && dut.u_regs.status_invalid_q)
      first_take_time = $realtime;
  end

  task automatic root_event(input int unsigned cause);
    if (cause == IRQ_RUN_DONE) begin
      root_running <= 1'b0;
      root_steps_left <= '0;
      root_runs <= root_runs + 1'b1;
    end else begin
      root_timed_out <= 1'b1;
      root_timeouts <= root_timeouts + 1'b1;
    end
  endtask

  function automatic string cause_name(input int unsigned cause);
    if (cause == IRQ_RUN_DONE) return "run-done";
    return "timeout";
  endfunction

  task automatic run_irq_across_reset();
    localparam int unsigned LEAD_CYCLES = 120;
    realtime window;
    int unsigned outcomes[2][3][2];
    int unsigned in_reset[2];
    int unsigned ahead_of_report[2];
    int unsigned edges_max;
    int unsigned edge_step;
    int unsigned positions;
    axi_stall_enable = 1'b0;
    out_check_enable = 1'b0;
    window = mesh_period;
    edges_max = int'(((LEAD_CYCLES + 40) * host_period + 150.0) / mesh_period);
    edge_step = edges_max / 160 + 1;
    positions = edges_max / edge_step + 1;
    foreach (outcomes[i, j, k]) outcomes[i][j][k] = 0;
    in_reset = '{0, 0};
    ahead_of_report = '{0, 0};

    for (int attempt = 0; attempt < 4 * positions; attempt++) begin
      int unsigned cause;
      int unsigned index;
      int unsigned reset_cycles;
      int unsigned event_edges;
      realtime fall_time;
      realtime rise_time;
      realtime event_time;
      logic [63:0] status;
      int unsigned place;

      index = attempt % 2;
      cause = (index == 0) ? IRQ_RUN_DONE : IRQ_TIMEOUT;
      reset_cycles = ((attempt / 2) % 2 == 0) ? 2 : 40;
      event_edges = (attempt / 4) * edge_step;

      // A run active at the root and seen by the host, with no cause pending
      @(posedge clk_mesh);
      root_running <= 1'b1;
      root_steps_left <= 32'd7;
      root_timed_out <= 1'b0;
      wait_cycles(60);
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      reg_expect(REG_STATUS, 64'h9, 64'h1, "run active before the host reset");
      reg_expect(REG_IRQ_STATUS, 64'hF, 64'h0, "no cause before the host reset");

      // The reset falls LEAD_CYCLES host cycles after the start, the event on a swept mesh edge
      @(posedge clk_host);
      fork
        begin
          wait_cycles(LEAD_CYCLES);
          @(negedge clk_host);
          rst_host_n = 1'b0;
          fall_time = $realtime;
          wait_cycles(reset_cycles);
          @(negedge clk_host);
          rst_host_n = 1'b1;
          rise_time = $realtime;
        end
        begin
          repeat (event_edges) @(posedge clk_mesh);
          root_event(cause);
          event_time = $realtime;
        end
      join
      wait_cycles(150);

      // Expected cause from the rule: cleared, free in the last cycles before the fall, or set
      if (event_time < fall_time - window) place = 0;
      else if (event_time <= fall_time) place = 1;
      else place = 2;
      if (event_time > fall_time && event_time < rise_time) in_reset[index]++;
      if (event_time > rise_time && event_time < first_take_time) ahead_of_report[index]++;

      reg_read(REG_IRQ_STATUS, status, AXI_RESP_OKAY);
      outcomes[index][place][status[cause]]++;
      if (place != 1 && status[cause] != (place == 2)) begin
        fail($sformatf(
             "%s cause is %0d after a host reset from %0.3f to %0.3f ns, event at %0.3f ns",
             cause_name(cause), status[cause], fall_time,
             rise_time, event_time));
      end
      if ((status[3:0] & ~(4'(1) << cause)) != '0)
        fail($sformatf("causes %b after a host reset with one %0d event", status[3:0], cause));

      // The enables start at 0, and irq follows them once written
      if (irq) fail("irq high with the enables at their reset value");
      reg_write(REG_IRQ_ENABLE, 64'(1) << cause, 8'hFF, AXI_RESP_OKAY);
      wait_cycles(3);
      if (irq != status[cause])
        fail($sformatf("irq %0d with the cause at %0d", irq, status[cause]));
      reg_write(REG_IRQ_ENABLE, 64'h0, 8'hFF, AXI_RESP_OKAY);

      // The run state comes from the first report after the reset
      reg_expect(REG_STATUS, 64'h9, (cause == IRQ_RUN_DONE) ? 64'h0 : 64'h9,
                 "run state after the host reset");
      reg_expect(REG_STEPS_LEFT, '1, (cause == IRQ_RUN_DONE) ? 64'd0 : 64'd7,
                 "steps left after the host reset");
    end

    @(posedge clk_mesh);
    root_running <= 1'b0;
    root_steps_left <= '0;
    root_timed_out <= 1'b0;
    for (int index = 0; index < 2; index++) begin
      $display("INFO %s events set/clear: %0d/%0d early, %0d/%0d just before the reset",
               cause_name((index == 0) ? IRQ_RUN_DONE : IRQ_TIMEOUT), outcomes[index][0][1],
               outcomes[index][0][0], outcomes[index][1][1], outcomes[index][1][0]);
      $display("INFO %s events set/clear: %0d/%0d after the fall, %0d in the reset, %0d %s",
               cause_name((index == 0) ? IRQ_RUN_DONE : IRQ_TIMEOUT), outcomes[index][2][1],
               outcomes[index][2][0], in_reset[index], ahead_of_report[index],
               "ahead of the answer");
      if (outcomes[index][0][0] + outcomes[index][0][1] == 0)
        fail("no event came before the last cycles ahead of the reset");
      if (in_reset[index] == 0) fail("no event fell inside the host reset");
      if (ahead_of_report[index] == 0)
        fail("no event fell between the release and the answer");
    end
    axi_stall_enable = 1'b1;
    out_check_enable = 1'b1;
  endtask

  // Status after a host reset
  // From a host reset until the root's answer has landed, REG_STATUS.invalid reads 1 and the
  // fields that come from the root read their reset values: running, timeout and gating, and
  // REG_STEP and REG_STEPS_LEFT. Once the bit reads 0 they follow the root. The checks read
  // REG_STEP and REG_STEPS_LEFT ahead of REG_STATUS, because the bit never rises again without a
  // reset, so a later read that still shows it set covers the earlier ones.
  localparam logic [63:0] STATUS_FROM_ROOT = 64'h89;

  task automatic status_poll(input string what, input int unsigned max_reads,
                             output int unsigned invalid_reads);
    logic [63:0] status;
    logic [63:0] step;
    logic [63:0] left;
    invalid_reads = 0;
    for (int unsigned n = 0; n < max_reads; n++) begin
      if (n == 0) begin
        step = '0;
        left = '0;
      end else begin
        reg_read(REG_STEP, step, AXI_RESP_OKAY);
        reg_read(REG_STEPS_LEFT, left, AXI_RESP_OKAY);
      end
      reg_read(REG_STATUS, status, AXI_RESP_OKAY);
      if (status[REG_STATUS_INVALID]) begin
        invalid_reads++;
        if ((status & STATUS_FROM_ROOT) != '0 || step != '0 || left != '0)
          fail($sformatf("%s: invalid with REG_STATUS %h, REG_STEP %0d, REG_STEPS_LEFT %0d",
                         what, status, step, left));
      end else begin
        reg_read(REG_STEP, step, AXI_RESP_OKAY);
        reg_read(REG_STEPS_LEFT, left, AXI_RESP_OKAY);
        if (status[0] != root_running || status[3] != root_timed_out ||
            step != 64'(root_step) || left != 64'(root_steps_left))
          fail($sformatf({"%s: valid with REG_STATUS %h, REG_STEP %0d, REG_STEPS_LEFT %0d, ",
                          "root running %0d timeout %0d step %0d left %0d"}, what, status, step,
                         left, root_running, root_timed_out, root_step, root_steps_left));
        return;
      end
    end
    if (max_reads > 1)
      fail($sformatf("%s: REG_STATUS.invalid still set after %0d reads", what, max_reads));
  endtask

  // Root state driven by hand, applied on a mesh edge
  task automatic root_set(input logic running, input logic [STEP_W-1:0] step,
                          input logic [STEP_W-1:0] left);
    @(posedge clk_mesh);
    root_running <= running;
    root_step <= step;
    root_steps_left <= left;
  endtask

  task automatic host_reset_pulse(input int unsigned cycles);
    @(negedge clk_host);
    rst_host_n = 1'b0;
    wait_cycles(cycles);
    @(negedge clk_host);
    rst_host_n = 1'b1;
  endtask

  // Directed: status after host resets. A record offered before the reset is never shown after
  // it, the host asks for the status when it leaves reset and shows reset values until the
  // answer, a second reset before the answer starts again, and a mesh held in reset keeps the
  // host waiting until it is up.
  task automatic run_status_after_reset();
    int unsigned reads;
    int unsigned early_reads = 0;
    logic [63:0] value;
    bit run_written;
    axi_stall_enable = 1'b0;
    out_check_enable = 1'b0;
    status_poll("after the first reset", 200, reads);

    // The root's state changes at the fall, so every record taken before it shows the old state
    $display("INFO %0t %s", $time, "records from before the reset");
    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned hold;
      hold = (attempt % 2 == 0) ? 2 : 30;
      root_set(1'b1, 32'(100 + attempt), 32'd3);
      wait_cycles(60);
      reg_expect(REG_STATUS, 64'h1, 64'h1, "running before the host reset");
      reg_expect(REG_STEP, '1, 64'(100 + attempt), "step before the host reset");
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      answer_mute = (attempt % 4 >= 2);
      fork
        host_reset_pulse(hold);
        begin
          wait (!rst_host_n);
          repeat (1 + attempt % 4) @(posedge clk_mesh);
          root_running <= 1'b0;
          root_step <= 32'(200 + attempt);
          root_steps_left <= '0;
          root_runs <= root_runs + 1'b1;
        end
      join
      fork
        begin
          wait_cycles(3 * attempt);
          answer_mute = 1'b0;
        end
      join_none
      status_poll($sformatf("attempt %0d, reset of %0d cycles", attempt, hold), 100, reads);
      early_reads += reads;
      reg_expect(REG_IRQ_STATUS, 64'hF, 64'(1 << IRQ_RUN_DONE),
                 $sformatf("attempt %0d: run ended after the fall", attempt));
    end
    $display("INFO %0d reads found REG_STATUS.invalid set after the resets", early_reads);
    if (early_reads == 0) fail("no read came ahead of the answer");

    // Request on leaving reset, and reset values until the answer; a run write is held
    $display("INFO %0t %s", $time, "answer held back");
    reg_write(REG_INPUT_GATING, 64'h0, 8'hFF, AXI_RESP_OKAY);
    gating_off_run = 1'b1;
    root_set(1'b0, 32'd300, 32'd0);
    wait_cycles(40);
    if (host_root_status_request) fail("status request with the status valid");
    answer_mute = 1'b1;
    host_reset_pulse(5);
    repeat (4) @(posedge clk_mesh);
    if (!host_root_status_request) fail("no status request after the host reset");
    for (int n = 0; n < 10; n++) begin
      status_poll("answer held back", 1, reads);
      if (reads != 1) fail("status valid with no answer");
      wait_cycles(10);
    end
    run_written = 1'b0;
    begin
      int unsigned commands_before;
      commands_before = commands_seen.size();
      fork
        begin
          reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_OKAY);
          run_written = 1'b1;
        end
      join_none
      wait_cycles(100);
      if (run_written || commands_seen.size() != commands_before)
        fail("REG_RUN write served before the answer");
      answer_mute = 1'b0;
      wait (run_written);
      for (int n = 0; n < 100 && commands_seen.size() == commands_before; n++) wait_cycles(1);
      if (commands_seen.size() != commands_before + 1) fail("the held run was not sent");
    end
    wait_run_end("run written before the answer");
    reg_expect(REG_STEP, '1, 64'd301, "step after the held run");
    repeat (8) @(posedge clk_mesh);
    if (host_root_status_request) fail("status request still up after the answer");
    gating_off_run = 1'b0;
    wait_cycles(200);
    expected_out.delete();

    // Second reset before the answer: a run end between the two falls is cleared, a watchdog
    // that expires in the second reset sets its cause
    $display("INFO %0t %s", $time, "second reset before the answer");
    for (int attempt = 0; attempt < 4; attempt++) begin
      root_set(1'b1, 32'(400 + attempt), 32'd5);
      wait_cycles(60);
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      answer_mute = 1'b1;
      host_reset_pulse(3);
      wait_cycles(5 + 7 * attempt);
      status_poll("between the resets", 1, reads);
      if (reads != 1) fail("status valid between the resets with no answer");
      root_set(1'b0, 32'(410 + attempt), 32'd0);
      root_runs <= root_runs + 1'b1;
      wait_cycles(20);
      @(negedge clk_host);
      rst_host_n = 1'b0;
      wait_cycles(4);
      @(posedge clk_mesh);
      root_timed_out <= 1'b1;
      root_timeouts <= root_timeouts + 1'b1;
      root_step <= 32'(420 + attempt);
      @(negedge clk_host);
      rst_host_n = 1'b1;
      if (attempt % 2 == 1) wait_cycles(30);
      answer_mute = 1'b0;
      status_poll($sformatf("attempt %0d after the second reset", attempt), 100, reads);
      reg_expect(REG_IRQ_STATUS, 64'hF, 64'(1 << IRQ_TIMEOUT),
                 $sformatf("attempt %0d: causes after the second reset", attempt));
      root_timed_out <= 1'b0;
    end

    // Mesh in reset when the host leaves its own, and released at offsets around it
    $display("INFO %0t %s", $time, "mesh in reset at the host's release");
    for (int offset = 0; offset < 6; offset++) begin
      @(negedge clk_mesh);
      ext_mesh_rst_n = 1'b0;
      wait_cycles(5);
      host_reset_pulse(4);
      if (offset < 3) begin
        for (int n = 0; n < 5; n++) begin
          status_poll("mesh in reset", 1, reads);
          if (reads != 1) fail("status valid while the mesh is in reset");
          reg_expect(REG_STATUS, 64'h110, 64'h110, "invalid and mesh reset while the mesh is held");
        end
        if (host_root_status_request) fail("status request reaches a root in reset");
      end
      repeat (offset) @(posedge clk_mesh);
      @(negedge clk_mesh);
      ext_mesh_rst_n = 1'b1;
      status_poll($sformatf("mesh released %0d after the host", offset), 200, reads);
      reg_expect(REG_STATUS, 64'h110, 64'h0, "status valid with the mesh up");
    end

    // A mesh reset with the status valid keeps it valid, with the root's state zero
    @(negedge clk_mesh);
    ext_mesh_rst_n = 1'b0;
    wait_cycles(10);
    reg_expect(REG_STATUS, 64'h110, 64'h010, "valid through a mesh reset");
    @(negedge clk_mesh);
    ext_mesh_rst_n = 1'b1;
    wait_cycles(30);
    reg_expect(REG_STATUS, 64'h110, 64'h000, "valid after a mesh reset");
    reg_read(REG_STEP, value, AXI_RESP_OKAY);
    if (value != 0) fail($sformatf("step %0d after a mesh reset", value));
    $display("INFO the root model heard the status request in %0d mesh cycles", requests_heard);
    axi_stall_enable = 1'b1;
    out_check_enable = 1'b1;
  endtask

  // Directed: the register map as software sees it. The register header's constants are
  // checked against chw_pkg and the interface document, and every global register's reset value,
  // width and access type, and every hole of the page, are read and written through them.
  import "DPI-C" function longint unsigned chw_header_value(input string name, output int found);
  import "DPI-C" function int unsigned chw_header_tile_word(input int x, input int y,
                                                            input int word);
  import "DPI-C" function int unsigned chw_header_macro_word(input string name, input int a,
                                                             input int b);
  import "DPI-C" function longint unsigned chw_header_fired_bit(input int neuron);
  import "DPI-C" function longint unsigned chw_header_in_spike_beat(input int dcount,
                                                                    input int route,
                                                                    input int axon,
                                                                    input int payload);
  import "DPI-C" function longint unsigned chw_header_in_end_of_step_beat();

  task automatic header_expect(input string name, input longint unsigned expected);
    longint unsigned value;
    int found;
    value = chw_header_value(name, found);
    if (found == 0) fail($sformatf("%s is missing from the header table", name));
    else if (value != expected)
      fail($sformatf("header %s is %h, expected %h", name, value, expected));
  endtask

  function automatic logic [11:0] header_offset(input string name);
    int found;
    return 12'(chw_header_value(name, found));
  endfunction

  task automatic check_header();
    string global_names[14] = '{"CHW_REG_ID", "CHW_REG_RUN", "CHW_REG_STOP", "CHW_REG_STATUS",
                                "CHW_REG_STEP", "CHW_REG_INPUT_GATING", "CHW_REG_WATCHDOG",
                                "CHW_REG_ARRAY_RESET", "CHW_REG_IRQ_STATUS", "CHW_REG_IRQ_ENABLE",
                                "CHW_REG_ERROR_COUNT", "CHW_REG_LEARN_EPOCH",
                                "CHW_REG_LEARN_REWARD", "CHW_REG_STEPS_LEFT"};
    logic [11:0] global_offsets[14] = '{REG_ID, REG_RUN, REG_STOP, REG_STATUS, REG_STEP,
                                        REG_INPUT_GATING, REG_WATCHDOG, REG_ARRAY_RESET,
                                        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_ERROR_COUNT,
                                        REG_LEARN_EPOCH, REG_LEARN_REWARD, REG_STEPS_LEFT};
    string window_names[16] = '{"CHW_WIN_SYNAPSE", "CHW_WIN_AXON_IN", "CHW_WIN_AXON_OUT",
                                "CHW_WIN_STATE", "CHW_WIN_PROFILE", "CHW_WIN_CORE_REG",
                                "CHW_WIN_FIRED", "CHW_WIN_FIRED_PAYLOAD", "CHW_WIN_ACC",
                                "CHW_WIN_INBOX", "CHW_WIN_PRE_TRACE", "CHW_WIN_POST_TRACE",
                                "CHW_WIN_ROUTER", "CHW_WIN_MCAST", "CHW_WIN_ROUTER_COUNT",
                                "CHW_WIN_TILE_CTRL"};
    logic [MGMT_ADDR_W-1:0] window_words[16] = '{WIN_SYNAPSE, WIN_AXON_IN, WIN_AXON_OUT,
                                                 WIN_STATE, WIN_PROFILE, WIN_CORE_REG, WIN_FIRED,
                                                 WIN_FIRED_PAYLOAD, WIN_ACC, WIN_INBOX,
                                                 WIN_PRE_TRACE, WIN_POST_TRACE, WIN_ROUTER,
                                                 WIN_MCAST, WIN_ROUTER_COUNT, WIN_TILE_CTRL};
    string status_names[9] = '{"CHW_STATUS_RUNNING", "CHW_STATUS_STOP_PENDING",
                               "CHW_STATUS_ABORTED", "CHW_STATUS_TIMEOUT", "CHW_STATUS_MESH_RESET",
                               "CHW_STATUS_ARRAY_RESET", "CHW_STATUS_DRAINING",
                               "CHW_STATUS_GATING", "CHW_STATUS_INVALID"};
    string counter_names[8] = '{"CHW_CCNT_SPIKES_IN", "CHW_CCNT_SYN_EVENTS", "CHW_CCNT_FIRED",
                                "CHW_CCNT_FLITS_OUT", "CHW_CCNT_STALLS", "CHW_CCNT_COLLISIONS",
                                "CHW_CCNT_INTEGRATE_CYCLES", "CHW_CCNT_UPDATE_CYCLES"};
    int counter_words[8] = '{CCNT_SPIKES_IN, CCNT_SYN_EVENTS, CCNT_FIRED, CCNT_FLITS_OUT,
                             CCNT_STALLS, CCNT_COLLISIONS, CCNT_INTEGRATE_CYCLES,
                             CCNT_UPDATE_CYCLES};

    // Address map and global registers
    header_expect("CHW_GLOBAL_BASE", 64'(GLOBAL_BASE));
    header_expect("CHW_GLOBAL_SIZE", 64'(GLOBAL_SIZE));
    header_expect("CHW_TILE_BASE", 64'(TILE_BASE));
    header_expect("CHW_TILE_WINDOW_SIZE", 64'(1) << TILE_WINDOW_W);
    foreach (global_names[i]) header_expect(global_names[i], 64'(global_offsets[i]));

    // Register fields, as the interface document gives them
    header_expect("CHW_ID_MESH_X_SHIFT", 0);
    header_expect("CHW_ID_MESH_X_MASK", 64'hFF);
    header_expect("CHW_ID_MESH_Y_SHIFT", 8);
    header_expect("CHW_ID_MESH_Y_MASK", 64'hFF);
    header_expect("CHW_ID_LEARNING_SHIFT", 16);
    header_expect("CHW_COUNT_MASK", 64'hFFFF_FFFF);
    header_expect("CHW_STOP_BIT", 1);
    header_expect("CHW_INPUT_GATING_BIT", 1);
    header_expect("CHW_ARRAY_RESET_BIT", 1);
    foreach (status_names[i]) header_expect(status_names[i], 64'(1) << i);
    if (REG_STATUS_INVALID != 8) fail("REG_STATUS_INVALID is not bit 8");
    header_expect("CHW_IRQ_RUN_DONE", 64'(1) << IRQ_RUN_DONE);
    header_expect("CHW_IRQ_ERROR", 64'(1) << IRQ_ERROR);
    header_expect("CHW_IRQ_TIMEOUT", 64'(1) << IRQ_TIMEOUT);
    header_expect("CHW_IRQ_ABORT", 64'(1) << IRQ_ABORT);
    header_expect("CHW_LEARN_EPOCH_MASK", (64'(1) << EPOCH_W) - 1);
    header_expect("CHW_LEARN_EPOCH_MAX", EPOCH_MAX);
    header_expect("CHW_LEARN_REWARD_MASK", (64'(1) << REWARD_W) - 1);

    // Tile window blocks and the words inside them
    foreach (window_names[i]) header_expect(window_names[i], 64'(window_words[i]));
    header_expect("CHW_CREG_COMMAND", CREG_COMMAND);
    header_expect("CHW_CREG_STATUS", CREG_STATUS);
    header_expect("CHW_CREG_LEARN_CONFIG", CREG_LEARN_CONFIG);
    header_expect("CHW_CREG_STEP_COUNT", CREG_STEP_COUNT);
    header_expect("CHW_CREG_TOTAL_COUNT", CREG_TOTAL_COUNT);
    foreach (counter_names[i]) header_expect(counter_names[i], 64'(counter_words[i]));
    header_expect("CHW_CORE_COUNTERS", CORE_COUNTERS);
    header_expect("CHW_RCNT_ILLEGAL_MASK", RCNT_ILLEGAL_MASK);
    header_expect("CHW_RCNT_UNPROGRAMMED", RCNT_UNPROGRAMMED);
    header_expect("CHW_RCNT_OFF_MESH", RCNT_OFF_MESH);
    header_expect("CHW_RCNT_FLITS_IN", RCNT_FLITS_IN);
    header_expect("CHW_RCNT_FLITS_OUT", RCNT_FLITS_OUT);
    header_expect("CHW_TCTL_CORE_ENABLE", TCTL_CORE_ENABLE);
    header_expect("CHW_TCTL_DROP_SPIKES", TCTL_DROP_SPIKES);
    header_expect("CHW_TCTL_DROP_REQUESTS", TCTL_DROP_REQUESTS);
    header_expect("CHW_TCTL_STATUS", TCTL_STATUS);

    // The document's example: neuron 5's state in tile (1, 2)
    if (chw_header_tile_word(1, 2, 32'(WIN_STATE) + 5) != 32'h1213_0028)
      fail("CHW_TILE_WORD does not give byte 0x1213_0028 for neuron 5's state in tile (1, 2)");
    check_header_fields();
  endtask

  // A header field, given as mask and shift names, against the same field set to ones in a word
  task automatic field_expect(input string mask_name, input string shift_name,
                              input logic [63:0] expected);
    longint unsigned mask;
    longint unsigned shift;
    int found;
    mask = chw_header_value(mask_name, found);
    if (found == 0) begin
      fail($sformatf("%s is missing from the header table", mask_name));
      return;
    end
    shift = 0;
    if (shift_name != "") begin
      shift = chw_header_value(shift_name, found);
      if (found == 0) begin
        fail($sformatf("%s is missing from the header table", shift_name));
        return;
      end
    end
    if ((mask << shift) != expected)
      fail($sformatf("header %s << %s is %h, expected %h", mask_name,
                     (shift_name == "") ? "0" : shift_name, mask << shift, expected));
  endtask

  task automatic macro_expect(input string name, input int a, input int b,
                              input int unsigned expected);
    int unsigned value;
    value = chw_header_macro_word(name, a, b);
    if (value != expected)
      fail($sformatf("header %s(%0d, %0d) is %h, expected %h", name, a, b, value, expected));
  endtask

  // Field layouts of the header against the packed types of chw_pkg, and the register fields that
  // only the RTL's concatenations and the interface document define
  task automatic check_header_fields();
    chw_axon_entry_t axon_entry;
    chw_group_desc_t desc;
    chw_target_t target;
    chw_neuron_state_t state;
    chw_profile_lo_t profile_lo;
    chw_profile_hi_t profile_hi;
    chw_learn_config_t learn_config;
    chw_trace_t trace;
    chw_mcast_row_t mcast_row;
    chw_in_beat_t in_beat;
    chw_out_spike_beat_t out_spike;
    chw_out_eos_beat_t out_eos;
    chw_dest_t dest;
    chw_route_t route;
    logic [63:0] word;
    int found;

    $display("INFO %0t %s", $time, "header field layouts");
    axon_entry = '0;
    axon_entry.valid = 1'b1;
    header_expect("CHW_AXON_VALID", 64'(axon_entry));
    axon_entry = '0;
    axon_entry.groups = '1;
    field_expect("CHW_AXON_GROUPS_MASK", "CHW_AXON_GROUPS_SHIFT", 64'(axon_entry));
    axon_entry = '0;
    axon_entry.start = '1;
    field_expect("CHW_AXON_START_MASK", "CHW_AXON_START_SHIFT", 64'(axon_entry));
    axon_entry = '0;
    axon_entry.desc = '1;
    field_expect("CHW_AXON_DESC_MASK", "", 64'(axon_entry));

    header_expect("CHW_DESC_BITS", $bits(chw_group_desc_t));
    desc = '0;
    desc.count = '1;
    field_expect("CHW_DESC_COUNT_MASK", "CHW_DESC_COUNT_SHIFT", 64'(desc));
    desc = '0;
    desc.weight_w_m1 = '1;
    field_expect("CHW_DESC_WIDTH_MASK", "CHW_DESC_WEIGHT_W_M1_SHIFT", 64'(desc));
    desc = '0;
    desc.delay_w = '1;
    field_expect("CHW_DESC_WIDTH_MASK", "CHW_DESC_DELAY_W_SHIFT", 64'(desc));
    desc = '0;
    desc.is_signed = 1'b1;
    header_expect("CHW_DESC_SIGNED", 64'(desc));
    desc = '0;
    desc.exponent = '1;
    field_expect("CHW_DESC_EXPONENT_MASK", "CHW_DESC_EXPONENT_SHIFT", 64'(desc));
    desc = '0;
    desc.base_delay = '1;
    field_expect("CHW_DESC_BASE_DELAY_MASK", "CHW_DESC_BASE_DELAY_SHIFT", 64'(desc));

    target = '0;
    target.dcount = '1;
    field_expect("CHW_TARGET_DCOUNT_MASK", "CHW_TARGET_DCOUNT_SHIFT", 64'(target));
    target = '0;
    target.unicast = 1'b1;
    header_expect("CHW_TARGET_UNICAST", 64'(target));
    target = '0;
    target.dest = '1;
    field_expect("CHW_TARGET_DEST_MASK", "CHW_TARGET_DEST_SHIFT", 64'(target));
    target = '0;
    target.axon = '1;
    field_expect("CHW_TARGET_AXON_MASK", "", 64'(target));

    state = '0;
    state.profile = '1;
    field_expect("CHW_STATE_PROFILE_MASK", "CHW_STATE_PROFILE_SHIFT", 64'(state));
    state = '0;
    state.refractory = '1;
    field_expect("CHW_STATE_REFRACTORY_MASK", "CHW_STATE_REFRACTORY_SHIFT", 64'(state));
    state = '0;
    state.voltage = '1;
    field_expect("CHW_STATE_VALUE_MASK", "CHW_STATE_VOLTAGE_SHIFT", 64'(state));
    state = '0;
    state.current = '1;
    field_expect("CHW_STATE_VALUE_MASK", "CHW_STATE_CURRENT_SHIFT", 64'(state));

    profile_lo = '0;
    profile_lo.decay_current = '1;
    field_expect("CHW_PROFILE_DECAY_MASK", "CHW_PROFILE_DECAY_CURRENT_SHIFT", 64'(profile_lo));
    profile_lo = '0;
    profile_lo.decay_voltage = '1;
    field_expect("CHW_PROFILE_DECAY_MASK", "CHW_PROFILE_DECAY_VOLTAGE_SHIFT", 64'(profile_lo));
    profile_lo = '0;
    profile_lo.bias = '1;
    field_expect("CHW_PROFILE_BIAS_MASK", "CHW_PROFILE_BIAS_SHIFT", 64'(profile_lo));
    profile_lo = '0;
    profile_lo.refractory_period = '1;
    field_expect("CHW_PROFILE_REFRACTORY_MASK", "CHW_PROFILE_REFRACTORY_SHIFT", 64'(profile_lo));
    profile_lo = '0;
    profile_lo.reset_mode = chw_reset_mode_e'('1);
    field_expect("CHW_PROFILE_RESET_MODE_MASK", "CHW_PROFILE_RESET_MODE_SHIFT", 64'(profile_lo));
    profile_lo = '0;
    profile_lo.graded = 1'b1;
    header_expect("CHW_PROFILE_GRADED", 64'(profile_lo));
    profile_lo = '0;
    profile_lo.payload_shift = '1;
    field_expect("CHW_PROFILE_PAYLOAD_SHIFT_MASK", "", 64'(profile_lo));
    profile_hi = '0;
    profile_hi.threshold = '1;
    field_expect("CHW_PROFILE_THRESHOLD_MASK", "", 64'(profile_hi));
    header_expect("CHW_RESET_ZERO", RESET_ZERO);
    header_expect("CHW_RESET_SUBTRACT", RESET_SUBTRACT);
    header_expect("CHW_RESET_NONE", RESET_NONE);

    // Core registers, as the interface document gives them
    header_expect("CHW_CREG_COMMAND_INIT", 64'h1);
    header_expect("CHW_CSTATUS_STEP_MASK", (64'(1) << STEP_W) - 1);
    header_expect("CHW_CSTATUS_ENABLED", 64'(1) << 32);
    field_expect("CHW_CSTATUS_PHASE_MASK", "CHW_CSTATUS_PHASE_SHIFT", 64'h3 << 33);
    header_expect("CHW_CSTATUS_DONE", 64'(1) << 35);
    header_expect("CHW_PHASE_WAIT", CORE_PHASE_WAIT);
    header_expect("CHW_PHASE_INTEGRATE", CORE_PHASE_INTEGRATE);
    header_expect("CHW_PHASE_UPDATE", CORE_PHASE_UPDATE);
    header_expect("CHW_PHASE_SWEEP", CORE_PHASE_SWEEP);
    learn_config = '0;
    learn_config.decay_pre = '1;
    field_expect("CHW_LEARN_FIELD_MASK", "CHW_LEARN_DECAY_PRE_SHIFT", 64'(learn_config));
    learn_config = '0;
    learn_config.decay_post = '1;
    field_expect("CHW_LEARN_FIELD_MASK", "CHW_LEARN_DECAY_POST_SHIFT", 64'(learn_config));
    learn_config = '0;
    learn_config.bump = '1;
    field_expect("CHW_LEARN_FIELD_MASK", "CHW_LEARN_BUMP_SHIFT", 64'(learn_config));
    learn_config = '0;
    learn_config.shift = '1;
    field_expect("CHW_LEARN_SHIFT_MASK", "CHW_LEARN_SHIFT_SHIFT", 64'(learn_config));
    trace = '0;
    trace.start = '1;
    field_expect("CHW_TRACE_FIELD_MASK", "CHW_TRACE_START_SHIFT", 64'(trace));
    trace = '0;
    trace.history = '1;
    field_expect("CHW_TRACE_FIELD_MASK", "CHW_TRACE_HISTORY_SHIFT", 64'(trace));

    // Words inside the blocks
    macro_expect("CHW_AXON_OUT_WORD", 1023, 3, 32'(WIN_AXON_OUT) + 2 * 1023 + 1);
    macro_expect("CHW_PROFILE_LO_WORD", 15, 0, 32'(WIN_PROFILE) + 30);
    macro_expect("CHW_PROFILE_HI_WORD", 15, 0, 32'(WIN_PROFILE) + 31);
    macro_expect("CHW_ACC_WORD", 1023, 15, 32'(WIN_ACC) + ACC_WORD_SLOTS * 1023 + 3);
    macro_expect("CHW_ACC_SLOT_SHIFT", 7, 0, ACC_W * 3);
    field_expect("CHW_ACC_SLOT_MASK", "", (64'(1) << ACC_W) - 1);
    macro_expect("CHW_INBOX_WORD", 1, 4095, 32'(WIN_INBOX) + AXONS + 4095);
    header_expect("CHW_INBOX_VALID", 64'(1) << PAYLOAD_W);
    field_expect("CHW_INBOX_PAYLOAD_MASK", "", (64'(1) << PAYLOAD_W) - 1);
    macro_expect("CHW_FIRED_WORD", 1023, 0, 32'(WIN_FIRED) + 15);
    if (chw_header_fired_bit(1023) != 64'(1) << 63) fail("CHW_FIRED_BIT(1023) is not bit 63");
    field_expect("CHW_FIRED_PAYLOAD_MASK", "", (64'(1) << PAYLOAD_W) - 1);
    header_expect("CHW_PAYLOAD_BINARY", PAYLOAD_BINARY);

    // Router blocks
    mcast_row = '0;
    mcast_row[7].valid = 1'b1;
    macro_expect("CHW_MCAST_ROW", 1023, 0, 127);
    if ((chw_header_value("CHW_MCAST_VALID", found) <<
         chw_header_macro_word("CHW_MCAST_ENTRY_SHIFT", 1023, 0)) != 64'(mcast_row))
      fail("CHW_MCAST_ENTRY_SHIFT(1023) and CHW_MCAST_VALID do not give entry 7's valid bit");
    header_expect("CHW_PORT_L", PORT_L);
    header_expect("CHW_PORT_N", PORT_N);
    header_expect("CHW_PORT_E", PORT_E);
    header_expect("CHW_PORT_S", PORT_S);
    header_expect("CHW_PORT_W", PORT_W);
    header_expect("CHW_CORE_ENABLE_WRITTEN", 64'h1);
    header_expect("CHW_CORE_ENABLE_IN_FORCE", 64'h2);
    header_expect("CHW_TSTATUS_STEP_MASK", (64'(1) << STEP_W) - 1);
    header_expect("CHW_TSTATUS_CORE_IN_RESET", 64'(1) << 32);
    header_expect("CHW_TSTATUS_RUN_ACTIVE", 64'(1) << 33);

    // Routes and stream beats
    dest = '{spare: 1'b0, host: 1'b1, y: 4'd9, x: 4'd6};
    macro_expect("CHW_DEST", 32'h96, 1, 32'(dest));
    route = unicast_route(4'd6, 4'd9, 1'b0);
    macro_expect("CHW_ROUTE_UNICAST", int'(chw_header_macro_word("CHW_DEST", 32'h96, 0)), 0,
                 32'(route));
    route = '{mcast: 1'b1, id: 10'd1021};
    macro_expect("CHW_ROUTE_MCAST", 1021, 0, 32'(route));
    in_beat = '{kind: BEAT_SPIKE, spare: '0, dcount: 9'd300, route: route, axon: 12'd4001,
                payload: 9'd256};
    if (chw_header_in_spike_beat(300, int'(route), 4001, 256) != 64'(in_beat))
      fail("chw_in_spike_beat does not pack a chw_in_beat_t");
    in_beat = '0;
    in_beat.kind = BEAT_END_OF_STEP;
    if (chw_header_in_end_of_step_beat() != 64'(in_beat))
      fail("chw_in_end_of_step_beat does not pack a chw_in_beat_t");
    out_spike = '0;
    out_spike.axon = '1;
    field_expect("CHW_OUT_AXON_MASK", "CHW_OUT_AXON_SHIFT", 64'(out_spike));
    out_spike = '0;
    out_spike.payload = '1;
    field_expect("CHW_OUT_PAYLOAD_MASK", "", 64'(out_spike));
    out_eos = '0;
    out_eos.count = '1;
    field_expect("CHW_EOS_COUNT_MASK", "CHW_EOS_COUNT_SHIFT", 64'(out_eos));
    out_eos = '0;
    out_eos.step = '1;
    field_expect("CHW_EOS_STEP_MASK", "", 64'(out_eos));
    word = '0;
    word[63:62] = BEAT_END_OF_STEP;
    field_expect("CHW_BEAT_END_OF_STEP", "CHW_BEAT_KIND_SHIFT", word);
    header_expect("CHW_BEAT_SPIKE", BEAT_SPIKE);
  endtask

  task automatic expect_header_reg(input string name, input logic [63:0] expected,
                                   input string what);
    reg_expect(header_offset(name), '1, expected, $sformatf("%s: %s", what, name));
  endtask

  task automatic write_header_reg(input string name, input logic [63:0] data,
                                  input logic [7:0] strobe, input logic [1:0] resp);
    reg_write(header_offset(name), data, strobe, resp);
  endtask

  // Every global register at its reset value, with the step mirrored from the root
  task automatic expect_reset_values(input logic [63:0] step, input string what);
    logic [63:0] value;
    int unsigned reads;
    status_poll(what, 100, reads);
    expect_header_reg("CHW_REG_ID", 64'h0202 | (64'(LEARNING) << 16), what);
    expect_header_reg("CHW_REG_RUN", 0, what);
    expect_header_reg("CHW_REG_STOP", 0, what);
    expect_header_reg("CHW_REG_STATUS", 0, what);
    expect_header_reg("CHW_REG_STEP", step, what);
    expect_header_reg("CHW_REG_INPUT_GATING", 0, what);
    expect_header_reg("CHW_REG_WATCHDOG", 0, what);
    expect_header_reg("CHW_REG_ARRAY_RESET", 0, what);
    expect_header_reg("CHW_REG_IRQ_STATUS", 0, what);
    expect_header_reg("CHW_REG_IRQ_ENABLE", 0, what);
    expect_header_reg("CHW_REG_ERROR_COUNT", 0, what);
    expect_header_reg("CHW_REG_STEPS_LEFT", 0, what);
    if (LEARNING) begin
      expect_header_reg("CHW_REG_LEARN_EPOCH", 0, what);
      expect_header_reg("CHW_REG_LEARN_REWARD", 0, what);
    end else begin
      reg_read(header_offset("CHW_REG_LEARN_EPOCH"), value, AXI_RESP_DECERR);
      reg_read(header_offset("CHW_REG_LEARN_REWARD"), value, AXI_RESP_DECERR);
    end
    if (irq) fail($sformatf("%s: irq high", what));
  endtask

  task automatic run_reg_map();
    logic [63:0] value;
    int unsigned drops;
    axi_stall_enable = 1'b0;
    out_check_enable = 1'b0;
    check_header();
    wait_cycles(20);
    expect_reset_values(0, "after the first host reset");

    // Read-only registers take a write of all ones and keep their value
    $display("INFO %0t %s", $time, "access types and widths");
    write_header_reg("CHW_REG_ID", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_STATUS", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_STEP", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_ERROR_COUNT", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_STEPS_LEFT", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_STOP", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_ARRAY_RESET", 64'h0, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_IRQ_STATUS", '1, 8'hFF, AXI_RESP_OKAY);
    expect_reset_values(0, "after writes to the read-only registers");

    // Read-write registers keep their listed bits only
    write_header_reg("CHW_REG_INPUT_GATING", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_WATCHDOG", '1, 8'hFF, AXI_RESP_OKAY);
    write_header_reg("CHW_REG_IRQ_ENABLE", '1, 8'hFF, AXI_RESP_OKAY);
    expect_header_reg("CHW_REG_INPUT_GATING", 64'h1, "bit 0 only");
    expect_header_reg("CHW_REG_WATCHDOG", 64'hFFFF_FFFF, "bits 31:0");
    expect_header_reg("CHW_REG_IRQ_ENABLE", 64'hF, "bits 3:0");
    if (LEARNING) begin
      learn_write(header_offset("CHW_REG_LEARN_EPOCH"), '1, 8'hFF);
      learn_write(header_offset("CHW_REG_LEARN_REWARD"), '1, 8'hFF);
    end else begin
      write_header_reg("CHW_REG_LEARN_EPOCH", 64'h1, 8'hFF, AXI_RESP_DECERR);
      write_header_reg("CHW_REG_LEARN_REWARD", 64'h1, 8'hFF, AXI_RESP_DECERR);
    end

    // A narrow REG_RUN write takes the bytes it does not strobe as 0, not from the last N
    $display("INFO %0t %s", $time, "narrow run writes");
    write_header_reg("CHW_REG_INPUT_GATING", 64'h0, 8'h01, AXI_RESP_OKAY);
    gating_off_run = 1'b1;
    write_header_reg("CHW_REG_RUN", 64'hFFFF_FF02, 8'h01, AXI_RESP_OKAY);
    expect_header_reg("CHW_REG_RUN", 64'd2, "run of the strobed byte");
    wait_run_end("run of two written through byte 0");
    expect_header_reg("CHW_REG_STEP", 64'd2, "step after a run of two");
    write_header_reg("CHW_REG_RUN", 64'h0000_0105, 8'h02, AXI_RESP_OKAY);
    expect_header_reg("CHW_REG_RUN", 64'd256, "run of byte 1 alone");
    wait_run_end("run of 256 written through byte 1");
    expect_header_reg("CHW_REG_STEP", 64'd258, "step after a run of 256");
    expect_header_reg("CHW_REG_IRQ_STATUS", 64'h1, "run-done cause after the runs");
    wait_cycles(200);
    gating_off_run = 1'b0;
    expected_out.delete();

    // Values away from reset everywhere, then a host reset
    write_header_reg("CHW_REG_INPUT_GATING", 64'h1, 8'h01, AXI_RESP_OKAY);
    drops = 0;
    drive_drops(20, drops);
    wait_cycles(100);
    expect_header_reg("CHW_REG_ERROR_COUNT", 64'(drops), "drops before the host reset");
    reg_read(header_offset("CHW_REG_IRQ_STATUS"), value, AXI_RESP_OKAY);
    if (value != 64'h3)
      fail($sformatf("causes %h before the host reset, expected run done and error", value));
    if (!irq) fail("irq low before the host reset");
    @(negedge clk_host);
    rst_host_n = 1'b0;
    wait_cycles(5);
    @(negedge clk_host);
    rst_host_n = 1'b1;
    wait_cycles(20);
    expect_reset_values(258, "after a host reset");

    // Every hole of the page answers DECERR with data 0
    $display("INFO %0t %s", $time, "holes of the register page");
    for (int offset = int'(REG_STEPS_LEFT) + 8; offset < int'(GLOBAL_SIZE); offset += 8) begin
      reg_read(12'(offset), value, AXI_RESP_DECERR);
      reg_write(12'(offset), '1, 8'hFF, AXI_RESP_DECERR);
    end
    expect_reset_values(258, "after writes to the holes");
    axi_stall_enable = 1'b1;
    out_check_enable = 1'b1;
  endtask

  task automatic finish_test();
    wait_cycles(50);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
  endtask

  // Tests
  logic [63:0] value;

  initial begin
    // Reset
    wait_cycles(5);
    ext_mesh_rst_n = 1'b1;
    repeat (4) @(posedge clk_mesh);
    @(posedge clk_host);
    rst_host_n = 1'b1;

    // Directed tests of their own
    if (test_name == "host_wrap_lengths") begin
      run_wrap_lengths();
      finish_test();
    end else if (test_name == "host_irq_clear_race") begin
      run_irq_clear_race();
      finish_test();
    end else if (test_name == "host_errors_across_reset") begin
      run_errors_across_reset();
      finish_test();
    end else if (test_name == "host_error_saturation") begin
      run_error_saturation();
      finish_test();
    end else if (test_name == "host_run_restart") begin
      run_restart_writes();
      finish_test();
    end else if (test_name inside {"host_irq_across_reset",
                                   "host_irq_across_reset_slow_mesh"}) begin
      run_irq_across_reset();
      finish_test();
    end else if (test_name inside {"host_reg_map", "host_reg_map_learning"}) begin
      run_reg_map();
      finish_test();
    end else if (test_name inside {"host_status_after_reset",
                                   "host_status_after_reset_slow_mesh"}) begin
      run_status_after_reset();
      finish_test();
    end

    // Identification and plain registers
    $display("INFO %0t %s", $time, "identification and plain registers");
    begin
      int unsigned reads;
      status_poll("status after reset", 100, reads);
    end
    reg_expect(REG_ID, '1, 64'h0202 | (64'(LEARNING) << 16), "REG_ID");
    reg_expect(REG_STATUS, '1, '0, "status after reset");
    reg_expect(REG_STEP, '1, '0, "step after reset");
    reg_write(REG_IRQ_ENABLE, 64'hFFFF_FFFF_FFFF_FFFF, 8'hFF, AXI_RESP_OKAY);
    reg_expect(REG_IRQ_ENABLE, '1, 64'hF, "interrupt enables");
    reg_write(REG_INPUT_GATING, 64'h3, 8'h01, AXI_RESP_OKAY);
    reg_expect(REG_INPUT_GATING, '1, 64'h1, "input gating");
    reg_write(REG_WATCHDOG, 64'h1122_3344_5566_7788, 8'b0000_0101, AXI_RESP_OKAY);
    reg_expect(REG_WATCHDOG, '1, 64'h0066_0088, "watchdog, two strobed bytes");
    reg_write(REG_WATCHDOG, 64'h0, 8'hFF, AXI_RESP_OKAY);
    reg_expect(REG_WATCHDOG, '1, 64'h0, "watchdog cleared");
    reg_write(REG_STATUS, 64'hFF, 8'hFF, AXI_RESP_OKAY);
    reg_expect(REG_STATUS, '1, '0, "status ignores writes");
    reg_expect(REG_STOP, '1, '0, "stop reads 0");

    // Holes, learning registers of the inference build, unmapped space
    $display("INFO %0t %s", $time, "holes");
    reg_read(12'h070, value, AXI_RESP_DECERR);
    reg_read(12'hFF8, value, AXI_RESP_DECERR);
    if (!LEARNING) begin
      reg_read(REG_LEARN_EPOCH, value, AXI_RESP_DECERR);
      reg_write(REG_LEARN_REWARD, 64'h5, 8'hFF, AXI_RESP_DECERR);
    end
    reg_write(12'h078, 64'h5, 8'hFF, AXI_RESP_DECERR);
    begin
      burst_t burst;
      burst.id = 4'd3;
      burst.len = 0;
      burst.size = 3;
      burst.burst = AXI_BURST_INCR;
      burst.data = {64'h1};
      burst.strb = {8'hFF};
      burst.addr = 32'h0000_1000;
      queue_read(burst);
      queue_write(burst);
      burst.addr = 32'h2000_0000;
      queue_read(burst);
      burst.addr = 32'h1020_0000;
      queue_read(burst);
      queue_write(burst);
      burst.addr = 32'h1200_0008;
      queue_read(burst);
      check_replies("unmapped");
    end

    // Bursts with every type and size, reads and writes together
    // Reads go to row 0 and writes to row 1, so no beat depends on the order of the channels.
    $display("INFO %0t %s", $time, "bursts with every type and size");
    for (int i = 0; i < 120; i++) begin
      burst_t burst;
      burst = random_burst($urandom % 2, 1'b0);
      burst.addr[27:24] = (burst.data.size() > 0) ? 4'd1 : 4'd0;
      if (burst.data.size() > 0) queue_write(burst);
      else queue_read(burst);
      if (i % 10 == 9) check_replies("random bursts");
    end
    check_replies("random bursts");

    // Eight in flight: slow tiles, a long burst and many single reads of different IDs
    $display("INFO %0t %s", $time, "eight in flight");
    latency_max   = 400;
    max_in_flight = 0;
    for (int i = 0; i < 20; i++) begin
      burst_t burst;
      burst = random_burst(1'b0, 1'b1);
      burst.id = AXI_ID_W'(i);
      burst.burst = AXI_BURST_INCR;
      burst.size = 3;
      burst.len = (i == 0) ? 8'd31 : 8'd0;
      burst.addr = 32'h1000_0000 + {4'(0), 4'(i % 2), 20'd0} + 32'(i * 8);
      queue_read(burst);
    end
    check_replies("eight in flight");
    if (max_in_flight != MGMT_TAGS)
      fail($sformatf("%0d management requests in flight at most, expected 8", max_in_flight));
    latency_max = 30;

    // Write then read back through narrow and wrapping bursts
    $display("INFO %0t %s", $time, "write then read back");
    for (int i = 0; i < 40; i++) begin
      burst_t burst;
      burst = random_burst(1'b1, 1'b1);
      queue_write(burst);
      check_replies("write");
      burst.data.delete();
      burst.strb.delete();
      burst.id = ~burst.id;
      queue_read(burst);
      check_replies("read back");
    end

    // A write burst whose failing beats come first still answers with the worst response.
    begin
      burst_t burst;
      burst.id = 4'd9;
      burst.addr = 32'h1110_0000 + {WIN_ROUTER - 17'd2, 3'd0};
      burst.len = 3;
      burst.size = 3;
      burst.burst = AXI_BURST_INCR;
      burst.data = {64'h1, 64'h2, 64'h3, 64'h4};
      burst.strb = {8'hFF, 8'hFF, 8'hFF, 8'hFF};
      queue_write(burst);
      if (b_expected[0].resp != AXI_RESP_SLVERR) fail("directed burst is not mixed");
      check_replies("burst with failing beats first");
    end

    // Run with input gating on, spikes both ways, a stop mid-run refused and accepted
    $display("INFO %0t %s", $time, "run with input gating on");
    reg_write(REG_INPUT_GATING, 64'h1, 8'hFF, AXI_RESP_OKAY);
    plan_input_steps(6);
    reg_write(REG_RUN, 64'd6, 8'hFF, AXI_RESP_OKAY);
    reg_write(REG_RUN, 64'd2, 8'hFF, AXI_RESP_SLVERR);
    reg_expect(REG_STATUS, 64'h81, 64'h81, "running with gating");
    wait_run_end("gated run");
    reg_expect(REG_STEP, '1, 64'd6, "step after the gated run");
    reg_expect(REG_STEPS_LEFT, '1, 64'd0, "steps left after the run");
    reg_expect(REG_RUN, '1, 64'd6, "run reads the last N");
    wait_cycles(200);
    if (in_stream.size() != 0)
      fail($sformatf("%0d input beats left after the run", in_stream.size()));
    if (expected_in.size() != 0) fail("input spikes missing");
    if (expected_out.size() != 0) fail($sformatf("%0d output steps missing", expected_out.size()));
    if (eos_words != 6) fail($sformatf("%0d end-of-step words, expected 6", eos_words));
    reg_expect(REG_IRQ_STATUS, 64'h1, 64'h1, "run done interrupt");
    if (!irq) fail("irq low with run done enabled");
    reg_write(REG_IRQ_STATUS, 64'h1, 8'hFF, AXI_RESP_OKAY);
    reg_expect(REG_IRQ_STATUS, 64'h1, 64'h0, "run done cleared");
    wait_cycles(3);
    if (irq) fail("irq high after the clear");

    // Run with input gating off: the stream is never read
    $display("INFO %0t %s", $time, "run with input gating off");
    reg_write(REG_INPUT_GATING, 64'h0, 8'hFF, AXI_RESP_OKAY);
    // One spike beat waits on the stream through the ungated runs, and a gated run takes it later.
    push_spike_beat();
    gating_off_run = 1'b1;
    eos_words = 0;
    reg_write(REG_RUN, 64'd4, 8'h0F, AXI_RESP_OKAY);
    wait_run_end("ungated run");
    wait_cycles(200);
    gating_off_run = 1'b0;
    if (eos_words != 4)
      fail($sformatf("%0d end-of-step words in the ungated run, expected 4", eos_words));
    reg_expect(REG_STEP, '1, 64'd10, "step after the ungated run");

    // Stop: a long run ended early
    $display("INFO %0t %s", $time, "stop");
    reg_write(REG_INPUT_GATING, 64'h0, 8'hFF, AXI_RESP_OKAY);
    reg_write(REG_RUN, 64'd100000, 8'hFF, AXI_RESP_OKAY);
    wait_cycles(300);
    reg_write(REG_STOP, 64'h1, 8'h01, AXI_RESP_OKAY);
    wait_run_end("stopped run");
    reg_read(REG_STEP, value, AXI_RESP_OKAY);
    if (value <= 10 || value >= 100010) fail($sformatf("step %0d after the stop", value));
    reg_expect(REG_STATUS, 64'h3, 64'h0, "no stop pending after the run");
    wait_cycles(200);
    if (expected_out.size() != 0) fail("output steps missing after the stop");

    // Watchdog: a gated step whose marker comes late
    $display("INFO %0t %s", $time, "watchdog");
    reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
    reg_write(REG_WATCHDOG, 64'd300, 8'hFF, AXI_RESP_OKAY);
    reg_write(REG_INPUT_GATING, 64'h1, 8'hFF, AXI_RESP_OKAY);
    reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_OKAY);
    wait_cycles(1500);
    reg_expect(REG_STATUS, 64'h8, 64'h8, "timeout in the stalled step");
    reg_expect(REG_IRQ_STATUS, 64'h4, 64'h4, "timeout interrupt");
    plan_input_steps(1);
    wait_run_end("watchdog run");
    wait_cycles(100);
    if (in_stream.size() != 0 || expected_in.size() != 0)
      fail("input beats left after the watchdog run");
    reg_write(REG_WATCHDOG, 64'd0, 8'hFF, AXI_RESP_OKAY);

    // Error count from the routers
    $display("INFO %0t %s", $time, "error count from the routers");
    begin
      int unsigned total;
      total = 0;
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      for (int i = 0; i < 200; i++) begin
        int unsigned drops;
        drops = ($urandom % 5 == 0) ? $urandom % 6 : 0;
        @(posedge clk_mesh);
        mesh_host_errors <= ERROR_INC_W'(drops);
        total += drops;
      end
      @(posedge clk_mesh);
      mesh_host_errors <= '0;
      wait_cycles(100);
      reg_expect(REG_ERROR_COUNT, '1, 64'(total), "error count");
      reg_expect(REG_IRQ_STATUS, 64'h2, 64'h2, "error interrupt");
    end

    // Learning registers: clamping, strobes, the path to the root before and during a run
    if (LEARNING) begin
      $display("INFO %0t %s", $time, "learning registers");
      reg_expect(REG_LEARN_EPOCH, '1, 64'd0, "epoch length after reset");
      reg_expect(REG_LEARN_REWARD, '1, 64'd0, "reward after reset");
      learn_write(REG_LEARN_EPOCH, 64'hFFFF_FFFF_FFFF_FF05, 8'hFF);
      learn_write(REG_LEARN_REWARD, 64'hFFFF_FFFF_FFFF_FF80, 8'hFF);
      wait_root_learn("epoch 5, reward -128");
      learn_write(REG_LEARN_EPOCH, 64'h9, 8'h01);
      learn_write(REG_LEARN_EPOCH, 64'h3, 8'hFE);
      wait_root_learn("epoch 9 stored as 8, write without byte 0 ignored");
      learn_write(REG_LEARN_EPOCH, 64'h13, 8'h01);
      learn_write(REG_LEARN_REWARD, 64'h7F, 8'h01);
      wait_root_learn("epoch from bits 3:0, reward 127");
      learn_write(REG_LEARN_EPOCH, 64'hF, 8'h01);
      learn_write(REG_LEARN_EPOCH, 64'h0, 8'h01);
      wait_root_learn("epoch 15 stored as 8, then learning off");

      // Back-to-back writes and a run at once: the run command finds the new values
      learn_write(REG_LEARN_EPOCH, 64'h2, 8'h01);
      learn_write(REG_LEARN_REWARD, 64'hC3, 8'h01);
      reg_write(REG_INPUT_GATING, 64'h0, 8'hFF, AXI_RESP_OKAY);
      gating_off_run = 1'b1;
      reg_write(REG_RUN, 64'd3, 8'hFF, AXI_RESP_OKAY);
      wait_cycles(20);
      learn_write(REG_LEARN_EPOCH, 64'h7, 8'h01);
      wait_root_learn("epoch written in mid-run");
      wait_run_end("run with learning values");
      wait_cycles(200);
      gating_off_run = 1'b0;
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      learn_write(REG_LEARN_REWARD, 64'h11, 8'h01);
      wait_root_learn("reward before the host reset");
    end

    // Host reset with reads outstanding, then a read in the first cycle after the reset
    $display("INFO %0t %s", $time, "host reset with reads outstanding");
    begin
      burst_t burst;
      chw_mgmt_rsp_t old_rsp;
      latency_min = 100000;
      for (int i = 0; i < 6; i++) begin
        burst = random_burst(1'b0, 1'b1);
        burst.len = 0;
        burst.burst = AXI_BURST_INCR;
        burst.size = 3;
        queue_read(burst);
      end
      wait_cycles(200);
      if (in_flight == 0) fail("no reads outstanding before the host reset");
      // The old responses come back after the reset with their old generation.
      foreach (pending[i]) begin
        old_rsp = '0;
        old_rsp.generation = pending[i].req.generation;
        old_rsp.tag = pending[i].req.tag;
        old_rsp.src_x = pending[i].dest.x;
        old_rsp.src_y = pending[i].dest.y;
        old_rsp.data = 64'hDEAD_BEEF_0BAD_F00D;
        stale_responses.push_back(old_rsp);
      end
      // One old response carries the tag and tile that the first read after the reset will get,
      // so only its generation tells it apart.
      old_rsp = '0;
      old_rsp.generation = pending[0].req.generation;
      old_rsp.tag = '0;
      old_rsp.src_x = 4'd1;
      old_rsp.src_y = 4'd0;
      old_rsp.data = 64'h0BAD_0BAD_0BAD_0BAD;
      stale_responses.push_back(old_rsp);
      stale_hold = 1'b1;
      pending.delete();
      in_flight = 0;
      tags_in_array = '0;
      @(negedge clk_host);
      rst_host_n = 1'b0;
      ni_host_draining = 1'b1;
      ar_queue.delete();
      r_expected.delete();
      r_log.delete();
      arvalid = 1'b0;
      latency_min = 0;
      wait_cycles(4);
      @(negedge clk_host);
      rst_host_n = 1'b1;
      burst = random_burst(1'b0, 1'b1);
      burst.len = 0;
      burst.burst = AXI_BURST_INCR;
      burst.size = 3;
      burst.addr = 32'h1010_0040;
      queue_read(burst);
      // Drive the address in the first cycle after the reset, ahead of the queue driver.
      arid = burst.id;
      araddr = burst.addr;
      arlen = 0;
      arsize = 3;
      arburst = AXI_BURST_INCR;
      arvalid = 1'b1;
      void'(ar_queue.pop_front());
      // The read is held while old requests drain, and only then leaves.
      wait_cycles(10);
      stale_hold = 1'b0;
      wait_cycles(30);
      if (pending.size() != 0) fail("tile request left while old requests were draining");
      if (r_log.size() != 0) fail("read answered while old requests were draining");
      ni_host_draining = 1'b0;
      check_replies("read after the host reset");
      if (stale_responses.size() != 0) fail("old responses not all delivered");
      ni_host_draining = 1'b1;
      wait_cycles(2);
      reg_expect(REG_STATUS, 64'h40, 64'h40, "draining shown");
      ni_host_draining = 1'b0;
      wait_cycles(2);
      reg_expect(REG_STATUS, 64'h40, 64'h0, "draining over");
      reg_write(REG_IRQ_ENABLE, 64'hF, 8'hFF, AXI_RESP_OKAY);
      reg_expect(REG_ERROR_COUNT, '1, 64'd0, "error count cleared by the host reset");
    end

    // The array was stopped at the host reset, so the first release sends a word of count 0
    // for the last step of the previous run.
    $display("INFO %0t %s", $time, "the array was stopped at the host reset");
    begin
      logic [63:0] step_before;
      out_step_t previous;
      reg_read(REG_STEP, step_before, AXI_RESP_OKAY);
      previous.step = step_before;
      expected_out.push_front(previous);
      previous.count = 0;
      reg_write(REG_INPUT_GATING, 64'h0, 8'hFF, AXI_RESP_OKAY);
      eos_words = 0;
      reg_write(REG_RUN, 64'd2, 8'hFF, AXI_RESP_OKAY);
      wait_run_end("run after the host reset");
      wait_cycles(200);
      if (eos_words != 3)
        fail($sformatf("%0d end-of-step words after the host reset, expected 3", eos_words));
    end

    // Mesh reset with tile reads outstanding and a run active
    $display("INFO %0t %s", $time, "mesh reset with tile reads");
    begin
      burst_t burst;
      latency_min = 100000;
      out_check_enable = 1'b0;
      reg_write(REG_IRQ_STATUS, 64'hF, 8'hFF, AXI_RESP_OKAY);
      reg_write(REG_RUN, 64'd100000, 8'hFF, AXI_RESP_OKAY);
      for (int i = 0; i < 4; i++) begin
        burst = random_burst(1'b0, 1'b1);
        burst.len = 1;
        burst.burst = AXI_BURST_INCR;
        burst.size = 3;
        burst.addr = 32'h1000_0100 + 32'(i * 16);
        queue_read(burst);
      end
      wait_cycles(300);
      foreach (r_expected[i]) begin
        r_expected[i].resp = AXI_RESP_SLVERR;
        r_expected[i].data = '0;
      end
      @(negedge clk_mesh);
      ext_mesh_rst_n = 1'b0;
      wait_cycles(10);
      check_replies("tile reads cut off by the mesh reset");
      reg_expect(REG_STATUS, 64'h15, 64'h14, "aborted, mesh in reset");
      burst = random_burst(1'b0, 1'b1);
      burst.len = 0;
      burst.burst = AXI_BURST_INCR;
      burst.size = 3;
      queue_read(burst);
      r_expected[0].resp = AXI_RESP_SLVERR;
      r_expected[0].data = '0;
      check_replies("tile read during the mesh reset");
      reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_SLVERR);
      @(negedge clk_mesh);
      ext_mesh_rst_n = 1'b1;
      latency_min = 0;
      burst = random_burst(1'b0, 1'b1);
      burst.len = 0;
      burst.burst = AXI_BURST_INCR;
      burst.size = 3;
      queue_read(burst);
      check_replies("tile read in the first cycle after the mesh reset");
      wait_cycles(20);
      expected_out.delete();
      out_check_enable = 1'b1;
      reg_expect(REG_STATUS, 64'h15, 64'h04, "aborted, mesh back");
      reg_expect(REG_STEP, '1, 64'd0, "step after the mesh reset");
      reg_expect(REG_IRQ_STATUS, 64'h8, 64'h8, "abort interrupt");
      burst = random_burst(1'b0, 1'b1);
      queue_read(burst);
      check_replies("tile read after the mesh reset");
    end

    // Array reset
    $display("INFO %0t %s", $time, "array reset");
    begin
      // The slowest domain enters the reset late, so the run write meets the mesh held in it.
      array_enter_cycles = 100;
      reg_write(REG_ARRAY_RESET, 64'h1, 8'h01, AXI_RESP_OKAY);
      reg_expect(REG_ARRAY_RESET, 64'h1, 64'h1, "array reset in progress");
      reg_write(REG_RUN, 64'd1, 8'hFF, AXI_RESP_SLVERR);
      array_enter_cycles = 2;
      wait_cycles(800);
      reg_expect(REG_ARRAY_RESET, 64'h1, 64'h0, "array reset over");
      reg_expect(REG_ERROR_COUNT, '1, 64'd0, "error count after the array reset");
    end

    wait_cycles(50);
    if (LEARNING) begin
      learn_write(REG_LEARN_EPOCH, 64'h4, 8'h01);
      learn_write(REG_LEARN_REWARD, 64'hF0, 8'h01);
      wait_root_learn("values after the array reset");
      if (learn_commands < 10) fail($sformatf("only %0d learning commands reached the root", learn_commands));
    end
    if (runs_checked == 0) fail("no run command had its learning values checked");
    $display("learning commands %0d, runs checked %0d", learn_commands, runs_checked);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors", test_name, errors);
    end
  end

  // Array reset model: every domain enters reset, then leaves it
  int unsigned array_enter_cycles = 2;

  always @(posedge clk_host) begin
    if (rst_host_n && host_array_reset && array_mesh_rst_n) begin
      repeat (3) @(posedge clk_mesh);
      array_mesh_rst_n <= 1'b0;
      array_host_all_running <= 1'b0;
      repeat (array_enter_cycles) @(posedge clk_mesh);
      array_host_all_in_reset <= 1'b1;
      wait (!host_array_reset);
      repeat (3) @(posedge clk_mesh);
      array_mesh_rst_n <= 1'b1;
      array_host_all_in_reset <= 1'b0;
      // The slowest core clock leaves reset long after the mesh.
      repeat (150) @(posedge clk_mesh);
      array_host_all_running <= 1'b1;
    end
  end

endmodule
