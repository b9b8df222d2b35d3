// Assertions for chw_learn_sweep: the handshake with the unpacker, the post trace reads of the read
// window, the write stage and the read hazard compare.

module chw_learn_sweep_checker
  import chw_pkg::*;
#(
    parameter int unsigned PENDING = 1
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic [          UNPACK_WIDTH-1:0]                   unpack_learn_valid,
    input logic [          UNPACK_WIDTH-1:0][    NEURON_W-1:0] unpack_learn_target,
    input logic [          UNPACK_WIDTH-1:0][WEIGHT_MAX_W-1:0] unpack_learn_field,
    input logic [          UNPACK_WIDTH-1:0][   PAYLOAD_W-1:0] unpack_learn_tag,
    input logic [        SYN_BIT_ADDR_W-1:0]                   unpack_learn_origin,
    input logic                                                learn_unpack_advance,
    input logic [          UNPACK_WIDTH-1:0]                   in_issued_q,
    input logic [          UNPACK_WIDTH-1:0]                   in_grant,
    input logic                                                in_move,
    input logic [          UNPACK_WIDTH-1:0]                   r_lane_q,
    input logic [          UNPACK_WIDTH-1:0]                   r_issued_q,
    input logic [          UNPACK_WIDTH-1:0]                   r_grant,
    input logic                                                move,
    input logic [                 LANES-1:0]                   learn_lanes_post_read_valid,
    input logic                                                sweep_cache_valid,
    input logic [        SYN_ROW_ADDR_W-1:0]                   sweep_cache_row,
    input logic [          UNPACK_WIDTH-1:0]                   sweep_cache_change,
    input logic [          UNPACK_WIDTH-1:0][     TRACE_W-1:0] sweep_cache_field,
    input logic                                                cache_sweep_merge,
    input logic                                                flow,
    input logic [               PENDING-1:0]                   pending_valid,
    input logic [PENDING*SYN_BIT_ADDR_W-1:0]                   pending_origin,
    input logic [PENDING*RANGE_LENGTH_W-1:0]                   pending_length,
    input logic [        SYN_BIT_ADDR_W-1:0]                   unpack_learn_plan_origin,
    input logic [        RANGE_LENGTH_W-1:0]                   unpack_learn_plan_length,
    input logic                                                plan_meets_pending
);

  for (genvar k = 0; k < UNPACK_WIDTH; k++) begin : g_entry
    // Entries the pipe has not taken hold still at the unpacker's output
    a_held_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        unpack_learn_valid[k] && !learn_unpack_advance |=> unpack_learn_valid[k] &&
        $stable(
        unpack_learn_target[k]
    ) && $stable(
        unpack_learn_field[k]
    ) && $stable(
        unpack_learn_tag[k]
    ) && $stable(
        unpack_learn_origin
    ));

    // Each entry reads its post trace once, in the read stage or before it
    a_in_read_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_grant[k] |-> unpack_learn_valid[k] && !in_issued_q[k]);

    a_read_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        r_grant[k] |-> r_lane_q[k] && !r_issued_q[k]);
  end

  // An entry leaves the read stage only with its read granted
  a_move_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      move |-> (r_lane_q & ~(r_issued_q | r_grant)) == '0);

  a_in_move_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_move |-> learn_unpack_advance);

  // One read per bank and cycle, one for each grant
  int unsigned read_count;
  int unsigned grant_count;

  assign read_count  = $countones(learn_lanes_post_read_valid);
  assign grant_count = $countones(r_grant) + $countones(in_grant);

  a_reads_granted :
  assert property (@(posedge clk) disable iff (!rst_n) read_count == grant_count);

  // A batch waiting for its rows holds the pipe and keeps its fields
  a_write_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_cache_valid && !cache_sweep_merge |-> !flow);

  // The hazard compare agrees with full 20-bit differences
  logic plan_meets_reference;

  always_comb begin
    plan_meets_reference = 1'b0;
    for (int i = 0; i < PENDING; i++) begin
      logic [SYN_BIT_ADDR_W-1:0] after_pending;
      logic [SYN_BIT_ADDR_W-1:0] after_plan;
      after_pending = unpack_learn_plan_origin - pending_origin[i*SYN_BIT_ADDR_W+:SYN_BIT_ADDR_W];
      after_plan = pending_origin[i*SYN_BIT_ADDR_W+:SYN_BIT_ADDR_W] - unpack_learn_plan_origin;
      if (pending_valid[i] &&
          ((after_pending < SYN_BIT_ADDR_W'(pending_length[i*RANGE_LENGTH_W+:RANGE_LENGTH_W])) ||
           (after_plan < SYN_BIT_ADDR_W'(unpack_learn_plan_length)))) begin
        plan_meets_reference = 1'b1;
      end
    end
  end

  a_hazard_compare :
  assert property (@(posedge clk) disable iff (!rst_n) plan_meets_pending == plan_meets_reference);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_cache_valid && !cache_sweep_merge |=> sweep_cache_valid &&
      $stable(
      sweep_cache_row
  ) && $stable(
      sweep_cache_change
  ) && $stable(
      sweep_cache_field
  ));

endmodule

bind chw_learn_sweep chw_learn_sweep_checker #(
    .PENDING(PENDING)
) u_chw_learn_sweep_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .unpack_learn_valid         (unpack_learn_valid),
    .unpack_learn_target        (unpack_learn_target),
    .unpack_learn_field         (unpack_learn_field),
    .unpack_learn_tag           (unpack_learn_tag),
    .unpack_learn_origin        (unpack_learn_origin),
    .learn_unpack_advance       (learn_unpack_advance),
    .in_issued_q                (in_issued_q),
    .in_grant                   (in_grant),
    .in_move                    (in_move),
    .r_lane_q                   (r_lane_q),
    .r_issued_q                 (r_issued_q),
    .r_grant                    (r_grant),
    .move                       (move),
    .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
    .sweep_cache_valid          (sweep_cache_valid),
    .sweep_cache_row            (sweep_cache_row),
    .sweep_cache_change         (sweep_cache_change),
    .sweep_cache_field          (sweep_cache_field),
    .cache_sweep_merge          (cache_sweep_merge),
    .flow                       (flow),
    .pending_valid              (pending_valid),
    .pending_origin             (pending_origin),
    .pending_length             (pending_length),
    .unpack_learn_plan_origin   (unpack_learn_plan_origin),
    .unpack_learn_plan_length   (unpack_learn_plan_length),
    .plan_meets_pending         (plan_meets_pending)
);
