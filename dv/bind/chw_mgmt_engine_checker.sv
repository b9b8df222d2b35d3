// Assertions on the core's management engine: one response per request, held handshakes, one unit
// access at a time, the phase rule and the 16-cycle bound of the free-cycle memories, and the
// learning configuration written only between phases.

module chw_mgmt_engine_checker
  import chw_pkg::*;
#(
    parameter int unsigned UNITS    = CORE_MGMT_UNITS,
    parameter int unsigned OFFSET_W = SYN_WORD_ADDR_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ni_core_req_valid,
    input chw_mgmt_req_t                   ni_core_req,
    input logic                            core_ni_req_ready,
    input logic                            core_ni_rsp_valid,
    input chw_mgmt_rsp_t                   core_ni_rsp,
    input logic                            ni_core_rsp_ready,
    input logic                            ni_core_mesh_in_reset,
    input logic          [      UNITS-1:0] mgmt_unit_valid,
    input logic                            mgmt_unit_write,
    input logic          [   OFFSET_W-1:0] mgmt_unit_addr,
    input logic          [MGMT_DATA_W-1:0] mgmt_unit_wdata,
    input logic          [      UNITS-1:0] unit_mgmt_ready,
    input logic          [      UNITS-1:0] unit_mgmt_rvalid,
    input logic                            mgmt_acc_init,
    input logic                            mgmt_inbox_clear,
    input logic                            mgmt_seq_hold,
    input logic                            seq_mgmt_active,
    input logic                            drop_q,
    input chw_learn_config_t               mgmt_learn_config
);

  localparam int unsigned FREE_CYCLE_UNITS = 3;
  localparam int unsigned WAIT_BOUND = 16;

  // verilog_format: off
  // Request and response handshakes
  // The engine sees the mesh reset through the core's boundary register, a cycle after the NI
  // withdraws its request, so a withdrawn request must be followed by the reset a cycle later.
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !ni_core_mesh_in_reset && ni_core_req_valid && !core_ni_req_ready ##1
      !(ni_core_req_valid && $stable(ni_core_req)) |=> ni_core_mesh_in_reset)
  else $error("request withdrawn or changed before it was taken");

  a_response_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_ni_rsp_valid && !ni_core_rsp_ready && !ni_core_mesh_in_reset |=>
      ni_core_mesh_in_reset || (core_ni_rsp_valid && $stable(core_ni_rsp)))
  else $error("response withdrawn or changed before it was taken");

  // Exactly one response per request, and a request only with room for its response
  logic outstanding_q;
  logic open_generation_q;
  logic [TAG_W-1:0] open_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (ni_core_req_valid && core_ni_req_ready) begin
      outstanding_q <= 1'b1;
    end else if ((core_ni_rsp_valid && ni_core_rsp_ready) || ni_core_mesh_in_reset) begin
      outstanding_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ni_core_req_valid && core_ni_req_ready) begin
      open_generation_q <= ni_core_req.generation;
      open_tag_q <= ni_core_req.tag;
    end
  end

  // The response carries the tag and generation of the request it answers, and leaves the source
  // fields to the tile agent
  a_response_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_ni_rsp_valid |-> (core_ni_rsp.generation == open_generation_q) &&
      (core_ni_rsp.tag == open_tag_q) && (core_ni_rsp.src_x == '0) && (core_ni_rsp.src_y == '0))
  else $error("response tag %0d does not answer the open request's %0d", core_ni_rsp.tag, open_tag_q);

  a_take_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_ni_req_ready |-> !outstanding_q && !core_ni_rsp_valid)
  else $error("request taken while a response is still owed");

  a_response_owed :
  assert property (@(posedge clk) disable iff (!rst_n) core_ni_rsp_valid |-> outstanding_q)
  else $error("response without a request");

  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      ni_core_mesh_in_reset |=> !core_ni_rsp_valid);

  // Unit mini-ports
  a_one_unit :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mgmt_unit_valid));

  a_unit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(mgmt_unit_valid & ~unit_mgmt_ready)) |=>
      $stable(mgmt_unit_valid) && $stable(mgmt_unit_write) && $stable(mgmt_unit_addr) &&
      $stable(mgmt_unit_wdata))
  else $error("unit access changed before it was accepted");

  a_one_access_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(mgmt_unit_valid & unit_mgmt_ready)) |=> (mgmt_unit_valid == '0))
  else $error("second unit access before the first answered");

  a_rvalid_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(unit_mgmt_rvalid));

  // Between-phases memories and the init sweep only while the sequencer is held and idle
  a_protected_between_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|mgmt_unit_valid[UNITS-1:FREE_CYCLE_UNITS]) |-> mgmt_seq_hold && !seq_mgmt_active)
  else $error("between-phases memory accessed during a phase");

  a_config_between_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
      $changed(mgmt_learn_config) |-> $past(mgmt_seq_hold && !seq_mgmt_active))
  else $error("learning configuration changed during a phase");

  c_learning_configuration_changed :
  cover property (@(posedge clk) disable iff (!rst_n) $changed(mgmt_learn_config));

  a_init_between_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mgmt_acc_init || mgmt_inbox_clear) |-> mgmt_seq_hold && !seq_mgmt_active);

  // Free-cycle memories accept within the bound
  int unsigned free_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wait_q <= 0;
    end else if ((|mgmt_unit_valid[FREE_CYCLE_UNITS-1:0]) &&
                 !(|(mgmt_unit_valid & unit_mgmt_ready))) begin
      free_wait_q <= free_wait_q + 1;
    end else begin
      free_wait_q <= 0;
    end
  end

  a_free_cycle_bound :
  assert property (@(posedge clk) disable iff (!rst_n) free_wait_q < WAIT_BOUND)
  else $error("free-cycle memory kept management waiting %0d cycles", free_wait_q);

  c_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) drop_q && ni_core_mesh_in_reset);
  // verilog_format: on

endmodule

bind chw_mgmt_engine chw_mgmt_engine_checker #(
    .UNITS   (UNITS),
    .OFFSET_W(OFFSET_W)
) u_chw_mgmt_engine_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ni_core_req_valid    (ni_core_req_valid),
    .ni_core_req          (ni_core_req),
    .core_ni_req_ready    (core_ni_req_ready),
    .core_ni_rsp_valid    (core_ni_rsp_valid),
    .core_ni_rsp          (core_ni_rsp),
    .ni_core_rsp_ready    (ni_core_rsp_ready),
    .ni_core_mesh_in_reset(ni_core_mesh_in_reset),
    .mgmt_unit_valid      (mgmt_unit_valid),
    .mgmt_unit_write      (mgmt_unit_write),
    .mgmt_unit_addr       (mgmt_unit_addr),
    .mgmt_unit_wdata      (mgmt_unit_wdata),
    .unit_mgmt_ready      (unit_mgmt_ready),
    .unit_mgmt_rvalid     (unit_mgmt_rvalid),
    .mgmt_acc_init        (mgmt_acc_init),
    .mgmt_inbox_clear     (mgmt_inbox_clear),
    .mgmt_seq_hold        (mgmt_seq_hold),
    .seq_mgmt_active      (seq_mgmt_active),
    .drop_q               (drop_q),
    .mgmt_learn_config    (mgmt_learn_config)
);
