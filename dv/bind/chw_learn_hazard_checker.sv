// Assertion for the sweep's read hazard: a plan of the sweep reads no bit of a batch that was
// still in the entry pipeline when it was planned.

module chw_learn_hazard_checker
  import chw_pkg::*;
#(
    parameter int unsigned PENDING = 1
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  learn_syn_sweep,
    input logic                                                  learn_syn_advance,
    input logic                                                  learn_syn_plan_hold,
    input logic [                       1:0]                     syn_learn_stage_valid,
    input logic [                       1:0][SYN_BIT_ADDR_W-1:0] syn_learn_stage_origin,
    input logic [                       1:0][               7:0] syn_learn_stage_length,
    input logic [               PENDING-1:0]                     pending_valid,
    input logic [PENDING*SYN_BIT_ADDR_W-1:0]                     pending_origin,
    input logic [             PENDING*8-1:0]                     pending_length
);

  // Batches in flight when the plan now in the unpacker's plan stage was made
  logic sweep_advance_q;
  logic [PENDING-1:0] pending_valid_q;
  logic [PENDING*SYN_BIT_ADDR_W-1:0] pending_origin_q;
  logic [PENDING*8-1:0] pending_length_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_advance_q <= 1'b0;
      pending_valid_q <= '0;
    end else begin
      sweep_advance_q <= learn_syn_sweep && learn_syn_advance;
      pending_valid_q <= pending_valid;
    end
  end

  always_ff @(posedge clk) begin
    pending_origin_q <= pending_origin;
    pending_length_q <= pending_length;
  end

  // Exact overlap of the plan's bits with each batch, with the lengths it really has
  logic plan_meets;

  always_comb begin
    plan_meets = 1'b0;
    for (int i = 0; i < PENDING; i++) begin
      logic [SYN_BIT_ADDR_W-1:0] batch_origin;
      logic [SYN_BIT_ADDR_W-1:0] after_batch;
      logic [SYN_BIT_ADDR_W-1:0] after_plan;
      batch_origin = pending_origin_q[i*SYN_BIT_ADDR_W+:SYN_BIT_ADDR_W];
      after_batch  = syn_learn_stage_origin[0] - batch_origin;
      after_plan   = batch_origin - syn_learn_stage_origin[0];
      if (pending_valid_q[i] &&
          ((after_batch < SYN_BIT_ADDR_W'(pending_length_q[i*8+:8])) ||
           (after_plan < SYN_BIT_ADDR_W'(syn_learn_stage_length[0])))) begin
        plan_meets = 1'b1;
      end
    end
  end

  a_plan_after_merge :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_advance_q && syn_learn_stage_valid[0] |-> !plan_meets);

  c_plan_held :
  cover property (@(posedge clk) disable iff (!rst_n) learn_syn_sweep && learn_syn_plan_hold);

endmodule

bind chw_learning_engine chw_learn_hazard_checker #(
    .PENDING($bits(u_sweep.pending_valid))
) u_chw_learn_hazard_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .learn_syn_sweep       (learn_syn_sweep),
    .learn_syn_advance     (learn_syn_advance),
    .learn_syn_plan_hold   (learn_syn_plan_hold),
    .syn_learn_stage_valid (syn_learn_stage_valid),
    .syn_learn_stage_origin(syn_learn_stage_origin),
    .syn_learn_stage_length(syn_learn_stage_length),
    .pending_valid         (u_sweep.pending_valid),
    .pending_origin        (u_sweep.pending_origin),
    .pending_length        (u_sweep.pending_length)
);
