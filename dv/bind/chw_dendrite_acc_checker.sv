// Assertions on the dendritic accumulators

module chw_dendrite_acc_checker
  import chw_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_abandon,
    input logic [UNPACK_WIDTH-1:0] syn_acc_valid,
    input chw_syn_event_t [UNPACK_WIDTH-1:0] syn_acc_event,
    input logic [UNPACK_TAKEN_W-1:0] acc_syn_taken,
    input logic syn_seq_done,
    input logic acc_seq_idle,
    input logic lanes_acc_read_valid,
    input logic acc_lanes_read_valid,
    input logic mgmt_acc_valid,
    input logic mgmt_acc_write,
    input logic [$clog2(WIN_ACC_WORDS)-1:0] mgmt_acc_addr,
    input logic [MGMT_DATA_W-1:0] mgmt_acc_wdata,
    input logic acc_mgmt_ready,
    input logic acc_mgmt_rvalid,
    input logic acc_mgmt_init_busy,
    input logic integrating_q,
    input logic [LANES-1:0][$clog2(FIFO_DEPTH):0] bank_free
);

  // Longest prefix with at most two entries and at most the free room per bank, where neuron n
  // sits in bank (n + n div 8) mod 8
  function automatic int rule_taken(logic [UNPACK_WIDTH-1:0] valid,
                                    chw_syn_event_t [UNPACK_WIDTH-1:0] entries,
                                    logic [LANES-1:0][$clog2(FIFO_DEPTH):0] free);
    int used [LANES];
    int bank;
    foreach (used[b]) used[b] = 0;
    for (int j = 0; j < UNPACK_WIDTH; j++) begin
      if (!valid[j]) return j;
      bank = (int'(entries[j].neuron) + int'(entries[j].neuron) / LANES) % LANES;
      if (used[bank] == 2 || used[bank] == int'(free[bank])) return j;
      used[bank]++;
    end
    return UNPACK_WIDTH;
  endfunction

  logic fifos_empty;

  always_comb begin
    fifos_empty = 1'b1;
    for (int b = 0; b < LANES; b++) begin
      if (bank_free[b] != ($clog2(FIFO_DEPTH) + 1)'(FIFO_DEPTH)) fifos_empty = 1'b0;
    end
  end

  // Event handshake
  // Untaken entries come back next cycle, first and unchanged.
  logic [UNPACK_WIDTH-1:0] prev_valid_q;
  chw_syn_event_t [UNPACK_WIDTH-1:0] prev_event_q;
  logic [UNPACK_TAKEN_W-1:0] prev_taken_q;
  logic replay_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid_q <= '0;
      prev_event_q <= '0;
      prev_taken_q <= '0;
    end else begin
      prev_valid_q <= syn_acc_valid;
      prev_event_q <= syn_acc_event;
      prev_taken_q <= acc_syn_taken;
    end
  end

  always_comb begin
    replay_ok = 1'b1;
    for (int j = 0; j < UNPACK_WIDTH; j++) begin
      if (prev_valid_q[j] && (j >= int'(prev_taken_q))) begin
        if (!syn_acc_valid[j-int'(prev_taken_q)] ||
            (syn_acc_event[j-int'(prev_taken_q)] != prev_event_q[j])) begin
          replay_ok = 1'b0;
        end
      end
    end
  end

  a_valid_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((syn_acc_valid + 1'b1) & syn_acc_valid) == '0)
  else $error("syn_acc_valid is not a contiguous prefix");

  a_taken_rule :
  assert property (@(posedge clk) disable iff (!rst_n) int'(acc_syn_taken) == rule_taken(
      syn_acc_valid, syn_acc_event, bank_free
  ))
  else $error("acc_syn_taken %0d breaks the steering rule", acc_syn_taken);

  // A mesh reset drops the entries still offered, so the abandon ends the replay rule
  a_untaken_replayed :
  assert property (@(posedge clk) disable iff (!rst_n || mesh_abandon) replay_ok)
  else $error("an untaken entry was not presented again first");

  // FIFOs
  for (genvar b = 0; b < LANES; b++) begin : g_fifo
    a_fifo_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bank_free[b] <= ($clog2(
        FIFO_DEPTH
    ) + 1)'(FIFO_DEPTH))
    else $error("bank %0d FIFO count out of range", b);
  end

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) acc_seq_idle |-> fifos_empty)
  else $error("idle with a FIFO entry left");

  a_done_in_phase :
  assert property (@(posedge clk) disable iff (!rst_n) syn_seq_done |-> integrating_q)
  else $error("syn_seq_done outside integrate");

  // Lane read-and-clear never overlaps integrate
  a_lane_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    lanes_acc_read_valid |-> !integrating_q && (syn_acc_valid == '0) && fifos_empty && !acc_mgmt_init_busy)
  else $error("lane read during integrate");

  a_lane_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_acc_read_valid |-> ##3 acc_lanes_read_valid)
  else $error("lane read not answered three cycles later");

  a_lane_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) acc_lanes_read_valid |-> $past(
      lanes_acc_read_valid, 3
  ))
  else $error("lane value without a read");

  // Management mini-port
  a_mgmt_between_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_mgmt_ready |-> !integrating_q && fifos_empty && !acc_mgmt_init_busy)
  else $error("management accepted during a phase");

  a_mgmt_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mgmt_acc_valid && !acc_mgmt_ready) |=>
      mgmt_acc_valid && $stable(
      mgmt_acc_write
  ) && $stable(
      mgmt_acc_addr
  ) && $stable(
      mgmt_acc_wdata
  ))
  else $error("management request withdrawn before it was accepted");

  a_mgmt_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mgmt_acc_valid && acc_mgmt_ready) |-> ##3 acc_mgmt_rvalid)
  else $error("management access not answered");

  a_mgmt_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) acc_mgmt_rvalid |-> $past(
      mgmt_acc_valid && acc_mgmt_ready, 3
  ))
  else $error("management response without an access");

