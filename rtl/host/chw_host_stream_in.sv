// Spike input stream and the host's barrier leaf record. Spike beats become outbound flits of the
// host's current step. With input gating the host is done once it takes the end-of-step beat,
// and without it at every release. TREADY stays low from done until the next release.

module chw_host_stream_in
  import chw_pkg::*;
(
    input logic clk_host,
    input logic rst_host_n,

    input logic regs_host_mesh_up,
    input logic regs_host_gating,

    // AXI4-Stream input
    input  logic [AXI_DATA_W-1:0] s_axis_tdata,
    input  logic                  s_axis_tvalid,
    output logic                  s_axis_tready,

    // Outbound spikes toward the host network interface
    output logic           host_ni_spike_valid,
    output chw_out_spike_t host_ni_spike,
    input  logic           ni_host_spike_ready,

    // Release or stop taken from the leaf
    input logic                           release_take,
    input chw_release_kind_e              release_kind,
    input logic              [STEP_W-1:0] release_step,

    // Record published through the leaf
    output chw_leaf_rec_t host_leaf_record
);

  // Step state
  logic               in_step_q;
  logic [ STEP_W-1:0] step_q;
  logic               done_q;
  logic [COUNT_W-1:0] sent_q;
  logic               marker_take;
  logic               spike_take;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      in_step_q <= 1'b0;
      step_q    <= '0;
      done_q    <= 1'b0;
      sent_q    <= '0;
    end else begin
      if (release_take) begin
        in_step_q <= (release_kind == REL_RELEASE);
        step_q    <= release_step;
        done_q    <= (release_kind != REL_RELEASE) || !regs_host_gating;
        sent_q    <= '0;
      end else begin
        // A record left done across a mesh reset could match the step of the next run, as the
        // root starts again from step 0
        if (!regs_host_mesh_up) begin
          in_step_q <= 1'b0;
          done_q    <= 1'b0;
        end else if (marker_take) begin
          done_q <= 1'b1;
        end
        if (spike_take) begin
          sent_q <= sent_q + 1'b1;
        end
      end
    end
  end

  assign host_leaf_record = '{step: step_q, done: done_q, sent: sent_q};

  // Input registers
  // Two beats are held, so TREADY comes from flops and not from the network interface's ready
  // of the same cycle. The end-of-step beat counts as taken when it leaves the head register,
  // after every spike before it has gone to the interface, so done never overtakes a spike in
  // the record, and no beat is taken behind it.
  typedef struct packed {
    chw_beat_kind_e       kind;
    logic [DCOUNT_W-1:0]  dcount;
    chw_route_t           route;
    logic [AXON_W-1:0]    axon;
    logic [PAYLOAD_W-1:0] payload;
  } beat_t;

  // The spare field of a beat is ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  chw_in_beat_t in_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         beat_valid_q;
  beat_t        beat_q;
  logic         next_valid_q;
  beat_t        next_q;
  beat_t        beat_in;
  logic         beat_leave;
  logic         marker_held;
  logic         stream_open;
  logic         beat_take;

  assign spike_take = host_ni_spike_valid && ni_host_spike_ready;
  assign marker_take = beat_valid_q && (beat_q.kind == BEAT_END_OF_STEP);
  assign beat_leave = beat_valid_q && ((beat_q.kind != BEAT_SPIKE) || ni_host_spike_ready);

  assign marker_held = (beat_valid_q && (beat_q.kind == BEAT_END_OF_STEP)) ||
      (next_valid_q && (next_q.kind == BEAT_END_OF_STEP));
  assign stream_open = in_step_q && regs_host_gating && !done_q && regs_host_mesh_up &&
      !marker_held;
  assign s_axis_tready = stream_open && !next_valid_q;
  assign beat_take = s_axis_tvalid && s_axis_tready;
  assign in_beat = chw_in_beat_t'(s_axis_tdata);
  assign beat_in = '{
          kind: in_beat.kind,
          dcount: in_beat.dcount,
          route: in_beat.route,
          axon: in_beat.axon,
          payload: in_beat.payload
      };

  // A beat goes to the head register when it is free or being left, else behind it
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      beat_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (!regs_host_mesh_up) begin
      beat_valid_q <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (next_valid_q) begin
      if (beat_leave) begin
        next_valid_q <= 1'b0;
      end
    end else if (beat_valid_q && !beat_leave) begin
      next_valid_q <= beat_take;
    end else begin
      beat_valid_q <= beat_take;
    end
  end

  always_ff @(posedge clk_host) begin
    if (next_valid_q) begin
      if (beat_leave) begin
        beat_q <= next_q;
      end
    end else if (beat_take) begin
      if (beat_valid_q && !beat_leave) begin
        next_q <= beat_in;
      end else begin
        beat_q <= beat_in;
      end
    end
  end

  assign host_ni_spike_valid = beat_valid_q && (beat_q.kind == BEAT_SPIKE) && regs_host_mesh_up;
  assign host_ni_spike = '{
          dcount: beat_q.dcount,
          route: beat_q.route,
          spike: '{parity: step_q[0], axon: beat_q.axon, payload: beat_q.payload}
      };

endmodule
