// One router input: multicast lookup stage, unicast route, and the per-VC FIFOs with their credit
// return. A multicast flit reads this input's copy of the group table as it arrives and enters its
// FIFO one cycle later with the mask beside it, while a unicast flit enters at once with its
// computed port. Dropped flits still pass through the FIFO, flagged, so the slot and its credit
// come back by the ordinary dequeue path. Each VC registers what its head of the next cycle asks
// of the allocator (the outputs still to serve, the drop flag and the eligibility), with this
// cycle's pop as the last select. On the local input the table read port can be lent to
// management for one cycle.
//
// A flit on the link arrives late in the cycle. Its fields reach the registers through the route
// and the few gates that place it, and every select and load enable that does not depend on the
// flit itself comes from registered state.

module chw_router_input
  import chw_pkg::*;
#(
    parameter int unsigned PORT = PORT_L,
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4,
    parameter int unsigned SPIKE_DEPTH = SPIKE_FIFO_DEPTH,
    parameter int unsigned MGMT_DEPTH = MGMT_FIFO_DEPTH,
    parameter int unsigned TABLE_ROWS = MCAST_ROWS,
    parameter bit TABLE_READ_PORT = 1'b0,
    localparam int unsigned ROW_W = $clog2(TABLE_ROWS),
    localparam int unsigned OCCUPANCY_W = $clog2(SPIKE_DEPTH + 1) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [COORD_W-1:0] my_x,
    input logic [COORD_W-1:0] my_y,

    // Link from the neighbour
    input  logic                 in_valid,
    input  logic      [VC_W-1:0] in_vc,
    input  chw_flit_t            in_flit,
    output logic      [ VCS-1:0] in_credit,

    // Table write, all copies at once
    input logic                       table_write_en,
    input logic           [ROW_W-1:0] table_write_row,
    input chw_mcast_row_t             table_write_data,

    // Table read, used on the local input only
    input  logic                       table_read_en,
    input  logic           [ROW_W-1:0] table_read_row,
    output logic                       table_read_ready,
    output logic                       table_read_valid,
    output chw_mcast_row_t             table_read_data,

    // Head of each VC to the allocator
    output logic           [VCS-1:0]                            head_valid,
    output logic           [VCS-1:0]                            head_eligible,
    output chw_flit_t      [VCS-1:0]                            head_flit,
    output chw_port_mask_t [VCS-1:0]                            head_request,
    output logic           [VCS-1:0]                            head_drop,
    output logic           [VCS-1:0][ROUTER_ERROR_COUNTERS-1:0] head_error,

    // Output credit flags of the next cycle for no send in this cycle, per VC
    input chw_port_mask_t [VCS-1:0] credit_idle,

    // Allocation result for this input
    input logic           [ VCS-1:0] alloc_grant,
    input logic           [ VCS-1:0] alloc_done,
    input chw_port_mask_t            alloc_outputs,

    // Dequeue and occupancy, for counters and checkers
    output logic                                              pop_valid,
    output logic [ROUTER_ERROR_COUNTERS-1:0]                  pop_error,
    output logic [                  VCS-1:0][OCCUPANCY_W-1:0] occupancy
);

  localparam int unsigned ENTRY_W = ROUTER_ERROR_COUNTERS + PORTS + FLIT_W;
  localparam int unsigned HEAD_TAG_W = ROUTER_ERROR_COUNTERS + PORTS;

  // Cycles a management table read waits before the input holds back its credits
  localparam int unsigned TABLE_READ_WAIT = 8;
  localparam int unsigned TABLE_ROW_W = $bits(chw_mcast_row_t);

  typedef struct packed {
    logic [ROUTER_ERROR_COUNTERS-1:0] error;
    chw_port_mask_t                   mask;
    chw_flit_t                        flit;
  } entry_t;

  typedef struct packed {
    logic [ROUTER_ERROR_COUNTERS-1:0] error;
    chw_port_mask_t                   mask;
  } head_tag_t;

  // Local input only: a held flit delayed by a management table read
  logic                 skid_valid;
  logic      [VC_W-1:0] skid_vc;
  logic                 steal_grant;
  logic                 hold_credits;

  logic                 arrive_valid;
  logic      [VC_W-1:0] arrive_vc;
  chw_flit_t            arrive_flit;

  if (TABLE_READ_PORT) begin : g_steal
    localparam int unsigned WAIT_W = $clog2(TABLE_READ_WAIT + 1);
    logic [WAIT_W-1:0] read_wait_q;
    logic              skid_valid_q;
    logic [  VC_W-1:0] skid_vc_q;
    chw_flit_t         skid_flit_q;

    // The read has priority when no flit is held. A flit on the link in that cycle waits in the
    // skid register, and the input stays one cycle behind its link until the link has an idle
    // cycle.
    assign table_read_ready = !skid_valid_q;
    assign steal_grant = table_read_en && !skid_valid_q;

    // A read that has waited TABLE_READ_WAIT cycles holds back every credit of this input, so the
    // sender runs dry within its credits, the link goes idle for a cycle and the skid register
    // empties. The held credits are returned once the read has taken the port.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_wait_q <= '0;
      end else if (!table_read_en || steal_grant) begin
        read_wait_q <= '0;
      end else if (read_wait_q != WAIT_W'(TABLE_READ_WAIT)) begin
        read_wait_q <= read_wait_q + 1'b1;
      end
    end

    assign hold_credits = (read_wait_q == WAIT_W'(TABLE_READ_WAIT));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        skid_valid_q <= 1'b0;
      end else begin
        skid_valid_q <= in_valid && (skid_valid_q || steal_grant);
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid && (skid_valid_q || steal_grant)) begin
        skid_vc_q   <= in_vc;
        skid_flit_q <= in_flit;
      end
    end

    assign arrive_valid = skid_valid_q || (in_valid && !steal_grant);
    assign arrive_vc = skid_valid_q ? skid_vc_q : in_vc;
    assign arrive_flit = skid_valid_q ? skid_flit_q : in_flit;
    assign skid_valid = skid_valid_q;
    assign skid_vc = skid_vc_q;
  end else begin : g_no_steal
    logic unused_read_port;

    assign unused_read_port = ^{table_read_en, table_read_row};
    assign table_read_ready = 1'b0;
    assign steal_grant = 1'b0;
    assign hold_credits = 1'b0;
    assign skid_valid = 1'b0;
    assign skid_vc = '0;
    assign arrive_valid = in_valid;
    assign arrive_vc = in_vc;
    assign arrive_flit = in_flit;
  end

  // Edges of the mesh at this tile
  logic at_origin;
  chw_port_mask_t missing_ports;

  assign at_origin = (my_x == '0) && (my_y == '0);
  always_comb begin
    missing_ports = '0;
    missing_ports[PORT_W] = (my_x == '0) && !at_origin;
    missing_ports[PORT_E] = (my_x == COORD_W'(MESH_X - 1));
    missing_ports[PORT_S] = (my_y == '0);
    missing_ports[PORT_N] = (my_y == COORD_W'(MESH_Y - 1));
  end

  // Unicast route, X then Y
  chw_dest_t      arrive_dest;
  logic           arrive_outside;
  logic           arrive_off_mesh;
  chw_port_mask_t arrive_route_mask;

  logic           unused_spare;

  assign arrive_dest = route_dest(arrive_flit.route);
  assign unused_spare = arrive_dest.spare;

  // The extra bit keeps a 16-wide mesh from comparing against zero. A route back out of the
  // port it came in by can only be the host addressing itself, and counts as off the mesh.
  assign arrive_outside = ({1'b0, arrive_dest.x} >= (COORD_W + 1)'(MESH_X))
      || ({1'b0, arrive_dest.y} >= (COORD_W + 1)'(MESH_Y))
      || (arrive_dest.host && ((arrive_dest.x != '0) || (arrive_dest.y != '0)));
  assign arrive_off_mesh = arrive_outside || ((PORT != int'(PORT_L)) && arrive_route_mask[PORT]);

  // The compares run side by side and each port's bit is a product of their results
  logic arrive_east;
  logic arrive_west;
  logic arrive_north;
  logic arrive_south;
  logic arrive_column;
  logic arrive_here;

  assign arrive_east   = (arrive_dest.x > my_x);
  assign arrive_west   = (arrive_dest.x < my_x);
  assign arrive_north  = (arrive_dest.y > my_y);
  assign arrive_south  = (arrive_dest.y < my_y);
  assign arrive_column = (arrive_dest.x == my_x);
  assign arrive_here   = arrive_column && (arrive_dest.y == my_y);

  always_comb begin
    arrive_route_mask = '0;
    arrive_route_mask[PORT_E] = arrive_east;
    arrive_route_mask[PORT_W] = arrive_west || (arrive_here && arrive_dest.host);
    arrive_route_mask[PORT_N] = arrive_column && arrive_north;
    arrive_route_mask[PORT_S] = arrive_column && arrive_south;
    arrive_route_mask[PORT_L] = arrive_here && !arrive_dest.host;
  end

  // The route mask has exactly one bit set, so a route back out of this port leaves no other bit
  // and its own bit is cleared directly, without waiting for the off-mesh flag.
  entry_t direct_entry;

  always_comb begin
    direct_entry.flit = arrive_flit;
    direct_entry.mask = arrive_outside ? '0 : arrive_route_mask;
    if (PORT != int'(PORT_L)) begin
      direct_entry.mask[PORT] = 1'b0;
    end
    direct_entry.error = '0;
    direct_entry.error[RCNT_OFF_MESH] = arrive_off_mesh;
  end

  // Table copy of this input
  logic                             table_ram_read_en;
  logic           [      ROW_W-1:0] table_ram_read_row;
  logic           [TABLE_ROW_W-1:0] table_ram_read_data;
  logic                             forward_hit_q;
  chw_mcast_row_t                   forward_row_q;
  chw_mcast_row_t                   looked_up_row;
  logic                             steal_q;

  assign table_ram_read_en  = steal_grant || (arrive_valid && arrive_flit.route.mcast);
  assign table_ram_read_row = steal_grant ? table_read_row
      : arrive_flit.route.id[MCAST_ENTRY_W+:ROW_W];

  chw_ram_1r1w #(
      .DEPTH(TABLE_ROWS),
      .WIDTH(TABLE_ROW_W)
  ) table_ram (
      .clk       (clk),
      .read_en   (table_ram_read_en),
      .read_addr (table_ram_read_row),
      .read_data (table_ram_read_data),
      .write_en  (table_write_en),
      .write_addr(table_write_row),
      .write_data(TABLE_ROW_W'(table_write_data))
  );

  // A read in the cycle of a write to its row returns the old row, so we forward the new one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_hit_q <= 1'b0;
      steal_q       <= 1'b0;
    end else begin
      forward_hit_q <= table_ram_read_en && table_write_en &&
          (table_write_row == table_ram_read_row);
      steal_q <= steal_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (table_write_en) begin
      forward_row_q <= table_write_data;
    end
  end

  assign looked_up_row = forward_hit_q ? forward_row_q : chw_mcast_row_t'(table_ram_read_data);
  assign table_read_valid = steal_q;
  assign table_read_data = looked_up_row;

  // Lookup stage
  logic                        lookup_valid_q;
  logic             [VC_W-1:0] lookup_vc_q;
  chw_flit_t                   lookup_flit_q;
  chw_mcast_entry_t            lookup_entry;
  logic                        lookup_uturn;
  logic                        lookup_turn;
  logic                        lookup_illegal;
  entry_t                      lookup_result;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_valid_q <= 1'b0;
    end else begin
      lookup_valid_q <= arrive_valid && arrive_flit.route.mcast;
    end
  end

  // The lookup stage's flit and VC load in every cycle, so the link drives no wide load enable.
  // They are read only while lookup_valid_q is set.
  always_ff @(posedge clk) begin
    lookup_vc_q   <= arrive_vc;
    lookup_flit_q <= arrive_flit;
  end

  assign lookup_entry = looked_up_row[lookup_flit_q.route.id[MCAST_ENTRY_W-1:0]];
  assign lookup_uturn = (PORT != int'(PORT_L)) && lookup_entry.mask[PORT];
  assign lookup_turn = ((PORT == int'(PORT_N)) || (PORT == int'(PORT_S)))
      && (lookup_entry.mask[PORT_E] || (lookup_entry.mask[PORT_W] && !at_origin));
  assign lookup_illegal = (lookup_entry.mask == '0) || lookup_uturn || lookup_turn
      || ((lookup_entry.mask & missing_ports) != '0);

  always_comb begin
    lookup_result.flit = lookup_flit_q;
    lookup_result.error = '0;
    lookup_result.error[RCNT_UNPROGRAMMED] = !lookup_entry.valid;
    lookup_result.error[RCNT_ILLEGAL_MASK] = lookup_entry.valid && lookup_illegal;
    lookup_result.mask = (lookup_entry.valid && !lookup_illegal) ? lookup_entry.mask : '0;
  end

  // Eligibility of arriving entries in the next cycle
  // A dropped entry is eligible whatever its mask. A unicast entry takes the credit flag of its
  // route's port on its own VC, which each VC below reads from its own credit flags, so the link's
  // VC selects no credit.
  chw_port_mask_t lookup_credit;
  logic           lookup_eligible;

  always_comb begin
    lookup_credit = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      lookup_credit = lookup_credit | (credit_idle[vc] & {PORTS{lookup_vc_q == VC_W'(vc)}});
    end
  end

  assign lookup_eligible = !lookup_entry.valid || lookup_illegal
      || ((lookup_entry.mask & lookup_credit) != '0);

  // Per-VC FIFOs and registered requests
  logic           [VCS-1:0] pop;
  chw_port_mask_t [VCS-1:0] residual_q;
  logic           [VCS-1:0] drop_q;
  logic           [VCS-1:0] eligible_q;

  // A VC pops once its head has every requested output, or is dropped, as the allocator tells
  assign pop = alloc_done;
  assign pop_valid = (pop != '0);

  // Only a dropped head has error flags, and it leaves whenever its VC is granted, so the flags of
  // a pop are taken from the VC grant rather than from the late pop.
  always_comb begin
    pop_error = '0;
    for (int vc = 0; vc < VCS; vc++) begin
      pop_error = pop_error | (head_error[vc] & {ROUTER_ERROR_COUNTERS{alloc_grant[vc]}});
    end
  end

  for (genvar vc = 0; vc < VCS; vc++) begin : g_vc
    localparam int unsigned DEPTH = (vc == VC_SPIKE) ? SPIKE_DEPTH : MGMT_DEPTH;
    logic [$clog2(DEPTH+1)-1:0] fifo_count;
    logic [ENTRY_W-1:0] fifo_head;
    logic [ROUTER_ERROR_COUNTERS-1:0] fifo_tag;
    logic next_stored;
    logic [ENTRY_W-1:0] fifo_next;
    head_tag_t next_tag;
    logic push_first;
    logic push_second;

    assign push_first  = lookup_valid_q && (lookup_vc_q == VC_W'(vc));
    assign push_second = arrive_valid && !arrive_flit.route.mcast && (arrive_vc == VC_W'(vc));

    chw_router_vc_fifo #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_W),
        .TAG_W(ROUTER_ERROR_COUNTERS)
    ) fifo (
        .clk             (clk),
        .rst_n           (rst_n),
        .push_first      (push_first),
        .push_first_data (lookup_result),
        .push_second     (push_second),
        .push_second_data(direct_entry),
        .pop             (pop[vc]),
        .head_valid      (head_valid[vc]),
        .head_data       (fifo_head),
        .head_tag        (fifo_tag),
        .next_stored     (next_stored),
        .next_data       (fifo_next),
        .count           (fifo_count)
    );

    // The error flags come from the FIFO's head tag registers, the flit through its mux. The mask
    // of the head is read from the registered request, and of the entry behind it from storage.
    logic unused_head;

    assign unused_head = ^{fifo_head[ENTRY_W-1:FLIT_W], fifo_next[FLIT_W-1:0]};
    assign head_flit[vc] = fifo_head[FLIT_W-1:0];
    assign head_error[vc] = fifo_tag;
    assign next_tag = head_tag_t'(fifo_next[ENTRY_W-1-:HEAD_TAG_W]);

    // Requests of the next cycle
    // The head of the next cycle is the kept head, the stored entry behind a popped one, or an
    // arriving entry. A kept head still needs the outputs it has not won. The late pop is the last
    // select, and an arriving entry passes only one more, so the link's path stays as short as
    // into the FIFO.
    chw_port_mask_t pushed_mask;
    logic           pushed_drop;
    chw_port_mask_t kept_request;

    assign pushed_mask  = push_first ? lookup_result.mask : direct_entry.mask;
    assign pushed_drop  = push_first ? (lookup_result.error != '0) : arrive_off_mesh;
    assign kept_request = residual_q[vc] & ~(alloc_outputs & {PORTS{alloc_grant[vc]}});

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        residual_q[vc] <= '0;
        drop_q[vc]     <= 1'b0;
      end else if (pop[vc]) begin
        residual_q[vc] <= next_stored ? next_tag.mask : pushed_mask;
        drop_q[vc]     <= next_stored ? (next_tag.error != '0) : pushed_drop;
      end else begin
        residual_q[vc] <= head_valid[vc] ? kept_request : pushed_mask;
        drop_q[vc]     <= head_valid[vc] ? drop_q[vc] : pushed_drop;
      end
    end

    assign head_request[vc] = residual_q[vc];
    assign head_drop[vc] = drop_q[vc];

    // Eligibility of the next cycle
    // Each case takes the idle credit flags, and the pop again picks last. A send in this cycle is
    // seen a cycle late, so a head can be picked once on a credit that is already gone. The
    // allocator masks the requests with the exact flags, and such a head then wins nothing and
    // does not move the VC priority.
    logic kept_eligible;
    logic stored_eligible;
    logic direct_eligible;
    logic pushed_eligible;

    assign kept_eligible   = drop_q[vc] || ((kept_request & credit_idle[vc]) != '0);
    assign stored_eligible = (next_tag.error != '0) || ((next_tag.mask & credit_idle[vc]) != '0);
    assign direct_eligible = arrive_off_mesh || ((arrive_route_mask & credit_idle[vc]) != '0);
    assign pushed_eligible = push_first ? lookup_eligible : (push_second && direct_eligible);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eligible_q[vc] <= 1'b0;
      end else if (pop[vc]) begin
        eligible_q[vc] <= next_stored ? stored_eligible : pushed_eligible;
      end else begin
        eligible_q[vc] <= head_valid[vc] ? kept_eligible : pushed_eligible;
      end
    end

    assign head_eligible[vc] = eligible_q[vc];

    // Credit return one cycle after the dequeue, or later while credits are held back
    localparam int unsigned HELD_W = $clog2(DEPTH + 1);

    logic [HELD_W-1:0] held;
    logic credit_return;

    if (TABLE_READ_PORT) begin : g_hold
      // The held count takes the last cycle's dequeue and return from flops, so the late pop only
      // reaches the credit register
      logic [HELD_W-1:0] last_held_q;
      logic              popped_q;

      assign held = last_held_q + HELD_W'(popped_q) - HELD_W'(in_credit[vc]);
      assign credit_return = !hold_credits && (pop[vc] || (held != '0));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          last_held_q <= '0;
          popped_q    <= 1'b0;
        end else begin
          last_held_q <= held;
          popped_q    <= pop[vc];
        end
      end
    end else begin : g_no_hold
      logic unused_hold;

      assign unused_hold = ^{hold_credits, held};
      assign held = '0;
      assign credit_return = pop[vc];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_credit[vc] <= 1'b0;
      end else begin
        in_credit[vc] <= credit_return;
      end
    end

    assign occupancy[vc] = OCCUPANCY_W'(fifo_count)
        + OCCUPANCY_W'(lookup_valid_q && (lookup_vc_q == VC_W'(vc)))
        + OCCUPANCY_W'(skid_valid && (skid_vc == VC_W'(vc)));
  end

endmodule
