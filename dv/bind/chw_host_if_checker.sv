// Protocol checks of the host interface: AXI and AXI4-Stream handshakes, read bursts against
// their addresses, ports in reset, the management request path and the input-stream ready rule.

module chw_host_if_checker
  import chw_pkg::*;
(
    input logic clk_host,
    input logic rst_host_n,

    // AXI4 slave
    input logic [  AXI_ID_W-1:0] s_axi_awid,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [  AXI_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [  AXI_ID_W-1:0] s_axi_arid,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [  AXI_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,

    // Streams
    input logic [AXI_DATA_W-1:0] s_axis_tdata,
    input logic                  s_axis_tvalid,
    input logic                  s_axis_tready,
    input logic [AXI_DATA_W-1:0] m_axis_tdata,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tlast,
    input logic                  m_axis_tready,
    input logic                  irq,

    // Host network interface
    input logic           host_ni_spike_valid,
    input chw_out_spike_t host_ni_spike,
    input logic           ni_host_spike_ready,
    input logic           host_ni_req_valid,
    input chw_mgmt_req_t  host_ni_req,
    input chw_dest_t      host_ni_req_dest,
    input logic           ni_host_req_ready,

    // Internal state
    input logic                 mesh_up,
    input logic [MGMT_TAGS-1:0] tag_busy,
    input logic                 in_step,
    input logic                 gating,
    input logic                 host_done,
    input logic                 release_take,
    input logic                 write_burst_active,
    input logic [          7:0] write_beats_left
);

  // Slave side held stable until taken
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid &&
      $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ))
  else $error("host_if checker: R changed before it was taken");

  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ))
  else $error("host_if checker: B changed before it was taken");

  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tlast}
  ))
  else $error("host_if checker: output beat changed before it was taken");

  // Beat kinds on the output stream
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      m_axis_tvalid |-> (m_axis_tlast == (m_axis_tdata[AXI_DATA_W-1-:2] == BEAT_END_OF_STEP)) &&
      (m_axis_tlast || (m_axis_tdata[AXI_DATA_W-1-:2] == BEAT_SPIKE)))
  else $error("host_if checker: output beat kind and TLAST disagree");

  // Bursts
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      s_axi_wready |-> write_burst_active)
  else $error("host_if checker: write data taken with no burst");

  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      s_axi_wvalid && s_axi_wready |-> s_axi_wlast == (write_beats_left == '0))
  else $error("host_if checker: WLAST does not match the burst length");

  // Read beats against the bursts taken at AR: each burst answers in order, with its own ID and
  // exactly ARLEN + 1 beats, the last of them marked
  localparam int unsigned READ_BURSTS = 32;
  localparam int unsigned READ_INDEX_W = $clog2(READ_BURSTS);

  logic [READ_BURSTS-1:0][AXI_ID_W-1:0] read_id_q;
  logic [READ_BURSTS-1:0][7:0] read_len_q;
  logic [READ_INDEX_W-1:0] read_head_q;
  logic [READ_INDEX_W-1:0] read_tail_q;
  logic [READ_INDEX_W:0] read_open_q;
  logic [7:0] read_beat_q;
  logic read_address_take;
  logic read_beat_take;
  logic read_burst_end;

  assign read_address_take = s_axi_arvalid && s_axi_arready;
  assign read_beat_take = s_axi_rvalid && s_axi_rready;
  assign read_burst_end = read_beat_take && (read_beat_q == read_len_q[read_head_q]);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      read_open_q <= '0;
      read_beat_q <= '0;
    end else begin
      if (read_address_take) begin
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (read_beat_take) begin
        read_beat_q <= read_burst_end ? '0 : read_beat_q + 1'b1;
      end
      if (read_burst_end) begin
        read_head_q <= read_head_q + 1'b1;
      end
      read_open_q <= read_open_q + (READ_INDEX_W + 1)'(read_address_take) -
          (READ_INDEX_W + 1)'(read_burst_end);
    end
  end

  always_ff @(posedge clk_host) begin
    if (read_address_take) begin
      read_id_q[read_tail_q]  <= s_axi_arid;
      read_len_q[read_tail_q] <= s_axi_arlen;
    end
  end

  read_beat_of_burst :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      s_axi_rvalid |-> (read_open_q != '0) && (s_axi_rid == read_id_q[read_head_q]) &&
          (s_axi_rlast == (read_beat_q == read_len_q[read_head_q])))
  else $error("host_if checker: read beat %0d with ID %h and RLAST %b does not match its burst",
              read_beat_q, s_axi_rid, s_axi_rlast);

  read_bursts_bound :
  assert property (@(posedge clk_host) disable iff (!rst_host_n) read_open_q < READ_BURSTS)
  else $error("host_if checker: more bursts open than the checker holds");

  // Ports in reset
  // Checked from the second clock edge on: a reset that is already low at time zero reaches the
  // flops only at the first edge in two-state simulation.
  bit host_clocked_q = 1'b0;

  always @(posedge clk_host) host_clocked_q <= 1'b1;

  assert property (@(posedge clk_host)
      host_clocked_q && !rst_host_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready && !s_axi_rvalid &&
      !s_axi_bvalid && !s_axis_tready && !m_axis_tvalid && !irq && !host_ni_req_valid &&
      !host_ni_spike_valid)
  else $error("host_if checker: a ready or valid output is high in reset");

  // Management requests
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      host_ni_req_valid |-> tag_busy[host_ni_req.tag] &&
      (host_ni_req.op == MGMT_WRITE || host_ni_req.strobe == '0))
  else $error("host_if checker: malformed management request");

  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      host_ni_req_valid && !ni_host_req_ready |=> !mesh_up ||
      (host_ni_req_valid && $stable(
      {host_ni_req, host_ni_req_dest}
  )))
  else $error("host_if checker: management request changed before it was taken");

  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      host_ni_spike_valid && !ni_host_spike_ready |=> !mesh_up ||
      (host_ni_spike_valid && $stable(
      host_ni_spike
  )))
  else $error("host_if checker: outbound spike changed before it was taken");

  // Input stream: read only in a gated step the host has not finished
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      s_axis_tready |-> in_step && gating && !host_done && mesh_up)
  else $error("host_if checker: TREADY high outside an open gated step");

  // Input stream: closed from the end-of-step beat at the port until the next release
  // This is kept apart from the host's own done flag, which rises only once the beat has left
  // the input registers, so a beat taken behind the marker in between is caught here.
  logic marker_taken_q;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      marker_taken_q <= 1'b0;
    end else if (release_take) begin
      marker_taken_q <= 1'b0;
    end else if (s_axis_tvalid && s_axis_tready &&
                 (s_axis_tdata[AXI_DATA_W-1-:2] == BEAT_END_OF_STEP)) begin
      marker_taken_q <= 1'b1;
    end
  end

  stream_closed_after_marker :
  assert property (@(posedge clk_host) disable iff (!rst_host_n)
      marker_taken_q |-> !s_axis_tready)
  else $error("host_if checker: TREADY high after the end-of-step beat, before the next release");

