// Spike output stream. Spike flits that reach the host port leave as spike beats, and each
// release or stop that closes a step queues an end-of-step word with the step's delivered
// count, sent once that many spikes of the step have gone out. A spike of the other parity
// belongs to the next step and waits behind the word.

module chw_host_stream_out
  import chw_pkg::*;
(
    input logic clk_host,
    input logic rst_host_n,

    input logic regs_host_mesh_up,

    // Inbound spikes from the host network interface
    input  logic       ni_host_spike_valid,
    input  chw_spike_t ni_host_spike,
    output logic       host_ni_spike_ready,

    // Releases and stops from the leaf
    input  logic                            leaf_host_release_valid,
    input  chw_release_kind_e               release_kind,
    input  logic              [ STEP_W-1:0] release_step,
    input  logic              [COUNT_W-1:0] release_delivered,
    output logic                            host_leaf_release_ready,

    // AXI4-Stream output
    output logic [AXI_DATA_W-1:0] m_axis_tdata,
    output logic                  m_axis_tvalid,
    output logic                  m_axis_tlast,
    input  logic                  m_axis_tready
);

  localparam int unsigned EOS_DEPTH = 4;
  localparam int unsigned EOS_PTR_W = $clog2(EOS_DEPTH);
  localparam int unsigned EOS_FILL_W = EOS_PTR_W + 1;

  // The queue pointers wrap at a power of two
  if (EOS_DEPTH < 2 || (EOS_DEPTH & (EOS_DEPTH - 1)) != 0) begin : g_eos_check
    $error("chw_host_stream_out: EOS_DEPTH must be a power of two of at least 2");
  end

  typedef struct packed {
    logic [STEP_W-1:0]  step;
    logic               previous;
    logic [COUNT_W-1:0] count;
  } eos_t;

  // Words waiting for their spikes
  eos_t eos_queue_q[EOS_DEPTH];
  logic [EOS_PTR_W-1:0] eos_head_q;
  logic [EOS_PTR_W-1:0] eos_tail_q;
  logic [EOS_FILL_W-1:0] eos_count_q;
  eos_t eos_head;
  logic [STEP_W-1:0] eos_head_step;
  logic eos_pending;
  logic eos_push;
  logic eos_pop;
  logic release_take;
  logic stopped_q;
  logic closes_step;

  assign host_leaf_release_ready = (eos_count_q != EOS_FILL_W'(EOS_DEPTH));
  assign release_take = leaf_host_release_valid && host_leaf_release_ready;
  assign eos_pending = (eos_count_q != '0);
  assign eos_head = eos_queue_q[eos_head_q];

  // A release closes the step before its own. We subtract on the way out, because the release
  // arrives late in the cycle and a 32-bit borrow chain behind it misses the host clock.
  assign eos_head_step = eos_head.step - STEP_W'(eos_head.previous);

  // The first release of a run follows a stop that already closed its step, and step 0 is
  // never reported.
  assign closes_step = (release_kind != REL_RELEASE) ||
      (!stopped_q && (release_step != STEP_W'(1)));
  assign eos_push = release_take && closes_step;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      eos_head_q  <= '0;
      eos_tail_q  <= '0;
      eos_count_q <= '0;
      stopped_q   <= 1'b0;
    end else if (!regs_host_mesh_up) begin
      eos_head_q  <= '0;
      eos_tail_q  <= '0;
      eos_count_q <= '0;
      stopped_q   <= 1'b0;
    end else begin
      if (eos_push) begin
        eos_tail_q <= eos_tail_q + 1'b1;
      end
      if (eos_pop) begin
        eos_head_q <= eos_head_q + 1'b1;
      end
      if (eos_push != eos_pop) begin
        eos_count_q <= eos_push ? eos_count_q + 1'b1 : eos_count_q - 1'b1;
      end
      if (release_take) begin
        stopped_q <= (release_kind != REL_RELEASE);
      end
    end
  end

  always_ff @(posedge clk_host) begin
    if (eos_push) begin
      eos_queue_q[eos_tail_q] <= '{
          step: release_step,
          previous: (release_kind == REL_RELEASE),
          count: release_delivered
      };
    end
  end

  // Inbound spike register
  // Spikes from the interface pass a two-entry buffer, so the ready toward the interface comes
  // from flops and not from the output slot and the parity test below. The buffer empties while
  // the mesh is down, as the crossing in front of it does, so spikes of the aborted step that
  // it held are dropped like those still in the crossing.
  logic       spike_valid;
  chw_spike_t spike;
  logic       slot_free;
  logic       send_eos;
  logic       send_spike;

  chw_skid_buffer #(
      .WIDTH($bits(chw_spike_t))
  ) u_spike_in (
      .clk      (clk_host),
      .rst_n    (rst_host_n),
      .flush    (!regs_host_mesh_up),
      .in_valid (ni_host_spike_valid),
      .in_data  (ni_host_spike),
      .in_ready (host_ni_spike_ready),
      .out_valid(spike_valid),
      .out_data (spike),
      .out_ready(send_spike)
  );

  // Parity of the step being streamed
  // After a reset of either side it is unknown, and spikes wait for the first release. This
  // cannot hang, because the host NI drops spikes until a release enables the host again, and
  // the step of that release cannot close before its record has reached us.
  logic parity_known_q;
  logic parity_q;
  logic [COUNT_W-1:0] spikes_q;
  logic eos_due_q;

  assign slot_free = !m_axis_tvalid || m_axis_tready;
  assign send_eos = slot_free && eos_due_q;
  assign send_spike = slot_free && !send_eos && spike_valid &&
      (eos_pending || (parity_known_q && (spike.parity == parity_q)));
  assign eos_pop = send_eos;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      parity_known_q <= 1'b0;
      parity_q       <= 1'b0;
      spikes_q       <= '0;
    end else if (!regs_host_mesh_up) begin
      parity_known_q <= 1'b0;
      spikes_q       <= '0;
    end else if (send_eos) begin
      parity_known_q <= 1'b1;
      parity_q       <= !eos_head_step[0];
      spikes_q       <= '0;
    end else begin
      if (release_take && !eos_pending && (!closes_step || !parity_known_q)) begin
        parity_known_q <= 1'b1;
        parity_q       <= release_step[0];
      end
      if (send_spike) begin
        spikes_q <= spikes_q + 1'b1;
      end
    end
  end

  // Word due
  // eos_due_q holds eos_pending && (spikes_q >= eos_head.count) as a flop, because the spike send
  // drives the spike buffer's pop in the same cycle, and a 32-bit compare of a queue read in front
  // of it misses the host clock. The compares for each next state are made from registers and
  // the release, and send_spike and send_eos only pick one.
  logic [COUNT_W-1:0] eos_next_count;
  logic due_kept;
  logic due_after_spike;
  logic due_released;
  logic due_released_after_spike;
  logic due_after_pop;

  assign eos_next_count = eos_queue_q[eos_head_q+1'b1].count;
  assign due_kept = (spikes_q >= eos_head.count);
  assign due_after_spike = ((spikes_q + 1'b1) >= eos_head.count);
  assign due_released = (spikes_q >= release_delivered);
  assign due_released_after_spike = ((spikes_q + 1'b1) >= release_delivered);
  assign due_after_pop = (eos_count_q > EOS_FILL_W'(1)) ? (eos_next_count == '0) :
      (eos_push && (release_delivered == '0));

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      eos_due_q <= 1'b0;
    end else if (!regs_host_mesh_up) begin
      eos_due_q <= 1'b0;
    end else if (send_eos) begin
      eos_due_q <= due_after_pop;
    end else if (eos_pending) begin
      eos_due_q <= send_spike ? due_after_spike : due_kept;
    end else begin
      eos_due_q <= eos_push && (send_spike ? due_released_after_spike : due_released);
    end
  end

  // Output register
  chw_out_spike_beat_t spike_beat;
  chw_out_eos_beat_t   eos_beat;

  assign spike_beat = '{kind: BEAT_SPIKE, spare: '0, axon: spike.axon, payload: spike.payload};
  assign eos_beat   = '{
          kind: BEAT_END_OF_STEP,
          count: eos_head.count[EOS_COUNT_W-1:0],
          step: eos_head_step
      };

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
    end else if (send_eos || send_spike) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tlast  <= send_eos;
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk_host) begin
    if (send_eos) begin
      m_axis_tdata <= AXI_DATA_W'(eos_beat);
    end else if (send_spike) begin
      m_axis_tdata <= AXI_DATA_W'(spike_beat);
    end
  end

endmodule
