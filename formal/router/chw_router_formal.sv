// Proof harness: a 2x2-mesh router with two-deep FIFOs and a two-row table, driven by credit-obeying neighbours

module chw_router_formal
  import chw_pkg::*;
(
    input logic clk,
    input logic [COORD_W-1:0] my_x,
    input logic [COORD_W-1:0] my_y,
    input logic [PORTS-1:0] in_valid,
    input logic [PORTS-1:0][VC_W-1:0] in_vc,
    input chw_flit_t [PORTS-1:0] in_flit,
    input logic [PORTS-1:0][VCS-1:0] out_credit,
    input logic table_write_en,
    input logic table_write_row,
    input chw_mcast_row_t table_write_data,
    input logic table_read_en,
    input logic table_read_row
);

  localparam int unsigned DEPTH = 2;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic [PORTS-1:0][VCS-1:0] in_credit;
  logic [PORTS-1:0] out_valid;
  logic [PORTS-1:0][VC_W-1:0] out_vc;
  chw_flit_t [PORTS-1:0] out_flit;
  logic table_read_ready;
  logic table_read_valid;
  chw_mcast_row_t table_read_data;
  logic [RCNT_COUNTERS-1:0][COUNT_W-1:0] router_count;
  logic [TILE_ERROR_W-1:0] router_drops;

  chw_router #(
      .MESH_X             (2),
      .MESH_Y             (2),
      .SPIKE_DEPTH        (DEPTH),
      .MGMT_DEPTH         (DEPTH),
      .TABLE_ROWS         (2),
      .MESH_SPIKE_CREDITS (DEPTH),
      .MESH_MGMT_CREDITS  (DEPTH),
      .LOCAL_SPIKE_CREDITS(DEPTH),
      .LOCAL_MGMT_CREDITS (DEPTH),
      .WEST_SPIKE_CREDITS (DEPTH),
      .WEST_MGMT_CREDITS  (DEPTH)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .my_x              (my_x),
      .my_y              (my_y),
      .in_valid          (in_valid),
      .in_vc             (in_vc),
      .in_flit           (in_flit),
      .in_credit         (in_credit),
      .out_valid         (out_valid),
      .out_vc            (out_vc),
      .out_flit          (out_flit),
      .out_credit        (out_credit),
      .table_write_en    (table_write_en),
      .table_write_row   (table_write_row),
      .table_write_data  (table_write_data),
      .table_read_en     (table_read_en),
      .table_read_row    (table_read_row),
      .table_read_ready  (table_read_ready),
      .table_read_valid  (table_read_valid),
      .table_read_data   (table_read_data),
      .router_count      (router_count),
      .router_drops      (router_drops)
  );

  // Coordinates stay put after reset
  logic [COORD_W-1:0] first_x;
  logic [COORD_W-1:0] first_y;

  always_ff @(posedge clk) begin
    first_x <= my_x;
    first_y <= my_y;
  end

  always_comb begin
    assume (my_x < 2 && my_y < 2);
    if (rst_n) assume (my_x == first_x && my_y == first_y);
    if (!rst_n) assume (in_valid == '0 && out_credit == '0);
  end

  // Upstream neighbours send only with a credit, downstream ones free only what they hold
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      logic [1:0] upstream_credits_q;
      logic [1:0] downstream_held_q;
      logic send;
      logic receive;

      assign send = in_valid[port] && (in_vc[port] == VC_W'(vc));
      assign receive = out_valid[port] && (out_vc[port] == VC_W'(vc));

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          upstream_credits_q <= 2'(DEPTH);
          downstream_held_q  <= '0;
        end else begin
          upstream_credits_q <= upstream_credits_q - 2'(send) + 2'(in_credit[port][vc]);
          downstream_held_q  <= downstream_held_q + 2'(receive) - 2'(out_credit[port][vc]);
        end
      end

      always_comb begin
        if (rst_n) assume (!send || upstream_credits_q != '0);
        if (rst_n) assume (!out_credit[port][vc] || downstream_held_q != '0);
      end

      // Credit loop closed on both sides: a credit is held by the neighbour, stands for a flit in the
      // input, is held back by the input or rides on the link
      logic [2:0] input_held;

      assign input_held = 3'(dut.g_input[port].router_input.g_vc[vc].held);

      always_ff @(posedge clk) begin
        if (rst_n) begin
          upstream_in_bounds : assert (upstream_credits_q <= 2'(DEPTH));
          output_credit_conserved :
          assert (32'(dut.credit_count[port][vc]) + 32'(receive)
              + 32'(downstream_held_q) == DEPTH);
          // The count takes a send one cycle late, as the flit leaves on the link
          send_counted_late : assert (dut.credit_taken_q[port][vc] == receive);
          switch_clear_when_idle :
          assert (out_valid[port] || (out_flit[port] == '0 && out_vc[port] == '0));
          input_credit_conserved :
          assert (32'(upstream_credits_q) + 32'(dut.occupancy[port][vc]) + 32'(input_held)
              + 32'(in_credit[port][vc]) == DEPTH);
        end
      end
    end

    always_comb begin
      assume (in_vc[port] < VC_W'(VCS));
    end
  end

  // Credits held back by an input are those it owes for departed flits and has not yet returned,
  // and only the local input, whose table read can wait, holds any
  for (genvar port = 0; port < PORTS; port++) begin : g_held
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      logic [2:0] held;
      logic [2:0] owed;

      assign held = 3'(dut.g_input[port].router_input.g_vc[vc].held);
      assign owed = dut.router_props.g_port[port].g_vc[vc].owed_q;

      always_ff @(posedge clk) begin
        if (rst_n) begin
          held_credits_owed : assert (owed == held + 3'(in_credit[port][vc]));
          held_only_at_local : assert (port == int'(PORT_L) || held == '0);
        end
      end
    end
  end

  // A table read that waits is counted up to its limit, where the local input holds its credits
  localparam int unsigned TABLE_READ_WAIT = 8;

  logic [3:0] read_waited_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !table_read_en || table_read_ready) begin
      read_waited_q <= '0;
    end else if (read_waited_q != 4'(TABLE_READ_WAIT)) begin
      read_waited_q <= read_waited_q + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      read_wait_counts : assert (dut.g_input[PORT_L].router_input.g_steal.read_wait_q == read_waited_q);
      credits_held_after_wait :
      assert (dut.g_input[PORT_L].router_input.hold_credits == (read_waited_q == 4'(TABLE_READ_WAIT)));
    end
  end

  // The allocators' credit flag agrees with the count
  for (genvar port = 0; port < PORTS; port++) begin : g_flag
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      always_ff @(posedge clk) begin
        if (rst_n) begin
          credit_flag_matches_count :
          assert (dut.credit_available_q[port][vc] == (dut.credit_count[port][vc] != '0));
        end
      end
    end
  end

  // A stored entry that is dropped asks for no output, because a lookup or arrival that sets an error
  // flag clears the mask. The pop of a dropped head relies on it.
  localparam int unsigned TAG_W = ROUTER_ERROR_COUNTERS + PORTS;

  for (genvar port = 0; port < PORTS; port++) begin : g_dropped
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
        logic [TAG_W-1:0] tag;
        logic occupied;

        assign tag = dut.g_input[port].router_input.g_vc[vc].fifo.storage_q[slot][TAG_W+FLIT_W-1-:TAG_W];
        assign occupied = (2'(slot) - 2'(dut.g_input[port].router_input.g_vc[vc].fifo.read_pointer_q))
            % 2'(DEPTH) < 2'(dut.g_input[port].router_input.g_vc[vc].fifo.count);

        always_ff @(posedge clk) begin
          if (rst_n && occupied) begin
            dropped_entry_requests_nothing :
            assert (tag[TAG_W-1-:ROUTER_ERROR_COUNTERS] == '0 || tag[PORTS-1:0] == '0);
          end
        end
      end

      logic [TAG_W-1:0] head_tag;

      assign head_tag = dut.g_input[port].router_input.g_vc[vc].fifo.head_data[TAG_W+FLIT_W-1-:TAG_W];

      always_ff @(posedge clk) begin
        if (rst_n && dut.g_input[port].router_input.g_vc[vc].fifo.head_valid) begin
          dropped_head_requests_nothing :
          assert (head_tag[TAG_W-1-:ROUTER_ERROR_COUNTERS] == '0 || head_tag[PORTS-1:0] == '0);
        end
      end
    end
  end

  // A valid head's registered drop flag is its own, and its residual mask lies within its mask
  for (genvar port = 0; port < PORTS; port++) begin : g_request
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      logic [TAG_W-1:0] head_tag;

      assign head_tag = dut.g_input[port].router_input.g_vc[vc].fifo.head_data[TAG_W+FLIT_W-1-:TAG_W];

      always_ff @(posedge clk) begin
        if (rst_n && dut.g_input[port].router_input.g_vc[vc].fifo.head_valid) begin
          drop_matches_head :
          assert (dut.g_input[port].router_input.drop_q[vc]
              == (head_tag[TAG_W-1-:ROUTER_ERROR_COUNTERS] != '0));
          residual_within_mask :
          assert ((dut.g_input[port].router_input.residual_q[vc] & ~head_tag[PORTS-1:0]) == '0);
        end
      end
    end
  end

  // Reachability of the interesting cases, so the proof is not vacuous
  always_ff @(posedge clk) begin
    if (rst_n) begin
      multicast_to_two_outputs : cover ($countones(out_valid) >= 2 && out_vc[0] == out_vc[1]
          && out_flit[0] == out_flit[1] && out_flit[0].route.mcast);
      dropped_flit_counted : cover (router_drops != '0);
      output_credits_exhausted : cover (dut.credit_count[PORT_E][VC_SPIKE] == '0);
      table_read_answered : cover (table_read_valid);
    end
  end

endmodule
