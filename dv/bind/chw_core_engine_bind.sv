// Synapse and accumulator checkers inside a core
// They are bound at the core so that both can see the sequencer's abandon of a step after a mesh
// reset, which clears the needed count and drops the events still offered.

bind chw_core chw_synapse_checker u_chw_synapse_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .mesh_abandon       (u_seq.abort_q),
    .spike_flush        (u_spike_in.flush),
    .ni_core_spike_valid(u_synapse.ni_core_spike_valid),
    .ni_core_spike      (u_synapse.ni_core_spike),
    .core_ni_spike_ready(u_synapse.core_ni_spike_ready),
    .seq_syn_start      (u_synapse.seq_syn_start),
    .seq_syn_needed     (u_synapse.seq_syn_needed),
    .syn_seq_done       (u_synapse.syn_seq_done),
    .active_q           (u_synapse.active_q),
    .syn_acc_valid      (u_synapse.syn_acc_valid),
    .syn_acc_event      (u_synapse.syn_acc_event),
    .acc_syn_taken      (u_synapse.acc_syn_taken),
    .mgmt_synapse_valid (u_synapse.mgmt_synapse_valid),
    .mgmt_synapse_write (u_synapse.mgmt_synapse_write),
    .mgmt_synapse_addr  (u_synapse.mgmt_synapse_addr),
    .synapse_mgmt_ready (u_synapse.synapse_mgmt_ready),
    .synapse_mgmt_rvalid(u_synapse.synapse_mgmt_rvalid),
    .mgmt_axon_in_valid (u_synapse.mgmt_axon_in_valid),
    .mgmt_axon_in_write (u_synapse.mgmt_axon_in_write),
    .mgmt_axon_in_addr  (u_synapse.mgmt_axon_in_addr),
    .axon_in_mgmt_ready (u_synapse.axon_in_mgmt_ready),
    .axon_in_mgmt_rvalid(u_synapse.axon_in_mgmt_rvalid),
    .mgmt_inbox_valid   (u_synapse.mgmt_inbox_valid),
    .inbox_mgmt_ready   (u_synapse.inbox_mgmt_ready),
    .inbox_mgmt_rvalid  (u_synapse.inbox_mgmt_rvalid)
);

// The core's accumulators keep the default FIFO depth
bind chw_core chw_dendrite_acc_checker u_chw_dendrite_acc_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .mesh_abandon        (u_seq.abort_q),
    .syn_acc_valid       (u_acc.syn_acc_valid),
    .syn_acc_event       (u_acc.syn_acc_event),
    .acc_syn_taken       (u_acc.acc_syn_taken),
    .syn_seq_done        (u_acc.syn_seq_done),
    .acc_seq_idle        (u_acc.acc_seq_idle),
    .lanes_acc_read_valid(u_acc.lanes_acc_read_valid),
    .acc_lanes_read_valid(u_acc.acc_lanes_read_valid),
    .mgmt_acc_valid      (u_acc.mgmt_acc_valid),
    .mgmt_acc_write      (u_acc.mgmt_acc_write),
    .mgmt_acc_addr       (u_acc.mgmt_acc_addr),
    .mgmt_acc_wdata      (u_acc.mgmt_acc_wdata),
    .acc_mgmt_ready      (u_acc.acc_mgmt_ready),
    .acc_mgmt_rvalid     (u_acc.acc_mgmt_rvalid),
    .acc_mgmt_init_busy  (u_acc.acc_mgmt_init_busy),
    .integrating_q       (u_acc.integrating_q),
    .bank_free           (u_acc.bank_free)
);
