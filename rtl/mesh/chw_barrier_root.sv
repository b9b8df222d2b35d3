// Root of the barrier tree at tile (0,0), with run control from the host.
// While a run is active it sends one sample round at a time down the tree, through the node of
// tile (0,0) and the host's node. Step s closes after two consecutive rounds in which every
// participant is done, the expected and received sums are equal, and both sums are the same in
// both rounds. It then releases step s+1, or sends a stop once the run count is used up.

module chw_barrier_root
  import chw_pkg::*;
#(
    parameter bit LEARNING = 1'b0,
    parameter int unsigned SUM_W = BARRIER_SUM_W,
    localparam int unsigned HALF_STEP_W = STEP_W / 2
) (
    input logic clk_mesh,
    input logic rst_mesh_n,

    // Down the tree
    output logic                             root_node_sample,
    output logic                             root_node_release,
    output chw_release_kind_e                root_node_kind,
    output logic              [  STEP_W-1:0] root_node_step,
    output logic              [ EPOCH_W-1:0] root_node_epoch,
    output logic              [REWARD_W-1:0] root_node_reward,

    // Answer of the node of tile (0,0)
    input logic             tile_root_valid,
    input logic             tile_root_done,
    input logic [SUM_W-1:0] tile_root_expected,
    input logic [SUM_W-1:0] tile_root_received,

    // Answer of the host's node
    input logic             host_root_valid,
    input logic             host_root_done,
    input logic [SUM_W-1:0] host_root_expected,
    input logic [SUM_W-1:0] host_root_received,

    // Run commands from the host
    input  logic                       host_root_cmd_valid,
    input  logic [ROOT_CMD_KIND_W-1:0] host_root_cmd_kind,
    input  logic [         STEP_W-1:0] host_root_cmd_value,
    output logic                       root_host_cmd_ready,

    // Run status toward the host, published continuously, and the host asking for it
    output logic                          root_host_status_valid,
    output logic                          root_host_status_running,
    output logic [            STEP_W-1:0] root_host_status_step,
    output logic [            STEP_W-1:0] root_host_status_steps_left,
    output logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_runs,
    output logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_timeouts,
    output logic                          root_host_status_answer,
    input  logic                          host_root_status_ready,
    input  logic                          host_root_status_request,

    // Watchdog expired in the current step
    output logic root_timeout
);

  // Run state
  logic running_q;
  logic [STEP_W-1:0] step_q;
  logic [STEP_W-1:0] steps_left_q;
  logic [STEP_W-1:0] watchdog_limit_q;
  logic timeout_q;
  logic [ROOT_EVENT_COUNT_W-1:0] runs_q;
  logic [ROOT_EVENT_COUNT_W-1:0] timeouts_q;

  // Round state
  logic round_busy_q;
  logic tile_seen_q;
  logic host_seen_q;
  logic tile_done_q;
  logic host_done_q;
  logic [SUM_W-1:0] tile_expected_q;
  logic [SUM_W-1:0] tile_received_q;
  logic [SUM_W-1:0] host_expected_q;
  logic [SUM_W-1:0] host_received_q;
  // An answer holds four partial sums of PART_W bits, one for each byte of the counts. The
  // total of a round needs TOTAL_W bits.
  localparam int unsigned SUM_PARTS = BARRIER_SUM_PARTS;
  localparam int unsigned PART_W = SUM_W / SUM_PARTS;
  localparam int unsigned CHUNK_W = COUNT_W / SUM_PARTS;
  localparam int unsigned PAIR_W = PART_W + CHUNK_W + 2;
  localparam int unsigned TOTAL_W = COUNT_W + TILE_INDEX_W + 1;
  localparam int unsigned LOW_W = 2 * CHUNK_W;
  localparam int unsigned MID_W = PAIR_W - LOW_W;
  localparam int unsigned HIGH_W = TOTAL_W - LOW_W - MID_W;

  logic previous_good_q;
  logic [TOTAL_W-1:0] previous_expected_q;
  logic [TOTAL_W-1:0] previous_received_q;

  logic round_answered;
  logic round_added_q;
  logic round_paired_q;
  logic round_totaled_q;
  logic [SUM_PARTS-1:0][PART_W:0] expected_part_q;
  logic [SUM_PARTS-1:0][PART_W:0] received_part_q;
  logic [1:0][PAIR_W-1:0] expected_pair_q;
  logic [1:0][PAIR_W-1:0] received_pair_q;
  logic [LOW_W-1:0] expected_low_q;
  logic [LOW_W-1:0] received_low_q;
  logic [MID_W:0] expected_mid_q;
  logic [MID_W:0] received_mid_q;
  logic [HIGH_W-1:0] expected_high_q;
  logic [HIGH_W-1:0] received_high_q;
  logic [HIGH_W-1:0] expected_high_next_q;
  logic [HIGH_W-1:0] received_high_next_q;
  logic [TOTAL_W-1:0] round_expected;
  logic [TOTAL_W-1:0] round_received;
  logic round_end_q;
  logic round_done_q;
  logic round_balanced;
  logic round_repeated;
  logic round_good;
  logic round_good_q;
  logic round_close_q;
  logic step_close;
  logic run_start;
  logic send_release;
  logic send_stop;
  logic send_sample;

  // Commands
  // A command is taken into registers and applied in the next cycle. It is never taken in the
  // last three cycles of a round, so it is applied neither at the compare nor at the close, a run
  // is never started or changed in the middle of a stop, and the step counts it changes have
  // settled when a step closes. The ready is a flop set from the
  // round's flags a cycle ahead, because a ready decoded from the close and a command applied
  // from the ports would both miss the period. A command is taken no earlier than its second cycle
  // of valid, so the zero test and the decrement of its value come from flops.
  logic command_take;
  logic command_q;
  logic command_waited_q;
  logic [ROOT_CMD_KIND_W-1:0] command_kind_q;
  logic [STEP_W-1:0] command_value_q;
  logic [HALF_STEP_W:0] command_low_less_q;
  logic [STEP_W-1:HALF_STEP_W] command_high_less_q;
  logic command_low_zero_q;
  logic command_high_zero_q;
  logic [STEP_W-1:0] command_less;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      command_waited_q <= 1'b0;
      command_q <= 1'b0;
    end else begin
      command_waited_q <= host_root_cmd_valid && !command_take && !round_added_q &&
          !round_paired_q && !round_totaled_q;
      command_q <= command_take;
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (command_take) begin
      command_kind_q  <= host_root_cmd_kind;
      command_value_q <= host_root_cmd_value;
    end
  end

  always_ff @(posedge clk_mesh) begin
    command_low_less_q  <= {1'b0, host_root_cmd_value[HALF_STEP_W-1:0]} - 1'b1;
    command_high_less_q <= host_root_cmd_value[STEP_W-1:HALF_STEP_W] - 1'b1;
    command_low_zero_q  <= (host_root_cmd_value[HALF_STEP_W-1:0] == '0);
    command_high_zero_q <= (host_root_cmd_value[STEP_W-1:HALF_STEP_W] == '0);
  end

  // The low half's borrow picks the high half
  assign command_less = {
    command_low_less_q[HALF_STEP_W] ? command_high_less_q : command_value_q[STEP_W-1:HALF_STEP_W],
    command_low_less_q[HALF_STEP_W-1:0]
  };

  assign root_host_cmd_ready = command_waited_q;
  assign command_take = host_root_cmd_valid && command_waited_q;
  assign run_start = command_q && (command_kind_q == ROOT_CMD_RUN) && !running_q &&
      !(command_low_zero_q && command_high_zero_q);

  // Round results
  // The answers are registered and their partial sums added, byte by byte, in the next cycle.
  // The bytes are then combined in pairs, in the cycle after that into the totals, and the
  // registered totals are compared in the next cycle, where the whole close decision is made
  // and registered. The step closes from that flop. A compare behind the total's carry chain,
  // and a close decoded from several flops that then enabled every run register, would both
  // miss the period.
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      tile_seen_q <= 1'b0;
      host_seen_q <= 1'b0;
    end else if (round_answered) begin
      tile_seen_q <= 1'b0;
      host_seen_q <= 1'b0;
    end else begin
      if (tile_root_valid) begin
        tile_seen_q <= 1'b1;
      end
      if (host_root_valid) begin
        host_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (tile_root_valid) begin
      tile_done_q     <= tile_root_done;
      tile_expected_q <= tile_root_expected;
      tile_received_q <= tile_root_received;
    end
    if (host_root_valid) begin
      host_done_q     <= host_root_done;
      host_expected_q <= host_root_expected;
      host_received_q <= host_root_received;
    end
  end

  assign round_answered = tile_seen_q && host_seen_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      round_added_q   <= 1'b0;
      round_paired_q  <= 1'b0;
      round_totaled_q <= 1'b0;
      round_end_q     <= 1'b0;
    end else begin
      round_added_q   <= round_answered;
      round_paired_q  <= round_added_q;
      round_totaled_q <= round_paired_q;
      round_end_q     <= round_totaled_q;
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (round_answered) begin
      round_done_q <= tile_done_q && host_done_q;
      for (int k = 0; k < SUM_PARTS; k++) begin
        expected_part_q[k] <= (PART_W + 1)'(tile_expected_q[k*PART_W+:PART_W]) +
            (PART_W + 1)'(host_expected_q[k*PART_W+:PART_W]);
        received_part_q[k] <= (PART_W + 1)'(tile_received_q[k*PART_W+:PART_W]) +
            (PART_W + 1)'(host_received_q[k*PART_W+:PART_W]);
      end
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (round_added_q) begin
      for (int pair = 0; pair < 2; pair++) begin
        expected_pair_q[pair] <= PAIR_W'(expected_part_q[2*pair]) +
            (PAIR_W'(expected_part_q[2*pair+1]) << CHUNK_W);
        received_pair_q[pair] <= PAIR_W'(received_part_q[2*pair]) +
            (PAIR_W'(received_part_q[2*pair+1]) << CHUNK_W);
      end
    end
  end

  // Totals
  // The total is the low pair plus the high pair shifted up by LOW_W. Its top bits are the high
  // pair's, kept both as they are and plus one, and the carry of the middle add picks one in the
  // next cycle, so no carry chain here is longer than 14 bits.
  always_ff @(posedge clk_mesh) begin
    if (round_paired_q) begin
      expected_low_q <= expected_pair_q[0][LOW_W-1:0];
      received_low_q <= received_pair_q[0][LOW_W-1:0];
      expected_mid_q <= (MID_W + 1)'(expected_pair_q[0][PAIR_W-1:LOW_W]) +
          (MID_W + 1)'(expected_pair_q[1][MID_W-1:0]);
      received_mid_q <= (MID_W + 1)'(received_pair_q[0][PAIR_W-1:LOW_W]) +
          (MID_W + 1)'(received_pair_q[1][MID_W-1:0]);
      expected_high_q <= expected_pair_q[1][MID_W+:HIGH_W];
      received_high_q <= received_pair_q[1][MID_W+:HIGH_W];
      expected_high_next_q <= expected_pair_q[1][MID_W+:HIGH_W] + 1'b1;
      received_high_next_q <= received_pair_q[1][MID_W+:HIGH_W] + 1'b1;
    end
  end

  assign round_expected = {
    expected_mid_q[MID_W] ? expected_high_next_q : expected_high_q,
    expected_mid_q[MID_W-1:0],
    expected_low_q
  };
  assign round_received = {
    received_mid_q[MID_W] ? received_high_next_q : received_high_q,
    received_mid_q[MID_W-1:0],
    received_low_q
  };

  // Comparisons and close
  // No command is applied at the compare or at the close, so running_q and previous_good_q seen
  // here still hold in the cycle of the close.
  assign round_balanced = (round_expected == round_received);
  assign round_repeated = (round_expected == previous_expected_q) &&
      (round_received == previous_received_q);
  assign round_good = round_done_q && round_balanced;

  always_ff @(posedge clk_mesh) begin
    if (round_totaled_q) begin
      previous_expected_q <= round_expected;
      previous_received_q <= round_received;
      round_good_q        <= round_good;
    end
  end

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      round_close_q <= 1'b0;
    end else begin
      round_close_q <= round_totaled_q && running_q && round_good && previous_good_q &&
          round_repeated;
    end
  end

  assign step_close = round_close_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      previous_good_q <= 1'b0;
    end else if (step_close || run_start) begin
      previous_good_q <= 1'b0;
    end else if (round_end_q) begin
      previous_good_q <= round_good_q;
    end
  end

  // Release, stop and sample
  // The next step number, the steps left after a release and whether none are left are
  // worked out ahead, in 16-bit halves registered apart, because synthesis builds an increment
  // or a zero test of 32 bits as a ripple chain that misses the period, behind the late release
  // decision and from flops alike. The registered halves lag one cycle behind a change,
  // which no release can follow that closely, and no command comes in the cycle before a close.
  logic [HALF_STEP_W:0] step_low_next_q;
  logic [STEP_W-1:HALF_STEP_W] step_high_next_q;
  logic [HALF_STEP_W:0] steps_low_less_q;
  logic [STEP_W-1:HALF_STEP_W] steps_high_less_q;
  logic steps_low_none_q;
  logic steps_high_none_q;
  logic [STEP_W-1:0] step_next;
  logic [STEP_W-1:0] steps_less;
  logic steps_none;

  always_ff @(posedge clk_mesh) begin
    step_low_next_q   <= {1'b0, step_q[HALF_STEP_W-1:0]} + 1'b1;
    step_high_next_q  <= step_q[STEP_W-1:HALF_STEP_W] + 1'b1;
    steps_low_less_q  <= {1'b0, steps_left_q[HALF_STEP_W-1:0]} - 1'b1;
    steps_high_less_q <= steps_left_q[STEP_W-1:HALF_STEP_W] - 1'b1;
    steps_low_none_q  <= (steps_left_q[HALF_STEP_W-1:0] == '0);
    steps_high_none_q <= (steps_left_q[STEP_W-1:HALF_STEP_W] == '0);
  end

  assign step_next = {
    step_low_next_q[HALF_STEP_W] ? step_high_next_q : step_q[STEP_W-1:HALF_STEP_W],
    step_low_next_q[HALF_STEP_W-1:0]
  };
  assign steps_less = {
    steps_low_less_q[HALF_STEP_W] ? steps_high_less_q : steps_left_q[STEP_W-1:HALF_STEP_W],
    steps_low_less_q[HALF_STEP_W-1:0]
  };
  assign steps_none = steps_low_none_q && steps_high_none_q;

  assign send_release = run_start || (step_close && !steps_none);
  assign send_stop = step_close && steps_none;
  assign send_sample = running_q && (!round_busy_q || round_end_q) && !step_close;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      round_busy_q <= 1'b0;
    end else if (send_sample) begin
      round_busy_q <= 1'b1;
    end else if (round_end_q) begin
      round_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      running_q    <= 1'b0;
      step_q       <= '0;
      steps_left_q <= '0;
      runs_q       <= '0;
    end else begin
      if (run_start) begin
        running_q    <= 1'b1;
        step_q       <= step_next;
        steps_left_q <= command_less;
      end else if (send_release) begin
        step_q       <= step_next;
        steps_left_q <= steps_less;
      end else if (send_stop) begin
        running_q <= 1'b0;
        runs_q    <= runs_q + 1'b1;
      end

      // A command in the cycle of a release acts on the count left after it.
      if (command_q && running_q) begin
        if (command_kind_q == ROOT_CMD_RUN) begin
          steps_left_q <= command_value_q;
        end else if (command_kind_q == ROOT_CMD_STOP) begin
          steps_left_q <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      root_node_sample  <= 1'b0;
      root_node_release <= 1'b0;
      root_node_kind    <= REL_RELEASE;
      root_node_step    <= '0;
    end else begin
      root_node_sample  <= send_sample;
      root_node_release <= send_release || send_stop;
      if (send_release) begin
        root_node_kind <= REL_RELEASE;
        root_node_step <= step_next;
      end else if (send_stop) begin
        root_node_kind <= REL_STOP;
        root_node_step <= step_q;
      end
    end
  end

  // Epoch length and reward
  // In the learning build every release and stop carries the values last sent by the host. The
  // host sends both after every write and after every reset of either side. A release takes
  // the values held when it leaves the root, and the cores latch them only at an epoch start.
  if (LEARNING) begin : g_learning
    logic [ EPOCH_W-1:0] learn_epoch_q;
    logic [REWARD_W-1:0] learn_reward_q;

    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        learn_epoch_q  <= '0;
        learn_reward_q <= '0;
      end else if (command_q && (command_kind_q == ROOT_CMD_LEARN)) begin
        learn_epoch_q  <= command_value_q[EPOCH_W-1:0];
        learn_reward_q <= command_value_q[EPOCH_W+:REWARD_W];
      end
    end

    always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
      if (!rst_mesh_n) begin
        root_node_epoch  <= '0;
        root_node_reward <= '0;
      end else if (send_release || send_stop) begin
        root_node_epoch  <= learn_epoch_q;
        root_node_reward <= learn_reward_q;
      end
    end
  end else begin : g_inference
    assign root_node_epoch  = '0;
    assign root_node_reward = '0;
  end

  // Watchdog
  // It counts mesh cycles since the last release against the limit set by the host. The count is
  // kept in 16-bit halves, because a whole 32-bit saturating count misses the period.
  // The low half's wrap and the high half's last step are flagged a cycle ahead, so the high half
  // steps in the same cycle the low half wraps and the count is exact in every cycle. The compare
  // with the limit is made on the halves too.
  logic [HALF_STEP_W-1:0] watchdog_low_q;
  logic [HALF_STEP_W-1:0] watchdog_high_q;
  logic watchdog_low_full_q;
  logic watchdog_high_full_q;
  logic watchdog_step;
  logic watchdog_high_above;
  logic watchdog_high_equal;
  logic watchdog_low_reached;
  logic watchdog_expired;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      watchdog_limit_q <= '0;
    end else if (command_q && (command_kind_q == ROOT_CMD_WATCHDOG)) begin
      watchdog_limit_q <= command_value_q;
    end
  end

  assign watchdog_step = running_q && !(watchdog_low_full_q && watchdog_high_full_q);

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      watchdog_low_q       <= '0;
      watchdog_low_full_q  <= 1'b0;
      watchdog_high_q      <= '0;
      watchdog_high_full_q <= 1'b0;
    end else if (send_release || send_stop) begin
      watchdog_low_q       <= '0;
      watchdog_low_full_q  <= 1'b0;
      watchdog_high_q      <= '0;
      watchdog_high_full_q <= 1'b0;
    end else if (watchdog_step) begin
      watchdog_low_q      <= watchdog_low_q + 1'b1;
      watchdog_low_full_q <= (watchdog_low_q == {{(HALF_STEP_W - 1) {1'b1}}, 1'b0});
      if (watchdog_low_full_q) begin
        watchdog_high_q      <= watchdog_high_q + 1'b1;
        watchdog_high_full_q <= (watchdog_high_q == {{(HALF_STEP_W - 1) {1'b1}}, 1'b0});
      end
    end
  end

  assign watchdog_high_above = (watchdog_high_q > watchdog_limit_q[STEP_W-1:HALF_STEP_W]);
  assign watchdog_high_equal = (watchdog_high_q == watchdog_limit_q[STEP_W-1:HALF_STEP_W]);
  assign watchdog_low_reached = (watchdog_low_q >= watchdog_limit_q[HALF_STEP_W-1:0]);
  assign watchdog_expired = (watchdog_limit_q != '0) &&
      (watchdog_high_above || (watchdog_high_equal && watchdog_low_reached));

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      timeout_q  <= 1'b0;
      timeouts_q <= '0;
    end else if (send_release || send_stop) begin
      timeout_q <= 1'b0;
    end else if (running_q && !timeout_q && watchdog_expired) begin
      timeout_q  <= 1'b1;
      timeouts_q <= timeouts_q + 1'b1;
    end
  end

  assign root_timeout = timeout_q;

  // Status publication
  // The record is loaded in every cycle, so the crossing never takes one older than a cycle and
  // nothing offered before a reset of the host can wait here for it to end. From a cycle in which
  // the host asks for its status, every record is marked as an answer until a marked one is taken.
  logic status_taken;
  logic status_answer;

  assign status_taken  = root_host_status_valid && host_root_status_ready;
  assign status_answer = host_root_status_request || (root_host_status_answer && !status_taken);

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      root_host_status_valid      <= 1'b0;
      root_host_status_answer     <= 1'b0;
      root_host_status_running    <= 1'b0;
      root_host_status_step       <= '0;
      root_host_status_steps_left <= '0;
      root_host_status_runs       <= '0;
      root_host_status_timeouts   <= '0;
    end else begin
      root_host_status_valid      <= 1'b1;
      root_host_status_answer     <= status_answer;
      root_host_status_running    <= running_q;
      root_host_status_step       <= step_q;
      root_host_status_steps_left <= steps_left_q;
      root_host_status_runs       <= runs_q;
      root_host_status_timeouts   <= timeouts_q;
    end
  end

endmodule
