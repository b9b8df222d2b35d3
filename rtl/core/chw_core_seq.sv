// Core sequencer: takes each release or stop from the barrier leaf, runs integrate and then update
// with emit, and publishes the leaf record {step, done, sent}. A disabled core still walks the
// previous-parity inbox buffer once the delivered flits are in, but with its events discarded, and
// then reports done with zero counts. We keep the step and total counters here, and hold a phase
// start back while the management engine owns a between-phases memory.

module chw_core_seq
  import chw_pkg::*;
#(
    parameter bit LEARNING = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Barrier leaf
    input  logic          leaf_core_release_valid,
    input  chw_release_t  leaf_core_release,
    output logic          core_leaf_release_ready,
    output chw_leaf_rec_t core_leaf_record,
    input  logic          ni_core_mesh_in_reset,

    // Synapse engine and accumulators
    output logic               seq_syn_start,
    output logic [ STEP_W-1:0] seq_syn_step,
    output logic [COUNT_W-1:0] seq_syn_needed,
    output logic               seq_syn_discard,
    input  logic               syn_seq_done,
    input  logic [COUNT_W-1:0] syn_seq_spikes,
    input  logic [COUNT_W-1:0] syn_seq_collisions,
    input  logic [COUNT_W-1:0] syn_seq_events,
    input  logic [COUNT_W-1:0] syn_seq_stalls,
    input  logic               acc_seq_idle,

    // Lanes and emitter
    output logic               seq_lane_start,
    output logic [ STEP_W-1:0] seq_lane_step,
    input  logic               lanes_seq_done,
    input  logic [COUNT_W-1:0] lanes_seq_fired,
    input  logic [COUNT_W-1:0] lanes_seq_comp_errors = '0,
    input  logic               emit_seq_done,
    input  logic [COUNT_W-1:0] emit_seq_flits,

    // Management engine
    input  logic                                  mgmt_seq_hold,
    input  logic                                  mgmt_seq_init,
    output logic                                  seq_mgmt_active,
    output logic [       STEP_W-1:0]              seq_mgmt_step,
    output logic                                  seq_mgmt_enabled,
    output logic [ CORE_PHASE_W-1:0]              seq_mgmt_phase,
    output logic                                  seq_mgmt_done,
    output logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_step_count,
    output logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_total_count,
    output logic [      COUNT_W-1:0]              seq_mgmt_step_comp_errors,
    output logic [      COUNT_W-1:0]              seq_mgmt_total_comp_errors,

    // Learning engine, learning build only
    output logic [EPOCH_POS_W-1:0] seq_learn_epoch_pos,
    output logic                   seq_learn_active,
    output logic [    EPOCH_W-1:0] seq_learn_epoch_len,
    output logic [   REWARD_W-1:0] seq_learn_reward,
    output logic                   seq_learn_sweep_start,
    input  logic                   learn_seq_walk_busy = 1'b0,
    input  logic                   learn_seq_done = 1'b0
);

  typedef enum logic [2:0] {
    SEQ_IDLE            = 3'd0,
    SEQ_INTEGRATE_START = 3'd1,
    SEQ_INTEGRATE       = 3'd2,
    SEQ_UPDATE_START    = 3'd3,
    SEQ_UPDATE          = 3'd4,
    SEQ_SWEEP_START     = 3'd5,
    SEQ_SWEEP           = 3'd6
  } seq_state_e;

  seq_state_e state_q;

  // Leaf record and status
  logic [STEP_W-1:0] record_step_q;
  logic record_done_q;
  logic [COUNT_W-1:0] record_sent_q;
  logic [STEP_W-1:0] status_step_q;
  logic enabled_q;

  // Walk of the previous-parity buffer
  logic [STEP_W-1:0] walk_step_q;
  logic [COUNT_W-1:0] needed_q;
  logic discard_q;
  logic report_q;
  logic abort_q;
  logic syn_done_seen_q;
  logic lanes_done_seen_q;
  logic emit_done_seen_q;

  // Counters
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] step_count_q;
  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] total_count_q;
  logic [COUNT_W-1:0] step_comp_errors_q;
  logic [COUNT_W-1:0] total_comp_errors_q;

  // Release intake
  // A release or stop that the leaf still holds when the mesh side is reset is dropped there at
  // the first core edge after the reset is asserted, before the flag below can rise. While we see
  // the flag we take nothing, and a release that waits in the leaf then belongs to the next run.
  // That happens after a core reset, when the leaf reopens before the interface's crossings.
  logic release_take;
  logic release_is_release;
  logic release_is_stop;

  assign core_leaf_release_ready = (state_q == SEQ_IDLE) && !ni_core_mesh_in_reset;
  assign release_take = leaf_core_release_valid && core_leaf_release_ready;
  assign release_is_release = leaf_core_release.kind == REL_RELEASE;
  assign release_is_stop = leaf_core_release.kind == REL_STOP;

  // Phase completion
  logic integrate_end;
  logic update_end;
  logic sweep_due;
  logic sweep_end;

  assign integrate_end = (state_q == SEQ_INTEGRATE) && (syn_done_seen_q || syn_seq_done) &&
      acc_seq_idle && !(LEARNING && learn_seq_walk_busy);
  assign update_end = (state_q == SEQ_UPDATE) && (lanes_done_seen_q || lanes_seq_done) &&
      (emit_done_seen_q || emit_seq_done);

  assign seq_syn_start = (state_q == SEQ_INTEGRATE_START) && !mgmt_seq_hold;
  // A mesh reset seen in the start cycle abandons the step there, so it must also hold back the
  // lanes' start, or they would run while the state returns to idle
  assign seq_lane_start = (state_q == SEQ_UPDATE_START) && !mgmt_seq_hold && !abort_q &&
      !ni_core_mesh_in_reset;
  assign seq_learn_sweep_start = (state_q == SEQ_SWEEP_START) && !mgmt_seq_hold;
  assign sweep_end = (state_q == SEQ_SWEEP) && learn_seq_done;

  // State
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SEQ_IDLE;
    end else begin
      case (state_q)
        SEQ_IDLE: begin
          if (release_take &&
              (release_is_release || (release_is_stop && !leaf_core_release.enabled))) begin
            state_q <= SEQ_INTEGRATE_START;
          end
        end
        SEQ_INTEGRATE_START: begin
          if (seq_syn_start) begin
            state_q <= SEQ_INTEGRATE;
          end
        end
        SEQ_INTEGRATE: begin
          if (integrate_end) begin
            state_q <= (discard_q || abort_q || ni_core_mesh_in_reset) ? SEQ_IDLE :
                SEQ_UPDATE_START;
          end
        end
        SEQ_UPDATE_START: begin
          if (abort_q || ni_core_mesh_in_reset) begin
            state_q <= SEQ_IDLE;
          end else if (seq_lane_start) begin
            state_q <= SEQ_UPDATE;
          end
        end
        SEQ_UPDATE: begin
          if (update_end) begin
            state_q <= sweep_due ? SEQ_SWEEP_START : SEQ_IDLE;
          end
        end
        // A mesh reset does not cut the sweep short, because the epoch's histories are spent
        SEQ_SWEEP_START: begin
          if (seq_learn_sweep_start) begin
            state_q <= SEQ_SWEEP;
          end
        end
        SEQ_SWEEP: begin
          if (sweep_end) begin
            state_q <= SEQ_IDLE;
          end
        end
        default: state_q <= SEQ_IDLE;
      endcase
    end
  end

  // Phase flags
  // A mesh reset abandons the step at the next phase boundary, so the flag lives until idle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      discard_q <= 1'b0;
      report_q <= 1'b0;
      walk_step_q <= '0;
      syn_done_seen_q <= 1'b0;
      lanes_done_seen_q <= 1'b0;
      emit_done_seen_q <= 1'b0;
    end else begin
      if (state_q == SEQ_IDLE) begin
        abort_q <= 1'b0;
      end else if (ni_core_mesh_in_reset) begin
        abort_q <= 1'b1;
      end

      if (release_take) begin
        discard_q <= !leaf_core_release.enabled;
        report_q <= release_is_release;
        walk_step_q <= release_is_release ? leaf_core_release.step :
            leaf_core_release.step + STEP_W'(1);
      end

      if (seq_syn_start) begin
        syn_done_seen_q <= 1'b0;
      end else if (syn_seq_done) begin
        syn_done_seen_q <= 1'b1;
      end

      if (seq_lane_start) begin
        lanes_done_seen_q <= 1'b0;
        emit_done_seen_q  <= 1'b0;
      end else begin
        if (lanes_seq_done) begin
          lanes_done_seen_q <= 1'b1;
        end
        if (emit_seq_done) begin
          emit_done_seen_q <= 1'b1;
        end
      end
    end
  end

  // Needed count
  // Every release and stop adds its delivered count, and the walk that consumes the buffer clears
  // it. The delivered count restarts when the mesh side restarts, so a mesh reset clears it too,
  // which also lets an integrate that waits for flits lost in the crossing go on. The init leaves
  // it alone, because the flits it cleared from the inbox are in delivered counts all the same.
  // The delivered count is an input, so we add the two halves side by side and let the low
  // half's carry pick the high sum, which shortens the add behind the input.
  localparam int unsigned HALF_COUNT_W = COUNT_W / 2;

  logic [HALF_COUNT_W:0] needed_low_sum;
  logic [COUNT_W-HALF_COUNT_W-1:0] needed_high_sum;
  logic [COUNT_W-HALF_COUNT_W-1:0] needed_high_sum_carry;
  logic [COUNT_W-1:0] needed_sum;

  assign needed_low_sum = (HALF_COUNT_W + 1)'(needed_q[HALF_COUNT_W-1:0]) +
      (HALF_COUNT_W + 1)'(leaf_core_release.delivered[HALF_COUNT_W-1:0]);
  assign needed_high_sum = needed_q[COUNT_W-1:HALF_COUNT_W] +
      leaf_core_release.delivered[COUNT_W-1:HALF_COUNT_W];
  assign needed_high_sum_carry = needed_q[COUNT_W-1:HALF_COUNT_W] +
      leaf_core_release.delivered[COUNT_W-1:HALF_COUNT_W] + (COUNT_W - HALF_COUNT_W)'(1);
  assign needed_sum = {
    needed_low_sum[HALF_COUNT_W] ? needed_high_sum_carry : needed_high_sum,
    needed_low_sum[HALF_COUNT_W-1:0]
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      needed_q <= '0;
    end else if (ni_core_mesh_in_reset) begin
      needed_q <= '0;
    end else if (release_take) begin
      needed_q <= needed_sum;
    end else if (integrate_end) begin
      needed_q <= '0;
    end
  end

  // Leaf record and status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_step_q <= '0;
      record_done_q <= 1'b0;
      record_sent_q <= '0;
      status_step_q <= '0;
      enabled_q <= 1'b0;
    end else begin
      if (release_take) begin
        status_step_q <= leaf_core_release.step;
        enabled_q <= leaf_core_release.enabled;
      end

      // A record left done across a mesh reset could match the step of the next run
      if (ni_core_mesh_in_reset) begin
        record_done_q <= 1'b0;
      end else if (release_take && release_is_release) begin
        record_step_q <= leaf_core_release.step;
        record_done_q <= 1'b0;
        record_sent_q <= '0;
      end else if (integrate_end && discard_q && report_q && !abort_q) begin
        record_done_q <= 1'b1;
      end else if (update_end && !abort_q && !sweep_due) begin
        record_done_q <= 1'b1;
        record_sent_q <= emit_seq_flits;
      end else if (sweep_end && !abort_q) begin
        // The emitter's count holds through the sweep, and the record changes only with done
        record_done_q <= 1'b1;
        record_sent_q <= emit_seq_flits;
      end
    end
  end

  assign core_leaf_record = '{step: record_step_q, done: record_done_q, sent: record_sent_q};

  // Phase lengths
  // Integrate is timed from its start to the synapse engine's done, and update from its start to
  // the lanes' done. Each count starts at one for the cycle in which the done arrives, so it is
  // complete in that cycle and in every later one until the phase ends.
  logic [COUNT_W-1:0] integrate_cycles_q;
  logic [COUNT_W-1:0] update_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrate_cycles_q <= '0;
      update_cycles_q <= '0;
    end else begin
      if (seq_syn_start) begin
        integrate_cycles_q <= COUNT_W'(1);
      end else if ((state_q == SEQ_INTEGRATE) && !syn_done_seen_q && !syn_seq_done) begin
        integrate_cycles_q <= integrate_cycles_q + COUNT_W'(1);
      end

      if (seq_lane_start) begin
        update_cycles_q <= COUNT_W'(1);
      end else if ((state_q == SEQ_UPDATE) && !lanes_done_seen_q && !lanes_seq_done) begin
        update_cycles_q <= update_cycles_q + COUNT_W'(1);
      end
    end
  end

  // Step and total counters
  logic integrate_counts;
  logic update_counts;

  assign integrate_counts = integrate_end && !discard_q;
  assign update_counts = update_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count_q  <= '0;
      total_count_q <= '0;
    end else begin
      if (release_take && release_is_release) begin
        step_count_q <= '0;
      end

      if (integrate_counts) begin
        step_count_q[CCNT_SPIKES_IN] <= syn_seq_spikes;
        step_count_q[CCNT_SYN_EVENTS] <= syn_seq_events;
        step_count_q[CCNT_STALLS] <= syn_seq_stalls;
        step_count_q[CCNT_COLLISIONS] <= syn_seq_collisions;
        step_count_q[CCNT_INTEGRATE_CYCLES] <= integrate_cycles_q;
        total_count_q[CCNT_SPIKES_IN] <= total_count_q[CCNT_SPIKES_IN] + syn_seq_spikes;
        total_count_q[CCNT_SYN_EVENTS] <= total_count_q[CCNT_SYN_EVENTS] + syn_seq_events;
        total_count_q[CCNT_STALLS] <= total_count_q[CCNT_STALLS] + syn_seq_stalls;
        total_count_q[CCNT_COLLISIONS] <= total_count_q[CCNT_COLLISIONS] + syn_seq_collisions;
        total_count_q[CCNT_INTEGRATE_CYCLES] <= total_count_q[CCNT_INTEGRATE_CYCLES] +
            integrate_cycles_q;
      end

      if (update_counts) begin
        step_count_q[CCNT_FIRED] <= lanes_seq_fired;
        step_count_q[CCNT_FLITS_OUT] <= emit_seq_flits;
        step_count_q[CCNT_UPDATE_CYCLES] <= update_cycles_q;
        total_count_q[CCNT_FIRED] <= total_count_q[CCNT_FIRED] + lanes_seq_fired;
        total_count_q[CCNT_FLITS_OUT] <= total_count_q[CCNT_FLITS_OUT] + emit_seq_flits;
        total_count_q[CCNT_UPDATE_CYCLES] <= total_count_q[CCNT_UPDATE_CYCLES] + update_cycles_q;
      end
    end
  end

  // Compartment errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_comp_errors_q  <= '0;
      total_comp_errors_q <= '0;
    end else if (update_counts) begin
      step_comp_errors_q  <= lanes_seq_comp_errors;
      total_comp_errors_q <= total_comp_errors_q + lanes_seq_comp_errors;
    end else if (release_take && release_is_release) begin
      step_comp_errors_q <= '0;
    end
  end

  // Outputs
  assign seq_syn_step = walk_step_q;
  assign seq_syn_needed = needed_q;
  assign seq_syn_discard = discard_q || abort_q;
  assign seq_lane_step = record_step_q;

  assign seq_mgmt_active = (state_q == SEQ_INTEGRATE) || (state_q == SEQ_UPDATE) ||
      (state_q == SEQ_SWEEP);
  assign seq_mgmt_step = status_step_q;
  assign seq_mgmt_enabled = enabled_q;
  assign seq_mgmt_done = record_done_q;
  assign seq_mgmt_step_count = step_count_q;
  assign seq_mgmt_total_count = total_count_q;
  assign seq_mgmt_step_comp_errors = step_comp_errors_q;
  assign seq_mgmt_total_comp_errors = total_comp_errors_q;

  always_comb begin
    case (state_q)
      SEQ_INTEGRATE_START, SEQ_INTEGRATE: seq_mgmt_phase = CORE_PHASE_INTEGRATE;
      SEQ_UPDATE_START, SEQ_UPDATE: seq_mgmt_phase = CORE_PHASE_UPDATE;
      SEQ_SWEEP_START, SEQ_SWEEP: seq_mgmt_phase = CORE_PHASE_SWEEP;
      default: seq_mgmt_phase = CORE_PHASE_WAIT;
    endcase
  end

  // Epoch position, length and reward
  // The position counts updates, and the update at position E-1 ends the epoch and runs the
  // sweep. E and the reward are taken from a release at position 0 and kept for the epoch.
  if (LEARNING) begin : g_learn
    logic [EPOCH_POS_W-1:0] epoch_pos_q;
    logic [EPOCH_W-1:0] epoch_len_q;
    logic [REWARD_W-1:0] reward_q;
    logic [EPOCH_W-1:0] release_epoch;
    logic last_position;

    assign release_epoch = (leaf_core_release.learn_epoch > EPOCH_W'(EPOCH_MAX)) ?
        EPOCH_W'(EPOCH_MAX) : leaf_core_release.learn_epoch;
    assign last_position = EPOCH_W'(epoch_pos_q) + EPOCH_W'(1) == epoch_len_q;
    assign sweep_due = (epoch_len_q != '0) && last_position;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        epoch_pos_q <= '0;
        epoch_len_q <= '0;
        reward_q <= '0;
      end else begin
        if (mgmt_seq_init) begin
          epoch_pos_q <= '0;
        end else if (update_end && (epoch_len_q != '0)) begin
          epoch_pos_q <= last_position ? '0 : epoch_pos_q + EPOCH_POS_W'(1);
        end
        if (release_take && release_is_release && (epoch_pos_q == '0)) begin
          epoch_len_q <= release_epoch;
          reward_q <= leaf_core_release.learn_reward;
        end
      end
    end

    assign seq_learn_epoch_pos = epoch_pos_q;
    assign seq_learn_active = epoch_len_q != '0;
    assign seq_learn_epoch_len = epoch_len_q;
    assign seq_learn_reward = reward_q;
  end else begin : g_no_learn
    assign sweep_due = 1'b0;
    assign seq_learn_epoch_pos = '0;
    assign seq_learn_active = 1'b0;
    assign seq_learn_epoch_len = '0;
    assign seq_learn_reward = '0;

    logic unused_learn;
    assign unused_learn = ^{leaf_core_release.learn_epoch, leaf_core_release.learn_reward,
                            learn_seq_walk_busy, learn_seq_done, mgmt_seq_init};
  end

endmodule