endmodule

// The RAM data's slot select in a bank runs on a flag of its own, which must agree with the flags
// that select the word
module chw_acc_bank_checker #(
    parameter int unsigned FREE_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic op_valid_s2,
    input logic forward_s3_s2,
    input logic forward_s4_s2,
    input logic forward_any_s2,
    input logic [FREE_W-1:0] bank_steer_free,
    input logic bank_steer_room_one,
    input logic bank_steer_room_two
);

  a_forward_any :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid_s2 |-> forward_any_s2 == (forward_s3_s2 || forward_s4_s2))
  else $error("accumulator bank forward flags disagree");

  // The steering reads registered room flags in place of the free count
  a_room_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_steer_room_one == (bank_steer_free >= FREE_W'(1))) &&
      (bank_steer_room_two == (bank_steer_free >= FREE_W'(2))))
  else $error("accumulator bank room flags disagree with the free count %0d", bank_steer_free);

endmodule

bind chw_acc_bank chw_acc_bank_checker #(
    .FREE_W($clog2(FIFO_DEPTH) + 1)
) u_bank_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .op_valid_s2        (op_valid_s2),
    .forward_s3_s2      (forward_s3_s2),
    .forward_s4_s2      (forward_s4_s2),
    .forward_any_s2     (forward_any_s2),
    .bank_steer_free    (bank_steer_free),
    .bank_steer_room_one(bank_steer_room_one),
    .bank_steer_room_two(bank_steer_room_two)
);

// Update reads every bank at the same row, and lane i gets bank (i + j) mod 8 for row j, taken
// here from the request rather than from the rotator's own pipeline
module chw_acc_rotator_checker
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lanes_acc_read_valid,
    input logic [LANE_NEURON_W-1:0] lanes_acc_read_index,
    input logic [LANES-1:0] bank_lane_valid,
    input logic signed [LANES-1:0][ACC_W-1:0] bank_lane_value_s2,
    input logic acc_lanes_read_valid,
    input logic [LANES-1:0][ACC_W-1:0] acc_lanes_read_value
);

  logic [LANES-1:0][ACC_W-1:0] bank_value_q;
  logic [2:0][LANE_NEURON_W-1:0] row_q;
  logic rotation_ok;

  always_ff @(posedge clk) begin
    bank_value_q <= bank_lane_value_s2;
    row_q <= {row_q[1:0], lanes_acc_read_index};
  end

  always_comb begin
    rotation_ok = 1'b1;
    for (int i = 0; i < LANES; i++) begin
      if (acc_lanes_read_value[i] != bank_value_q[(i+int'(row_q[2]))%LANES]) rotation_ok = 1'b0;
    end
  end

  a_banks_together :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_lane_valid == '0) || (bank_lane_valid == '1))
  else $error("accumulator banks answer the lanes in different cycles");

  a_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_lanes_read_valid && $past(lanes_acc_read_valid, 3) |-> rotation_ok)
  else $error("a lane got the value of a bank other than the one of its neuron");

endmodule

bind chw_dendrite_acc chw_acc_rotator_checker u_rotator_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .lanes_acc_read_valid(lanes_acc_read_valid),
    .lanes_acc_read_index(lanes_acc_read_index),
    .bank_lane_valid     (bank_lane_valid),
    .bank_lane_value_s2  (bank_lane_value_s2),
    .acc_lanes_read_valid(acc_lanes_read_valid),
    .acc_lanes_read_value(acc_lanes_read_value)
);
