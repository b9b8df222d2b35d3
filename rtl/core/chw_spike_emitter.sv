// Spike emitter: turns every fired neuron of the step into one flit per target.
// Fired rows from the lanes set bits in a pending map. Each cycle the lowest pending neuron of
// every lane is a candidate and a rotating-priority arbiter picks one lane, whose neuron then
// has its target row and payload read, through registered ports, two cycles later. Rows wait in
// a small buffer and leave one flit a cycle through a two-entry output buffer that holds under
// backpressure.

module chw_spike_emitter
  import chw_pkg::*;
#(
    parameter int unsigned BUFFER_DEPTH  = 4,
    parameter int unsigned MGMT_WAIT_MAX = 16
) (
    input logic clk,
    input logic rst_n,

    // Sequencer
    input  logic               seq_lane_start,
    input  logic [ STEP_W-1:0] seq_lane_step,
    output logic               emit_seq_done,
    output logic [COUNT_W-1:0] emit_seq_flits,

    // Fired rows and payloads from the lanes
    input  logic                                    lanes_emit_valid,
    input  logic [LANE_NEURON_W-1:0]                lanes_emit_row,
    input  logic [        LANES-1:0]                lanes_emit_fired,
    input  logic                                    lanes_emit_done,
    output logic                                    emit_lanes_payload_read_en,
    output logic [LANE_NEURON_W-1:0]                emit_lanes_payload_read_row,
    input  logic [        LANES-1:0][PAYLOAD_W-1:0] lanes_emit_payload_row,
    output logic                                    emit_lanes_busy,

    // Network interface
    output logic           core_ni_spike_valid,
    output chw_out_spike_t core_ni_spike,
    input  logic           ni_core_spike_ready,
    input  logic           ni_core_mesh_in_reset,

    // Management window WIN_AXON_OUT
    input  logic                                  mgmt_axon_out_valid,
    input  logic                                  mgmt_axon_out_write,
    input  logic [$clog2(WIN_AXON_OUT_WORDS)-1:0] mgmt_axon_out_addr,
    input  logic [               MGMT_DATA_W-1:0] mgmt_axon_out_wdata,
    output logic                                  axon_out_mgmt_ready,
    output logic                                  axon_out_mgmt_rvalid,
    output logic [               MGMT_DATA_W-1:0] axon_out_mgmt_rdata
);

  localparam int unsigned COUNT_PTR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned WAIT_W = $clog2(MGMT_WAIT_MAX);
  localparam int unsigned HALF_W = 2 * $bits(chw_target_t);

  typedef struct packed {
    chw_target_row_t      targets;
    logic [PAYLOAD_W-1:0] payload;
    logic [TARGETS-1:0]   remaining;
  } row_entry_t;

  // Step state and the drop rule
  // After the mesh side has been in reset we drop everything until the next step, because
  // its flits would carry the parity of an aborted step.
  logic parity_q;
  logic drop_q;
  logic dropping;
  logic lanes_done_q;
  logic done_given_q;

  assign dropping = drop_q || ni_core_mesh_in_reset;

  logic unused_step_bits;
  assign unused_step_bits = ^seq_lane_step[STEP_W-1:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      drop_q   <= 1'b0;
    end else begin
      if (seq_lane_start) begin
        parity_q <= seq_lane_step[0];
      end
      if (ni_core_mesh_in_reset) begin
        drop_q <= 1'b1;
      end else if (seq_lane_start) begin
        drop_q <= 1'b0;
      end
    end
  end

  // Pending map and per-lane candidates
  // The lowest pending neuron of a lane is found by a tree of pairwise picks. Each level halves the
  // nodes, and a node keeps the lower half's pick when that half has one.
  logic [NEURONS-1:0] pending_q;
  logic [LANES-1:0] lane_has;
  logic [LANES-1:0][LANE_NEURON_W-1:0] lane_first;

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      logic [LANE_NEURONS-1:0] node_has;
      logic [LANE_NEURONS-1:0][LANE_NEURON_W-1:0] node_first;
      for (int j = 0; j < LANE_NEURONS; j++) begin
        node_has[j]   = pending_q[LANES*j+i];
        node_first[j] = '0;
      end
      for (int level = 0; level < LANE_NEURON_W; level++) begin
        for (int j = 0; j < (LANE_NEURONS >> (level + 1)); j++) begin
          if (node_has[2*j]) begin
            node_first[j] = node_first[2*j];
          end else if (node_has[2*j+1]) begin
            node_first[j] = node_first[2*j+1] | (LANE_NEURON_W'(1) << level);
          end else begin
            node_first[j] = '0;
          end
          node_has[j] = node_has[2*j] || node_has[2*j+1];
        end
      end
      lane_has[i]   = node_has[0];
      lane_first[i] = node_first[0];
    end
  end

  // Rotating priority across lanes
  logic [LANES-1:0] lane_grant;
  logic [LANES-1:0] lane_passed;
  logic [LANE_W-1:0] grant_lane;
  logic grant_any;
  logic pick;

  chw_rr_arbiter #(
      .WIDTH(LANES)
  ) u_lane_arbiter (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(lane_has),
      .advance(pick),
      .grant  (lane_grant),
      .passed (lane_passed)
  );

  always_comb begin
    grant_lane = '0;
    for (int k = 0; k < LANES; k++) begin
      grant_lane |= lane_grant[k] ? LANE_W'(k) : '0;
    end
  end

  assign grant_any = (lane_has != '0);

  logic unused_passed;
  assign unused_passed = ^lane_passed;

  // Row buffer room, counting the reads in flight
  row_entry_t buffer_q[BUFFER_DEPTH];
  logic [COUNT_PTR_W-1:0] buffer_write_ptr_q;
  logic [COUNT_PTR_W-1:0] buffer_read_ptr_q;
  logic [COUNT_PTR_W:0] buffer_count_q;
  logic fetch_wait_q;
  logic fetch_valid_q;
  logic [LANE_W-1:0] fetch_wait_lane_q;
  logic [LANE_W-1:0] fetch_lane_q;
  logic room;
  logic pick_wanted;
  logic mgmt_accept;

  assign room = (buffer_count_q + (COUNT_PTR_W + 1)'(fetch_wait_q) +
                 (COUNT_PTR_W + 1)'(fetch_valid_q)) < (COUNT_PTR_W + 1)'(BUFFER_DEPTH);
  assign pick_wanted = grant_any && room && !dropping;
  assign pick = pick_wanted && !mgmt_accept;

  logic [NEURON_W-1:0] pick_neuron;

  assign pick_neuron = {lane_first[grant_lane], grant_lane};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (dropping) begin
      pending_q <= '0;
    end else begin
      if (lanes_emit_valid) begin
        for (int i = 0; i < LANES; i++) begin
          if (lanes_emit_fired[i]) begin
            pending_q[LANES*lanes_emit_row+i] <= 1'b1;
          end
        end
      end
      if (pick) begin
        pending_q[pick_neuron] <= 1'b0;
      end
    end
  end

  // Output axon table, two halves of two targets so a management word is a whole entry
  logic [1:0] table_req;
  logic [1:0] table_write;
  logic [NEURON_W-1:0] table_addr;
  logic [1:0][HALF_W-1:0] table_read_data;
  logic mgmt_half;
  logic [NEURON_W-1:0] mgmt_neuron;

  assign mgmt_half   = mgmt_axon_out_addr[0];
  assign mgmt_neuron = mgmt_axon_out_addr[$clog2(WIN_AXON_OUT_WORDS)-1:1];
  assign table_addr  = mgmt_accept ? mgmt_neuron : pick_neuron;

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic table_req_q;
    logic table_write_q;
    logic [NEURON_W-1:0] table_addr_q;
    logic [HALF_W-1:0] table_write_data_q;

    assign table_req[h]   = pick || (mgmt_accept && (mgmt_half == 1'(h)));
    assign table_write[h] = mgmt_accept && mgmt_axon_out_write;

    // Table port stage, one copy for each half
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_req_q   <= 1'b0;
        table_write_q <= 1'b0;
      end else begin
        table_req_q   <= table_req[h];
        table_write_q <= table_req[h] && table_write[h];
      end
    end

    always_ff @(posedge clk) begin
      if (table_req[h]) begin
        table_addr_q <= table_addr;
      end
      if (table_req[h] && table_write[h]) begin
        table_write_data_q <= HALF_W'(mgmt_axon_out_wdata);
      end
    end

    chw_ram_sp #(
        .DEPTH(NEURONS),
        .WIDTH(HALF_W)
    ) u_table (
        .clk(clk),
        .req_en(table_req_q),
        .write_en(table_write_q),
        .addr(table_addr_q),
        .write_data(table_write_data_q),
        .read_data(table_read_data[h])
    );
  end

  assign emit_lanes_payload_read_en  = pick;
  assign emit_lanes_payload_read_row = lane_first[grant_lane];

  // Fetched row into the buffer
  chw_target_row_t fetch_targets;
  logic [TARGETS-1:0] fetch_remaining;
  logic fetch_push;

  assign fetch_targets = chw_target_row_t'({table_read_data[1], table_read_data[0]});

  always_comb begin
    for (int k = 0; k < TARGETS; k++) begin
      fetch_remaining[k] = (fetch_targets[k].dcount != '0);
    end
  end

  assign fetch_push = fetch_valid_q && !dropping && (fetch_remaining != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_wait_q  <= 1'b0;
      fetch_valid_q <= 1'b0;
    end else begin
      fetch_wait_q  <= pick;
      fetch_valid_q <= fetch_wait_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      fetch_wait_lane_q <= grant_lane;
    end
    if (fetch_wait_q) begin
      fetch_lane_q <= fetch_wait_lane_q;
    end
  end

  // Head of the buffer to the output buffer, lowest remaining target first
  row_entry_t head;
  logic head_valid;
  logic [$clog2(TARGETS)-1:0] head_target;
  logic [TARGETS-1:0] head_remaining_next;
  chw_target_t head_selected;
  chw_out_spike_t head_spike;
  logic out_ready;
  logic out_load;
  logic head_pop;

  assign head = buffer_q[buffer_read_ptr_q];
  assign head_valid = (buffer_count_q != '0);

  always_comb begin
    head_target = '0;
    for (int k = TARGETS - 1; k >= 0; k--) begin
      if (head.remaining[k]) begin
        head_target = $clog2(TARGETS)'(k);
      end
    end
    head_remaining_next = head.remaining;
    head_remaining_next[head_target] = 1'b0;
  end

  assign out_load = head_valid && !dropping && out_ready;
  assign head_pop = out_load && (head_remaining_next == '0);

  always_ff @(posedge clk) begin
    if (fetch_push) begin
      buffer_q[buffer_write_ptr_q] <= '{
          targets: fetch_targets,
          payload: lanes_emit_payload_row[fetch_lane_q],
          remaining: fetch_remaining
      };
    end
    if (out_load && !head_pop) begin
      buffer_q[buffer_read_ptr_q].remaining <= head_remaining_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_write_ptr_q <= '0;
      buffer_read_ptr_q <= '0;
      buffer_count_q <= '0;
    end else if (dropping) begin
      buffer_write_ptr_q <= '0;
      buffer_read_ptr_q <= '0;
      buffer_count_q <= '0;
    end else begin
      if (fetch_push) begin
        buffer_write_ptr_q <= COUNT_PTR_W'(buffer_write_ptr_q + 1'b1);
      end
      if (head_pop) begin
        buffer_read_ptr_q <= COUNT_PTR_W'(buffer_read_ptr_q + 1'b1);
      end
      if (fetch_push != head_pop) begin
        buffer_count_q <= fetch_push ? buffer_count_q + 1'b1 : buffer_count_q - 1'b1;
      end
    end
  end

  // Output buffer
  // The interface's ready steers only the two entries of this buffer, whose own ready is a flop,
  // because through the load decision it would reach the row buffer and the picks, and the
  // array's layout would miss setup at that pin. A flit counts as sent when the interface takes it
  // from here.
  logic out_valid;

  assign head_selected = head.targets[head_target];
  assign head_spike = '{
          dcount: head_selected.unicast ? DCOUNT_W'(1) : head_selected.dcount,
          route: '{mcast: !head_selected.unicast, id: head_selected.dest},
          spike: '{parity: parity_q, axon: head_selected.axon, payload: head.payload}
      };

  chw_skid_buffer #(
      .WIDTH($bits(chw_out_spike_t))
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (dropping),
      .in_valid (head_valid && !dropping),
      .in_data  (head_spike),
      .in_ready (out_ready),
      .out_valid(out_valid),
      .out_data (core_ni_spike),
      .out_ready(ni_core_spike_ready)
  );

  assign core_ni_spike_valid = out_valid && !ni_core_mesh_in_reset;

  // Flit count and completion
  // A take is counted in the cycle after it, so the interface's ready reaches one flop here and
  // not the counter's carry chain. The done pulse is registered from the drained state, so the
  // count is whole in the cycle the sequencer sees it.
  logic [COUNT_W-1:0] flits_q;
  logic flit_taken_q;
  logic drained;

  assign drained = !(|pending_q) && !fetch_wait_q && !fetch_valid_q && (buffer_count_q == '0) &&
      !out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flits_q <= '0;
      flit_taken_q <= 1'b0;
      lanes_done_q <= 1'b0;
      done_given_q <= 1'b0;
      emit_seq_done <= 1'b0;
    end else begin
      emit_seq_done <= 1'b0;
      flit_taken_q  <= core_ni_spike_valid && ni_core_spike_ready;
      if (seq_lane_start) begin
        flits_q <= '0;
        lanes_done_q <= 1'b0;
        done_given_q <= 1'b0;
      end else begin
        if (flit_taken_q) begin
          flits_q <= flits_q + 1'b1;
        end
        if (lanes_emit_done) begin
          lanes_done_q <= 1'b1;
        end
        if (lanes_done_q && drained && !done_given_q) begin
          done_given_q  <= 1'b1;
          emit_seq_done <= 1'b1;
        end
      end
    end
  end

  assign emit_seq_flits  = flits_q;
  assign emit_lanes_busy = (|pending_q) || fetch_wait_q || fetch_valid_q || (buffer_count_q != '0);

  // Management on free cycles, forced after MGMT_WAIT_MAX - 1 cycles of waiting
  logic [WAIT_W-1:0] mgmt_wait_q;
  logic mgmt_pending_q;
  logic mgmt_landing_q;
  logic mgmt_read_q;
  logic mgmt_half_q;

  assign axon_out_mgmt_ready = !mgmt_pending_q && !mgmt_landing_q &&
      (!pick_wanted || (mgmt_wait_q == WAIT_W'(MGMT_WAIT_MAX - 1)));
  assign mgmt_accept = mgmt_axon_out_valid && axon_out_mgmt_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mgmt_wait_q <= '0;
      mgmt_pending_q <= 1'b0;
      mgmt_landing_q <= 1'b0;
      axon_out_mgmt_rvalid <= 1'b0;
    end else begin
      mgmt_pending_q <= mgmt_accept;
      mgmt_landing_q <= mgmt_pending_q;
      axon_out_mgmt_rvalid <= mgmt_landing_q;
      if (mgmt_accept || !mgmt_axon_out_valid) begin
        mgmt_wait_q <= '0;
      end else if (mgmt_wait_q != WAIT_W'(MGMT_WAIT_MAX - 1)) begin
        mgmt_wait_q <= mgmt_wait_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mgmt_accept) begin
      mgmt_read_q <= !mgmt_axon_out_write;
      mgmt_half_q <= mgmt_half;
    end
    if (mgmt_landing_q) begin
      axon_out_mgmt_rdata <= mgmt_read_q ? table_read_data[mgmt_half_q] : '0;
    end
  end

endmodule
