// The spike emitter and the management engine as the core joins them, every other unit's port free

module chw_mgmt_emitter_equiv
  import chw_pkg::*;
#(
    localparam int unsigned UNITS = CORE_MGMT_UNITS,
    localparam int unsigned OFFSET_W = SYN_WORD_ADDR_W
) (
    input logic clk,
    input logic rst_n,
    input logic mesh_in_reset,

    // Network interface
    input  logic          ni_core_req_valid,
    input  chw_mgmt_req_t ni_core_req,
    output logic          core_ni_req_ready,
    output logic          core_ni_rsp_valid,
    output chw_mgmt_rsp_t core_ni_rsp,
    input  logic          ni_core_rsp_ready,

    // Other units' mini-ports
    output logic [      UNITS-1:0]                  mgmt_unit_valid,
    output logic                                    mgmt_unit_write,
    output logic [   OFFSET_W-1:0]                  mgmt_unit_addr,
    output logic [MGMT_DATA_W-1:0]                  mgmt_unit_wdata,
    input  logic [      UNITS-1:0]                  other_mgmt_ready,
    input  logic [      UNITS-1:0]                  other_mgmt_rvalid,
    input  logic [      UNITS-1:0][MGMT_DATA_W-1:0] other_mgmt_rdata,

    // Init command and sequencer
    output logic                                  mgmt_acc_init,
    output logic                                  mgmt_lanes_init,
    output logic                                  mgmt_inbox_clear,
    output logic                                  mgmt_seq_init,
    input  logic                                  acc_mgmt_init_busy,
    input  logic                                  lanes_mgmt_init_busy,
    output logic                                  mgmt_seq_hold,
    input  logic                                  seq_mgmt_active,
    input  logic [       STEP_W-1:0]              seq_mgmt_step,
    input  logic                                  seq_mgmt_enabled,
    input  logic [ CORE_PHASE_W-1:0]              seq_mgmt_phase,
    input  logic                                  seq_mgmt_done,
    input  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_step_count,
    input  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_total_count,
    output chw_learn_config_t                     mgmt_learn_config,

    // Emitter
    input  logic                                    seq_lane_start,
    input  logic [                   STEP_W-1:0]    seq_lane_step,
    output logic                                    emit_seq_done,
    output logic [                  COUNT_W-1:0]    emit_seq_flits,
    input  logic                                    lanes_emit_valid,
    input  logic [            LANE_NEURON_W-1:0]    lanes_emit_row,
    input  logic [                    LANES-1:0]    lanes_emit_fired,
    input  logic                                    lanes_emit_done,
    output logic                                    emit_lanes_payload_read_en,
    output logic [            LANE_NEURON_W-1:0]    emit_lanes_payload_read_row,
    input  logic [LANES-1:0][        PAYLOAD_W-1:0] lanes_emit_payload_row,
    output logic                                    emit_lanes_busy,
    output logic                                    core_ni_spike_valid,
    output chw_out_spike_t                          core_ni_spike,
    input  logic                                    ni_core_spike_ready
);

  logic emitter_ready;
  logic emitter_rvalid;
  logic [MGMT_DATA_W-1:0] emitter_rdata;
  logic [UNITS-1:0] unit_mgmt_ready;
  logic [UNITS-1:0] unit_mgmt_rvalid;
  logic [UNITS-1:0][MGMT_DATA_W-1:0] unit_mgmt_rdata;

  always_comb begin
    unit_mgmt_ready = other_mgmt_ready;
    unit_mgmt_rvalid = other_mgmt_rvalid;
    unit_mgmt_rdata = other_mgmt_rdata;
    unit_mgmt_ready[UNIT_AXON_OUT] = emitter_ready;
    unit_mgmt_rvalid[UNIT_AXON_OUT] = emitter_rvalid;
    unit_mgmt_rdata[UNIT_AXON_OUT] = emitter_rdata;
  end

  chw_spike_emitter u_emitter (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_lane_start             (seq_lane_start),
      .seq_lane_step              (seq_lane_step),
      .emit_seq_done              (emit_seq_done),
      .emit_seq_flits             (emit_seq_flits),
      .lanes_emit_valid           (lanes_emit_valid),
      .lanes_emit_row             (lanes_emit_row),
      .lanes_emit_fired           (lanes_emit_fired),
      .lanes_emit_done            (lanes_emit_done),
      .emit_lanes_payload_read_en (emit_lanes_payload_read_en),
      .emit_lanes_payload_read_row(emit_lanes_payload_read_row),
      .lanes_emit_payload_row     (lanes_emit_payload_row),
      .emit_lanes_busy            (emit_lanes_busy),
      .core_ni_spike_valid        (core_ni_spike_valid),
      .core_ni_spike              (core_ni_spike),
      .ni_core_spike_ready        (ni_core_spike_ready),
      .ni_core_mesh_in_reset      (mesh_in_reset),
      .mgmt_axon_out_valid        (mgmt_unit_valid[UNIT_AXON_OUT]),
      .mgmt_axon_out_write        (mgmt_unit_write),
      .mgmt_axon_out_addr         (mgmt_unit_addr[$clog2(WIN_AXON_OUT_WORDS)-1:0]),
      .mgmt_axon_out_wdata        (mgmt_unit_wdata),
      .axon_out_mgmt_ready        (emitter_ready),
      .axon_out_mgmt_rvalid       (emitter_rvalid),
      .axon_out_mgmt_rdata        (emitter_rdata)
  );

  chw_mgmt_engine u_mgmt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ni_core_req_valid    (ni_core_req_valid),
      .ni_core_req          (ni_core_req),
      .core_ni_req_ready    (core_ni_req_ready),
      .core_ni_rsp_valid    (core_ni_rsp_valid),
      .core_ni_rsp          (core_ni_rsp),
      .ni_core_rsp_ready    (ni_core_rsp_ready),
      .ni_core_mesh_in_reset(mesh_in_reset),
      .mgmt_unit_valid      (mgmt_unit_valid),
      .mgmt_unit_write      (mgmt_unit_write),
      .mgmt_unit_addr       (mgmt_unit_addr),
      .mgmt_unit_wdata      (mgmt_unit_wdata),
      .unit_mgmt_ready      (unit_mgmt_ready),
      .unit_mgmt_rvalid     (unit_mgmt_rvalid),
      .unit_mgmt_rdata      (unit_mgmt_rdata),
      .mgmt_acc_init        (mgmt_acc_init),
      .mgmt_lanes_init      (mgmt_lanes_init),
      .mgmt_inbox_clear     (mgmt_inbox_clear),
      .mgmt_seq_init        (mgmt_seq_init),
      .acc_mgmt_init_busy   (acc_mgmt_init_busy),
      .lanes_mgmt_init_busy (lanes_mgmt_init_busy),
      .mgmt_seq_hold        (mgmt_seq_hold),
      .seq_mgmt_active      (seq_mgmt_active),
      .seq_mgmt_step        (seq_mgmt_step),
      .seq_mgmt_enabled     (seq_mgmt_enabled),
      .seq_mgmt_phase       (seq_mgmt_phase),
      .seq_mgmt_done        (seq_mgmt_done),
      .seq_mgmt_step_count  (seq_mgmt_step_count),
      .seq_mgmt_total_count (seq_mgmt_total_count),
      .mgmt_learn_config    (mgmt_learn_config)
  );

endmodule
