// Accumulator checker for benches without a sequencer, which never abandon a step

bind chw_dendrite_acc chw_dendrite_acc_checker #(
    .FIFO_DEPTH(FIFO_DEPTH)
) u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mesh_abandon        (1'b0),
    .syn_acc_valid       (syn_acc_valid),
    .syn_acc_event       (syn_acc_event),
    .acc_syn_taken       (acc_syn_taken),
    .syn_seq_done        (syn_seq_done),
    .acc_seq_idle        (acc_seq_idle),
    .lanes_acc_read_valid(lanes_acc_read_valid),
    .acc_lanes_read_valid(acc_lanes_read_valid),
    .mgmt_acc_valid      (mgmt_acc_valid),
    .mgmt_acc_write      (mgmt_acc_write),
    .mgmt_acc_addr       (mgmt_acc_addr),
    .mgmt_acc_wdata      (mgmt_acc_wdata),
    .acc_mgmt_ready      (acc_mgmt_ready),
    .acc_mgmt_rvalid     (acc_mgmt_rvalid),
    .acc_mgmt_init_busy  (acc_mgmt_init_busy),
    .integrating_q       (integrating_q),
    .bank_free           (bank_free)
);
