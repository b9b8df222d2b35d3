`timescale 1ns / 1ps
// Barrier leaf and core sequencer: a release held by the leaf across a mesh reset, with the reset,
// the core's reset flag and the end of the core's busy phase in every order, cycle by cycle

module tb_leaf_release;
  import chw_pkg::*;

  // Steps of the run that the mesh reset aborts, and the first step of the next run
  localparam int unsigned BUSY_STEP = 6;
  localparam int unsigned OLD_STEP = 7;
  localparam int unsigned NEW_STEP = 1;

  // The core offers its first event to the accumulators 12 cycles after integrate starts, and an
  // update takes at least 128 cycles. The stubs below are quicker than that on purpose.
  localparam int unsigned INTEGRATE_CYCLES = 12;
  localparam int unsigned UPDATE_CYCLES = 20;
  localparam int unsigned RUN_LIMIT = 2000;

  // Knobs
  string test_name = "tb_leaf_release";
  realtime core_period = 2.5;
  realtime mesh_period = 1.667;
  realtime core_phase = 0.37;
  int unsigned seed = 1;

  int unsigned errors = 0;
  int unsigned cases = 0;
  int unsigned old_taken_before = 0;
  int unsigned old_dropped = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t %s", $realtime, message);
  endfunction

  // Clocks and resets
  logic clk_core = 1'b0;
  logic clk_mesh = 1'b0;
  // Both resets are driven here, asserted at any time and released at a clock edge, as the tile
  // gets them
  logic rst_core_n = 1'b0;
  logic rst_mesh_n = 1'b0;

  initial begin
    #(core_phase);
    forever #(core_period / 2.0) clk_core = ~clk_core;
  end

  initial begin
    forever #(mesh_period / 2.0) clk_mesh = ~clk_mesh;
  end

  // Devices under test
  chw_leaf_rec_t core_leaf_record;
  logic          leaf_core_release_valid;
  chw_release_t  leaf_core_release;
  logic          core_leaf_release_ready;
  logic          leaf_node_record_valid;
  chw_leaf_rec_t leaf_node_record;
  logic          node_leaf_release_valid = 1'b0;
  chw_release_t  node_leaf_release = '0;
  logic          leaf_node_release_ready;

  chw_barrier_leaf u_leaf (
      .clk_core               (clk_core),
      .rst_core_n             (rst_core_n),
      .core_leaf_record       (core_leaf_record),
      .leaf_core_release_valid(leaf_core_release_valid),
      .leaf_core_release      (leaf_core_release),
      .core_leaf_release_ready(core_leaf_release_ready),
      .clk_mesh               (clk_mesh),
      .rst_mesh_n             (rst_mesh_n),
      .leaf_node_record_valid (leaf_node_record_valid),
      .leaf_node_record       (leaf_node_record),
      .node_leaf_release_valid(node_leaf_release_valid),
      .node_leaf_release      (node_leaf_release),
      .leaf_node_release_ready(leaf_node_release_ready)
  );

  // The mesh-side reset flag as the core's network interface gives it, driven here at core edges
  logic mesh_in_reset = 1'b0;
  logic seq_syn_start;
  logic [STEP_W-1:0] seq_syn_step;
  logic [COUNT_W-1:0] seq_syn_needed;
  logic seq_syn_discard;
  logic syn_seq_done = 1'b0;
  logic seq_lane_start;
  logic [STEP_W-1:0] seq_lane_step;
  logic lanes_seq_done = 1'b0;
  logic seq_mgmt_active;
  logic [STEP_W-1:0] seq_mgmt_step;
  logic seq_mgmt_enabled;
  logic [CORE_PHASE_W-1:0] seq_mgmt_phase;
  logic seq_mgmt_done;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_step_count;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_total_count;
  logic [EPOCH_POS_W-1:0] seq_learn_epoch_pos;
  logic seq_learn_active;
  logic [EPOCH_W-1:0] seq_learn_epoch_len;
  logic [REWARD_W-1:0] seq_learn_reward;
  logic seq_learn_sweep_start;

  chw_core_seq u_seq (
      .clk                    (clk_core),
      .rst_n                  (rst_core_n),
      .leaf_core_release_valid(leaf_core_release_valid),
      .leaf_core_release      (leaf_core_release),
      .core_leaf_release_ready(core_leaf_release_ready),
      .core_leaf_record       (core_leaf_record),
      .ni_core_mesh_in_reset  (mesh_in_reset),
      .seq_syn_start          (seq_syn_start),
      .seq_syn_step           (seq_syn_step),
      .seq_syn_needed         (seq_syn_needed),
      .seq_syn_discard        (seq_syn_discard),
      .syn_seq_done           (syn_seq_done),
      .syn_seq_spikes         ('0),
      .syn_seq_collisions     ('0),
      .syn_seq_events         ('0),
      .syn_seq_stalls         ('0),
      .acc_seq_idle           (1'b1),
      .seq_lane_start         (seq_lane_start),
      .seq_lane_step          (seq_lane_step),
      .lanes_seq_done         (lanes_seq_done),
      .lanes_seq_fired        ('0),
      .emit_seq_done          (lanes_seq_done),
      .emit_seq_flits         ('0),
      .mgmt_seq_hold          (1'b0),
      .mgmt_seq_init          (1'b0),
      .seq_mgmt_active        (seq_mgmt_active),
      .seq_mgmt_step          (seq_mgmt_step),
      .seq_mgmt_enabled       (seq_mgmt_enabled),
      .seq_mgmt_phase         (seq_mgmt_phase),
      .seq_mgmt_done          (seq_mgmt_done),
      .seq_mgmt_step_count    (seq_mgmt_step_count),
      .seq_mgmt_total_count   (seq_mgmt_total_count),
      .seq_learn_epoch_pos    (seq_learn_epoch_pos),
      .seq_learn_active       (seq_learn_active),
      .seq_learn_epoch_len    (seq_learn_epoch_len),
      .seq_learn_reward       (seq_learn_reward),
      .seq_learn_sweep_start  (seq_learn_sweep_start)
  );

  // Datapath stubs
  // Integrate ends INTEGRATE_CYCLES after its start, and update UPDATE_CYCLES after its start. The
  // case can hold the integrate of BUSY_STEP and end it at a cycle of its choice.
  bit hold_integrate = 1'b0;
  bit end_integrate = 1'b0;
  int unsigned integrate_count = 0;
  int unsigned update_count = 0;
  bit integrating = 1'b0;
  bit updating = 1'b0;
  bit held;

  always @(posedge clk_core) begin
    syn_seq_done <= 1'b0;
    lanes_seq_done <= 1'b0;
    if (!rst_core_n) begin
      integrating <= 1'b0;
      updating <= 1'b0;
    end else begin
      held = hold_integrate && (seq_syn_step == STEP_W'(BUSY_STEP));
      if (seq_syn_start) begin
        integrating <= 1'b1;
        integrate_count <= 0;
      end else if (integrating) begin
        integrate_count <= integrate_count + 1;
        if ((!held && (integrate_count + 2 >= INTEGRATE_CYCLES)) || end_integrate) begin
          syn_seq_done <= 1'b1;
          integrating <= 1'b0;
        end
      end
      if (seq_lane_start) begin
        updating <= 1'b1;
        update_count <= 0;
      end else if (updating) begin
        update_count <= update_count + 1;
        if (update_count + 2 >= UPDATE_CYCLES) begin
          lanes_seq_done <= 1'b1;
          updating <= 1'b0;
        end
      end
    end
  end

  // Barrier node: offers one release at a time and drops it when the mesh side is reset
  chw_release_t node_queue[$];

  always @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      node_leaf_release_valid <= 1'b0;
      node_queue.delete();
    end else begin
      if (node_leaf_release_valid && leaf_node_release_ready) begin
        node_leaf_release_valid <= 1'b0;
      end else if (!node_leaf_release_valid && (node_queue.size() != 0)) begin
        node_leaf_release_valid <= 1'b1;
        node_leaf_release <= node_queue.pop_front();
      end
    end
  end

  // The busy step finds the core disabled, so its walk ends the step and the core is idle at once
  function automatic chw_release_t release_of(input int unsigned step);
    return '{
        learn_epoch: '0,
        learn_reward: '0,
        kind: REL_RELEASE,
        step: STEP_W'(step),
        delivered: '0,
        enabled: step != BUSY_STEP
    };
  endfunction

  // Monitor
  // The case marks the mesh reset's assertion. From the first core edge at which the sequencer
  // sees the flag after it, no release of the aborted run may be taken. A release of the aborted
  // run taken before that edge must not reach update or done after the assertion.
  string case_name = "start";
  bit mesh_reset_asserted = 1'b0;
  bit flag_seen = 1'b0;
  int unsigned old_takes = 0;
  int unsigned new_takes = 0;
  int unsigned busy_takes = 0;
  int unsigned running_step = 0;

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      if (mesh_reset_asserted && mesh_in_reset) flag_seen <= 1'b1;
      if (leaf_core_release_valid && core_leaf_release_ready) begin
        running_step = leaf_core_release.step;
        case (leaf_core_release.step)
          STEP_W'(OLD_STEP): begin
            old_takes++;
            if (flag_seen || (mesh_reset_asserted && mesh_in_reset)) begin
              fail({case_name, ": release of the aborted run taken after the core saw the reset"});
            end
          end
          STEP_W'(NEW_STEP): new_takes++;
          STEP_W'(BUSY_STEP): busy_takes++;
          default: begin
            fail($sformatf("%s: release of step %0d taken", case_name, leaf_core_release.step));
          end
        endcase
      end
      if (mesh_reset_asserted && (running_step == OLD_STEP)) begin
        if (seq_lane_start) begin
          fail({case_name, ": update started for the aborted run after the reset"});
        end
        if (core_leaf_record.done && (core_leaf_record.step == STEP_W'(OLD_STEP))) begin
          fail({case_name, ": record done for the aborted run after the reset"});
        end
      end
    end
  end

  task automatic core_edges(input int count);
    repeat (count) @(posedge clk_core);
  endtask

  // One case. The leaf takes the release of step OLD_STEP while the sequencer cannot take it, and
  // from the third core edge after that the mesh reset is asserted phase quarters of a core period
  // later. The sequencer becomes ready ready_edge core edges from that third edge, and the flag
  // rises flag_delay core edges after the assertion (-1: at the assertion, before any core edge).
  // What holds the sequencer off depends on the mode:
  //   MODE_BUSY: a step of the old run, with the flag down until it rises
  //   MODE_FLAG: the flag, up from before the release as after a core reset, through the reset
  //   MODE_DIP:  the flag as after a core reset, falling as that restart ends just before the
  //              reset is seen and rising again for the reset
  // The flag stays up for at least a core cycle after the assertion, and falls flag_tail core
  // edges after the reset ends.
  typedef enum int {
    MODE_BUSY,
    MODE_FLAG,
    MODE_DIP
  } mode_e;

  bit mesh_released;

  task automatic run_case(input mode_e mode, input int phase, input int ready_edge,
                          input int flag_delay, input int reset_cycles, input int flag_tail);
    string name;
    int unsigned old_before;
    int unsigned new_before;
    int unsigned waited;

    name = $sformatf("%s phase %0d ready_edge %0d flag_delay %0d reset %0d tail %0d",
                     mode.name(), phase, ready_edge, flag_delay, reset_cycles, flag_tail);
    case_name = name;
    old_before = old_takes;
    new_before = new_takes;
    cases++;

    // Sequencer held off
    @(posedge clk_core);
    if (mode == MODE_BUSY) begin
      hold_integrate <= 1'b1;
      node_queue.push_back(release_of(BUSY_STEP));
      while (!integrating) @(posedge clk_core);
    end else begin
      mesh_in_reset <= 1'b1;
    end

    // The release of the old run reaches the core side of the leaf and waits there
    node_queue.push_back(release_of(OLD_STEP));
    while (!leaf_core_release_valid) @(posedge clk_core);
    if (leaf_core_release.step != STEP_W'(OLD_STEP)) fail({name, ": wrong release held"});

    // The reset, the flag and the sequencer's readiness
    mesh_released = 1'b0;
    fork
      begin
        core_edges(3);
        #(real'(phase) * core_period / 4.0 + 0.01);
        rst_mesh_n = 1'b0;
        mesh_reset_asserted = 1'b1;
        repeat (reset_cycles) @(posedge clk_mesh);
        rst_mesh_n <= 1'b1;
        @(posedge clk_mesh);
        mesh_released = 1'b1;
      end
      begin
        core_edges(3);
        #(real'(phase) * core_period / 4.0 + 0.01);
        if (mode != MODE_FLAG) begin
          if (flag_delay < 0) begin
            mesh_in_reset = 1'b1;
          end else begin
            core_edges(flag_delay);
            mesh_in_reset <= 1'b1;
          end
        end
        core_edges(1);
        wait (mesh_released);
        core_edges(flag_tail);
        mesh_in_reset <= 1'b0;
      end
      begin
        if (mode == MODE_BUSY) begin
          core_edges(3 + ready_edge);
          end_integrate <= 1'b1;
          @(posedge clk_core);
          end_integrate <= 1'b0;
        end else if (mode == MODE_DIP) begin
          core_edges(3 + ready_edge);
          mesh_in_reset <= 1'b0;
        end
      end
    join
    hold_integrate <= 1'b0;
    core_edges(INTEGRATE_CYCLES + UPDATE_CYCLES + 20);
    if (integrating || updating || seq_mgmt_active) fail({name, ": a phase still runs"});
    if (leaf_core_release_valid) fail({name, ": a release is still offered"});
    if (old_takes == old_before) old_dropped++;
    else old_taken_before++;

    // The next run's first release runs to done
    mesh_reset_asserted = 1'b0;
    flag_seen = 1'b0;
    node_queue.push_back(release_of(NEW_STEP));
    waited = 0;
    while (!(core_leaf_record.done && (core_leaf_record.step == STEP_W'(NEW_STEP)))) begin
      @(posedge clk_core);
      waited++;
      if (waited > RUN_LIMIT) begin
        fail({name, ": the next run's release did not run"});
        break;
      end
    end
    if (new_takes != new_before + 1) begin
      fail($sformatf("%s: next run's release taken %0d times", name, new_takes - new_before));
    end
    core_edges(5);
  endtask

  // A release of the next run that reaches the core while it still sees the flag, as after a core
  // reset, waits for the flag to fall and then runs
  task automatic run_live_during_flag(input int flag_tail);
    int unsigned new_before;
    int unsigned waited;
    new_before = new_takes;
    @(posedge clk_core);
    mesh_in_reset <= 1'b1;
    node_queue.push_back(release_of(NEW_STEP));
    while (!leaf_core_release_valid) @(posedge clk_core);
    core_edges(flag_tail);
    if (new_takes != new_before) fail("release taken while the core sees the flag");
    mesh_in_reset <= 1'b0;
    waited = 0;
    while (!(core_leaf_record.done && (core_leaf_record.step == STEP_W'(NEW_STEP)))) begin
      @(posedge clk_core);
      waited++;
      if (waited > RUN_LIMIT) begin
        fail("a release held while the core saw the flag did not run after it");
        break;
      end
    end
    core_edges(5);
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("core_period=%f", core_period));
    void'($value$plusargs("mesh_period=%f", mesh_period));
    void'($value$plusargs("core_phase=%f", core_phase));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("INFO %s: core %0.3f ns, mesh %0.3f ns", test_name, core_period, mesh_period);

    #(3 * core_period + 3 * mesh_period);
    @(posedge clk_core);
    rst_core_n <= 1'b1;
    @(posedge clk_mesh);
    rst_mesh_n <= 1'b1;
    core_edges(10);

    for (int tail = 0; tail <= 12; tail += 6) run_live_during_flag(tail);

    for (int phase = 0; phase < 4; phase++) begin
      for (int ready_edge = -2; ready_edge <= 5; ready_edge++) begin
        for (int flag_delay = -1; flag_delay <= 4; flag_delay++) begin
          run_case(MODE_BUSY, phase, ready_edge, flag_delay, (flag_delay[0] == 1'b0) ? 1 : 37,
                   (ready_edge + phase) % 2 == 0 ? 0 : 9);
          if (ready_edge <= 0) begin
            run_case(MODE_DIP, phase, ready_edge, flag_delay, (flag_delay[0] == 1'b0) ? 37 : 1,
                     (ready_edge + phase) % 2 == 0 ? 9 : 0);
          end
        end
      end
      for (int tail = 0; tail <= 9; tail += 9) begin
        run_case(MODE_FLAG, phase, 0, 0, 1, tail);
        run_case(MODE_FLAG, phase, 0, 0, 37, tail);
      end
    end

    $display("INFO %0d cases: release of the aborted run taken before the reset in %0d, dropped in %0d",
             cases, old_taken_before, old_dropped);
    if (old_taken_before == 0) fail("no case took the old release before the reset");
    if (old_dropped == 0) fail("no case dropped the old release");
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    #(2_000_000 * mesh_period);
    $display("FAIL %s: watchdog", test_name);
    $fatal(1, "watchdog");
  end

  logic unused_tb;
  assign unused_tb = ^{leaf_node_record_valid, leaf_node_record, seq_syn_step, seq_syn_needed,
                       seq_syn_discard, seq_lane_step, seq_mgmt_step, seq_mgmt_enabled,
                       seq_mgmt_phase, seq_mgmt_done, seq_mgmt_step_count, seq_mgmt_total_count,
                       seq_learn_epoch_pos, seq_learn_active, seq_learn_epoch_len,
                       seq_learn_reward, seq_learn_sweep_start};

endmodule
