// Assertions on the reverse pass of the post traces, inside the banks and at the lanes' ports

module chw_reverse_pass_checker
  import chw_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     learn_lanes_reverse_start,
    input logic                     lanes_learn_reverse_done,
    input logic                     reverse_busy_q,
    input logic                     post_lanes_tree_read_en,
    input logic [LANE_NEURON_W-1:0] post_lanes_tree_read_index,
    input logic                     lanes_post_tree_valid,
    input logic                     tree_read,
    input logic                     store_valid_q,
    input logic [        LANES-1:0] store_enable,
    input logic                     lanes_post_busy,
    input logic                     close_busy,
    input logic                     lanes_post_init_en,
    input logic [        LANES-1:0] learn_lanes_post_read_valid,
    input logic                     learn_lanes_close_start
);

  // verilog_format: off
  // The pass starts only when idle and writes the banks only while it runs
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      learn_lanes_reverse_start |-> !reverse_busy_q)
  else $error("reverse pass started while one runs");

  a_write_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|store_enable) || store_valid_q |-> reverse_busy_q)
  else $error("reverse pass wrote a post word outside the pass");

  a_write_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|store_enable) |-> store_valid_q)
  else $error("reverse pass write without a joined row");

  // Rows are asked for one a cycle, from the last down to the first, and every answer is asked for
  a_request_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_lanes_tree_read_en && (post_lanes_tree_read_index != '0) |=>
      post_lanes_tree_read_en && (post_lanes_tree_read_index == $past(post_lanes_tree_read_index) -
      1'b1))
  else $error("reverse pass requests not one a cycle in descending order");

  a_request_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      learn_lanes_reverse_start |=> post_lanes_tree_read_en && (post_lanes_tree_read_index == '1))
  else $error("reverse pass did not start at the last row");

  a_answer_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_post_tree_valid |-> reverse_busy_q && tree_read)
  else $error("tree bits returned outside the reverse pass");

  // Nothing else uses the banks while the pass runs
  a_banks_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      reverse_busy_q || learn_lanes_reverse_start |-> !lanes_post_busy && !close_busy &&
      !lanes_post_init_en && !(|learn_lanes_post_read_valid) && !learn_lanes_close_start)
  else $error("post trace banks used during the reverse pass");

  // Done follows every start, once, after the last write
  a_done_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      learn_lanes_reverse_start |-> ##[LANE_NEURONS:LANE_NEURONS+32] lanes_learn_reverse_done)
  else $error("reverse pass did not report done");

  a_done_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      lanes_learn_reverse_done |-> !reverse_busy_q && $past(reverse_busy_q) && !(|store_enable))
  else $error("reverse pass done while it still runs");

  c_pass :
  cover property (@(posedge clk) disable iff (!rst_n) lanes_learn_reverse_done);

  c_write :
  cover property (@(posedge clk) disable iff (!rst_n) |store_enable);
  // verilog_format: on

endmodule

// Management, update and init against the pass, at the lanes' ports
module chw_reverse_pass_port_checker
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic learn_lanes_reverse_start,
    input logic lanes_learn_reverse_done,
    input logic seq_lane_start,
    input logic mgmt_lanes_init,
    input logic mgmt_state_valid,
    input logic state_mgmt_ready,
    input logic mgmt_post_valid,
    input logic post_mgmt_ready,
    input logic mgmt_profile_valid,
    input logic profile_mgmt_ready
);

  logic in_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_q <= 1'b0;
    end else if (learn_lanes_reverse_start) begin
      in_pass_q <= 1'b1;
    end else if (lanes_learn_reverse_done) begin
      in_pass_q <= 1'b0;
    end
  end

  logic pass_now;

  assign pass_now = in_pass_q || learn_lanes_reverse_start;

  // verilog_format: off
  a_state_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_now |-> !(mgmt_state_valid && state_mgmt_ready))
  else $error("neuron state accessed by management during the reverse pass");

  a_post_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_now |-> !(mgmt_post_valid && post_mgmt_ready))
  else $error("post trace accessed by management during the reverse pass");

  a_profile_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_now |-> !(mgmt_profile_valid && profile_mgmt_ready))
  else $error("profile accessed by management during the reverse pass");

  a_no_update :
  assert property (@(posedge clk) disable iff (!rst_n) pass_now |-> !seq_lane_start)
  else $error("update started during the reverse pass");

  a_no_init :
  assert property (@(posedge clk) disable iff (!rst_n) pass_now |-> !mgmt_lanes_init)
  else $error("init started during the reverse pass");

  a_done_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_learn_reverse_done |-> in_pass_q)
  else $error("reverse pass done without a start");
  // verilog_format: on

endmodule

bind chw_post_traces chw_reverse_pass_checker u_chw_reverse_pass_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .learn_lanes_reverse_start  (learn_lanes_reverse_start),
    .lanes_learn_reverse_done   (lanes_learn_reverse_done),
    .reverse_busy_q             (reverse_busy_q),
    .post_lanes_tree_read_en    (post_lanes_tree_read_en),
    .post_lanes_tree_read_index (post_lanes_tree_read_index),
    .lanes_post_tree_valid      (lanes_post_tree_valid),
    .tree_read                  (tree_read),
    .store_valid_q              (store_valid_q),
    .store_enable               (store_enable),
    .lanes_post_busy            (lanes_post_busy),
    .close_busy                 (close_busy),
    .lanes_post_init_en         (lanes_post_init_en),
    .learn_lanes_post_read_valid(learn_lanes_post_read_valid),
    .learn_lanes_close_start    (learn_lanes_close_start)
);

bind chw_neuron_lanes chw_reverse_pass_port_checker u_chw_reverse_pass_port_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .learn_lanes_reverse_start(learn_lanes_reverse_start),
    .lanes_learn_reverse_done (lanes_learn_reverse_done),
    .seq_lane_start           (seq_lane_start),
    .mgmt_lanes_init          (mgmt_lanes_init),
    .mgmt_state_valid         (mgmt_state_valid),
    .state_mgmt_ready         (state_mgmt_ready),
    .mgmt_post_valid          (mgmt_post_valid),
    .post_mgmt_ready          (post_mgmt_ready),
    .mgmt_profile_valid       (mgmt_profile_valid),
    .profile_mgmt_ready       (profile_mgmt_ready)
);