endmodule

bind chw_host_if chw_host_if_checker u_host_if_checker (
    .clk_host           (clk_host),
    .rst_host_n         (rst_host_n),
    .s_axi_awid         (s_axi_awid),
    .s_axi_awaddr       (s_axi_awaddr),
    .s_axi_awlen        (s_axi_awlen),
    .s_axi_awsize       (s_axi_awsize),
    .s_axi_awburst      (s_axi_awburst),
    .s_axi_awvalid      (s_axi_awvalid),
    .s_axi_awready      (s_axi_awready),
    .s_axi_wdata        (s_axi_wdata),
    .s_axi_wstrb        (s_axi_wstrb),
    .s_axi_wlast        (s_axi_wlast),
    .s_axi_wvalid       (s_axi_wvalid),
    .s_axi_wready       (s_axi_wready),
    .s_axi_bid          (s_axi_bid),
    .s_axi_bresp        (s_axi_bresp),
    .s_axi_bvalid       (s_axi_bvalid),
    .s_axi_bready       (s_axi_bready),
    .s_axi_arid         (s_axi_arid),
    .s_axi_araddr       (s_axi_araddr),
    .s_axi_arlen        (s_axi_arlen),
    .s_axi_arsize       (s_axi_arsize),
    .s_axi_arburst      (s_axi_arburst),
    .s_axi_arvalid      (s_axi_arvalid),
    .s_axi_arready      (s_axi_arready),
    .s_axi_rid          (s_axi_rid),
    .s_axi_rdata        (s_axi_rdata),
    .s_axi_rresp        (s_axi_rresp),
    .s_axi_rlast        (s_axi_rlast),
    .s_axi_rvalid       (s_axi_rvalid),
    .s_axi_rready       (s_axi_rready),
    .s_axis_tdata       (s_axis_tdata),
    .s_axis_tvalid      (s_axis_tvalid),
    .s_axis_tready      (s_axis_tready),
    .m_axis_tdata       (m_axis_tdata),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tlast       (m_axis_tlast),
    .m_axis_tready      (m_axis_tready),
    .irq                (irq),
    .host_ni_spike_valid(host_ni_spike_valid),
    .host_ni_spike      (host_ni_spike),
    .ni_host_spike_ready(ni_host_spike_ready),
    .host_ni_req_valid  (host_ni_req_valid),
    .host_ni_req        (host_ni_req),
    .host_ni_req_dest   (host_ni_req_dest),
    .ni_host_req_ready  (ni_host_req_ready),
    .mesh_up            (u_regs.regs_host_mesh_up),
    .tag_busy           (u_axi.tag_busy_q),
    .in_step            (u_stream_in.in_step_q),
    .gating             (u_regs.regs_host_gating),
    .host_done          (u_stream_in.done_q),
    .release_take       (release_take),
    .write_burst_active (u_axi.write_active_q),
    .write_beats_left   (u_axi.write_port_left_q)
);
