`timescale 1ns / 1ps

// Network interface testbench: a core-role and a host-role interface joined link to link.
// The host's interface stands in for the router on one side and the core's on the other, so
// every flit crosses two mesh-side credit loops and two clock crossings. Steps are driven here
// the way the barrier node would drive them.

module tb_ni;
  import chw_pkg::*;

  localparam logic [COORD_W-1:0] TILE_X = 4'd2;
  localparam logic [COORD_W-1:0] TILE_Y = 4'd1;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ID_W = AXON_W + PAYLOAD_W;

  // Knobs
  int unsigned seed;
  real mesh_period;
  real core_period;
  real host_period;
  string test_name;
  string mode;
  string ratio_name;

  // Clocks and resets
  logic clk_mesh = 1'b0;
  logic clk_core = 1'b0;
  logic clk_host = 1'b0;
  logic rst_mesh_n = 1'b0;
  logic rst_core_n = 1'b0;
  logic rst_host_n = 1'b0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ni";
    if (!$value$plusargs("mode=%s", mode)) mode = "regression";
    if (!$value$plusargs("mesh_period=%f", mesh_period)) mesh_period = 1.666;
    if (!$value$plusargs("core_period=%f", core_period)) core_period = 2.5;
    if (!$value$plusargs("ratio=%s", ratio_name)) ratio_name = "1_1";
    if (!$value$plusargs("host_period=%f", host_period)) host_period = 2.51;
    void'($urandom(seed));
  end

  initial begin
    #0.1;
    forever #(mesh_period / 2.0) clk_mesh = ~clk_mesh;
  end
  initial begin
    #0.37;
    forever #(core_period / 2.0) clk_core = ~clk_core;
  end
  initial begin
    #0.71;
    forever #(host_period / 2.0) clk_host = ~clk_host;
  end

  // Link between the two interfaces
  logic                   core_link_valid;
  logic      [  VC_W-1:0] core_link_vc;
  chw_flit_t              core_link_flit;
  logic      [   VCS-1:0] core_link_credit;
  logic                   host_link_valid;
  logic      [  VC_W-1:0] host_link_vc;
  chw_flit_t              host_link_flit;
  logic      [   VCS-1:0] host_link_credit;

  // Node controls driven by the testbench
  logic                   core_parity = 1'b0;
  logic                   host_parity = 1'b0;
  logic                   node_clear = 1'b0;
  logic                   core_enable = 1'b0;
  logic                   host_enable = 1'b1;
  logic      [STEP_W-1:0] step = '0;
  logic                   node_running = 1'b1;

  logic [COUNT_W-1:0] core_expected, core_drained, core_received, core_delivered;
  logic [COUNT_W-1:0] host_expected, host_drained, host_received, host_delivered;
  logic core_part_in_reset, host_part_in_reset;
  logic core_drain_pending, host_drain_pending;
  logic core_pending_enable, host_pending_enable;

  // Router table behind the core interface
  logic table_write_en;
  logic [MCAST_ROW_ADDR_W-1:0] table_write_row;
  chw_mcast_row_t table_write_data;
  logic table_read_en;
  logic [MCAST_ROW_ADDR_W-1:0] table_read_row;
  chw_mcast_row_t table_read_data;
  chw_mcast_row_t table_rows[MCAST_ROWS];
  logic [4:0][COUNT_W-1:0] router_count;

  // The router lends its table read port only when no flit is held back, so reads wait at random.
  logic table_read_ready;
  logic table_read_valid = 1'b0;

  always @(posedge clk_mesh) begin
    table_read_ready <= ($urandom_range(99) < 60);
    table_read_valid <= table_read_en && table_read_ready;
    if (table_write_en) table_rows[table_write_row] <= table_write_data;
    if (table_read_en && table_read_ready) table_read_data <= table_rows[table_read_row];
  end

  // Core side ports
  logic ni_core_spike_valid, core_ni_spike_ready;
  chw_spike_t ni_core_spike;
  logic core_ni_spike_valid = 1'b0, ni_core_spike_ready;
  chw_out_spike_t core_ni_spike;
  logic ni_core_req_valid, core_ni_req_ready;
  chw_mgmt_req_t ni_core_req;
  logic core_ni_rsp_valid = 1'b0, ni_core_rsp_ready;
  chw_mgmt_rsp_t core_ni_rsp;
  logic core_mesh_in_reset;

  // Host side ports
  logic ni_host_spike_valid, host_ni_spike_ready;
  chw_spike_t ni_host_spike;
  logic host_ni_spike_valid = 1'b0, ni_host_spike_ready;
  chw_out_spike_t host_ni_spike;
  logic host_ni_req_valid = 1'b0, ni_host_req_ready;
  chw_dest_t host_ni_req_dest;
  chw_mgmt_req_t host_ni_req;
  logic ni_host_rsp_valid, host_ni_rsp_ready;
  chw_mgmt_rsp_t ni_host_rsp;
  logic host_mesh_in_reset;

  chw_ni #(
      .HOST_ROLE(1'b0),
      .ROUTER_SPIKE_DEPTH(4),
      .ROUTER_MGMT_DEPTH(2)
  ) u_core_ni (
      .clk_mesh             (clk_mesh),
      .rst_mesh_n           (rst_mesh_n),
      .tile_x               (TILE_X),
      .tile_y               (TILE_Y),
      .router_ni_valid      (host_link_valid),
      .router_ni_vc         (host_link_vc),
      .router_ni_flit       (host_link_flit),
      .ni_router_credit     (core_link_credit),
      .ni_router_valid      (core_link_valid),
      .ni_router_vc         (core_link_vc),
      .ni_router_flit       (core_link_flit),
      .router_ni_credit     (host_link_credit),
      .node_ni_parity       (core_parity),
      .node_ni_clear        (node_clear),
      .node_ni_enable       (core_enable),
      .node_ni_step         (step),
      .node_ni_running      (node_running),
      .ni_node_expected     (core_expected),
      .ni_node_drained      (core_drained),
      .ni_node_received     (core_received),
      .ni_node_delivered    (core_delivered),
      .ni_node_drain_pending(core_drain_pending),
      .ni_node_part_in_reset(core_part_in_reset),
      .ni_node_enable       (core_pending_enable),
      .table_write_en       (table_write_en),
      .table_write_row      (table_write_row),
      .table_write_data     (table_write_data),
      .table_read_en        (table_read_en),
      .table_read_row       (table_read_row),
      .table_read_ready     (table_read_ready),
      .table_read_valid     (table_read_valid),
      .table_read_data      (table_read_data),
      .router_mgmt_count    (router_count),
      .clk_core             (clk_core),
      .rst_core_n           (rst_core_n),
      .ni_core_spike_valid  (ni_core_spike_valid),
      .ni_core_spike        (ni_core_spike),
      .core_ni_spike_ready  (core_ni_spike_ready),
      .core_ni_spike_valid  (core_ni_spike_valid),
      .core_ni_spike        (core_ni_spike),
      .ni_core_spike_ready  (ni_core_spike_ready),
      .ni_core_req_valid    (ni_core_req_valid),
      .ni_core_req          (ni_core_req),
      .core_ni_req_ready    (core_ni_req_ready),
      .core_ni_rsp_valid    (core_ni_rsp_valid),
      .core_ni_rsp          (core_ni_rsp),
      .ni_core_rsp_ready    (ni_core_rsp_ready),
      .host_ni_req_valid    (1'b0),
      .host_ni_req_dest     ('0),
      .host_ni_req          ('0),
      .ni_host_req_ready    (),
      .ni_host_rsp_valid    (),
      .ni_host_rsp          (),
      .host_ni_rsp_ready    (1'b0),
      .ni_core_mesh_in_reset(core_mesh_in_reset),
      .ni_host_draining     ()
  );

  chw_ni #(
      .HOST_ROLE(1'b1),
      .ROUTER_SPIKE_DEPTH(4),
      .ROUTER_MGMT_DEPTH(2)
  ) u_host_ni (
      .clk_mesh             (clk_mesh),
      .rst_mesh_n           (rst_mesh_n),
      .tile_x               ('0),
      .tile_y               ('0),
      .router_ni_valid      (core_link_valid),
      .router_ni_vc         (core_link_vc),
      .router_ni_flit       (core_link_flit),
      .ni_router_credit     (host_link_credit),
      .ni_router_valid      (host_link_valid),
      .ni_router_vc         (host_link_vc),
      .ni_router_flit       (host_link_flit),
      .router_ni_credit     (core_link_credit),
      .node_ni_parity       (host_parity),
      .node_ni_clear        (node_clear),
      .node_ni_enable       (host_enable),
      .node_ni_step         (step),
      .node_ni_running      (1'b1),
      .ni_node_expected     (host_expected),
      .ni_node_drained      (host_drained),
      .ni_node_received     (host_received),
      .ni_node_delivered    (host_delivered),
      .ni_node_drain_pending(host_drain_pending),
      .ni_node_part_in_reset(host_part_in_reset),
      .ni_node_enable       (host_pending_enable),
      .table_write_en       (),
      .table_write_row      (),
      .table_write_data     (),
      .table_read_en        (),
      .table_read_row       (),
      .table_read_ready     (1'b0),
      .table_read_valid     (1'b0),
      .table_read_data      ('0),
      .router_mgmt_count    ('0),
      .clk_core             (clk_host),
      .rst_core_n           (rst_host_n),
      .ni_core_spike_valid  (ni_host_spike_valid),
      .ni_core_spike        (ni_host_spike),
      .core_ni_spike_ready  (host_ni_spike_ready),
      .core_ni_spike_valid  (host_ni_spike_valid),
      .core_ni_spike        (host_ni_spike),
      .ni_core_spike_ready  (ni_host_spike_ready),
      .ni_core_req_valid    (),
      .ni_core_req          (),
      .core_ni_req_ready    (1'b0),
      .core_ni_rsp_valid    (1'b0),
      .core_ni_rsp          ('0),
      .ni_core_rsp_ready    (),
      .host_ni_req_valid    (host_ni_req_valid),
      .host_ni_req_dest     (host_ni_req_dest),
      .host_ni_req          (host_ni_req),
      .ni_host_req_ready    (ni_host_req_ready),
      .ni_host_rsp_valid    (ni_host_rsp_valid),
      .ni_host_rsp          (ni_host_rsp),
      .host_ni_rsp_ready    (host_ni_rsp_ready),
      .ni_core_mesh_in_reset(host_mesh_in_reset),
      .ni_host_draining     ()
  );

  // Failure reporting
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Scoreboard state
  // Spike ids are unique: host spikes count up from 0 and core spikes from 2^20.
  int unsigned host_next_id = 0;
  int unsigned core_next_id = 1 << 20;
  int unsigned host_sent_ids[$];
  int unsigned core_sent_ids[$];
  int unsigned dcount_of[int unsigned];
  logic parity_of[int unsigned];
  int unsigned core_seen_index = 0;
  int unsigned host_seen_index = 0;
  bit losses_allowed = 1'b0;
  bit forbidden_id[int unsigned];

  // Per-step figures seen outside the design
  int unsigned link_to_core_spikes[2];
  int unsigned link_to_host_spikes[2];
  int unsigned link_to_core_expected;
  int unsigned link_to_host_expected;
  int unsigned link_from_core_drained;
  int unsigned link_from_host_drained;
  int unsigned core_got;
  int unsigned host_got;

  // Traffic knobs
  int unsigned host_spikes_left = 0;
  int unsigned core_spikes_left = 0;
  logic host_spike_parity = 1'b0;
  logic core_spike_parity = 1'b0;
  int unsigned core_ready_percent = 70;
  int unsigned host_ready_percent = 70;
  int unsigned source_percent = 60;

  function automatic chw_spike_t spike_of(int unsigned id, logic parity);
    chw_spike_t spike;
    spike.parity = parity;
    {spike.axon, spike.payload} = ID_W'(id);
    return spike;
  endfunction

  function automatic int unsigned id_of(chw_spike_t spike);
    return int'({spike.axon, spike.payload});
  endfunction

  // A received id must come later in the sent order than the previous one; ids passed over
  // were lost, which only a reset may cause.
  function automatic void match_in_order(ref int unsigned sent[$], ref int unsigned index,
                                         input int unsigned id, input string where);
    int unsigned start = index;
    while (index < sent.size() && sent[index] != id) index++;
    if (index == sent.size()) begin
      fail($sformatf("%s: spike %0d was never sent, duplicated or out of order", where, id));
      index = start;
      return;
    end
    if (index != start && !losses_allowed) begin
      fail($sformatf("%s: %0d spikes lost before spike %0d with no reset", where, index - start, id
           ));
    end
    index++;
  endfunction

  // Host spike source
  // Each source offers in the first cycle after its own reset ends.
  bit host_first = 1'b1;
  bit core_first = 1'b1;

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      host_ni_spike_valid <= 1'b0;
      host_first = 1'b1;
    end else begin
      if (host_ni_spike_valid && ni_host_spike_ready) host_ni_spike_valid <= 1'b0;
      if ((!host_ni_spike_valid || ni_host_spike_ready) && host_spikes_left != 0 &&
          (host_first || $urandom_range(
              99
          ) < source_percent)) begin
        int unsigned id;
        chw_out_spike_t out;
        host_first = 1'b0;
        id = host_next_id++;
        out.dcount = DCOUNT_W'($urandom_range(9, 1));
        out.route = '{mcast: 1'b1, id: GROUP_W'($urandom)};
        out.spike = spike_of(id, host_spike_parity);
        dcount_of[id] = out.dcount;
        parity_of[id] = host_spike_parity;
        host_sent_ids.push_back(id);
        host_ni_spike <= out;
        host_ni_spike_valid <= 1'b1;
        host_spikes_left--;
      end
    end
  end

  // Core spike source
  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_ni_spike_valid <= 1'b0;
      core_first = 1'b1;
    end else begin
      if (core_ni_spike_valid && ni_core_spike_ready) core_ni_spike_valid <= 1'b0;
      if ((!core_ni_spike_valid || ni_core_spike_ready) && core_spikes_left != 0 &&
          (core_first || $urandom_range(
              99
          ) < source_percent)) begin
        int unsigned id;
        chw_out_spike_t out;
        core_first = 1'b0;
        id = core_next_id++;
        out.dcount = DCOUNT_W'($urandom_range(300, 1));
        out.route = unicast_route(4'($urandom_range(3)), 4'($urandom_range(3)), 1'b0);
        out.spike = spike_of(id, core_spike_parity);
        dcount_of[id] = out.dcount;
        parity_of[id] = core_spike_parity;
        core_sent_ids.push_back(id);
        core_ni_spike <= out;
        core_ni_spike_valid <= 1'b1;
        core_spikes_left--;
      end
    end
  end

  // Spike sinks
  // Random draws for the ready signals, one per clock
  int unsigned core_draw_spike = 0;
  int unsigned core_draw_req = 0;
  int unsigned host_draw_spike = 0;
  int unsigned host_draw_rsp = 0;

  always @(posedge clk_core) begin
    core_draw_spike <= $urandom_range(99);
    core_draw_req   <= $urandom_range(99);
  end

  always @(posedge clk_host) begin
    host_draw_spike <= $urandom_range(99);
    host_draw_rsp   <= $urandom_range(99);
  end

  assign core_ni_spike_ready = rst_core_n && (core_draw_spike < core_ready_percent);
  assign host_ni_spike_ready = rst_host_n && (host_draw_spike < host_ready_percent);

  always @(posedge clk_core) begin
    if (rst_core_n && ni_core_spike_valid && core_ni_spike_ready) begin
      int unsigned id;
      id = id_of(ni_core_spike);
      if (ni_core_spike.parity != core_parity) begin
        fail($sformatf(
             "core got spike %0d of parity %0b in a step of parity %0b",
             id,
             ni_core_spike.parity,
             core_parity
             ));
      end
      if (forbidden_id.exists(id)) fail($sformatf("core got spike %0d lost in a reset", id));
      match_in_order(host_sent_ids, core_seen_index, id, "core");
      core_got++;
    end
  end

  // Deliveries count again from zero once a crossing reopens after a reset of either side.
  always @(posedge clk_core) if (core_mesh_in_reset) core_got = 0;
  always @(posedge clk_host) if (host_mesh_in_reset) host_got = 0;

  always @(posedge clk_host) begin
    if (rst_host_n && ni_host_spike_valid && host_ni_spike_ready) begin
      int unsigned id;
      id = id_of(ni_host_spike);
      if (ni_host_spike.parity != host_parity) begin
        fail($sformatf("host got spike %0d of the other parity", id));
      end
      if (forbidden_id.exists(id)) fail($sformatf("host got spike %0d lost in a reset", id));
      match_in_order(core_sent_ids, host_seen_index, id, "host");
      host_got++;
    end
  end

  // Link monitors
  // Requests toward the tile and responses toward the host, counted since the last mesh reset
  int unsigned requests_on_link = 0;
  int unsigned responses_on_link = 0;
  int unsigned requests_owed = 0;
  bit hold_new_requests = 1'b0;

  always @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      requests_on_link  = 0;
      responses_on_link = 0;
    end else begin
      if (host_link_valid && host_link_vc == VC_W'(VC_REQ)) begin
        if (hold_new_requests && responses_on_link < requests_owed) begin
          fail($sformatf(
               "request sent after a host reset with %0d old responses still owed",
               requests_owed - responses_on_link
               ));
        end
        requests_on_link++;
      end
      if (core_link_valid && core_link_vc == VC_W'(VC_RSP)) responses_on_link++;
    end
  end

  always @(posedge clk_mesh) begin
    if (rst_mesh_n && host_link_valid) begin
      if (host_link_vc == VC_W'(VC_SPIKE)) begin
        chw_spike_t spike;
        spike = chw_spike_t'(host_link_flit.body[$bits(chw_spike_t)-1:0]);
        link_to_core_spikes[spike.parity]++;
        link_from_host_drained++;
        link_to_core_expected += dcount_of[id_of(spike)];
      end else if (host_link_vc == VC_W'(VC_REQ)) begin
        if (host_link_flit.route != unicast_route(TILE_X, TILE_Y, 1'b0)) begin
          fail("request flit does not route to its tile");
        end
      end else begin
        fail("host interface sent a flit on VC 2");
      end
    end
    if (rst_mesh_n && core_link_valid) begin
      if (core_link_vc == VC_W'(VC_SPIKE)) begin
        chw_spike_t spike;
        spike = chw_spike_t'(core_link_flit.body[$bits(chw_spike_t)-1:0]);
        link_to_host_spikes[spike.parity]++;
        link_from_core_drained++;
        link_to_host_expected += dcount_of[id_of(spike)];
      end else if (core_link_vc == VC_W'(VC_RSP)) begin
        chw_mgmt_rsp_t rsp;
        rsp = chw_mgmt_rsp_t'(core_link_flit.body[$bits(chw_mgmt_rsp_t)-1:0]);
        if (core_link_flit.route != unicast_route('0, '0, 1'b1)) begin
          fail("response flit does not route to the host port");
        end
        if (rsp.src_x != TILE_X || rsp.src_y != TILE_Y)
          fail("response carries the wrong source tile");
      end else begin
        fail("core interface sent a flit on VC 1");
      end
    end
  end

  // Management engine model of the core
  // Reads answer a value computed from the address, writes answer zero, in request order.
  localparam int unsigned CORE_QUEUE = 4;
  chw_mgmt_req_t core_queue[$];
  int unsigned core_answer_wait = 0;
  bit core_hold = 1'b0;
  bit core_req_block = 1'b0;
  int unsigned core_requests_taken = 0;

  function automatic logic [MGMT_DATA_W-1:0] core_word(logic [MGMT_ADDR_W-1:0] addr);
    return {15'h1234, addr, 15'h0abc, addr} ^ 64'h5a5a_0000_0000_a5a5;
  endfunction

  // The crossings reopen one by one after a reset, so the request crossing can offer a request while
  // another still holds the mesh-side flag up. We take none then, as the management engine does,
  // because the model drops what it holds while the flag is up.
  assign core_ni_req_ready = rst_core_n && (core_queue.size() < CORE_QUEUE) && (core_draw_req < 80) &&
      !core_req_block && !core_mesh_in_reset;

  always @(posedge clk_core or negedge rst_core_n) begin
    if (!rst_core_n) begin
      core_queue.delete();
      core_ni_rsp_valid <= 1'b0;
    end else begin
      if (core_ni_rsp_valid && ni_core_rsp_ready) core_ni_rsp_valid <= 1'b0;
      if (ni_core_req_valid && core_ni_req_ready) begin
        core_queue.push_back(ni_core_req);
        core_requests_taken++;
      end
      // A core drops the requests it holds when its mesh side goes into reset.
      if (core_mesh_in_reset) core_queue.delete();
      if (core_answer_wait != 0) core_answer_wait--;
      if ((!core_ni_rsp_valid || ni_core_rsp_ready) && core_queue.size() != 0 && !core_hold &&
          core_answer_wait == 0) begin
        chw_mgmt_req_t req;
        chw_mgmt_rsp_t rsp;
        req = core_queue.pop_front();
        rsp = '{
            generation: req.generation,
            tag: req.tag,
            status: MGMT_OK,
            src_y: '0,
            src_x: '0,
            data: (req.op == MGMT_READ) ? core_word(req.addr) : '0
        };
        core_ni_rsp <= rsp;
        core_ni_rsp_valid <= 1'b1;
        core_answer_wait = $urandom_range(12);
      end
    end
  end

  // Host management: requests with tags, responses checked against what each request expects
  typedef enum int {
    EXPECT_CORE,
    EXPECT_ERROR,
    EXPECT_CORE_OR_ERROR,
    EXPECT_AGENT
  } expect_e;

  typedef chw_mgmt_status_e mgmt_status_t;

  typedef struct {
    bit busy;
    logic [MGMT_ADDR_W-1:0] addr;
    chw_mgmt_op_e op;
    logic generation;
    expect_e expect_kind;
    logic [MGMT_DATA_W-1:0] data;
    mgmt_status_t status;
  } tag_entry_t;

  tag_entry_t tags[MGMT_TAGS];
  logic host_generation = 1'b0;
  int tag_sent_last = -1;
  chw_mgmt_req_t request_queue[$];
  expect_e request_expect[$];
  logic [MGMT_DATA_W-1:0] request_data[$];
  mgmt_status_t request_status[$];
  int unsigned responses_ok = 0;
  int unsigned responses_error = 0;
  int unsigned responses_total = 0;

  function automatic int free_tag();
    for (int t = 0; t < MGMT_TAGS; t++) if (!tags[t].busy) return t;
    return -1;
  endfunction

  function automatic int unsigned tags_busy();
    int unsigned busy = 0;
    for (int t = 0; t < MGMT_TAGS; t++) busy += tags[t].busy;
    return busy;
  endfunction

  // Queue a request; the sender gives it a tag when one is free.
  task automatic queue_request(chw_mgmt_op_e op, logic [MGMT_ADDR_W-1:0] addr,
                               logic [MGMT_STRB_W-1:0] strobe, logic [MGMT_DATA_W-1:0] data,
                               expect_e expect_kind, logic [MGMT_DATA_W-1:0] expect_data,
                               mgmt_status_t expect_status);
    chw_mgmt_req_t req;
    req = '{generation: 1'b0, tag: '0, op: op, addr: addr, strobe: strobe, data: data};
    request_queue.push_back(req);
    request_expect.push_back(expect_kind);
    request_data.push_back(expect_data);
    request_status.push_back(expect_status);
  endtask

  always @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      host_ni_req_valid <= 1'b0;
    end else begin
      if (host_ni_req_valid && ni_host_req_ready) host_ni_req_valid <= 1'b0;
      if ((!host_ni_req_valid || ni_host_req_ready) && request_queue.size() != 0 &&
          free_tag() >= 0) begin
        int tag;
        chw_mgmt_req_t req;
        tag = free_tag();
        req = request_queue.pop_front();
        req.tag = TAG_W'(tag);
        req.generation = host_generation;
        tags[tag] = '{
            busy: 1'b1,
            addr: req.addr,
            op: req.op,
            generation: host_generation,
            expect_kind: request_expect.pop_front(),
            data: request_data.pop_front(),
            status: request_status.pop_front()
        };
        if (tags[tag].expect_kind == EXPECT_CORE && req.op == MGMT_READ)
          tags[tag].data = core_word(req.addr);
        if (tags[tag].expect_kind == EXPECT_CORE && req.op == MGMT_WRITE) tags[tag].data = '0;
        tag_sent_last = tag;
        host_ni_req <= req;
        host_ni_req_dest <= '{spare: 1'b0, host: 1'b0, y: TILE_Y, x: TILE_X};
        host_ni_req_valid <= 1'b1;
      end
    end
  end

  assign host_ni_rsp_ready = rst_host_n && (host_draw_rsp < 75);

  always @(posedge clk_host) begin
    if (rst_host_n && ni_host_rsp_valid && host_ni_rsp_ready) begin
      int tag;
      tag = int'(ni_host_rsp.tag);
      responses_total++;
      if (!tags[tag].busy) begin
        fail($sformatf("response for tag %0d with no request outstanding", tag));
      end else if (ni_host_rsp.generation != tags[tag].generation) begin
        fail($sformatf(
             "response for tag %0d carries generation %0b, the request %0b",
             tag,
             ni_host_rsp.generation,
             tags[tag].generation
             ));
      end else begin
        bit core_ok;
        bit is_error;
        core_ok  = (ni_host_rsp.status == MGMT_OK) && (ni_host_rsp.data == tags[tag].data);
        is_error = (ni_host_rsp.status == MGMT_ERR_CORE);
        unique case (tags[tag].expect_kind)
          EXPECT_CORE:
          if (!core_ok)
            fail($sformatf(
                 "tag %0d addr %h: wrong core answer %0d %h",
                 tag,
                 tags[tag].addr,
                 ni_host_rsp.status,
                 ni_host_rsp.data
                 ));
          EXPECT_ERROR:
          if (!is_error)
            fail($sformatf(
                 "tag %0d addr %h: expected MGMT_ERR_CORE, got %0d",
                 tag,
                 tags[tag].addr,
                 ni_host_rsp.status
                 ));
          EXPECT_CORE_OR_ERROR:
          if (!core_ok && !is_error) fail($sformatf("tag %0d: wrong answer", tag));
          EXPECT_AGENT: begin
            // Case inequality, so an unknown answer is a mismatch too
            if (ni_host_rsp.status !== tags[tag].status || ni_host_rsp.data !== tags[tag].data) begin
              fail($sformatf(
                   "tag %0d addr %h: agent answered %0d %h, expected %0d %h",
                   tag,
                   tags[tag].addr,
                   ni_host_rsp.status,
                   ni_host_rsp.data,
                   tags[tag].status,
                   tags[tag].data
                   ));
            end
          end
          default: fail("bad expectation");
        endcase
        if (is_error) responses_error++;
        else responses_ok++;
      end
      tags[tag].busy = 1'b0;
    end
  end

  int unsigned host_drops = 0;
  always @(posedge clk_mesh) if (u_host_ni.g_host_role.rsp_drop) host_drops++;

  // Once the core resets, its outstanding requests may be answered with an error.
  always @(negedge rst_core_n) begin
    for (int t = 0; t < MGMT_TAGS; t++) begin
      if (tags[t].busy && tags[t].expect_kind == EXPECT_CORE)
        tags[t].expect_kind = EXPECT_CORE_OR_ERROR;
    end
  end

  // Router table reference
  chw_mcast_row_t table_model[MCAST_ROWS];
  bit table_known[MCAST_ROWS];

  task automatic table_write(int unsigned row, logic [MGMT_STRB_W-1:0] strobe, logic [63:0] data);
    logic [47:0] merged;
    merged = table_known[row] ? 48'(table_model[row]) : 48'(table_rows[row]);
    for (int b = 0; b < 6; b++) if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    table_model[row] = chw_mcast_row_t'(merged);
    table_known[row] = 1'b1;
    queue_request(MGMT_WRITE, WIN_MCAST + MGMT_ADDR_W'(row), strobe, data, EXPECT_AGENT, '0,
                  MGMT_OK);
  endtask

  // Helpers in the mesh clock
  task automatic mesh_cycles(int unsigned count);
    repeat (count) @(posedge clk_mesh);
  endtask

  // The crossings restart from the flush handshake of the power-on reset, slowest at 1:4
  task automatic wait_interfaces_up();
    int unsigned guard = 0;
    while ((core_part_in_reset || host_part_in_reset) && guard < 400) begin
      @(posedge clk_mesh);
      guard++;
    end
    if (guard >= 400) fail("the interfaces never left reset");
  endtask

  task automatic wait_requests_done();
    int unsigned guard = 0;
    while ((request_queue.size() != 0 || tags_busy() != 0) && guard < 50000) begin
      @(posedge clk_mesh);
      guard++;
    end
    if (guard >= 50000) fail("management requests never completed");
  endtask

  task automatic wait_traffic_done();
    int unsigned guard = 0;
    while ((host_spikes_left != 0 || core_spikes_left != 0) && guard < 100000) begin
      @(posedge clk_mesh);
      guard++;
    end
    if (guard >= 100000) fail("spike sources never finished");
    // Drain the crossings and buffers with every sink taking each cycle.
    core_ready_percent = 100;
    host_ready_percent = 100;
    mesh_cycles(300);
  endtask

  // End-of-step check and the release the barrier node would give
  task automatic end_step(string label);
    logic p = step[0];
    if (core_received != link_to_core_spikes[p]) begin
      fail($sformatf(
           "%s: core received %0d, link carried %0d", label, core_received, link_to_core_spikes[p]
           ));
    end
    if (core_delivered != (core_enable ? core_got : 0)) begin
      fail($sformatf("%s: core delivered %0d, core took %0d", label, core_delivered, core_got));
    end
    if (core_drained != link_from_core_drained || core_expected != link_to_host_expected) begin
      fail($sformatf(
           "%s: core drained %0d expected %0d, link carried %0d with count %0d",
           label,
           core_drained,
           core_expected,
           link_from_core_drained,
           link_to_host_expected
           ));
    end
    if (host_received != link_to_host_spikes[p] || host_delivered != host_got) begin
      fail($sformatf(
           "%s: host received %0d delivered %0d, link carried %0d, host took %0d",
           label,
           host_received,
           host_delivered,
           link_to_host_spikes[p],
           host_got
           ));
    end
    if (host_drained != link_from_host_drained || host_expected != link_to_core_expected) begin
      fail($sformatf(
           "%s: host drained %0d expected %0d, link carried %0d with count %0d",
           label,
           host_drained,
           host_expected,
           link_from_host_drained,
           link_to_core_expected
           ));
    end
    // Spikes to a disabled core were dropped on purpose, and a reset may lose any in flight.
    if (!core_enable || losses_allowed) core_seen_index = host_sent_ids.size();
    if (losses_allowed) host_seen_index = core_sent_ids.size();
    $display(
        "step %0d (%s): core received %0d delivered %0d drained %0d; host received %0d drained %0d",
        step, label, core_received, core_delivered, core_drained, host_received, host_drained);
    release_step();
  endtask

  task automatic release_step();
    // The node clears the counts in the release cycle and switches parity in the next.
    @(negedge clk_mesh);
    node_clear = 1'b1;
    @(negedge clk_mesh);
    node_clear = 1'b0;
    step = step + 1;
    core_parity = step[0];
    host_parity = step[0];
    core_enable = core_pending_enable && !core_part_in_reset;
    host_enable = host_pending_enable && !host_part_in_reset;
    link_to_core_spikes[!step[0]] = 0;
    link_to_host_spikes[!step[0]] = 0;
    link_to_core_expected = 0;
    link_to_host_expected = 0;
    link_from_core_drained = 0;
    link_from_host_drained = 0;
    core_got = 0;
    host_got = 0;
    losses_allowed = 1'b0;
    core_ready_percent = 70;
    host_ready_percent = 70;
  endtask

  // With no run active at the node, a written enable is in force at once
  always @(posedge clk_mesh) begin
    if (core_part_in_reset) core_enable <= 1'b0;
    else if (!node_running) core_enable <= core_pending_enable;
  end

  // The host takes part again from the first release after its reset
  always @(posedge clk_mesh) begin
    if (host_part_in_reset) host_enable <= 1'b0;
    else if (!node_running) host_enable <= host_pending_enable;
  end

  task automatic traffic(int unsigned host_spikes, int unsigned core_spikes);
    host_spike_parity = step[0];
    core_spike_parity = step[0];
    host_spikes_left  = host_spikes;
    core_spikes_left  = core_spikes;
  endtask

  task automatic core_requests(int unsigned count, expect_e expect_kind);
    for (int i = 0; i < count; i++) begin
      logic [MGMT_ADDR_W-1:0] addr = MGMT_ADDR_W'($urandom_range(int'(WIN_ROUTER) - 1));
      chw_mgmt_op_e op = ($urandom_range(1) != 0) ? MGMT_READ : MGMT_WRITE;
      queue_request(op, addr, 8'hff, {$urandom, $urandom}, expect_kind, '0, MGMT_OK);
    end
  endtask

  task automatic set_core_enable(bit value);
    queue_request(MGMT_WRITE, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), 8'h01, 64'(value),
                  EXPECT_AGENT, '0, MGMT_OK);
    wait_requests_done();
    if (core_pending_enable != value) fail("core enable write did not reach the node");
  endtask

  // Core reset in the middle of a step, with an access in the first cycle after it
  task automatic reset_core_mid_step();
    losses_allowed = 1'b1;
    @(negedge clk_core);
    rst_core_n = 1'b0;
    repeat ($urandom_range(6, 2)) @(negedge clk_core);
    core_got   = 0;
    rst_core_n = 1'b1;
  endtask

  task automatic reset_host_mid_step();
    losses_allowed = 1'b1;
    @(negedge clk_host);
    rst_host_n = 1'b0;
    repeat ($urandom_range(6, 2)) @(negedge clk_host);
    host_got = 0;
    host_generation = !host_generation;
    rst_host_n = 1'b1;
  endtask

  // Watchdog
  int unsigned mesh_cycle_count = 0;
  always @(posedge clk_mesh) begin
    mesh_cycle_count++;
    if (mesh_cycle_count > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog expired after %0d mesh cycles", test_name, WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // Directed cases

  // Close the step as the node does, checking the delivered counts it would put in the
  // release or stop against the counts expected by the rules. A stop keeps the step.
  task automatic close_step(string label, bit stop, int unsigned core_delivered_expected,
                            int unsigned host_delivered_expected);
    @(negedge clk_mesh);
    if (core_delivered != core_delivered_expected) begin
      fail($sformatf(
           "%s: core delivered count %0d, expected %0d",
           label,
           core_delivered,
           core_delivered_expected
           ));
    end
    if (host_delivered != host_delivered_expected) begin
      fail($sformatf(
           "%s: host delivered count %0d, expected %0d",
           label,
           host_delivered,
           host_delivered_expected
           ));
    end
    $display("step %0d (%s): core delivered %0d, host delivered %0d", step, label, core_delivered,
             host_delivered);
    if (stop) begin
      node_clear = 1'b1;
      @(negedge clk_mesh);
      node_clear = 1'b0;
      node_running = 1'b0;
      link_to_core_spikes = '{0, 0};
      link_to_host_spikes = '{0, 0};
      core_got = 0;
      host_got = 0;
    end else begin
      node_running = 1'b1;
      release_step();
    end
  endtask

  task automatic wait_mesh_until_core_received(int unsigned count);
    for (int c = 0; c < 20000 && core_received < count; c++) @(posedge clk_mesh);
    if (core_received < count) fail($sformatf("core side took only %0d spikes", core_received));
  endtask

  task automatic wait_mesh_until_host_received(int unsigned count);
    for (int c = 0; c < 20000 && host_received < count; c++) @(posedge clk_mesh);
    if (host_received < count) fail($sformatf("host side took only %0d spikes", host_received));
  endtask

  task automatic wait_reopened();
    for (
        int c = 0;
        c < 2000 && (core_part_in_reset || host_part_in_reset || core_mesh_in_reset ||
                                 host_mesh_in_reset);
        c++
    )
      @(posedge clk_mesh);
    if (core_part_in_reset || host_part_in_reset || core_mesh_in_reset || host_mesh_in_reset)
      fail("crossings never reopened after a reset");
    mesh_cycles(20);
  endtask

  function automatic void forbid_unseen(ref int unsigned sent[$], input int unsigned seen);
    for (int i = seen; i < sent.size(); i++) forbidden_id[sent[i]] = 1'b1;
  endfunction

  // Delivered counts after a reset: the flits written before a reset of the receiving side are
  // lost with its crossing and never counted again.
  task automatic directed_reset_delivered();
    set_core_enable(1'b1);
    release_step();

    // Core side: five spikes wait in the inbound FIFO when the run stops
    core_ready_percent = 0;
    traffic(5, 0);
    wait_mesh_until_core_received(5);
    mesh_cycles(50);
    if (core_got != 0) fail("core took spikes while it was not ready");
    forbid_unseen(host_sent_ids, core_seen_index);
    close_step("stop with spikes in the core's FIFO", 1'b1, 5, 0);

    // With the array stopped, the core is reset and enabled again
    @(negedge clk_core);
    rst_core_n = 1'b0;
    repeat (4) @(negedge clk_core);
    rst_core_n = 1'b1;
    wait_reopened();
    if (core_enable) fail("core enabled after its reset without a write");
    set_core_enable(1'b1);
    mesh_cycles(5);
    if (!core_enable) fail("enable written while stopped is not in force at once");
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), '0, '0, EXPECT_AGENT,
                  64'h3, MGMT_OK);
    wait_requests_done();
    core_ready_percent = 100;
    mesh_cycles(300);
    if (core_got != 0) fail($sformatf("core got %0d spikes flushed by its reset", core_got));
    core_seen_index = host_sent_ids.size();

    // New run: its first release carries nothing for the lost spikes
    close_step("first release after the core reset", 1'b0, 0, 0);
    traffic(7, 0);
    wait_traffic_done();
    if (core_got != 7) fail($sformatf("core took %0d of 7 spikes", core_got));
    close_step("step after the core reset", 1'b0, 7, 0);

    // Host side: five spikes wait in the host's FIFO when the host is reset in mid-step
    host_ready_percent = 0;
    traffic(0, 5);
    wait_mesh_until_host_received(5);
    mesh_cycles(50);
    if (host_delivered != 5) fail($sformatf("host delivered %0d of 5 written", host_delivered));
    forbid_unseen(core_sent_ids, host_seen_index);
    @(negedge clk_host);
    rst_host_n = 1'b0;
    repeat (4) @(negedge clk_host);
    host_generation = !host_generation;
    rst_host_n = 1'b1;
    wait_reopened();
    if (host_enable) fail("host takes part again before the next release");
    host_got = 0;
    host_ready_percent = 70;
    traffic(0, 6);
    wait_traffic_done();
    forbid_unseen(core_sent_ids, host_seen_index);
    if (host_got != 0) fail($sformatf("host took %0d spikes before the next release", host_got));
    if (host_received != 11) fail($sformatf("host side received %0d of 11 spikes", host_received));
    close_step("step with a host reset", 1'b0, 0, 0);
    host_seen_index = core_sent_ids.size();
    if (!host_enable) fail("host does not take part after the release");
    traffic(0, 6);
    wait_traffic_done();
    if (host_got != 6) fail($sformatf("host took %0d of 6 spikes", host_got));
    close_step("step after the host reset", 1'b0, 0, 6);

    // The stop after a clean step
    traffic(4, 3);
    wait_traffic_done();
    close_step("stop", 1'b1, 4, 3);
  endtask

  // Requests to the core while its crossing reopens after its reset wait and are served. The
  // window is some core cycles long, so the core runs at a quarter of the mesh rate here.
  int unsigned requests_in_reopening = 0;

  always @(posedge clk_mesh) begin
    if (host_link_valid && host_link_vc == VC_REQ && core_part_in_reset) requests_in_reopening++;
  end

  task automatic directed_reopen_hold();
    set_core_enable(1'b1);
    for (int round = 0; round < 3; round++) begin
      @(negedge clk_core);
      rst_core_n = 1'b0;
      repeat (3 + round) @(negedge clk_core);
      rst_core_n = 1'b1;

      // The requests leave once the core's own side is out of reset, and still inside the window
      repeat (2) @(posedge clk_core);
      mesh_cycles(3);
      if (!core_part_in_reset) fail("the crossing reopened before the requests were sent");
      requests_in_reopening = 0;
      queue_request(MGMT_WRITE, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), 8'h01, 64'h1,
                    EXPECT_AGENT, '0, MGMT_OK);
      core_requests(6, EXPECT_CORE);
      wait_requests_done();
      $display("round %0d: %0d requests reached the tile while its crossing reopened", round,
               requests_in_reopening);
      if (requests_in_reopening < 2)
        fail("no request to the core reached the tile while its crossing reopened");
      wait_reopened();
    end
  endtask

  // Core enable written while a step runs: the enable in force, which decides the spike drops,
  // changes only at the next release. Requests to the core follow the written enable.
  task automatic directed_disable_mid_step();
    set_core_enable(1'b1);
    release_step();

    traffic(10, 10);
    mesh_cycles(40);
    set_core_enable(1'b0);
    if (!core_enable) fail("enable in force changed inside a step");
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), '0, '0, EXPECT_AGENT,
                  64'h2, MGMT_OK);
    core_requests(4, EXPECT_ERROR);
    traffic(8, 8);
    wait_traffic_done();
    wait_requests_done();
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_DROP_SPIKES), '0, '0, EXPECT_AGENT,
                  64'd0, MGMT_OK);
    wait_requests_done();
    if (core_got != link_to_core_spikes[step[0]])
      fail($sformatf(
           "core took %0d of %0d spikes after its enable was cleared",
           core_got,
           link_to_core_spikes[step[0]]
           ));
    close_step("enable cleared in the step", 1'b0, link_to_core_spikes[step[0]], host_got);
    if (core_enable) fail("enable clear not in force after the release");

    // Disabled now: spikes dropped and counted, requests refused
    traffic(6, 0);
    core_requests(2, EXPECT_ERROR);
    wait_traffic_done();
    wait_requests_done();
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_DROP_SPIKES), '0, '0, EXPECT_AGENT,
                  64'(link_to_core_spikes[step[0]]), MGMT_OK);
    wait_requests_done();
    core_seen_index = host_sent_ids.size();

    // Enable written while disabled: spikes dropped until the release, requests served at once
    set_core_enable(1'b1);
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), '0, '0, EXPECT_AGENT,
                  64'h1, MGMT_OK);
    core_requests(2, EXPECT_CORE);
    traffic(3, 0);
    wait_traffic_done();
    wait_requests_done();
    if (core_got != 0) fail("core took spikes before its enable came into force");
    core_seen_index = host_sent_ids.size();
    close_step("enable set in the step", 1'b0, 0, host_got);
    if (!core_enable) fail("enable not in force after the release");
    traffic(5, 5);
    core_requests(3, EXPECT_CORE);
    wait_traffic_done();
    wait_requests_done();
    close_step("enabled again", 1'b0, 5, host_got);
  endtask

  // Two host resets with a request held in the core, then a new request with the same tag
  // and generation; then a mesh reset with requests in the core and in its crossing.
  task automatic directed_host_reset_twice();
    logic [MGMT_ADDR_W-1:0] addr_old = MGMT_ADDR_W'(17'h06005);
    logic [MGMT_ADDR_W-1:0] addr_new = MGMT_ADDR_W'(17'h06009);
    logic generation_old;
    int unsigned responses_before;
    int unsigned drops_before;

    set_core_enable(1'b1);
    release_step();

    core_hold = 1'b1;
    queue_request(MGMT_READ, addr_old, '0, '0, EXPECT_CORE, '0, MGMT_OK);
    for (int c = 0; c < 5000 && core_queue.size() == 0; c++) @(posedge clk_core);
    if (core_queue.size() != 1) fail("the core did not take the first request");
    if (tag_sent_last != 0) fail("first request did not use tag 0");
    generation_old = host_generation;

    reset_host_mid_step();
    wait_reopened();
    reset_host_mid_step();
    wait_reopened();
    if (host_generation != generation_old) fail("generation did not return to its first value");
    for (int t = 0; t < MGMT_TAGS; t++) tags[t].busy = 1'b0;
    requests_owed = requests_on_link;
    hold_new_requests = 1'b1;
    responses_before = responses_total;
    drops_before = host_drops;

    tag_sent_last = -1;
    queue_request(MGMT_READ, addr_new, '0, '0, EXPECT_CORE, '0, MGMT_OK);
    mesh_cycles(600);
    if (tag_sent_last != 0) fail("new request did not reuse tag 0");
    if (core_requests_taken != 1 || core_queue.size() != 1)
      fail("new request reached the core before the old response was drained");
    core_hold = 1'b0;
    wait_requests_done();
    if (responses_total != responses_before + 1)
      fail($sformatf("host got %0d responses for one request", responses_total - responses_before));
    if (host_drops != drops_before + 1)
      fail($sformatf("%0d old responses dropped, expected 1", host_drops - drops_before));
    if (core_requests_taken != 2) fail("new request never reached the core");
    hold_new_requests = 1'b0;
    losses_allowed = 1'b0;

    // Mesh reset with one request held in the core and one waiting in its crossing
    core_hold = 1'b1;
    queue_request(MGMT_READ, MGMT_ADDR_W'(17'h06011), '0, '0, EXPECT_CORE, '0, MGMT_OK);
    for (int c = 0; c < 5000 && core_queue.size() == 0; c++) @(posedge clk_core);
    core_req_block = 1'b1;
    queue_request(MGMT_READ, MGMT_ADDR_W'(17'h06013), '0, '0, EXPECT_CORE, '0, MGMT_OK);
    for (int c = 0; c < 5000 && !ni_core_req_valid; c++) @(posedge clk_core);
    if (core_queue.size() != 1 || !ni_core_req_valid)
      fail("requests not in place before the mesh reset");
    @(negedge clk_mesh);
    rst_mesh_n = 1'b0;
    mesh_cycles(3);
    step = '0;
    core_parity = 1'b0;
    host_parity = 1'b0;
    node_running = 1'b0;
    core_enable = 1'b0;
    for (int t = 0; t < MGMT_TAGS; t++) tags[t].busy = 1'b0;
    request_queue.delete();
    request_expect.delete();
    request_data.delete();
    request_status.delete();
    @(negedge clk_mesh);
    rst_mesh_n = 1'b1;
    wait_reopened();
    core_requests_taken = 0;
    responses_before = responses_total;
    core_req_block = 1'b0;
    core_hold = 1'b0;
    mesh_cycles(400);
    if (core_requests_taken != 0)
      fail($sformatf("core got %0d requests sent before the mesh reset", core_requests_taken));
    if (core_queue.size() != 0) fail("core still holds a request after the mesh reset");
    if (responses_total != responses_before) fail("host got a response after the mesh reset");

    // Served normally afterwards
    set_core_enable(1'b1);
    mesh_cycles(5);
    if (!core_enable) fail("enable written after the mesh reset is not in force at once");
    core_requests(4, EXPECT_CORE);
    wait_requests_done();
    if (core_requests_taken != 4) fail("requests after the mesh reset were not served by the core");
  endtask

  // Contention at the mesh side of the core's interface: spikes toward the link in most cycles,
  // core responses queued behind a held core, and agent responses for the router counters at every
  // offset of their window, all wanting VC 2 and the link at once. The bound checkers check that
  // responses and link grants are taken in turn, and the responses carry the counter of their
  // offset.
  task automatic directed_contention();
    set_core_enable(1'b1);
    release_step();
    host_ready_percent = 100;
    for (int round = 0; round < 24; round++) begin
      for (int c = 0; c < 5; c++) router_count[c] = COUNT_W'({$urandom, $urandom});
      core_hold = 1'b1;
      traffic(0, 120);
      core_requests(6, EXPECT_CORE);
      mesh_cycles(40 + $urandom_range(40));
      for (int c = 0; c < 5; c++) begin
        queue_request(MGMT_READ, WIN_ROUTER_COUNT + MGMT_ADDR_W'(c), '0, '0, EXPECT_AGENT,
                      64'(router_count[c]), MGMT_OK);
      end
      queue_request(MGMT_READ, WIN_ROUTER_COUNT + 17'd5, '0, '0, EXPECT_AGENT, '0, MGMT_ERR_ADDR);
      mesh_cycles($urandom_range(30));
      core_hold = 1'b0;
      wait_requests_done();
      wait_traffic_done();
      end_step($sformatf("contention round %0d", round));
    end
    if (responses_total == 0) fail("no management response was checked");
  endtask

  // Reserved operations at the agent's own words: the specification answers op 2 and 3 as an
  // address error, and a reserved op must change neither the table nor the enable. The reads
  // afterwards show that the rows and the enable kept what was written before.
  task automatic directed_reserved_op();
    set_core_enable(1'b1);
    table_write(3, 8'h3F, 64'h0000_A5A5_5A5A_A5A5);
    table_write(4, 8'h3F, 64'h0000_0F0F_F0F0_0F0F);
    wait_requests_done();
    for (int code = 2; code < 4; code++) begin
      chw_mgmt_op_e op;
      op = chw_mgmt_op_e'(code);
      queue_request(op, WIN_MCAST + 17'd3, 8'h01, '0, EXPECT_AGENT, '0, MGMT_ERR_ADDR);
      queue_request(op, WIN_MCAST + 17'd4, 8'h3F, '0, EXPECT_AGENT, '0, MGMT_ERR_ADDR);
      queue_request(op, WIN_ROUTER_COUNT + MGMT_ADDR_W'(RCNT_FLITS_IN), '0, '0, EXPECT_AGENT, '0,
                    MGMT_ERR_ADDR);
      queue_request(op, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), 8'h01, '0, EXPECT_AGENT,
                    '0, MGMT_ERR_ADDR);
      queue_request(op, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_STATUS), '0, '0, EXPECT_AGENT, '0,
                    MGMT_ERR_ADDR);
      wait_requests_done();
    end
    // The node applies the written enable only at a stop or release, and none comes in this test
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), '0, '0, EXPECT_AGENT,
                  64'({core_enable, 1'b1}), MGMT_OK);
    for (int row = 3; row < 5; row++) begin
      queue_request(MGMT_READ, WIN_MCAST + MGMT_ADDR_W'(row), '0, '0, EXPECT_AGENT,
                    64'(table_model[row]), MGMT_OK);
    end
    wait_requests_done();
    if (responses_total == 0) fail("no management response was checked");
  endtask

  // Rate of the core's interface: both sources offer in every cycle and both sinks always take.
  // Spikes taken from the core and delivered to it are counted over a window of core cycles after
  // the crossings have filled.
  localparam int unsigned RATE_WINDOW = 4000;
  bit rate_window = 1'b0;
  int unsigned rate_core_cycles = 0;
  int unsigned rate_in = 0;
  int unsigned rate_out = 0;

  always @(posedge clk_core) begin
    if (rate_window) begin
      rate_core_cycles++;
      if (ni_core_spike_valid && core_ni_spike_ready) rate_in++;
      if (core_ni_spike_valid && ni_core_spike_ready) rate_out++;
    end
  end

  task automatic directed_rate();
    real in_rate;
    real out_rate;
    set_core_enable(1'b1);
    release_step();
    source_percent = 100;
    core_ready_percent = 100;
    host_ready_percent = 100;
    traffic(3 * RATE_WINDOW, 3 * RATE_WINDOW);
    repeat (200) @(posedge clk_core);
    rate_window = 1'b1;
    repeat (RATE_WINDOW) @(posedge clk_core);
    rate_window = 1'b0;
    wait_traffic_done();
    end_step("rate");
    in_rate  = real'(rate_in) / real'(rate_core_cycles);
    out_rate = real'(rate_out) / real'(rate_core_cycles);
    $display("FIGURE ni_core_inbound_rate_%s %0.3f flits/core_cycle target >= 1.0%s", ratio_name,
             in_rate, (in_rate < 1.0) ? " MISS" : "");
    $display("FIGURE ni_core_outbound_rate_%s %0.3f flits/core_cycle target >= 1.0%s", ratio_name,
             out_rate, (out_rate < 1.0) ? " MISS" : "");
  endtask

  // Regression sequence
  task automatic regression();
    int unsigned early;

    // Router window: enable, counters, full and partial table rows
    set_core_enable(1'b1);
    for (int c = 0; c < 5; c++) begin
      queue_request(MGMT_READ, WIN_ROUTER_COUNT + MGMT_ADDR_W'(c), '0, '0, EXPECT_AGENT,
                    64'(router_count[c]), MGMT_OK);
    end
    queue_request(MGMT_READ, WIN_ROUTER_COUNT + 17'd5, '0, '0, EXPECT_AGENT, '0, MGMT_ERR_ADDR);
    queue_request(MGMT_WRITE, WIN_ROUTER_COUNT, 8'hff, '1, EXPECT_AGENT, '0, MGMT_OK);
    queue_request(MGMT_READ, WIN_MCAST + 17'd200, '0, '0, EXPECT_AGENT, '0, MGMT_ERR_ADDR);
    for (int i = 0; i < 24; i++) begin
      int unsigned row;
      row = (i < 8) ? i : $urandom_range(7);
      table_write(row, (i < 8) ? 8'hff : 8'($urandom), {$urandom, $urandom});
      wait_requests_done();
    end
    for (int row = 0; row < 8; row++) begin
      queue_request(MGMT_READ, WIN_MCAST + MGMT_ADDR_W'(row), '0, '0, EXPECT_AGENT,
                    64'(table_model[row]), MGMT_OK);
    end
    wait_requests_done();
    for (int row = 0; row < 8; row++) begin
      if (table_rows[row] != table_model[row])
        fail($sformatf("table row %0d holds the wrong masks", row));
    end

    // The first release enables the core
    release_step();

    // Step 1: traffic both ways with core requests
    traffic(60, 60);
    core_requests(12, EXPECT_CORE);
    wait_traffic_done();
    wait_requests_done();
    end_step("both ways");

    // Step 2: spikes of step 3 arrive early and must wait for the release
    traffic(40, 20);
    wait_traffic_done();
    begin
      int unsigned taken_before;
      taken_before = core_received;
      host_spike_parity = !step[0];
      host_spikes_left = 3;
      early = 3;
      mesh_cycles(300);
      if (host_spikes_left != 0) fail("early spikes were not sent");
      if (core_received != taken_before) fail("an early spike was taken");
    end
    end_step("early spikes held");
    if (link_to_core_spikes[step[0]] != early) fail("early spikes missing from the link count");
    mesh_cycles(100);
    if (core_received != early)
      fail($sformatf("early spikes not taken after the release: %0d", core_received));

    // Step 3: core reset in mid-traffic with requests held in the core
    traffic(80, 80);
    core_hold = 1'b1;
    core_requests(6, EXPECT_CORE);
    mesh_cycles(150);
    reset_core_mid_step();
    core_hold = 1'b0;
    core_requests(4, EXPECT_ERROR);
    wait_requests_done();
    if (responses_error < 6)
      fail($sformatf("only %0d error responses after the core reset", responses_error));
    wait_traffic_done();
    if (core_enable) fail("core stayed enabled through its reset");
    end_step("core reset");

    // Step 4: core disabled, spikes to it are dropped and counted
    set_core_enable(1'b1);
    begin
      int unsigned drops_before;
      drops_before = u_core_ni.g_core_role.u_tile_mgmt.drop_spikes_q;
      set_core_enable(1'b0);
      release_step();
      if (core_enable) fail("core enable did not take effect at the release");
      traffic(30, 0);
      core_requests(3, EXPECT_ERROR);
      wait_traffic_done();
      wait_requests_done();
      queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_DROP_SPIKES), '0, '0, EXPECT_AGENT,
                    64'(drops_before + link_to_core_spikes[step[0]]), MGMT_OK);
      wait_requests_done();
      end_step("core disabled");
    end

    // Step 5: enable written mid-step waits for the release
    set_core_enable(1'b1);
    if (core_enable) fail("core enable took effect inside a step");
    traffic(10, 0);
    wait_traffic_done();
    end_step("enable pending");
    if (!core_enable) fail("core enable did not take effect at the release");

    // Step 6: host reset with requests held in the core; old answers must not reach the host
    traffic(40, 40);
    core_hold = 1'b1;
    core_requests(5, EXPECT_CORE);
    mesh_cycles(200);
    reset_host_mid_step();
    for (int t = 0; t < MGMT_TAGS; t++) tags[t].busy = 1'b0;
    request_queue.delete();
    request_expect.delete();
    request_data.delete();
    request_status.delete();
    core_requests(5, EXPECT_CORE);
    mesh_cycles(100);
    core_hold = 1'b0;
    wait_requests_done();
    if (host_drops == 0) fail("no old response was left to drop after the host reset");
    wait_traffic_done();
    end_step("host reset");

    // Requests answered in place of the core, counted by the agent
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_DROP_REQUESTS), '0, '0, EXPECT_AGENT,
                  64'(responses_error), MGMT_OK);
    queue_request(MGMT_WRITE, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_DROP_REQUESTS), 8'hff, '0,
                  EXPECT_AGENT, '0, MGMT_OK);
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_DROP_REQUESTS), '0, '0, EXPECT_AGENT,
                  64'(responses_error), MGMT_OK);
    wait_requests_done();
    if (responses_error == 0) fail("no request was answered in place of the core");

    // Step 7: mesh reset in mid-traffic, then a clean step
    traffic(60, 60);
    mesh_cycles(120);
    losses_allowed = 1'b1;
    @(negedge clk_mesh);
    rst_mesh_n = 1'b0;
    host_spikes_left = 0;
    core_spikes_left = 0;
    mesh_cycles(3);
    step = '0;
    core_parity = 1'b0;
    host_parity = 1'b0;
    core_enable = 1'b0;
    link_to_core_spikes = '{0, 0};
    link_to_host_spikes = '{0, 0};
    link_to_core_expected = 0;
    link_to_host_expected = 0;
    link_from_core_drained = 0;
    link_from_host_drained = 0;
    core_got = 0;
    host_got = 0;
    for (int t = 0; t < MGMT_TAGS; t++) tags[t].busy = 1'b0;
    @(negedge clk_mesh);
    rst_mesh_n = 1'b1;
    traffic(0, 20);
    mesh_cycles(200);
    wait_traffic_done();
    end_step("mesh reset");
    set_core_enable(1'b1);
    release_step();
    traffic(50, 50);
    core_requests(8, EXPECT_CORE);
    wait_traffic_done();
    wait_requests_done();
    end_step("after mesh reset");

    // Status, enable and an undefined word of the tile control block
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_STATUS), '0, '0, EXPECT_AGENT, {
                  30'd0, 1'b1, 1'b0, step}, MGMT_OK);
    queue_request(MGMT_READ, WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_CORE_ENABLE), '0, '0, EXPECT_AGENT, {
                  62'd0, core_enable, 1'b1}, MGMT_OK);
    queue_request(MGMT_READ, WIN_TILE_CTRL + 17'd4, '0, '0, EXPECT_AGENT, '0, MGMT_ERR_ADDR);
    wait_requests_done();

    if (responses_total == 0) fail("no management response was checked");
  endtask

  // Sequence
  initial begin
    for (int t = 0; t < MGMT_TAGS; t++) tags[t].busy = 1'b0;
    for (int r = 0; r < MCAST_ROWS; r++) table_known[r] = 1'b0;
    for (int c = 0; c < 5; c++) router_count[c] = COUNT_W'($urandom);
    link_to_core_spikes = '{0, 0};
    link_to_host_spikes = '{0, 0};
    link_to_core_expected = 0;
    link_to_host_expected = 0;
    link_from_core_drained = 0;
    link_from_host_drained = 0;
    core_got = 0;
    host_got = 0;

    #20;
    rst_mesh_n = 1'b1;
    rst_core_n = 1'b1;
    rst_host_n = 1'b1;
    mesh_cycles(40);

    wait_interfaces_up();

    if (mode == "regression") regression();
    else if (mode == "reset_delivered") directed_reset_delivered();
    else if (mode == "disable_mid_step") directed_disable_mid_step();
    else if (mode == "host_reset_twice") directed_host_reset_twice();
    else if (mode == "contention") directed_contention();
    else if (mode == "rate") directed_rate();
    else if (mode == "reopen_hold") directed_reopen_hold();
    else if (mode == "reserved_op") directed_reserved_op();
    else fail($sformatf("unknown mode %s", mode));

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
