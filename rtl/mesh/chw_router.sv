// Five-port, three-VC mesh router with credit flow control and multicast by table. A flit enters an
// input FIFO (multicast flits after a table lookup stage), the separable allocator grants outputs
// from registered masks and credits, and the granted flit crosses the switch into the output
// register. It crosses the link in the next cycle, so a unicast hop takes two cycles and a multicast
// hop three. Coordinates are inputs so that one netlist serves every tile.

module chw_router
  import chw_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter int unsigned SPIKE_DEPTH = SPIKE_FIFO_DEPTH,
    parameter int unsigned MGMT_DEPTH = MGMT_FIFO_DEPTH,
    parameter int unsigned TABLE_ROWS = MCAST_ROWS,
    parameter int unsigned MESH_SPIKE_CREDITS = SPIKE_FIFO_DEPTH,
    parameter int unsigned MESH_MGMT_CREDITS = MGMT_FIFO_DEPTH,
    parameter int unsigned LOCAL_SPIKE_CREDITS = NI_SPIKE_FIFO_DEPTH,
    parameter int unsigned LOCAL_MGMT_CREDITS = NI_MGMT_FIFO_DEPTH,
    parameter int unsigned WEST_SPIKE_CREDITS = SPIKE_FIFO_DEPTH,
    parameter int unsigned WEST_MGMT_CREDITS = MGMT_FIFO_DEPTH,
    localparam int unsigned ROW_W = $clog2(TABLE_ROWS),
    localparam int unsigned ROUTER_COUNTERS = RCNT_COUNTERS
) (
    input logic               clk,
    input logic               rst_n,
    input logic [COORD_W-1:0] my_x,
    input logic [COORD_W-1:0] my_y,

    // Inbound links, indexed by port
    input  logic      [PORTS-1:0]           in_valid,
    input  logic      [PORTS-1:0][VC_W-1:0] in_vc,
    input  chw_flit_t [PORTS-1:0]           in_flit,
    output logic      [PORTS-1:0][ VCS-1:0] in_credit,

    // Outbound links, indexed by port
    output logic      [PORTS-1:0]           out_valid,
    output logic      [PORTS-1:0][VC_W-1:0] out_vc,
    output chw_flit_t [PORTS-1:0]           out_flit,
    input  logic      [PORTS-1:0][ VCS-1:0] out_credit,

    // Multicast table
    input  logic                       table_write_en,
    input  logic           [ROW_W-1:0] table_write_row,
    input  chw_mcast_row_t             table_write_data,
    input  logic                       table_read_en,
    input  logic           [ROW_W-1:0] table_read_row,
    output logic                       table_read_ready,
    output logic                       table_read_valid,
    output chw_mcast_row_t             table_read_data,

    // Counters, indexed by RCNT_*, and the drops the error counters take in this cycle
    output logic [ROUTER_COUNTERS-1:0][COUNT_W-1:0] router_count,
    output logic [   TILE_ERROR_W-1:0]              router_drops
);

  localparam int unsigned MAX_CREDITS = (LOCAL_SPIKE_CREDITS > MESH_SPIKE_CREDITS)
      ? ((LOCAL_SPIKE_CREDITS > WEST_SPIKE_CREDITS) ? LOCAL_SPIKE_CREDITS : WEST_SPIKE_CREDITS)
      : ((MESH_SPIKE_CREDITS > WEST_SPIKE_CREDITS) ? MESH_SPIKE_CREDITS : WEST_SPIKE_CREDITS);
  localparam int unsigned CREDIT_W = $clog2(MAX_CREDITS + 1);
  localparam int unsigned OCCUPANCY_W = $clog2(SPIKE_DEPTH + 1) + 1;
  localparam int unsigned INCREMENT_W = TILE_ERROR_W;

  // Elaboration checks
  if (MESH_X < 2 || MESH_X > MESH_MAX || MESH_Y < 2 || MESH_Y > MESH_MAX) begin : g_mesh_check
    $error("chw_router: MESH_X and MESH_Y must be 2 to %0d", MESH_MAX);
  end
  if (MESH_X * MESH_Y + 1 > (1 << DCOUNT_W) - 1) begin : g_dcount_check
    $error("chw_router: DCOUNT_W cannot count %0d destinations", MESH_X * MESH_Y + 1);
  end
  if (MGMT_DEPTH > SPIKE_DEPTH || MESH_MGMT_CREDITS > MAX_CREDITS ||
      LOCAL_MGMT_CREDITS > MAX_CREDITS || WEST_MGMT_CREDITS > MAX_CREDITS) begin : g_depth_check
    $error("chw_router: management depths must not exceed spike depths");
  end

  function automatic logic [CREDIT_W-1:0] credit_init(input int unsigned port,
                                                      input int unsigned vc);
    int unsigned spike_credits;
    int unsigned mgmt_credits;
    if (port == int'(PORT_L)) begin
      spike_credits = LOCAL_SPIKE_CREDITS;
      mgmt_credits  = LOCAL_MGMT_CREDITS;
    end else if (port == int'(PORT_W)) begin
      spike_credits = WEST_SPIKE_CREDITS;
      mgmt_credits  = WEST_MGMT_CREDITS;
    end else begin
      spike_credits = MESH_SPIKE_CREDITS;
      mgmt_credits  = MESH_MGMT_CREDITS;
    end
    return CREDIT_W'((vc == int'(VC_SPIKE)) ? spike_credits : mgmt_credits);
  endfunction

  // Inputs
  logic [PORTS-1:0][VCS-1:0] head_valid;
  chw_flit_t [PORTS-1:0][VCS-1:0] head_flit;
  chw_port_mask_t [PORTS-1:0][VCS-1:0] head_request;
  logic [PORTS-1:0][VCS-1:0] head_drop;
  logic [PORTS-1:0][VCS-1:0][ROUTER_ERROR_COUNTERS-1:0] head_error;
  logic [PORTS-1:0][VCS-1:0] head_eligible;
  chw_port_mask_t [VCS-1:0] credit_idle;
  logic [PORTS-1:0] pop_valid;
  logic [PORTS-1:0][ROUTER_ERROR_COUNTERS-1:0] pop_error;
  logic [PORTS-1:0][VCS-1:0][OCCUPANCY_W-1:0] occupancy;
  logic [PORTS-1:0] port_read_ready;
  logic [PORTS-1:0] port_read_valid;
  chw_mcast_row_t [PORTS-1:0] port_read_data;

  logic [PORTS-1:0] alloc_input_valid;
  logic [PORTS-1:0][VC_W-1:0] alloc_input_vc;
  logic [PORTS-1:0][VCS-1:0] alloc_input_grant;
  logic [PORTS-1:0][VCS-1:0] alloc_input_done;
  chw_port_mask_t [PORTS-1:0] alloc_input_outputs;
  logic [PORTS-1:0] alloc_output_valid;
  logic [PORTS-1:0][PORTS-1:0] alloc_output_input;

  for (genvar port = 0; port < PORTS; port++) begin : g_input
    chw_router_input #(
        .PORT           (port),
        .MESH_X         (MESH_X),
        .MESH_Y         (MESH_Y),
        .SPIKE_DEPTH    (SPIKE_DEPTH),
        .MGMT_DEPTH     (MGMT_DEPTH),
        .TABLE_ROWS     (TABLE_ROWS),
        .TABLE_READ_PORT(port == int'(PORT_L))
    ) router_input (
        .clk             (clk),
        .rst_n           (rst_n),
        .my_x            (my_x),
        .my_y            (my_y),
        .in_valid        (in_valid[port]),
        .in_vc           (in_vc[port]),
        .in_flit         (in_flit[port]),
        .in_credit       (in_credit[port]),
        .table_write_en  (table_write_en),
        .table_write_row (table_write_row),
        .table_write_data(table_write_data),
        .table_read_en   (table_read_en && (port == int'(PORT_L))),
        .table_read_row  (table_read_row),
        .table_read_ready(port_read_ready[port]),
        .table_read_valid(port_read_valid[port]),
        .table_read_data (port_read_data[port]),
        .head_valid      (head_valid[port]),
        .head_eligible   (head_eligible[port]),
        .head_flit       (head_flit[port]),
        .head_request    (head_request[port]),
        .head_drop       (head_drop[port]),
        .head_error      (head_error[port]),
        .credit_idle     (credit_idle),
        .alloc_grant     (alloc_input_grant[port]),
        .alloc_done      (alloc_input_done[port]),
        .alloc_outputs   (alloc_input_outputs[port]),
        .pop_valid       (pop_valid[port]),
        .pop_error       (pop_error[port]),
        .occupancy       (occupancy[port])
    );
  end

  // Dequeues, occupancy and the heads' valid flags and errors are also watched by the bound checker
  logic unused_observed;

  assign unused_observed = ^{alloc_input_valid, alloc_input_vc, pop_valid, occupancy, head_valid,
      head_error,
      port_read_ready[PORT_W:PORT_N], port_read_valid[PORT_W:PORT_N],
      port_read_data[PORT_W:PORT_N]};

  assign table_read_ready = port_read_ready[PORT_L];
  assign table_read_valid = port_read_valid[PORT_L];
  assign table_read_data = port_read_data[PORT_L];

  // Output credits
  // A count takes a send one cycle late, from the registered grant, so the grants of this cycle
  // only pick the next credit flag. The count left after the last send is count minus taken.
  logic [PORTS-1:0][VCS-1:0][CREDIT_W-1:0] credit_count_q;
  logic [PORTS-1:0][VCS-1:0][CREDIT_W-1:0] credit_count;
  logic [PORTS-1:0][VCS-1:0]               credit_taken_q;
  logic [PORTS-1:0][VCS-1:0]               credit_available;
  logic [PORTS-1:0][VCS-1:0]               credit_available_q;
  logic [PORTS-1:0][VCS-1:0]               credit_taken;

  for (genvar port = 0; port < PORTS; port++) begin : g_credit
    for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
      logic [PORTS-1:0] input_on_vc;
      logic             available_if_taken;
      logic             available_if_idle;

      for (genvar source = 0; source < PORTS; source++) begin : g_source
        assign input_on_vc[source] = alloc_output_input[port][source]
            && alloc_input_grant[source][vc];
      end

      assign credit_taken[port][vc] = (input_on_vc != '0);
      assign credit_available[port][vc] = credit_available_q[port][vc];
      assign credit_count[port][vc] = credit_count_q[port][vc] -
          CREDIT_W'(credit_taken_q[port][vc]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_taken_q[port][vc] <= 1'b0;
        end else begin
          credit_taken_q[port][vc] <= credit_taken[port][vc];
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_count_q[port][vc] <= credit_init(port, vc);
        end else if (credit_taken_q[port][vc] != out_credit[port][vc]) begin
          credit_count_q[port][vc] <= credit_taken_q[port][vc]
              ? credit_count_q[port][vc] - CREDIT_W'(1) : credit_count_q[port][vc] + CREDIT_W'(1);
        end
      end

      // The allocators start from this flag, so it is a flop of its own and not a compare of the
      // count. Both of its next values are ready before the late credit_taken, which only picks
      // one. The inputs register their eligibility from the idle value, because the sends of
      // this cycle come too late for it.
      assign available_if_taken = out_credit[port][vc] ? (credit_count[port][vc] != '0)
          : (credit_count[port][vc] > CREDIT_W'(1));
      assign available_if_idle = out_credit[port][vc] || (credit_count[port][vc] != '0);
      assign credit_idle[vc][port] = available_if_idle;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_available_q[port][vc] <= (credit_init(port, vc) != '0);
        end else begin
          credit_available_q[port][vc] <= credit_taken[port][vc] ? available_if_taken
              : available_if_idle;
        end
      end
    end
  end

  // Allocation
  chw_router_alloc router_alloc (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_eligible   (head_eligible),
      .head_request    (head_request),
      .head_drop       (head_drop),
      .credit_available(credit_available),
      .input_valid     (alloc_input_valid),
      .input_grant     (alloc_input_grant),
      .input_done      (alloc_input_done),
      .input_vc        (alloc_input_vc),
      .input_outputs   (alloc_input_outputs),
      .output_valid    (alloc_output_valid),
      .output_input    (alloc_output_input)
  );

  // Switch and output registers
  // The switch sits ahead of the output registers, which drive the links, so a link leaves the tile
  // straight from a flop and keeps its whole wire budget. Each input first takes the head flit of
  // its granted VC, whose grant comes early from the registered eligibility, and the late output
  // grants then pick among the five inputs. The flit crosses the link in the cycle after its grant.
  chw_flit_t [PORTS-1:0]           granted_flit;
  chw_flit_t [PORTS-1:0]           switch_flit;
  logic      [PORTS-1:0][VC_W-1:0] switch_vc;

  for (genvar port = 0; port < PORTS; port++) begin : g_granted
    always_comb begin
      granted_flit[port] = '0;
      for (int vc = 0; vc < VCS; vc++) begin
        if (alloc_input_grant[port][vc]) begin
          granted_flit[port] = granted_flit[port] | head_flit[port][vc];
        end
      end
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_output
    // The grants of an output and of an input's VCs are one-hot or empty, so the switch is an OR
    // of their terms
    always_comb begin
      switch_flit[port] = '0;
      switch_vc[port]   = '0;
      for (int source = 0; source < PORTS; source++) begin
        if (alloc_output_input[port][source]) begin
          switch_flit[port] = switch_flit[port] | granted_flit[source];
          for (int vc = 0; vc < VCS; vc++) begin
            if (alloc_input_grant[source][vc]) begin
              switch_vc[port] = switch_vc[port] | VC_W'(vc);
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid[port] <= 1'b0;
        out_vc[port]    <= '0;
        out_flit[port]  <= '0;
      end else begin
        out_valid[port] <= alloc_output_valid[port];
        out_vc[port]    <= switch_vc[port];
        out_flit[port]  <= switch_flit[port];
      end
    end
  end

  // Counters
  // The events of a cycle are registered before they are summed, because the pops and output
  // grants settle late in the cycle and a sum behind them would miss the period. A counter
  // therefore takes an event two cycles after it.
  logic [          PORTS-1:0]                            in_valid_q;
  logic [          PORTS-1:0]                            output_valid_q;
  logic [          PORTS-1:0][ROUTER_ERROR_COUNTERS-1:0] pop_error_q;
  logic [ROUTER_COUNTERS-1:0][          INCREMENT_W-1:0] increment;
  logic [ROUTER_COUNTERS-1:0][          INCREMENT_W-1:0] increment_q;
  logic [ROUTER_COUNTERS-1:0][              COUNT_W-1:0] router_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q     <= '0;
      output_valid_q <= '0;
      pop_error_q    <= '0;
    end else begin
      in_valid_q     <= in_valid;
      output_valid_q <= alloc_output_valid;
      pop_error_q    <= pop_error;
    end
  end

  always_comb begin
    increment = '0;
    for (int port = 0; port < PORTS; port++) begin
      increment[RCNT_FLITS_IN]  = increment[RCNT_FLITS_IN] + INCREMENT_W'(in_valid_q[port]);
      increment[RCNT_FLITS_OUT] = increment[RCNT_FLITS_OUT] + INCREMENT_W'(output_valid_q[port]);
      for (int kind = 0; kind < ROUTER_ERROR_COUNTERS; kind++) begin
        increment[kind] = increment[kind] + INCREMENT_W'(pop_error_q[port][kind]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
    end else begin
      increment_q <= increment;
    end
  end

  for (genvar counter = 0; counter < ROUTER_COUNTERS; counter++) begin : g_counter
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        router_count_q[counter] <= '0;
      end else if (increment_q[counter] != '0) begin
        router_count_q[counter] <= router_count_q[counter] + COUNT_W'(increment_q[counter]);
      end
    end
  end

  assign router_count = router_count_q;

  // Drops of this cycle
  // One flit at most leaves each input a cycle, and a dropped flit takes one error kind, so the
  // error increments of a cycle sum to at most PORTS.
  always_comb begin
    router_drops = '0;
    for (int kind = 0; kind < ROUTER_ERROR_COUNTERS; kind++) begin
      router_drops = router_drops + increment_q[kind];
    end
  end

endmodule
