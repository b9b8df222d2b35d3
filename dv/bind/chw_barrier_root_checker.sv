// Assertions on the barrier root: rounds, releases, run count and the status handshake.

module chw_barrier_root_checker
  import chw_pkg::*;
#(
    parameter int unsigned PART_W  = BARRIER_SUM_W / BARRIER_SUM_PARTS,
    parameter int unsigned PAIR_W  = PART_W + COUNT_W / BARRIER_SUM_PARTS + 2,
    parameter int unsigned TOTAL_W = COUNT_W + TILE_INDEX_W + 1
) (
    input logic                                         clk_mesh,
    input logic                                         rst_mesh_n,
    input logic                                         root_node_sample,
    input logic                                         root_node_release,
    input chw_release_kind_e                            root_node_kind,
    input logic              [  STEP_W-1:0]             root_node_step,
    input logic                                         round_busy_q,
    input logic                                         send_sample,
    input logic                                         running_q,
    input logic              [  STEP_W-1:0]             step_q,
    input logic                                         tile_root_valid,
    input logic                                         host_root_valid,
    input logic                                         tile_seen_q,
    input logic                                         host_seen_q,
    input logic                                         root_host_status_valid,
    input logic                                         host_root_status_ready,
    input logic              [  STEP_W-1:0]             root_host_status_step,
    input logic              [  STEP_W-1:0]             root_host_status_steps_left,
    input logic                                         root_host_status_answer,
    input logic                                         host_root_status_request,
    input logic                                         send_release,
    input logic                                         step_close,
    input logic              [  STEP_W-1:0]             step_next,
    input logic              [  STEP_W-1:0]             steps_left_q,
    input logic              [  STEP_W-1:0]             steps_less,
    input logic                                         steps_none,
    input logic                                         run_start,
    input logic              [  STEP_W-1:0]             command_less,
    input logic                                         send_stop,
    input logic              [  STEP_W-1:0]             watchdog_limit_q,
    input logic              [STEP_W/2-1:0]             watchdog_low_q,
    input logic              [STEP_W/2-1:0]             watchdog_high_q,
    input logic                                         timeout_q,
    input logic                                         command_q,
    input logic              [  STEP_W-1:0]             command_value_q,
    input logic                                         round_totaled_q,
    input logic                                         round_end_q,
    input logic                                         round_close_q,
    input logic                                         round_good_q,
    input logic                                         previous_good_q,
    input logic                                         round_done_q,
    input logic              [ TOTAL_W-1:0]             round_expected,
    input logic              [ TOTAL_W-1:0]             round_received,
    input logic                                         round_paired_q,
    input logic              [         1:0][PAIR_W-1:0] expected_pair_q,
    input logic              [         1:0][PAIR_W-1:0] received_pair_q
);

  a_sample_or_release :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      !(root_node_sample && root_node_release))
  else $error("root checker: sample and release in one cycle");

  a_tile_in_round :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      tile_root_valid |-> round_busy_q && !tile_seen_q)
  else $error("root checker: answer of tile (0,0) outside a round");

  a_host_in_round :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      host_root_valid |-> round_busy_q && !host_seen_q)
  else $error("root checker: answer of the host outside a round");

  a_sample_in_run :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) root_node_sample |-> $past(
      running_q
  ))
  else $error("root checker: sample while no run is active");

  // A command is neither applied at the compare, at a close or in the cycle after it, so the
  // close flop set at the compare still agrees with the run state it was decoded from
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      command_q |-> !round_totaled_q && !round_end_q && !$past(
      round_end_q
  ))
  else $error("root checker: command taken or applied at the end of a round");

  // Totals picked by the middle carry against a plain add of the pairs
  logic [TOTAL_W-1:0] pairs_expected_q;
  logic [TOTAL_W-1:0] pairs_received_q;

  always_ff @(posedge clk_mesh) begin
    if (round_paired_q) begin
      pairs_expected_q <= TOTAL_W'(expected_pair_q[0]) +
          (TOTAL_W'(expected_pair_q[1]) << (2 * COUNT_W / BARRIER_SUM_PARTS));
      pairs_received_q <= TOTAL_W'(received_pair_q[0]) +
          (TOTAL_W'(received_pair_q[1]) << (2 * COUNT_W / BARRIER_SUM_PARTS));
    end
  end

  a_round_totals :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      round_totaled_q |-> round_expected == pairs_expected_q && round_received == pairs_received_q)
  else $error("root checker: round totals differ from the sum of the pairs");

  // Close only at the end of a round that is the second good one in a row with the same sums
  logic [TOTAL_W-1:0] close_expected_q;
  logic [TOTAL_W-1:0] close_received_q;
  logic close_good_q;
  logic close_previous_good_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      close_good_q <= 1'b0;
      close_previous_good_q <= 1'b0;
    end else if (round_totaled_q) begin
      close_expected_q <= round_expected;
      close_received_q <= round_received;
      close_good_q <= round_done_q && (round_expected == round_received);
      close_previous_good_q <= previous_good_q && (round_expected == close_expected_q) &&
          (round_received == close_received_q);
    end
  end

  a_close_rule :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      step_close == (round_end_q && running_q && close_good_q && close_previous_good_q))
  else $error("root checker: close does not follow the two-round rule");

  a_close_good :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      round_end_q |-> round_good_q == close_good_q)
  else $error("root checker: registered round result differs from its sums");

  // Each release names the step after the last one, and a stop names the last one
  a_release_next_step :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      root_node_release && root_node_kind == REL_RELEASE |-> root_node_step == $past(
      step_q
  ) + 1'b1)
  else $error("root checker: release does not name the next step");

  a_stop_last_step :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      root_node_release && root_node_kind == REL_STOP |-> root_node_step == step_q && !running_q)
  else $error("root checker: stop does not name the last step");

  // Step counts registered ahead are current when a release uses them
  a_step_next :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      send_release |-> step_next == step_q + 1'b1)
  else $error("root checker: next step %0d is not step %0d plus one", step_next, step_q);

  a_steps_left_current :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      step_close |-> (steps_less == steps_left_q - 1'b1) && (steps_none == (steps_left_q == '0)))
  else $error("root checker: steps left less one, or none left, is stale at a close");

  a_run_start_current :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      run_start |-> (command_value_q != '0) && (command_less == command_value_q - 1'b1))
  else $error("root checker: run started from a stale command value");

  // Watchdog against a plain 32-bit saturating count and the rule of the specification
  logic [STEP_W-1:0] watchdog_count;
  logic [STEP_W-1:0] reference_count_q;
  logic reference_timeout_q;

  assign watchdog_count = {watchdog_high_q, watchdog_low_q};

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      reference_count_q   <= '0;
      reference_timeout_q <= 1'b0;
    end else if (send_release || send_stop) begin
      reference_count_q   <= '0;
      reference_timeout_q <= 1'b0;
    end else if (running_q) begin
      if (reference_count_q != '1) begin
        reference_count_q <= reference_count_q + 1'b1;
      end
      if ((watchdog_limit_q != '0) && (reference_count_q >= watchdog_limit_q)) begin
        reference_timeout_q <= 1'b1;
      end
    end
  end

  a_watchdog_count :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      watchdog_count == reference_count_q)
  else $error("root checker: watchdog count %0d, expected %0d", watchdog_count, reference_count_q);

  a_watchdog_timeout :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) timeout_q == reference_timeout_q)
  else
    $error(
        "root checker: timeout %0b at count %0d and limit %0d",
        timeout_q,
        reference_count_q,
        watchdog_limit_q
    );

  // Status record: the state of the cycle before, marked as an answer from a request until a
  // marked record has been taken
  a_status_present :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      root_host_status_valid |-> root_host_status_step == $past(
      step_q
  ) && root_host_status_steps_left == $past(
      steps_left_q
  ))
  else $error("root checker: status record is not the state of the cycle before");

  a_answer_after_request :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      host_root_status_request |=> root_host_status_answer)
  else $error("root checker: no answer marked after a status request");

  a_answer_held :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      root_host_status_answer && !host_root_status_ready |=> root_host_status_answer)
  else $error("root checker: answer mark dropped before the record was taken");

  a_answer_only_after_request :
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) $rose(
      root_host_status_answer
  ) |-> $past(
      host_root_status_request
  ))
  else $error("root checker: answer marked with no request");

endmodule

bind chw_barrier_root chw_barrier_root_checker u_root_checker (.*);
