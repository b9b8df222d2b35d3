`timescale 1ns / 1ps

// Barrier testbench on a mesh with stub participants, 4x4 unless the parameters say otherwise.
// The tree, root and leaves are the real ones. Each tile's network interface is modelled here by
// its four counts, and flits travel through a modelled network with random latency that delivers
// a copy only when the destination tile is in the flit's step. Run control crosses from the host
// clock as it would in the array.

module tb_barrier
  import chw_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter bit LEARNING = 1'b0
);

  localparam int unsigned TILES = MESH_X * MESH_Y;
  localparam int unsigned HOST = TILES;
  localparam int unsigned PARTS = TILES + 1;
  localparam int unsigned SUM_W = 4 * (COUNT_W / 4 + TILE_INDEX_W + 1);
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned LATENCY_TARGET = 6 * (MESH_X + MESH_Y) + 80;

  // Knobs
  int unsigned seed;
  real mesh_period;
  real core_period;
  real host_period;
  string test_name;
  string figure_name;
  string mode;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "barrier";
    if (!$value$plusargs("figure=%s", figure_name))
      figure_name = $sformatf("barrier_latency_%0dx%0d", MESH_X, MESH_Y);
    if (!$value$plusargs("mode=%s", mode)) mode = "regression";
    if (!$value$plusargs("mesh_period=%f", mesh_period)) mesh_period = 1.666;
    if (!$value$plusargs("core_period=%f", core_period)) core_period = 2.5;
    host_period = 2.51;
    void'($urandom(seed));
  end

  // Clocks and resets
  logic clk_mesh = 1'b0;
  logic clk_host = 1'b0;
  logic [TILES-1:0] clk_core = '0;
  logic rst_mesh_n = 1'b0;
  logic rst_host_n = 1'b0;
  logic [TILES-1:0] rst_core_n = '0;

  initial begin
    #0.1;
    forever #(mesh_period / 2.0) clk_mesh = ~clk_mesh;
  end
  initial begin
    #0.53;
    forever #(host_period / 2.0) clk_host = ~clk_host;
  end
  for (genvar i = 0; i < TILES; i++) begin : g_core_clock
    initial begin
      real period;
      period = core_period * (1.0 + 0.0037 * i);
      #(0.2 + 0.11 * i);
      forever #(period / 2.0) clk_core[i] = ~clk_core[i];
    end
  end

  // Participant clocks, with the host's last
  logic [PARTS-1:0] clk_part;
  logic [PARTS-1:0] rst_part_n;
  assign clk_part   = {clk_host, clk_core};
  assign rst_part_n = {rst_host_n, rst_core_n};

  // Tree wiring, participant index y * MESH_X + x and the host's node last
  logic [PARTS-1:0] down_sample;
  logic [PARTS-1:0] down_release;
  chw_release_kind_e down_kind[PARTS];
  logic [STEP_W-1:0] down_step[PARTS];
  logic [PARTS-1:0] child_sample;
  logic [PARTS-1:0] child_release;
  chw_release_kind_e child_kind[PARTS];
  logic [STEP_W-1:0] child_step[PARTS];
  logic [EPOCH_W-1:0] down_epoch[PARTS];
  logic [REWARD_W-1:0] down_reward[PARTS];
  logic [EPOCH_W-1:0] child_epoch[PARTS];
  logic [REWARD_W-1:0] child_reward[PARTS];
  logic [PARTS-1:0] up_valid;
  logic [PARTS-1:0] up_done;
  logic [SUM_W-1:0] up_expected[PARTS];
  logic [SUM_W-1:0] up_received[PARTS];

  logic root_sample;
  logic root_release;
  chw_release_kind_e root_kind;
  logic [STEP_W-1:0] root_step;
  logic [EPOCH_W-1:0] root_epoch;
  logic [REWARD_W-1:0] root_reward;

  // Modelled network interface of each participant
  logic [COUNT_W-1:0] ni_expected[PARTS];
  logic [COUNT_W-1:0] ni_drained[PARTS];
  logic [COUNT_W-1:0] ni_received[PARTS];
  logic [COUNT_W-1:0] ni_delivered[PARTS];
  logic [PARTS-1:0] ni_in_reset = '0;
  logic [PARTS-1:0] pending_enable = '0;
  logic [PARTS-1:0] node_parity;
  logic [PARTS-1:0] node_clear;
  logic [PARTS-1:0] node_enable;
  logic [STEP_W-1:0] node_step[PARTS];
  logic [PARTS-1:0] node_running;

  // Leaves
  chw_leaf_rec_t part_record[PARTS];
  logic [PARTS-1:0] part_walking;
  logic [PARTS-1:0] part_release_valid;
  chw_release_t part_release[PARTS];
  logic [PARTS-1:0] part_release_ready;
  logic [PARTS-1:0] record_valid;
  chw_leaf_rec_t record[PARTS];
  logic [PARTS-1:0] release_valid;
  chw_release_t release_data[PARTS];
  logic [PARTS-1:0] release_ready;

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    localparam int unsigned X = p % MESH_X;
    localparam int unsigned Y = p / MESH_X;
    localparam bit IS_HOST = (p == HOST);
    localparam bit HAS_EAST = !IS_HOST && (X + 1 < MESH_X);
    localparam bit HAS_NORTH = !IS_HOST && (X == 0) && (Y + 1 < MESH_Y);
    localparam int unsigned EAST = HAS_EAST ? p + 1 : p;
    localparam int unsigned NORTH = HAS_NORTH ? p + MESH_X : p;

    // Parent of each node
    if (IS_HOST || p == 0) begin : g_from_root
      assign down_sample[p] = root_sample;
      assign down_release[p] = root_release;
      assign down_kind[p] = root_kind;
      assign down_step[p] = root_step;
      assign down_epoch[p] = root_epoch;
      assign down_reward[p] = root_reward;
    end else if (X > 0) begin : g_from_west
      assign down_sample[p] = child_sample[p-1];
      assign down_release[p] = child_release[p-1];
      assign down_kind[p] = child_kind[p-1];
      assign down_step[p] = child_step[p-1];
      assign down_epoch[p] = child_epoch[p-1];
      assign down_reward[p] = child_reward[p-1];
    end else begin : g_from_south
      assign down_sample[p] = child_sample[p-MESH_X];
      assign down_release[p] = child_release[p-MESH_X];
      assign down_kind[p] = child_kind[p-MESH_X];
      assign down_step[p] = child_step[p-MESH_X];
      assign down_epoch[p] = child_epoch[p-MESH_X];
      assign down_reward[p] = child_reward[p-MESH_X];
    end

    chw_barrier_node #(
        .HAS_EAST (HAS_EAST),
        .HAS_NORTH(HAS_NORTH)
    ) u_node (
        .clk_mesh               (clk_mesh),
        .rst_mesh_n             (rst_mesh_n),
        .parent_node_sample     (down_sample[p]),
        .parent_node_release    (down_release[p]),
        .parent_node_kind       (down_kind[p]),
        .parent_node_step       (down_step[p]),
        .parent_node_epoch      (down_epoch[p]),
        .parent_node_reward     (down_reward[p]),
        .node_parent_valid      (up_valid[p]),
        .node_parent_done       (up_done[p]),
        .node_parent_expected   (up_expected[p]),
        .node_parent_received   (up_received[p]),
        .node_child_sample      (child_sample[p]),
        .node_child_release     (child_release[p]),
        .node_child_kind        (child_kind[p]),
        .node_child_step        (child_step[p]),
        .east_node_present      (HAS_EAST),
        .node_child_epoch       (child_epoch[p]),
        .node_child_reward      (child_reward[p]),
        .east_node_valid        (HAS_EAST ? up_valid[EAST] : 1'b0),
        .east_node_done         (HAS_EAST ? up_done[EAST] : 1'b0),
        .east_node_expected     (HAS_EAST ? up_expected[EAST] : '0),
        .east_node_received     (HAS_EAST ? up_received[EAST] : '0),
        .north_node_present     (HAS_NORTH),
        .north_node_valid       (HAS_NORTH ? up_valid[NORTH] : 1'b0),
        .north_node_done        (HAS_NORTH ? up_done[NORTH] : 1'b0),
        .north_node_expected    (HAS_NORTH ? up_expected[NORTH] : '0),
        .north_node_received    (HAS_NORTH ? up_received[NORTH] : '0),
        .ni_node_expected       (ni_expected[p]),
        .ni_node_drained        (ni_drained[p]),
        .ni_node_received       (ni_received[p]),
        .ni_node_delivered      (ni_delivered[p]),
        .ni_node_drain_pending  (1'b0),
        .ni_node_part_in_reset  (ni_in_reset[p]),
        .ni_node_enable         (pending_enable[p]),
        .node_ni_parity         (node_parity[p]),
        .node_ni_clear          (node_clear[p]),
        .node_ni_enable         (node_enable[p]),
        .node_ni_step           (node_step[p]),
        .node_ni_running        (node_running[p]),
        .leaf_node_record_valid (record_valid[p]),
        .leaf_node_record       (record[p]),
        .node_leaf_release_valid(release_valid[p]),
        .node_leaf_release      (release_data[p]),
        .leaf_node_release_ready(release_ready[p])
    );

    chw_barrier_leaf u_leaf (
        .clk_core               (clk_part[p]),
        .rst_core_n             (rst_part_n[p]),
        .core_leaf_record       (part_record[p]),
        .leaf_core_release_valid(part_release_valid[p]),
        .leaf_core_release      (part_release[p]),
        .core_leaf_release_ready(part_release_ready[p]),
        .clk_mesh               (clk_mesh),
        .rst_mesh_n             (rst_mesh_n),
        .leaf_node_record_valid (record_valid[p]),
        .leaf_node_record       (record[p]),
        .node_leaf_release_valid(release_valid[p]),
        .node_leaf_release      (release_data[p]),
        .leaf_node_release_ready(release_ready[p])
    );
  end

  // Root and run control from the host clock
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  logic [1:0] cmd_kind = '0;
  logic [STEP_W-1:0] cmd_value = '0;
  logic mesh_cmd_valid;
  logic mesh_cmd_ready;
  logic [1:0] mesh_cmd_kind;
  logic [STEP_W-1:0] mesh_cmd_value;
  logic status_valid;
  logic status_ready;
  logic status_running;
  logic [STEP_W-1:0] status_step;
  logic [STEP_W-1:0] status_steps_left;
  logic [7:0] status_runs;
  logic [7:0] status_timeouts;
  logic status_answer;
  logic status_request = 1'b0;
  logic host_status_valid;
  logic [STEP_W+STEP_W+18-1:0] host_status;
  logic root_timeout;

  chw_hs_cross #(
      .WIDTH(2 + STEP_W)
  ) u_cmd_cross (
      .src_clk  (clk_host),
      .src_rst_n(rst_host_n),
      .src_valid(cmd_valid),
      .src_ready(cmd_ready),
      .src_data ({cmd_kind, cmd_value}),
      .dst_clk  (clk_mesh),
      .dst_rst_n(rst_mesh_n),
      .dst_valid(mesh_cmd_valid),
      .dst_ready(mesh_cmd_ready),
      .dst_data ({mesh_cmd_kind, mesh_cmd_value})
  );

  chw_barrier_root #(
      .LEARNING(LEARNING)
  ) u_root (
      .clk_mesh                   (clk_mesh),
      .rst_mesh_n                 (rst_mesh_n),
      .root_node_sample           (root_sample),
      .root_node_release          (root_release),
      .root_node_kind             (root_kind),
      .root_node_step             (root_step),
      .root_node_epoch            (root_epoch),
      .root_node_reward           (root_reward),
      .tile_root_valid            (up_valid[0]),
      .tile_root_done             (up_done[0]),
      .tile_root_expected         (up_expected[0]),
      .tile_root_received         (up_received[0]),
      .host_root_valid            (up_valid[HOST]),
      .host_root_done             (up_done[HOST]),
      .host_root_expected         (up_expected[HOST]),
      .host_root_received         (up_received[HOST]),
      .host_root_cmd_valid        (mesh_cmd_valid),
      .host_root_cmd_kind         (mesh_cmd_kind),
      .host_root_cmd_value        (mesh_cmd_value),
      .root_host_cmd_ready        (mesh_cmd_ready),
      .root_host_status_valid     (status_valid),
      .root_host_status_running   (status_running),
      .root_host_status_step      (status_step),
      .root_host_status_steps_left(status_steps_left),
      .root_host_status_runs      (status_runs),
      .root_host_status_timeouts  (status_timeouts),
      .root_host_status_answer    (status_answer),
      .host_root_status_ready     (status_ready),
      .host_root_status_request   (status_request),
      .root_timeout               (root_timeout)
  );

  chw_hs_cross #(
      .WIDTH(STEP_W + STEP_W + 18)
  ) u_status_cross (
      .src_clk  (clk_mesh),
      .src_rst_n(rst_mesh_n),
      .src_valid(status_valid),
      .src_ready(status_ready),
      .src_data ({
        status_running, status_step, status_steps_left, status_runs, status_timeouts, status_answer
      }),
      .dst_clk  (clk_host),
      .dst_rst_n(rst_host_n),
      .dst_valid(host_status_valid),
      .dst_ready(1'b1),
      .dst_data (host_status)
  );

  logic seen_running = 1'b0;
  logic [STEP_W-1:0] seen_step = '0;
  logic [7:0] seen_runs = '0;
  logic [7:0] seen_timeouts = '0;
  logic [STEP_W-1:0] seen_steps_left = '0;

  // Records marked as answers, with the step each one shows
  int unsigned answers_seen = 0;
  logic [STEP_W-1:0] answer_step = '0;

  always @(posedge clk_host) begin
    if (host_status_valid) begin
      {seen_running, seen_step} <= host_status[STEP_W+STEP_W+17:STEP_W+17];
      seen_runs <= host_status[16:9];
      seen_timeouts <= host_status[8:1];
      seen_steps_left <= host_status[STEP_W+16:17];
      if (host_status[0]) begin
        answers_seen++;
        answer_step <= host_status[STEP_W+STEP_W+16:STEP_W+17];
      end
    end
  end

  // Step of the last release the root sent
  logic [STEP_W-1:0] released_step = '0;

  always @(posedge clk_mesh) begin
    if (rst_mesh_n && root_release && root_kind == REL_RELEASE) released_step <= root_step;
  end

  // Failure reporting
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Modelled network
  typedef struct {
    int unsigned dest;
    logic [STEP_W-1:0] step;
    longint unsigned due;
  } copy_t;

  typedef struct {
    int unsigned dcount;
    logic [STEP_W-1:0] step;
    int unsigned dests[$];
    bit late;
    longint unsigned drain_at;
  } out_flit_t;

  copy_t in_flight[$];
  out_flit_t out_queue[PARTS][$];
  longint unsigned mesh_now = 0;
  realtime last_delivery_time[int unsigned];
  realtime release_time[int unsigned];
  int unsigned release_takers[int unsigned];
  int unsigned step_copies[int unsigned];

  // Expected release contents, keyed by participant and step, written at the node's release
  int unsigned expect_delivered[PARTS][int unsigned];
  bit expect_enabled[PARTS][int unsigned];

  always @(posedge clk_mesh) begin
    mesh_now++;
  end

  // Counts of each modelled interface
  for (genvar p = 0; p < PARTS; p++) begin : g_ni
    always @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        ni_expected[p]  <= '0;
        ni_drained[p]   <= '0;
        ni_received[p]  <= '0;
        ni_delivered[p] <= '0;
      end else if (node_clear[p]) begin
        ni_expected[p]  <= '0;
        ni_drained[p]   <= '0;
        ni_received[p]  <= '0;
        ni_delivered[p] <= '0;
        expect_delivered[p][down_step[p]] = ni_delivered[p];
        expect_enabled[p][down_step[p]]   = pending_enable[p] && !ni_in_reset[p];
      end else begin
        // Drain one outbound flit now and then
        if (out_queue[p].size() != 0 && out_queue[p][0].drain_at <= mesh_now && $urandom_range(
                99
            ) < 50) begin
          out_flit_t flit;
          flit = out_queue[p].pop_front();
          ni_expected[p] <= ni_expected[p] + flit.dcount;
          ni_drained[p]  <= ni_drained[p] + 1;
          foreach (flit.dests[d]) begin
            copy_t copy;
            copy.dest = flit.dests[d];
            copy.step = flit.step;
            copy.due  = mesh_now + (flit.late ? 200 + $urandom_range(40) : $urandom_range(60, 4));
            in_flight.push_back(copy);
          end
        end
        if (ni_in_reset[p]) ni_delivered[p] <= '0;
      end
    end
  end

  // Delivery of copies, one per destination per cycle, only in the copy's own step
  always @(posedge clk_mesh) begin
    if (rst_mesh_n) begin
      bit taken[PARTS];
      for (int p = 0; p < PARTS; p++) taken[p] = 1'b0;
      for (int c = 0; c < in_flight.size(); c++) begin
        copy_t copy;
        copy = in_flight[c];
        if (copy.due <= mesh_now && !taken[copy.dest] && !node_clear[copy.dest] &&
            node_parity[copy.dest] == copy.step[0]) begin
          if (node_step[copy.dest] != copy.step) begin
            fail($sformatf(
                 "copy of step %0d taken by participant %0d in step %0d",
                 copy.step,
                 copy.dest,
                 node_step[copy.dest]
                 ));
          end
          taken[copy.dest] = 1'b1;
          ni_received[copy.dest] <= ni_received[copy.dest] + 1;
          if (node_enable[copy.dest] && !ni_in_reset[copy.dest]) begin
            ni_delivered[copy.dest] <= ni_delivered[copy.dest] + 1;
          end
          last_delivery_time[copy.step] = $realtime;
          in_flight.delete(c);
          c--;
        end
      end
    end
  end

  always @(posedge clk_mesh) begin
    if (rst_mesh_n && root_release) begin
      $display("%0t: root sends %s of step %0d", $realtime, root_kind.name(), root_step);
    end
  end

  // Epoch length and reward: the last learning command the root took before it sent a release
  // or stop, and 0 in the inference build. Both are recorded per kind and step at the root.
  logic [EPOCH_W-1:0] model_epoch = '0;
  logic [REWARD_W-1:0] model_reward = '0;
  logic [EPOCH_W+REWARD_W-1:0] expect_learn[longint unsigned];
  int unsigned learn_commands = 0;
  int unsigned learn_checked = 0;
  int unsigned learn_nonzero = 0;

  function automatic longint unsigned release_key(chw_release_kind_e kind, logic [STEP_W-1:0] step);
    return {step, 1'b0} + longint'(kind == REL_STOP);
  endfunction

  always @(posedge clk_mesh) begin
    if (rst_mesh_n) begin
      if (root_release) begin
        expect_learn[release_key(root_kind, root_step)] = {model_epoch, model_reward};
      end
      if (mesh_cmd_valid && mesh_cmd_ready && mesh_cmd_kind == 2'd3) begin
        learn_commands++;
        if (LEARNING) begin
          model_epoch  = mesh_cmd_value[EPOCH_W-1:0];
          model_reward = mesh_cmd_value[EPOCH_W+:REWARD_W];
        end
      end
    end
  end

  // At a release or stop, every flit counted as expected in the array has been received
  logic [COUNT_W+7:0] total_expected;
  logic [COUNT_W+7:0] total_received;

  always_comb begin
    total_expected = '0;
    total_received = '0;
    for (int p = 0; p < PARTS; p++) begin
      total_expected = total_expected + (COUNT_W + 8)'(ni_expected[p]);
      total_received = total_received + (COUNT_W + 8)'(ni_received[p]);
    end
  end

  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      root_release |-> total_expected == total_received)
  else $error("released while received differs from expected");

  // No step closes while one of its flits is still on its way
  // Every participant enabled in the closing step has reported done for it. The first release
  // of a run closes no step. With walk checks on, every participant that is not in reset, enabled
  // or not, has also taken the release of that step and ended its walk (Specification, Leaves).
  bit walk_checks = 1'b0;
  int unsigned walk_closes = 0;
  int unsigned first_release_busy = 0;

  always @(posedge clk_mesh) begin
    if (rst_mesh_n && root_release && node_running[0]) begin
      int unsigned closed;
      closed = (root_kind == REL_STOP) ? root_step : root_step - 1;
      if (walk_checks) begin
        walk_closes++;
        for (int p = 0; p < PARTS; p++) begin
          if (!ni_in_reset[p] && !(part_record[p].done && part_record[p].step == closed &&
                                   !part_walking[p])) begin
            fail($sformatf(
                 "step %0d closed while participant %0d (enabled %0b) is at step %0d done %0b walking %0b",
                 closed,
                 p,
                 node_enable[p],
                 part_record[p].step,
                 part_record[p].done,
                 part_walking[p]
                 ));
          end
        end
      end
      for (int p = 0; p < PARTS; p++) begin
        if (node_enable[p] && !ni_in_reset[p] &&
            !(part_record[p].done && part_record[p].step == closed)) begin
          fail($sformatf(
               "step %0d closed while enabled participant %0d is at step %0d done %0b",
               closed,
               p,
               part_record[p].step,
               part_record[p].done
               ));
        end
      end
    end
  end

  // A release reaching a node never finds the previous one still waiting for the leaf. With walk
  // checks on, we count first releases of a run that find the stop of the last one not yet done.
  always @(posedge clk_mesh) begin
    if (rst_mesh_n) begin
      for (int p = 0; p < PARTS; p++) begin
        if (walk_checks && down_release[p] && down_kind[p] == REL_RELEASE && !node_running[p] &&
            (release_valid[p] || part_release_valid[p] || part_walking[p]))
          first_release_busy++;
        if (down_release[p] && release_valid[p] && !release_ready[p] && !ni_in_reset[p]) begin
          fail($sformatf(
               "release of step %0d overran the release of step %0d waiting at participant %0d",
               down_step[p],
               release_data[p].step,
               p
               ));
        end
      end
    end
  end

  always @(posedge clk_mesh) begin
    if (rst_mesh_n && root_release) begin
      int unsigned closed;
      closed = (root_kind == REL_STOP) ? root_step : root_step - 1;
      foreach (in_flight[c]) begin
        if (in_flight[c].step == closed)
          fail($sformatf("step %0d closed with a flit in flight", closed));
      end
      for (int p = 0; p < PARTS; p++) begin
        for (int f = 0; f < out_queue[p].size(); f++) begin
          if (out_queue[p][f].step == closed)
            fail($sformatf("step %0d closed with a flit not drained", closed));
        end
      end
    end
  end

  // Stub participants
  int unsigned stall_part = PARTS;
  int unsigned stall_cycles = 0;
  bit late_flits = 1'b0;
  bit slow_part_active = 1'b0;
  int unsigned slow_part = PARTS;
  bit slow_drain = 1'b0;
  int unsigned quiet_part = PARTS;
  bit quiet_all = 1'b0;
  int unsigned disabled_walk_max = 0;
  logic [PARTS-1:0] hold_release = '0;
  logic [STEP_W-1:0] reset_step[PARTS];
  bit was_reset[PARTS];
  logic [STEP_W-1:0] taken_steps[PARTS][$];
  chw_release_kind_e taken_kinds[PARTS][$];

  // Random stalls on the release handshake, as a slow leaf would cause
  bit stall_random[PARTS];
  bit random_hold[PARTS];

  for (genvar p = 0; p < PARTS; p++) begin : g_random_hold
    initial begin
      stall_random[p] = 1'b0;
      random_hold[p]  = 1'b0;
    end

    always @(posedge clk_part[p]) begin
      if (!stall_random[p]) random_hold[p] <= 1'b0;
      else if ($urandom_range(99) < 4) random_hold[p] <= !random_hold[p];
    end
  end

  for (genvar p = 0; p < PARTS; p++) begin : g_stub
    logic [STEP_W-1:0] step_q;
    logic done_q;
    logic [COUNT_W-1:0] sent_q;
    int unsigned to_emit;
    int unsigned hold;
    int unsigned walk;
    logic walking_q = 1'b0;
    bit enabled;

    assign part_record[p] = '{step: step_q, done: done_q, sent: sent_q};
    assign part_release_ready[p] = !hold_release[p] && !random_hold[p] && !walking_q;
    assign part_walking[p] = walking_q;

    always @(posedge clk_part[p] or negedge rst_part_n[p]) begin
      if (!rst_part_n[p]) begin
        step_q <= '0;
        done_q <= 1'b0;
        sent_q <= '0;
        walking_q <= 1'b0;
        to_emit = 0;
        walk = 0;
        enabled = 1'b0;
      end else if (part_release_valid[p] && part_release_ready[p]) begin
        chw_release_t rel;
        int unsigned  key;
        rel = part_release[p];
        key = rel.step;
        if (enabled && !done_q) begin
          fail($sformatf("participant %0d released to step %0d before it was done", p, key));
        end
        if (was_reset[p] && rel.kind == REL_RELEASE && rel.step <= reset_step[p]) begin
          fail($sformatf("participant %0d got the release of step %0d held before its reset", p, key
               ));
        end
        // Releases come one step at a time; a gap means one was lost or overwritten.
        if (!was_reset[p]) begin
          if (rel.kind == REL_RELEASE && rel.step != step_q + 1) begin
            fail($sformatf(
                 "participant %0d got the release of step %0d while at step %0d", p, key, step_q));
          end
          if (rel.kind == REL_STOP && rel.step != step_q) begin
            fail($sformatf(
                 "participant %0d got the stop of step %0d while at step %0d", p, key, step_q));
          end
        end
        taken_steps[p].push_back(rel.step);
        taken_kinds[p].push_back(rel.kind);
        was_reset[p] = 1'b0;
        if (rel.kind == REL_RELEASE) begin
          release_time[key] = $realtime;
          release_takers[key]++;
        end else begin
          release_time[key+1] = $realtime;
          release_takers[key+1]++;
        end
        if (!expect_delivered[p].exists(key)) begin
          fail($sformatf("participant %0d got a release of step %0d that no node sent", p, key));
        end else begin
          if (rel.delivered != expect_delivered[p][key]) begin
            fail($sformatf(
                 "participant %0d release %0d carries delivered %0d, expected %0d",
                 p,
                 key,
                 rel.delivered,
                 expect_delivered[p][key]
                 ));
          end
          if (rel.enabled != expect_enabled[p][key]) begin
            fail($sformatf("participant %0d release %0d carries enabled %0b", p, key, rel.enabled));
          end
        end
        if (!expect_learn.exists(release_key(rel.kind, rel.step))) begin
          fail($sformatf("participant %0d got a %s of step %0d that the root never sent", p,
                         rel.kind.name(), key));
        end else if ({rel.learn_epoch, rel.learn_reward} !=
                     expect_learn[release_key(rel.kind, rel.step)]) begin
          logic [EPOCH_W+REWARD_W-1:0] wanted;
          wanted = expect_learn[release_key(rel.kind, rel.step)];
          fail($sformatf(
               "participant %0d %s of step %0d carries epoch %0d reward %0d, expected %0d and %0d",
               p,
               rel.kind.name(),
               key,
               rel.learn_epoch,
               rel.learn_reward,
               wanted[REWARD_W+:EPOCH_W],
               wanted[REWARD_W-1:0]
               ));
        end else begin
          learn_checked++;
          if ({rel.learn_epoch, rel.learn_reward} != '0) learn_nonzero++;
        end
        step_q <= rel.step;
        sent_q <= '0;
        enabled = rel.enabled;
        if (rel.kind == REL_RELEASE && rel.enabled) begin
          done_q <= 1'b0;
          to_emit = (p == quiet_part || quiet_all) ? 0 : $urandom_range(3);
          hold = $urandom_range(30);
          if (p == stall_part) hold = stall_cycles;
          if (p == slow_part && slow_part_active) begin
            to_emit = 6;
            hold = 100;
          end
        end else if (!rel.enabled && disabled_walk_max != 0) begin
          // Discard walk of a disabled core: a release is done once the walk ends, a stop leaves
          // the record as it was, and the next release waits for the walk either way
          walk = $urandom_range(disabled_walk_max, 1);
          walking_q <= 1'b1;
          to_emit = 0;
          if (rel.kind == REL_RELEASE) done_q <= 1'b0;
        end else begin
          done_q <= 1'b1;
          to_emit = 0;
        end
      end else if (walking_q) begin
        if (walk > 1) begin
          walk--;
        end else begin
          walking_q <= 1'b0;
          done_q <= 1'b1;
        end
      end else if (!done_q && enabled) begin
        if (hold != 0) begin
          hold--;
        end else if (to_emit != 0) begin
          out_flit_t   flit;
          int unsigned copies;
          copies = $urandom_range(3, 1);
          flit.dests.delete();
          flit.step = step_q;
          flit.late = late_flits && (p == 5) && (to_emit == 1);
          flit.drain_at = mesh_now + ((slow_drain && to_emit == 1) ? 400 : 0);
          for (int d = 0; d < copies; d++) flit.dests.push_back($urandom_range(PARTS - 1));
          flit.dcount = copies;
          out_queue[p].push_back(flit);
          step_copies[step_q] += copies;
          sent_q <= sent_q + 1;
          to_emit--;
          if (p == slow_part && slow_part_active) hold = 40;
        end else begin
          done_q <= 1'b1;
        end
      end
    end
  end

  // Host-side helpers
  task automatic command(logic [1:0] kind, logic [STEP_W-1:0] value);
    @(negedge clk_host);
    cmd_kind  = kind;
    cmd_value = value;
    cmd_valid = 1'b1;
    do @(posedge clk_host); while (!cmd_ready);
    @(negedge clk_host);
    cmd_valid = 1'b0;
  endtask

  // Learning command as the host registers send it, the reward above the epoch length
  task automatic learn_command(logic [EPOCH_W-1:0] epoch, logic [REWARD_W-1:0] reward);
    command(2'd3, STEP_W'({reward, epoch}));
  endtask

  task automatic run_steps(int unsigned count);
    logic [7:0] runs_before;
    int unsigned guard = 0;
    runs_before = seen_runs;
    command(2'd0, count);
    while (seen_runs == runs_before && guard < 200000) begin
      @(posedge clk_host);
      guard++;
    end
    if (guard >= 200000) fail("run never finished");
    repeat (20) @(posedge clk_host);
  endtask

  // Core reset of one tile; the interface reports it a few mesh cycles longer, as the crossing does
  task automatic reset_core(int unsigned p);
    @(negedge clk_core[p]);
    rst_core_n[p] = 1'b0;
    ni_in_reset[p] = 1'b1;
    reset_step[p] = node_step[p];
    was_reset[p] = 1'b1;
    pending_enable[p] = 1'b0;
    repeat (5) @(negedge clk_core[p]);
    rst_core_n[p] = 1'b1;
    repeat (6) @(negedge clk_mesh);
    ni_in_reset[p] = 1'b0;
  endtask

  // Waits, sampled between edges so that a one-cycle message is seen whole
  task automatic wait_root_release(chw_release_kind_e kind, logic [STEP_W-1:0] step);
    if (node_step[0] >= step) begin
      fail($sformatf("release of step %0d went out before the sequence could wait for it", step));
      return;
    end
    do @(negedge clk_mesh); while (!(root_release && root_kind == kind && root_step == step));
  endtask

  task automatic wait_node_release(int unsigned p, logic [STEP_W-1:0] step);
    do @(negedge clk_mesh); while (!(down_release[p] && down_step[p] == step));
  endtask

  // The state of the termination-model counterexample: a disabled participant holds a release
  // its leaf has not taken while every other participant is done at that step.
  int unsigned overrun_state_cycles = 0;
  int unsigned overrun_watch = PARTS;

  always @(posedge clk_mesh) begin
    if (rst_mesh_n && overrun_watch < PARTS) begin
      bit others_done;
      others_done = 1'b1;
      for (int p = 0; p < PARTS; p++) begin
        if (p != overrun_watch && node_enable[p] &&
            !(part_record[p].done && part_record[p].step == node_step[overrun_watch]))
          others_done = 1'b0;
      end
      if ((release_valid[overrun_watch] || part_release_valid[overrun_watch]) &&
          !node_enable[overrun_watch] &&
          !ni_in_reset[overrun_watch] && others_done)
        overrun_state_cycles++;
    end
  end

  task automatic wait_any_root_release(output logic [STEP_W-1:0] step);
    do @(negedge clk_mesh); while (!root_release);
    step = root_step;
  endtask

  // Termination-model counterexample at a step boundary, with a leaf slow to take releases.
  // Participant 5 is disabled by an enable write that lands with a release and its leaf is held
  // while its first release as a disabled participant waits at the leaf, which holds the step,
  // then it is enabled again, reset as a release reaches its node, and enabled again, over a run
  // of ten steps.
  // The status can show a step before a participant has taken its release, so a test that holds
  // the next release waits for the participant itself
  task automatic part_wait_step(input int unsigned p, input logic [STEP_W-1:0] step);
    while (taken_steps[p].size() == 0 || taken_steps[p][$] < step) @(posedge clk_mesh);
  endtask

  task automatic status_answer_check(input string what, input logic [STEP_W-1:0] oldest);
    int unsigned answers_before;
    int unsigned guard;
    answers_before = answers_seen;
    @(negedge clk_mesh);
    status_request = 1'b1;
    @(negedge clk_mesh);
    status_request = 1'b0;
    guard = 0;
    while (answers_seen == answers_before && guard < 400) begin
      @(posedge clk_host);
      guard++;
    end
    repeat (60) @(posedge clk_host);
    if (answers_seen != answers_before + 1)
      fail($sformatf("%s: %0d records marked as answers for one request", what,
                     answers_seen - answers_before));
    else if (answer_step < oldest)
      fail($sformatf("%s: answer shows step %0d, the root had released %0d before the request",
                     what, answer_step, oldest));
  endtask

  task automatic directed_disable_boundary();
    localparam int unsigned PART = 5;
    localparam int unsigned STEPS = 10;
    logic [STEP_W-1:0] base;
    logic [STEP_W-1:0] step;
    int unsigned before_reset;
    int unsigned waiting;

    base = seen_step;
    overrun_watch = PART;
    stall_random[PART] = 1'b1;
    fork
      run_steps(STEPS);
      begin
        wait_root_release(REL_RELEASE, base + 2);
        pending_enable[PART] = 1'b0;

        wait_node_release(PART, base + 2);
        hold_release[PART] = 1'b1;
        waiting = 0;
        while (waiting < 100) begin
          @(negedge clk_mesh);
          waiting = part_release_valid[PART] ? waiting + 1 : 0;
        end
        for (int c = 0; c < 3000 && overrun_state_cycles < 200; c++) @(negedge clk_mesh);
        if (node_step[0] != node_step[PART] || !part_release_valid[PART])
          fail("a step closed while a disabled participant had a release waiting in its node");
        hold_release[PART] = 1'b0;

        wait_any_root_release(step);
        pending_enable[PART] = 1'b1;
        wait_node_release(PART, step + 2);
        before_reset = taken_steps[PART].size();
        reset_core(PART);
        wait_any_root_release(step);
        pending_enable[PART] = 1'b1;
        if (step + 1 >= base + STEPS) fail("the sequence ran past the end of the run");
      end
    join
    stall_random[PART] = 1'b0;
    overrun_watch = PARTS;
    for (int c = 0; c < 2000 && (release_valid[PART] || part_release_valid[PART]); c++)
      @(negedge clk_mesh);
    repeat (100) @(negedge clk_mesh);

    if (seen_step != base + STEPS) begin
      fail($sformatf("run of %0d ended at step %0d", STEPS, seen_step - base));
    end
    for (int k = 0; k < before_reset; k++) begin
      if (taken_steps[PART][k] != base + 1 + k || taken_kinds[PART][k] != REL_RELEASE) begin
        fail($sformatf("participant %0d did not take the release of step %0d", PART, base + 1 + k));
      end
    end
    if (before_reset < 4) fail($sformatf("only %0d releases before the reset", before_reset));
    if (taken_steps[PART].size() == 0 || taken_kinds[PART][$] != REL_STOP ||
        taken_steps[PART][$] != base + STEPS) begin
      fail($sformatf("participant %0d did not take the stop of the run", PART));
    end
    if (!expect_enabled[PART].exists(base + 2) || expect_enabled[PART][base+2])
      fail("the enable write did not land with the release of the boundary");
    if (overrun_state_cycles == 0)
      fail("a disabled participant never held a release while the others were done");
    $display("disabled participant held a release with the others done for %0d mesh cycles",
             overrun_state_cycles);
    if (!node_enable[PART]) fail("participant enabled again is not enabled after the run");
  endtask

  // Disabled participants slower than the mesh, with a discard walk after each release and stop
  // and a leaf slow to take them, in runs of quickly closing steps written back to back. The
  // first release of each run meets the stop of the last one, and one participant is enabled in
  // mid-run. Then every core is disabled.
  task automatic back_to_back_run(input int unsigned count);
    logic [7:0] runs_before;
    logic [STEP_W-1:0] base;
    int unsigned guard;
    runs_before = seen_runs;
    base = seen_step;
    command(2'd0, count);
    guard = 0;
    while (seen_runs == runs_before && guard < 200000) begin
      @(posedge clk_host);
      guard++;
    end
    if (guard >= 200000) fail("run never finished");
    if (seen_step != base + count)
      fail($sformatf("run of %0d ended after %0d steps", count, seen_step - base));
  endtask

  task automatic directed_disabled_lag();
    localparam int unsigned STEPS = 6;
    logic [STEP_W-1:0] base;

    quiet_all = 1'b1;
    disabled_walk_max = 40;
    walk_checks = 1'b1;
    for (int p = 0; p < TILES; p++) if (p % 3 == 2) stall_random[p] = 1'b1;

    // A few cores disabled while the array is stopped, so in force at once
    pending_enable[2] = 1'b0;
    pending_enable[5] = 1'b0;
    pending_enable[TILES-1] = 1'b0;
    repeat (4) @(posedge clk_mesh);
    for (int k = 0; k < 4; k++) back_to_back_run(STEPS);

    // Participant 5 enabled in mid-run, in force at the next release that reaches its node
    base = seen_step;
    fork
      back_to_back_run(STEPS);
      begin
        wait (released_step == base + 2);
        repeat ($urandom_range(20, 1)) @(negedge clk_mesh);
        pending_enable[5] = 1'b1;
      end
    join
    if (!node_enable[5]) fail("participant 5 not enabled after the run");
    if (!expect_enabled[5].exists(base + STEPS) || !expect_enabled[5][base+STEPS])
      fail("the enable write did not come into force within the run");

    // Every core disabled, runs back to back
    for (int p = 0; p < TILES; p++) pending_enable[p] = 1'b0;
    repeat (4) @(posedge clk_mesh);
    for (int k = 0; k < 6; k++) back_to_back_run(STEPS);

    // Every participant ends on the stop of the last run once its walk is over
    repeat (100) @(negedge clk_mesh);
    for (int c = 0; c < 4000 && (release_valid != '0 || part_release_valid != '0 ||
                                 part_walking != '0); c++)
      @(negedge clk_mesh);
    for (int p = 0; p < PARTS; p++) begin
      if (taken_steps[p].size() == 0 || taken_kinds[p][$] != REL_STOP ||
          taken_steps[p][$] != seen_step)
        fail($sformatf("participant %0d did not end on the stop of step %0d", p, seen_step));
      if (part_record[p].step != seen_step || !part_record[p].done)
        fail($sformatf("participant %0d ended at step %0d done %0b after a run ending at %0d", p,
                       part_record[p].step, part_record[p].done, seen_step));
    end
    $display("%0d closes checked, %0d first releases met a busy leaf", walk_closes,
             first_release_busy);
    if (walk_closes < 60) fail($sformatf("only %0d closes checked", walk_closes));
    if (first_release_busy == 0) fail("no first release of a run met a leaf still busy");

    walk_checks = 1'b0;
    for (int p = 0; p < TILES; p++) stall_random[p] = 1'b0;
  endtask

  // Enable cleared while participant 9 is still working on its step: it stays enabled and
  // counted until the next release, and the flits it sends after the write still count.
  task automatic directed_disable_mid_step();
    localparam int unsigned PART = 9;
    logic [ STEP_W-1:0] base;
    logic [COUNT_W-1:0] sent_at_write;
    logic [COUNT_W-1:0] sent_at_close;

    base = seen_step;
    slow_part = PART;
    slow_part_active = 1'b1;
    sent_at_close = '0;
    fork
      run_steps(3);
      begin
        do
        @(negedge clk_mesh);
        while (!(part_record[PART].step == base + 1 && !part_record[PART].done &&
                 part_record[PART].sent >= 2));
        sent_at_write = part_record[PART].sent;
        pending_enable[PART] = 1'b0;
        slow_part_active = 1'b0;
        while (!(down_release[PART] && down_step[PART] == base + 2)) begin
          if (!node_enable[PART]) fail("core enable cleared inside the step");
          @(negedge clk_mesh);
        end
        sent_at_close = part_record[PART].sent;
        if (!part_record[PART].done) fail("step closed before the disabled participant was done");
      end
    join

    if (seen_step != base + 3) fail($sformatf("run of 3 ended at step %0d", seen_step - base));
    if (sent_at_close <= sent_at_write) begin
      fail($sformatf(
           "no flit sent after the enable write (%0d before, %0d at the close)",
           sent_at_write,
           sent_at_close
           ));
    end
    $display("participant %0d sent %0d flits before the enable write and %0d after", PART,
             sent_at_write, sent_at_close - sent_at_write);
    if (!expect_enabled[PART].exists(base + 2) || expect_enabled[PART][base+2])
      fail("the enable clear did not come into force at the next release");
    if (node_enable[PART]) fail("participant still enabled after the run");
    pending_enable[PART] = 1'b1;
    slow_part = PARTS;
  endtask

  // Watchdog
  always @(posedge clk_mesh) begin
    if (mesh_now > WATCHDOG_CYCLES) begin
      $display("FAIL %s: watchdog expired after %0d mesh cycles", test_name, WATCHDOG_CYCLES);
      $fatal(1, "watchdog");
    end
  end

  // Sequence
  initial begin
    int unsigned worst;
    int unsigned measured;
    logic [7:0] timeouts_before;
    logic [7:0] runs_before;
    logic [STEP_W-1:0] base;
    logic [STEP_W-1:0] long_count;

    for (int p = 0; p < PARTS; p++) was_reset[p] = 1'b0;
    #20;
    rst_mesh_n = 1'b1;
    rst_host_n = 1'b1;
    rst_core_n = '1;
    pending_enable = '1;
    repeat (40) @(posedge clk_mesh);

    if (mode == "disable_boundary") begin
      directed_disable_boundary();
    end else if (mode == "disable_mid_step") begin
      directed_disable_mid_step();
    end else if (mode == "disabled_lag") begin
      directed_disabled_lag();
    end else if (mode != "regression") begin
      fail($sformatf("unknown mode %s", mode));
    end else begin
      // Run with a late flit in every step, measuring from the last delivery to the last release
      command(2'd2, 5000);
      late_flits = 1'b1;
      run_steps(10);
      late_flits = 1'b0;
      if (seen_step != 10) fail($sformatf("status shows step %0d after a run of 10", seen_step));
      if (seen_timeouts != 0) fail("watchdog fired in a normal run");
      worst = 0;
      measured = 0;
      for (int s = 2; s <= 10; s++) begin
        real cycles;
        if (!last_delivery_time.exists(s) || !release_time.exists(s + 1)) continue;
        if (release_takers[s+1] != PARTS)
          fail($sformatf("release after step %0d reached %0d participants", s, release_takers[s+1]
               ));
        cycles = (release_time[s+1] - last_delivery_time[s]) / mesh_period;
        $display("step %0d: last delivery to last release handshake %0.1f mesh cycles", s, cycles);
        if (int'(cycles + 0.999) > worst) worst = int'(cycles + 0.999);
        measured++;
      end
      if (measured < 5) begin
        fail($sformatf("only %0d steps gave a latency figure", measured));
      end else if (worst <= LATENCY_TARGET) begin
        $display("FIGURE %s %0d mesh_cycles target <= %0d", figure_name, worst, LATENCY_TARGET);
      end else begin
        $display("FIGURE %s %0d mesh_cycles target <= %0d MISS", figure_name, worst,
                 LATENCY_TARGET);
      end

      // Reset of a participant in mid-step; it stays disabled until enabled again
      learn_command(4'd3, 8'hA5);
      base = seen_step;
      fork
        run_steps(6);
        begin
          wait (seen_step == base + 2);
          repeat ($urandom_range(40, 5)) @(posedge clk_mesh);
          reset_core(5);
          reset_core(10);
          repeat (100) @(posedge clk_mesh);
          if (node_enable[5]) fail("participant 5 enabled again without a host write");
          wait (seen_step == base + 4);
          pending_enable[5]  = 1'b1;
          pending_enable[10] = 1'b1;
          if (node_enable[5]) fail("core enable took effect inside a step");
        end
      join
      if (!node_enable[5] || !node_enable[10]) fail("core enable did not take effect at a release");

      // With no run active, an enable write is in force at once
      if (node_running != '0) fail("a node still counts a run as active after the stop");
      pending_enable[7] = 1'b0;
      repeat (3) @(posedge clk_mesh);
      if (node_enable[7]) fail("core enable clear not in force at once while stopped");
      pending_enable[7] = 1'b1;
      repeat (3) @(posedge clk_mesh);
      if (!node_enable[7]) fail("core enable set not in force at once while stopped");

      // Core enable cleared while the core is busy: it finishes this step and sits out the next
      slow_part = 9;
      slow_part_active = 1'b1;
      base = seen_step;
      fork
        run_steps(3);
        begin
          wait (seen_step == base + 1);
          repeat (30) @(posedge clk_mesh);
          pending_enable[9] = 1'b0;
          repeat (20) @(posedge clk_mesh);
          if (!node_enable[9]) fail("core enable cleared inside a step");
          slow_part_active = 1'b0;
        end
      join
      if (node_enable[9]) fail("core enable clear did not take effect at a release");
      pending_enable[9] = 1'b1;

      // Done published while the last flit still waits to leave the interface, with learning
      // commands landing at random points of the run
      slow_drain = 1'b1;
      fork
        run_steps(4);
        for (int k = 0; k < 6; k++) begin
          repeat ($urandom_range(400, 20)) @(posedge clk_host);
          learn_command(EPOCH_W'($urandom_range(EPOCH_MAX, 1)), REWARD_W'($urandom));
        end
      join
      slow_drain = 1'b0;

      // A participant slow to take its release holds the step, even after a step with no flits
      quiet_part = 6;
      base = seen_step;
      fork
        run_steps(3);
        begin
          wait (seen_step == base + 1);
          part_wait_step(6, base + 1);
          hold_release[6] = 1'b1;
          wait (node_step[6] == base + 2);
          repeat (300) @(posedge clk_mesh);
          if (!part_release_valid[6]) fail("the held release never reached participant 6");
          if (node_step[0] != base + 2)
            fail("a step closed while a participant had not taken its release");
          hold_release[6] = 1'b0;
        end
      join
      quiet_part = PARTS;

      // A disabled participant slow to take its release holds the step, and is reset meanwhile
      pending_enable[11] = 1'b0;
      run_steps(1);
      base = seen_step;
      fork
        run_steps(4);
        begin
          hold_release[11] = 1'b1;
          wait (node_step[0] == base + 1);
          repeat (200) @(posedge clk_mesh);
          if (node_step[0] != base + 1)
            fail("a step closed while a disabled participant had not taken its release");
          if (!part_release_valid[11]) fail("no release waits at the leaf of participant 11");
          reset_core(11);
          repeat (20) @(posedge clk_mesh);
          hold_release[11] = 1'b0;
        end
      join
      pending_enable[11] = 1'b1;

      // A release waiting for a participant that is then reset is never delivered to it
      base = seen_step;
      fork
        run_steps(3);
        begin
          wait (seen_step == base + 1);
          part_wait_step(6, base + 1);
          hold_release[6] = 1'b1;
          wait (node_step[6] == base + 2);
          repeat (30) @(posedge clk_mesh);
          if (!part_release_valid[6]) fail("the held release never reached participant 6");
          reset_core(6);
          repeat (20) @(posedge clk_mesh);
          hold_release[6]   = 1'b0;
          pending_enable[6] = 1'b1;
        end
      join

      // Watchdog: one participant holds its done well past the limit
      command(2'd2, 300);
      timeouts_before = seen_timeouts;
      stall_part = 3;
      stall_cycles = 600;
      run_steps(2);
      stall_part = PARTS;
      repeat (40) @(posedge clk_host);
      if (seen_timeouts == timeouts_before) fail("watchdog did not fire");
      if (seen_timeouts - timeouts_before > 2) fail("watchdog fired more than once a step");

      command(2'd2, 0);
      timeouts_before = seen_timeouts;
      run_steps(3);
      if (seen_timeouts != timeouts_before) fail("watchdog fired while switched off");

      // Status requests: one request of a cycle gives exactly one record marked as an answer,
      // which shows the stopped root's step, and in a run no step older than the last release
      // before the request
      repeat (20) @(posedge clk_host);
      for (int k = 0; k < 4; k++) status_answer_check("root stopped", seen_step);
      base = seen_step;
      fork
        run_steps(8);
        for (int k = 0; k < 5; k++) begin
          wait (released_step >= base + 1 + k);
          repeat ($urandom_range(120, 1)) @(posedge clk_mesh);
          status_answer_check("root running", released_step);
        end
      join
      $display("INFO %0d records marked as answers", answers_seen);

      // Long runs held in their first step
      // A count whose low half is zero borrows from its high half, so after the first release the
      // root must show N-1 steps left, and a stop then ends the run after that step.
      for (int k = 0; k < 2; k++) begin
        long_count = (k == 0) ? STEP_W'(32'h0002_0000) : STEP_W'(32'h8000_0000);
        base = seen_step;
        runs_before = seen_runs;
        hold_release[4] = 1'b1;
        command(2'd0, long_count);
        wait (seen_step == base + 1);
        repeat (40) @(posedge clk_host);
        if (seen_steps_left != long_count - 1)
          fail($sformatf("run of %0d shows %0d steps left after its first release", long_count,
                         seen_steps_left));
        command(2'd1, 0);
        repeat (40) @(posedge clk_host);
        hold_release[4] = 1'b0;
        wait (seen_runs != runs_before);
        repeat (20) @(posedge clk_host);
        if (seen_step != base + 1)
          fail($sformatf("stopped long run ended at step %0d", seen_step - base));
        if (seen_steps_left != '0)
          fail($sformatf("%0d steps left after a stopped run", seen_steps_left));
      end
    end

    // Every release carried the fields, and the learning build carried commanded values
    if (mode == "regression") begin
      if (learn_commands != 7) fail($sformatf("root took %0d learning commands of 7", learn_commands));
      if (learn_checked == 0) fail("no release had its epoch length and reward checked");
      if (LEARNING && learn_nonzero == 0) fail("no release carried a commanded epoch length");
      $display("learning fields checked on %0d releases, %0d of them non-zero", learn_checked,
               learn_nonzero);
    end

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
