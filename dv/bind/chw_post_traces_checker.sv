// Assertions on the post traces: one user of the banks at a time, the close pass length and the
// management handshake

module chw_post_traces_checker
  import chw_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               lanes_post_start,
    input logic               lanes_post_busy,
    input logic               lanes_post_read_en,
    input logic               lanes_post_init_en,
    input logic [  LANES-1:0] learn_lanes_post_read_valid,
    input logic               learn_lanes_close_start,
    input logic               lanes_learn_close_done,
    input logic               close_busy,
    input logic [TRACE_W-1:0] history_bit_q,
    input logic               mgmt_post_valid,
    input logic               mgmt_post_write,
    input logic               post_mgmt_ready,
    input logic               post_mgmt_rvalid
);

  localparam int unsigned CLOSE_CYCLES = LANE_NEURONS + EPOCH_MAX + 1;

  // verilog_format: off
  // Update, sweep reads, close pass and init never share the banks
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|learn_lanes_post_read_valid) |-> !lanes_post_busy && !close_busy && !lanes_post_init_en)
  else $error("post trace sweep read during update, close pass or init");

  a_close_start_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      learn_lanes_close_start |-> !lanes_post_busy && !close_busy && !lanes_post_init_en &&
      !(|learn_lanes_post_read_valid))
  else $error("close pass started while the banks are in use");

  a_update_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_post_start |-> !close_busy && !lanes_post_init_en)
  else $error("update started during a close pass or init");

  a_update_read_in_update :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_post_read_en |-> lanes_post_busy)
  else $error("post trace update read outside update");

  a_one_history_bit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(history_bit_q));

  // The pass reports done a fixed time after its start, once
  a_close_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      learn_lanes_close_start && !close_busy |-> ##CLOSE_CYCLES lanes_learn_close_done)
  else $error("close pass did not end %0d cycles after its start", CLOSE_CYCLES);

  a_close_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_learn_close_done |-> !close_busy ##1 !lanes_learn_close_done);

  // Management: one access at a time, answered two cycles after it is taken
  a_management_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      mgmt_post_valid && post_mgmt_ready |-> ##2 post_mgmt_rvalid)
  else $error("post trace access not answered");

  a_management_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_mgmt_ready |-> !lanes_post_busy && !close_busy && !lanes_post_init_en)
  else $error("post trace window ready while the banks are in use");

  c_close_pass :
  cover property (@(posedge clk) disable iff (!rst_n) lanes_learn_close_done);

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n)
      mgmt_post_valid && post_mgmt_ready && mgmt_post_write);
  // verilog_format: on

endmodule

bind chw_post_traces chw_post_traces_checker u_chw_post_traces_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .lanes_post_start           (lanes_post_start),
    .lanes_post_busy            (lanes_post_busy),
    .lanes_post_read_en         (lanes_post_read_en),
    .lanes_post_init_en         (lanes_post_init_en),
    .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
    .learn_lanes_close_start    (learn_lanes_close_start),
    .lanes_learn_close_done     (lanes_learn_close_done),
    .close_busy                 (close_busy),
    .history_bit_q              (history_bit_q),
    .mgmt_post_valid            (mgmt_post_valid),
    .mgmt_post_write            (mgmt_post_write),
    .post_mgmt_ready            (post_mgmt_ready),
    .post_mgmt_rvalid           (post_mgmt_rvalid)
);
