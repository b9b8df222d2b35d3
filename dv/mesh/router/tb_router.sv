`timescale 1ns / 1ps

// Router testbench: random traffic on all five inputs, checked flit by flit against the reference routing function
module tb_router
  import chw_pkg::*;
  import chw_router_model_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = MESH_X
);

  localparam int unsigned ROUTER_COUNTERS = RCNT_FLITS_OUT + 1;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Table read bound of the specification, from the request to the data, in mesh cycles
  localparam int unsigned TABLE_READ_WAIT = 8;
  localparam int unsigned TABLE_READ_LATENCY_MAX = TABLE_READ_WAIT + SPIKE_FIFO_DEPTH +
      2 * MGMT_FIFO_DEPTH + 4;

  logic                                               clk = 1'b0;
  logic                                               rst_n = 1'b0;
  logic           [         COORD_W-1:0]              my_x;
  logic           [         COORD_W-1:0]              my_y;

  logic           [           PORTS-1:0]              in_valid;
  logic           [           PORTS-1:0][   VC_W-1:0] in_vc;
  chw_flit_t      [           PORTS-1:0]              in_flit;
  logic           [           PORTS-1:0][    VCS-1:0] in_credit;
  logic           [           PORTS-1:0]              out_valid;
  logic           [           PORTS-1:0][   VC_W-1:0] out_vc;
  chw_flit_t      [           PORTS-1:0]              out_flit;
  logic           [           PORTS-1:0][    VCS-1:0] out_credit;

  logic                                               table_write_en;
  logic           [MCAST_ROW_ADDR_W-1:0]              table_write_row;
  chw_mcast_row_t                                     table_write_data;
  logic                                               table_read_en;
  logic           [MCAST_ROW_ADDR_W-1:0]              table_read_row;
  logic                                               table_read_ready;
  logic                                               table_read_valid;
  chw_mcast_row_t                                     table_read_data;
  logic           [ ROUTER_COUNTERS-1:0][COUNT_W-1:0] router_count;
  logic           [    TILE_ERROR_W-1:0]              router_drops;

  always #1 clk = ~clk;

  chw_router #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y)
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

  // Model state
  chw_mcast_entry_t model_table[GROUPS];

  typedef struct {
    chw_flit_t      flit;
    logic [1:0]     vc;
    int             source;
    chw_port_mask_t remaining;
  } pending_t;

  pending_t pending[int unsigned];
  int unsigned serial;
  int unsigned last_serial[PORTS][VCS][PORTS];
  int case_hits[CASES];
  int sole_hits[CASES];
  longint unsigned expected_count[ROUTER_COUNTERS];
  longint unsigned drop_cycles;
  longint unsigned drops_total;

  // Every cycle's drops, summed for the counter checks and cleared by the router's reset like its
  // counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_total = 0;
    end else begin
      drops_total += router_drops;
      if (router_drops != '0) drop_cycles++;
    end
  end

  // Source and sink state
  int source_credits[PORTS][VCS];
  int sink_held[PORTS][VCS];
  int sink_limit[PORTS][VCS];
  int send_percent;
  int credit_percent;
  bit traffic_on;
  bit random_reads;
  bit random_writes;
  bit allow_unicast;
  bit allow_mcast;
  int cycle;
  int reads_checked;
  int read_waits;
  int read_state;
  int read_request_cycle;
  int read_latency_max;
  int reads_past_wait;
  bit local_only;
  logic [MCAST_ROW_ADDR_W-1:0] read_row_pending;
  chw_mcast_row_t read_expected;
  int latency_probe_start;
  int latency_probe_port;
  int latency_probe_serial;
  int latency_seen;

  int unsigned seed;
  string test_name;
  bit active;
  bit probe_request;
  int probe_port;
  chw_route_t probe_route;

  // Input FIFO corners: scripted sources, stalled sinks and a model FIFO per input and VC. A model
  // FIFO keeps every flit, dropped or not, until its input returns the credit.
  typedef struct {
    chw_route_t route;
    int         vc;
    int         gap;
  } script_item_t;

  localparam int unsigned DROP_KINDS = RCNT_OFF_MESH + 1;
  localparam int unsigned PAIR_OCCUPANCIES = SPIKE_FIFO_DEPTH - 1;
  localparam int unsigned CORNER_ROW_BASE = 120;

  typedef struct {
    int          vc;
    bit          mcast;
    int          kind;
    int unsigned id;
  } sent_t;

  bit fifo_mode;
  bit bursts_on;
  bit stall_toggling;
  script_item_t script[PORTS][$];
  bit sink_stall[PORTS][VCS];
  int unsigned fifo_queue[PORTS][VCS][$];
  int flit_kind[int unsigned];
  int done_cycle[int unsigned];
  int front_since[PORTS][VCS];
  int last_pop_cycle[PORTS][VCS];
  bit last_pop_dropped[PORTS][VCS];
  int last_send_cycle[PORTS];
  int last_send_vc[PORTS];
  int last_send_kind[PORTS];
  bit last_send_mcast[PORTS];
  int pair_cycle[PORTS];
  int pair_vc[PORTS];
  bit read_taken_now;
  int read_taken_cycle;
  longint unsigned copies_seen;
  int corner_misses;

  // Straight through: the output each input's stalled flits wait for
  int through_port[PORTS] = '{PORT_E, PORT_S, PORT_W, PORT_N, PORT_E};

  // Cover tallies
  int cover_pair[VCS][PAIR_OCCUPANCIES];
  int cover_pair_stalled[VCS][PAIR_OCCUPANCIES];
  int cover_pair_pop[VCS];
  int cover_pair_port[PORTS];
  int cover_pair_cross_vc;
  int cover_drop_empty[DROP_KINDS];
  int cover_drop_behind[DROP_KINDS];
  int cover_drop_head_behind[DROP_KINDS];
  int cover_drop_pair_first[DROP_KINDS];
  int cover_drop_pair_second[DROP_KINDS];
  int cover_pop_consecutive[VCS];
  int cover_pop_after_wait[VCS];
  int cover_pop_sequence[2][2];
  int cover_pop_vc_switch;
  int cover_three_vcs;
  int cover_read_link_flit;
  int cover_read_in_pair;

  function automatic int depth_of(int port, int vc);
    if (port == PORT_L) return (vc == VC_SPIKE) ? NI_SPIKE_FIFO_DEPTH : NI_MGMT_FIFO_DEPTH;
    return (vc == VC_SPIKE) ? SPIKE_FIFO_DEPTH : MGMT_FIFO_DEPTH;
  endfunction

  function automatic int input_depth(int vc);
    return (vc == VC_SPIKE) ? SPIKE_FIFO_DEPTH : MGMT_FIFO_DEPTH;
  endfunction


  // Route and multicast mask cover points, sampled at the end from the counts of the rules the flits
  // met (CASES stands for a legal multicast flit). Sampling in the clocked block made the Verilator
  // build fail its credit check at the start, so the samples wait for the end of the test.
  int cover_case;
  int legal_mcast_hits;

  covergroup cg_route_drop;
    cause: coverpoint cover_case {
      bins unprogrammed_group = {CASE_UNPROGRAMMED};
      bins off_mesh_x = {CASE_OFF_MESH_X};
      bins off_mesh_y = {CASE_OFF_MESH_Y};
      bins host_bit_away_from_origin = {CASE_OFF_MESH_HOST};
    }
  endgroup

  covergroup cg_multicast_mask_rules;
    rule: coverpoint cover_case {
      bins legal = {CASES};
      bins empty = {CASE_EMPTY};
      bins u_turn[] = {[CASE_UTURN_N : CASE_UTURN_W]};
      bins east_or_west_after_vertical[] = {CASE_TURN_E, CASE_TURN_W};
      bins missing_neighbour[] = {[CASE_MISSING_N : CASE_MISSING_W]};
      bins west_at_origin_from_n = {CASE_HOST_FROM_NS};
    }
  endgroup

  cg_route_drop cover_route_drop = new;
  cg_multicast_mask_rules cover_mask_rules = new;

  // Model lookup at this router, with coverage of the rules
  function automatic void model_route(input int x, input int y, input int in_port,
                                      input chw_route_t route, output chw_port_mask_t mask,
                                      output int kind, input bit note);
    case_set_t cases;
    route_flit(MESH_X, MESH_Y, x, y, in_port, route, model_table[route.id], mask, kind, cases);
    if (note) begin
      if (route.mcast && kind == KIND_NONE) legal_mcast_hits++;
      for (int i = 0; i < CASES; i++) case_hits[i] += int'(cases[i]);
      if ($onehot(cases[CASE_MISSING_W:CASE_EMPTY])) begin
        for (int i = CASE_EMPTY; i <= CASE_MISSING_W; i++) sole_hits[i] += int'(cases[i]);
      end
    end
  endfunction

  function automatic chw_route_t random_route();
    chw_route_t route;
    chw_dest_t dest;
    int pick;
    pick = $urandom_range(0, 99);
    if (!allow_mcast || (allow_unicast && pick < 45)) begin
      dest = '0;
      pick = $urandom_range(0, 99);
      if (pick < 80) begin
        dest.x = COORD_W'($urandom_range(0, MESH_X - 1));
        dest.y = COORD_W'($urandom_range(0, MESH_Y - 1));
      end else if (pick < 88) begin
        dest.host = 1'b1;
        if ($urandom_range(0, 1) == 1) begin
          dest.x = COORD_W'($urandom_range(0, MESH_X - 1));
          dest.y = COORD_W'($urandom_range(0, MESH_Y - 1));
        end
      end else if (pick < 94 && MESH_X < MESH_MAX) begin
        dest.x = COORD_W'($urandom_range(MESH_X, (1 << COORD_W) - 1));
        dest.y = COORD_W'($urandom_range(0, MESH_Y - 1));
      end else if (MESH_Y < MESH_MAX) begin
        dest.x = COORD_W'($urandom_range(0, MESH_X - 1));
        dest.y = COORD_W'($urandom_range(MESH_Y, (1 << COORD_W) - 1));
      end else begin
        // A full-size mesh has no coordinate off its edge
        dest.x = COORD_W'($urandom_range(0, MESH_X - 1));
        dest.y = COORD_W'($urandom_range(0, MESH_Y - 1));
      end
      dest.spare = 1'($urandom_range(0, 1));
      route = '{mcast: 1'b0, id: dest};
    end else begin
      route = '{mcast: 1'b1, id: GROUP_W'($urandom_range(0, GROUPS - 1))};
    end
    return route;
  endfunction

  function automatic chw_mcast_entry_t random_entry();
    chw_mcast_entry_t entry;
    entry.valid = ($urandom_range(0, 99) >= 10);
    entry.mask  = chw_port_mask_t'($urandom_range(0, 31));
    return entry;
  endfunction

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // Table writes are driven by tick, which also updates the model in the same cycle
  bit write_request;
  int write_request_row;
  chw_mcast_row_t write_request_data;

  task automatic write_row(input int row, input chw_mcast_row_t data);
    table_write_en   <= 1'b1;
    table_write_row  <= MCAST_ROW_ADDR_W'(row);
    table_write_data <= data;
    for (int entry = 0; entry < MCAST_ROW_ENTRIES; entry++) begin
      model_table[row*MCAST_ROW_ENTRIES+entry] = data[entry];
    end
  endtask

  task automatic request_write(input int row, input chw_mcast_row_t data);
    write_request_row = row;
    write_request_data = data;
    write_request = 1'b1;
    while (write_request) @(posedge clk);
  endtask

  task automatic program_table();
    chw_mcast_row_t data;
    for (int row = 0; row < MCAST_ROWS; row++) begin
      for (int entry = 0; entry < MCAST_ROW_ENTRIES; entry++) data[entry] = random_entry();
      request_write(row, data);
    end
  endtask

  task automatic clear_fifo_state();
    for (int port = 0; port < PORTS; port++) begin
      script[port].delete();
      last_send_cycle[port] = -10;
      last_send_vc[port] = 0;
      last_send_kind[port] = KIND_NONE;
      last_send_mcast[port] = 1'b0;
      pair_cycle[port] = -10;
      pair_vc[port] = 0;
      for (int v = 0; v < VCS; v++) begin
        sink_stall[port][v] = 1'b0;
        fifo_queue[port][v].delete();
        front_since[port][v] = 0;
        last_pop_cycle[port][v] = -10;
        last_pop_dropped[port][v] = 1'b0;
      end
    end
    flit_kind.delete();
    done_cycle.delete();
    read_taken_now = 1'b0;
    read_taken_cycle = -10;
    copies_seen = 0;
  endtask

  // The head waits for an output whose sink is stalled and full, so the router holds no credit for it
  function automatic bit head_stalled(input int port, input int vc);
    int unsigned head;
    if (fifo_queue[port][vc].size() == 0) return 1'b0;
    head = fifo_queue[port][vc][0];
    if (flit_kind[head] != KIND_NONE || !pending.exists(head)) return 1'b0;
    for (int out = 0; out < PORTS; out++) begin
      if (pending[head].remaining[out] && sink_stall[out][vc] &&
          sink_held[out][vc] == sink_limit[out][vc])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A route from this input that the model routes as asked: kind KIND_NONE for a delivered flit,
  // through need_port unless it is negative. Multicast groups come from the input's own row.
  task automatic pick_route(input int port, input bit mcast, input int kind, input int need_port,
                            output chw_route_t route);
    chw_dest_t dest;
    chw_port_mask_t mask;
    int got;
    case_set_t cases;
    for (int attempt = 0; attempt < 2000; attempt++) begin
      if (mcast) begin
        route = '{mcast: 1'b1,
                  id: GROUP_W'((CORNER_ROW_BASE + port) * MCAST_ROW_ENTRIES +
                               $urandom_range(0, MCAST_ROW_ENTRIES - 1))};
      end else if ($urandom_range(0, 3) == 0) begin
        route = '{mcast: 1'b0, id: GROUP_W'($urandom_range(0, GROUPS - 1))};
      end else begin
        dest = '0;
        dest.x = COORD_W'($urandom_range(0, MESH_X - 1));
        dest.y = COORD_W'($urandom_range(0, MESH_Y - 1));
        dest.host = ($urandom_range(0, 9) == 0);
        dest.spare = 1'($urandom_range(0, 1));
        route = '{mcast: 1'b0, id: dest};
      end
      route_flit(MESH_X, MESH_Y, int'(my_x), int'(my_y), port, route, model_table[route.id], mask,
                 got, cases);
      if (got == kind && (need_port < 0 || (kind == KIND_NONE && mask[need_port]))) return;
    end
    fail($sformatf("no route from input %0d of kind %0d through %0d", port, kind, need_port));
  endtask

  // Every input's row holds legal, unprogrammed and illegal entries for that input
  task automatic program_corner_rows();
    chw_mcast_row_t data;
    chw_mcast_entry_t entry;
    chw_port_mask_t mask;
    int kind;
    int want;
    case_set_t cases;
    chw_route_t route;
    for (int port = 0; port < PORTS; port++) begin
      for (int index = 0; index < MCAST_ROW_ENTRIES; index++) begin
        want = (index == 1 || index == 6) ? RCNT_UNPROGRAMMED :
            (index == 2 || index == 5) ? RCNT_ILLEGAL_MASK : KIND_NONE;
        route = '{mcast: 1'b1, id: '0};
        for (int attempt = 0; attempt < 2000; attempt++) begin
          entry.valid = (want != RCNT_UNPROGRAMMED);
          entry.mask = chw_port_mask_t'($urandom_range(0, 31));
          // Entry 0 goes straight through where that output exists
          if (index == 0 && attempt < 1000) entry.mask[through_port[port]] = 1'b1;
          route_flit(MESH_X, MESH_Y, int'(my_x), int'(my_y), port, route, entry, mask, kind, cases);
          if (kind == want) break;
        end
        if (kind != want) fail($sformatf("no table entry of kind %0d for input %0d", want, port));
        data[index] = entry;
      end
      request_write(CORNER_ROW_BASE + port, data);
    end
  endtask

  task automatic send_scripted(input int port, input script_item_t item, output chw_flit_t flit,
                               output int sent_kind);
    chw_port_mask_t mask;
    int kind;
    serial++;
    flit = '0;
    flit.route = item.route;
    flit.body[31:0] = serial;
    flit.body[34:32] = 3'(port);
    flit.body[FLIT_BODY_W-1:FLIT_BODY_W-32] = $urandom();
    source_credits[port][item.vc]--;
    model_route(int'(my_x), int'(my_y), port, flit.route, mask, kind, 1'b1);
    expected_count[RCNT_FLITS_IN]++;
    if (kind != KIND_NONE) begin
      expected_count[kind]++;
    end else begin
      expected_count[RCNT_FLITS_OUT] += popcount(mask);
      pending[serial] = '{flit: flit, vc: 2'(item.vc), source: port, remaining: mask};
    end
    sent_kind = kind;
  endtask

  // Occupancies are counted on the neighbour inputs only, because the local input may hold its
  // credits back and then its model FIFO is longer than the real one.
  task automatic note_send(input int port, input int vc, input bit mcast, input int kind,
                           input int unsigned id);
    int occupancy;
    bit exact;
    exact = (port != PORT_L);
    occupancy = fifo_queue[port][vc].size();
    if (occupancy == 0) front_since[port][vc] = cycle;
    fifo_queue[port][vc].push_back(id);
    flit_kind[id] = kind;

    if (kind != KIND_NONE && exact) begin
      if (occupancy == 0) cover_drop_empty[kind]++;
      else if (head_stalled(port, vc)) cover_drop_behind[kind]++;
    end

    // A unicast right behind a multicast: both enter at the next edge
    if (!mcast && last_send_mcast[port] && last_send_cycle[port] == cycle - 1) begin
      if (last_send_vc[port] != vc) begin
        cover_pair_cross_vc++;
      end else begin
        cover_pair_port[port]++;
        if (port == PORT_L && read_taken_cycle >= cycle - 1) cover_read_in_pair++;
        if (last_send_kind[port] != KIND_NONE) cover_drop_pair_first[last_send_kind[port]]++;
        if (kind != KIND_NONE) cover_drop_pair_second[kind]++;
        if (exact) begin
          occupancy = fifo_queue[port][vc].size() - 2;
          cover_pair[vc][occupancy]++;
          if (head_stalled(port, vc)) cover_pair_stalled[vc][occupancy]++;
          pair_cycle[port] = cycle;
          pair_vc[port] = vc;
        end
      end
    end
    if (port == PORT_L && read_taken_now) cover_read_link_flit++;

    last_send_cycle[port] = cycle;
    last_send_vc[port] = vc;
    last_send_kind[port] = kind;
    last_send_mcast[port] = mcast;
  endtask

  // A copy may leave only once every older flit of its input and VC has left the FIFO. A neighbour
  // input returns that credit one cycle after the dequeue, in the cycle its last copy is on the link,
  // so by now the older flits must be gone from the model FIFO.
  task automatic note_output(input int unsigned id, input int port, input int vc);
    int source;
    int position;
    int unsigned older;
    source = pending[id].source;
    position = -1;
    copies_seen++;
    for (int i = 0; i < fifo_queue[source][vc].size(); i++) begin
      if (fifo_queue[source][vc][i] == id) begin
        position = i;
        break;
      end
    end
    if (position < 0) begin
      fail($sformatf("flit %0d left on output %0d after input %0d returned its credit", id, port,
                     source));
    end
    for (int i = 0; i < position; i++) begin
      older = fifo_queue[source][vc][i];
      if (source != PORT_L || (flit_kind[older] == KIND_NONE &&
                               !(done_cycle.exists(older) && done_cycle[older] < cycle))) begin
        fail($sformatf("flit %0d left on output %0d while flit %0d was ahead of it in input %0d VC %0d",
                       id, port, older, source, vc));
      end
    end
    if (pending[id].remaining == chw_port_mask_t'(1 << port)) done_cycle[id] = cycle;
  endtask

  task automatic note_pop(input int port, input int vc);
    int unsigned id;
    bit dropped;
    if (fifo_queue[port][vc].size() == 0) begin
      fail($sformatf("input %0d VC %0d returned a credit with no flit in its FIFO", port, vc));
    end
    id = fifo_queue[port][vc].pop_front();
    dropped = (flit_kind[id] != KIND_NONE);
    if (!dropped) begin
      if (!done_cycle.exists(id)) begin
        fail($sformatf("input %0d VC %0d returned the credit of flit %0d before all its copies left",
                       port, vc, id));
      end
      if (port != PORT_L && done_cycle[id] != cycle) begin
        fail($sformatf("input %0d VC %0d returned the credit of flit %0d %0d cycles after its last copy",
                       port, vc, id, cycle - done_cycle[id]));
      end
    end

    if (port != PORT_L) begin
      if (last_pop_cycle[port][vc] == cycle - 1) begin
        cover_pop_consecutive[vc]++;
        cover_pop_sequence[last_pop_dropped[port][vc]][dropped]++;
      end else if (cycle - front_since[port][vc] >= 5) begin
        cover_pop_after_wait[vc]++;
      end
      for (int other = 0; other < VCS; other++) begin
        if (other != vc && last_pop_cycle[port][other] == cycle - 1) cover_pop_vc_switch++;
      end
      if (dropped && fifo_queue[port][vc].size() != 0) cover_drop_head_behind[flit_kind[id]]++;
      if (pair_cycle[port] == cycle - 1 && pair_vc[port] == vc) cover_pair_pop[vc]++;
    end

    last_pop_cycle[port][vc] = cycle;
    last_pop_dropped[port][vc] = dropped;
    front_since[port][vc] = cycle;
    flit_kind.delete(id);
    done_cycle.delete(id);
  endtask

  // Counters may lag the links but never run ahead of them
  task automatic check_running_counts();
    longint unsigned drops_expected;
    drops_expected = 0;
    for (int kind = 0; kind < DROP_KINDS; kind++) begin
      drops_expected += expected_count[kind];
      if (longint'(router_count[kind]) > expected_count[kind]) begin
        fail($sformatf("error counter %0d reads %0d with %0d such flits sent", kind,
                       router_count[kind], expected_count[kind]));
      end
    end
    if (longint'(router_count[RCNT_FLITS_IN]) > expected_count[RCNT_FLITS_IN])
      fail($sformatf("flits in reads %0d with %0d flits sent", router_count[RCNT_FLITS_IN],
                     expected_count[RCNT_FLITS_IN]));
    if (longint'(router_count[RCNT_FLITS_OUT]) > copies_seen + PORTS)
      fail($sformatf("flits out reads %0d with %0d copies seen", router_count[RCNT_FLITS_OUT],
                     copies_seen));
    if (drops_total > drops_expected)
      fail($sformatf("%0d drops reported with %0d dropped flits sent", drops_total, drops_expected));

    for (int port = PORT_N; port < PORTS; port++) begin
      if (fifo_queue[port][VC_SPIKE].size() != 0 && fifo_queue[port][VC_REQ].size() != 0 &&
          fifo_queue[port][VC_RSP].size() != 0)
        cover_three_vcs++;
    end
  endtask

  task automatic toggle_stalls();
    for (int port = 0; port < PORTS; port++) begin
      for (int v = 0; v < VCS; v++) begin
        if (sink_stall[port][v]) begin
          if ($urandom_range(0, 99) < 8) sink_stall[port][v] = 1'b0;
        end else if ($urandom_range(0, 99) < 2) begin
          sink_stall[port][v] = 1'b1;
        end
      end
    end
  endtask

  // Short runs on one VC, multicast and unicast in turn, mostly back to back
  task automatic make_burst(input int port);
    script_item_t item;
    int length;
    int vc;
    bit mcast;
    length = $urandom_range(2, 8);
    vc = $urandom_range(0, VCS - 1);
    for (int i = 0; i < length; i++) begin
      item.vc = ($urandom_range(0, 99) < 75) ? vc : $urandom_range(0, VCS - 1);
      item.gap = ($urandom_range(0, 99) < 80) ? 0 : $urandom_range(1, 3);
      mcast = (i % 2 == 0) ? ($urandom_range(0, 99) < 80) : ($urandom_range(0, 99) < 20);
      if (mcast && $urandom_range(0, 99) < 70) begin
        item.route = '{mcast: 1'b1,
                       id: GROUP_W'((CORNER_ROW_BASE + port) * MCAST_ROW_ENTRIES +
                                    $urandom_range(0, MCAST_ROW_ENTRIES - 1))};
      end else if (mcast) begin
        item.route = '{mcast: 1'b1, id: GROUP_W'($urandom_range(0, GROUPS - 1))};
      end else if ($urandom_range(0, 99) < 80) begin
        pick_route(port, 1'b0, KIND_NONE, -1, item.route);
      end else begin
        item.route = '{mcast: 1'b0, id: GROUP_W'($urandom_range(0, GROUPS - 1))};
      end
      script[port].push_back(item);
    end
  endtask

  task automatic push_item(input int port, input int vc, input chw_route_t route);
    script_item_t item;
    item.route = route;
    item.vc = vc;
    item.gap = 0;
    script[port].push_back(item);
  endtask

  task automatic wait_sent(input int port, input string what);
    int waited;
    waited = 0;
    while (script[port].size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) fail($sformatf("%s: input %0d never took its flits", what, port));
    end
  endtask

  // Fill an output's downstream buffer and keep it full, so that the router holds no credit for it
  task automatic block_output(input int port, input int out_port, input int vc, input string what);
    chw_route_t route;
    int waited;
    sink_stall[out_port][vc] = 1'b1;
    pick_route(port, 1'b0, KIND_NONE, out_port, route);
    for (int i = sink_held[out_port][vc]; i < sink_limit[out_port][vc]; i++) push_item(port, vc, route);
    wait_sent(port, what);
    waited = 0;
    while (sink_held[out_port][vc] != sink_limit[out_port][vc]) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) fail($sformatf("%s: output %0d VC %0d never filled", what, out_port, vc));
    end
  endtask

  // Release the stalls, let everything leave and compare the counters
  task automatic settle_corner(input string what, input bit slow);
    int waited;
    for (int port = 0; port < PORTS; port++) begin
      for (int v = 0; v < VCS; v++) sink_stall[port][v] = 1'b0;
    end
    credit_percent = slow ? 25 : 100;
    for (int port = 0; port < PORTS; port++) wait_sent(port, what);
    waited = 0;
    while (pending.num() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) fail($sformatf("%s: %0d flits never delivered", what, pending.num()));
    end
    drain(what);
    check_counters(what);
    for (int port = 0; port < PORTS; port++) begin
      for (int v = 0; v < VCS; v++) begin
        if (fifo_queue[port][v].size() != 0) begin
          fail($sformatf("%s: input %0d VC %0d kept %0d credits after its flits left", what, port, v,
                         fifo_queue[port][v].size()));
        end
      end
    end
    credit_percent = 100;
    random_reads = 1'b1;
  endtask

  // A multicast and a unicast back to back on one input and VC, behind older flits that wait for a
  // stalled output or stream out as they come. Pair kinds 0 to 2 follow a delivered, unprogrammed or
  // illegal multicast with a delivered unicast, and 3 to 5 the same with an off-mesh unicast.
  task automatic fifo_corner(input int port, input int vc, input int occupancy, input int pair,
                             input bit stall);
    chw_route_t through;
    chw_route_t route;
    string what;
    int out_port;
    int kind;
    out_port = through_port[port];
    what = $sformatf("input %0d VC %0d occupancy %0d pair %0d stall %0d", port, vc, occupancy, pair,
                     stall);
    pick_route(port, 1'b0, KIND_NONE, out_port, through);
    if (stall) block_output(port, out_port, vc, what);

    // Older flits, the first of them good, some later ones dropped
    for (int i = 0; i < occupancy; i++) begin
      if (i > 0 && $urandom_range(0, 99) < 35) begin
        kind = $urandom_range(0, DROP_KINDS - 1);
        pick_route(port, kind != RCNT_OFF_MESH, kind, -1, route);
      end else if (stall) begin
        route = through;
      end else begin
        pick_route(port, $urandom_range(0, 1), KIND_NONE, -1, route);
      end
      push_item(port, vc, route);
    end
    if (stall) begin
      wait_sent(port, what);
      run_cycles(4);
    end

    // The pair
    kind = (pair % 3 == 0) ? KIND_NONE : (pair % 3 == 1) ? RCNT_UNPROGRAMMED : RCNT_ILLEGAL_MASK;
    pick_route(port, 1'b1, kind, (stall && kind == KIND_NONE) ? out_port : -1, route);
    push_item(port, vc, route);
    pick_route(port, 1'b0, (pair < 3) ? KIND_NONE : RCNT_OFF_MESH, -1, route);
    push_item(port, vc, route);
    wait_sent(port, what);
    run_cycles($urandom_range(0, 6));
    settle_corner(what, $urandom_range(0, 1));
  endtask

  // Pairs on all three VCs of one input while each VC waits for the stalled output
  task automatic three_vc_corner(input int port, input bit across);
    chw_route_t route;
    string what;
    int out_port;
    out_port = through_port[port];
    what = $sformatf("input %0d all VCs across %0d", port, across);
    for (int v = 0; v < VCS; v++) block_output(port, out_port, v, what);
    for (int v = 0; v < VCS; v++) begin
      pick_route(port, 1'b1, KIND_NONE, out_port, route);
      push_item(port, v, route);
      pick_route(port, 1'b0, KIND_NONE, -1, route);
      push_item(port, across ? (v + 1) % VCS : v, route);
    end
    wait_sent(port, what);
    run_cycles($urandom_range(2, 6));
    settle_corner(what, $urandom_range(0, 1));
  endtask

  // The local link busy in every cycle it has a credit, multicast and unicast in turn over all VCs,
  // so that table reads wait behind the skid register
  task automatic local_busy_corner(input int flits);
    chw_route_t route;
    for (int i = 0; i < flits; i++) begin
      pick_route(PORT_L, i % 2 == 0, KIND_NONE, -1, route);
      push_item(PORT_L, (i / 2) % VCS, route);
    end
    wait_sent(PORT_L, "local link busy");
    settle_corner("local link busy", 1'b0);
  endtask

  task automatic tally(input string name, input longint count, input bit required);
    $display("cover %s: %0d%s", name, count, (required && count == 0) ? "  MISSED" : "");
    if (required && count == 0) corner_misses++;
  endtask

  task automatic report_fifo_corners();
    string kind_name[DROP_KINDS] = '{"illegal mask", "unprogrammed", "off-mesh"};
    corner_misses = 0;
    for (int v = 0; v < VCS; v++) begin
      for (int occupancy = 0; occupancy < PAIR_OCCUPANCIES; occupancy++) begin
        tally($sformatf("pair VC %0d behind %0d", v, occupancy), cover_pair[v][occupancy],
              occupancy <= input_depth(v) - 2);
        tally($sformatf("pair VC %0d behind %0d, head stalled", v, occupancy),
              cover_pair_stalled[v][occupancy], occupancy <= input_depth(v) - 2);
      end
      tally($sformatf("pair VC %0d with a pop at the same edge", v), cover_pair_pop[v],
            v == VC_SPIKE);
    end
    for (int port = 0; port < PORTS; port++) begin
      tally($sformatf("pair on input %0d", port), cover_pair_port[port], 1'b1);
    end
    tally("pair across two VCs", cover_pair_cross_vc, 1'b1);
    for (int kind = 0; kind < DROP_KINDS; kind++) begin
      tally({"drop into an empty FIFO, ", kind_name[kind]}, cover_drop_empty[kind], 1'b1);
      tally({"drop behind a stalled head, ", kind_name[kind]}, cover_drop_behind[kind], 1'b1);
      tally({"dropped head with flits behind, ", kind_name[kind]}, cover_drop_head_behind[kind], 1'b1);
      tally({"drop first of a pair, ", kind_name[kind]}, cover_drop_pair_first[kind],
            kind != RCNT_OFF_MESH);
      tally({"drop second of a pair, ", kind_name[kind]}, cover_drop_pair_second[kind],
            kind == RCNT_OFF_MESH);
    end
    for (int v = 0; v < VCS; v++) begin
      tally($sformatf("pops on consecutive cycles, VC %0d", v), cover_pop_consecutive[v], 1'b1);
      tally($sformatf("pop after a wait at the head, VC %0d", v), cover_pop_after_wait[v], 1'b1);
    end
    tally("pop of a good flit after a good flit", cover_pop_sequence[0][0], 1'b1);
    tally("pop of a drop after a good flit", cover_pop_sequence[0][1], 1'b1);
    tally("pop of a good flit after a drop", cover_pop_sequence[1][0], 1'b1);
    tally("pop of a drop after a drop", cover_pop_sequence[1][1], 1'b1);
    tally("pops of two VCs on consecutive cycles", cover_pop_vc_switch, 1'b1);
    tally("all three VCs of an input occupied", cover_three_vcs, 1'b1);
    tally("table read taken with a local flit", cover_read_link_flit, 1'b1);
    tally("table read taken within a local pair", cover_read_in_pair, 1'b1);
    tally("table read cycles waiting", read_waits, 1'b1);
    tally("table reads past the wait", reads_past_wait, 1'b1);
    tally("table reads checked", reads_checked, 1'b1);
    if (corner_misses != 0) fail($sformatf("%0d FIFO corners never occurred", corner_misses));
  endtask

  // One cycle of sources, sinks, management and checks
  task automatic tick();
    script_item_t item;
    sent_t sent[PORTS];
    chw_flit_t flit;
    chw_port_mask_t mask;
    int kind;
    int vc;
    int unsigned id;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");

    // Credits returned by the router
    for (int port = 0; port < PORTS; port++) begin
      for (int v = 0; v < VCS; v++) begin
        if (in_credit[port][v]) begin
          source_credits[port][v]++;
          if (source_credits[port][v] > input_depth(v)) begin
            fail($sformatf("input %0d VC %0d returned more credits than its depth", port, v));
          end
        end
      end
    end

    // Flits leaving the router
    for (int port = 0; port < PORTS; port++) begin
      if (out_valid[port]) begin
        id = out_flit[port].body[31:0];
        vc = int'(out_vc[port]);
        if (!pending.exists(id))
          fail($sformatf("output %0d sent flit %0d that was not expected", port, id));
        if (!pending[id].remaining[port]) begin
          fail($sformatf("output %0d sent flit %0d outside its delivery set or twice", port, id));
        end
        if (pending[id].flit != out_flit[port] || pending[id].vc != 2'(vc)) begin
          fail($sformatf("flit %0d was changed on output %0d", id, port));
        end
        if (id <= last_serial[pending[id].source][vc][port] && last_serial[pending[id].source][vc][port] != 0) begin
          fail($sformatf(
               "flit %0d overtook an older flit from input %0d on output %0d",
               id,
               pending[id].source,
               port
               ));
        end
        last_serial[pending[id].source][vc][port] = id;
        if (id == latency_probe_serial && port == latency_probe_port)
          latency_seen = cycle - latency_probe_start;
        if (fifo_mode) note_output(id, port, vc);
        pending[id].remaining[port] = 1'b0;
        if (pending[id].remaining == '0) pending.delete(id);
        sink_held[port][vc]++;
        if (sink_held[port][vc] > sink_limit[port][vc]) begin
          fail($sformatf("output %0d VC %0d overran the downstream buffer", port, vc));
        end
      end
    end

    // Credits pop the model FIFOs once this cycle's copies are seen
    if (fifo_mode) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int v = 0; v < VCS; v++) begin
          if (in_credit[port][v]) note_pop(port, v);
        end
      end
      if (stall_toggling) toggle_stalls();
    end

    // Sinks free slots at random
    for (int port = 0; port < PORTS; port++) begin
      for (int v = 0; v < VCS; v++) begin
        out_credit[port][v] <= 1'b0;
        if (!sink_stall[port][v] && sink_held[port][v] > 0 &&
            $urandom_range(0, 99) < credit_percent) begin
          out_credit[port][v] <= 1'b1;
          sink_held[port][v]--;
        end
      end
    end

    // Table reads through the local copy. Ready seen now holds until the next rising edge, which
    // is where the read is taken.
    if (table_read_valid) begin
      if (read_state != 2) fail("table read data without a read");
      if (table_read_data != read_expected)
        fail($sformatf("table read of row %0d returned wrong data", read_row_pending));
      reads_checked++;
      if (cycle - read_request_cycle > read_latency_max) read_latency_max = cycle - read_request_cycle;
      if (cycle - read_request_cycle > TABLE_READ_WAIT + 1) reads_past_wait++;
      if (cycle - read_request_cycle > TABLE_READ_LATENCY_MAX) begin
        fail($sformatf("table read of row %0d took %0d cycles, more than %0d", read_row_pending,
                       cycle - read_request_cycle, TABLE_READ_LATENCY_MAX));
      end
      read_state = 0;
      table_read_en <= 1'b0;
    end else if (read_state == 2) begin
      fail("table read data did not follow the read");
    end
    if (read_state == 1 && !table_read_ready) read_waits++;
    if (read_state == 1 && table_read_ready) read_state = 2;
    if (read_state == 0 && random_reads && $urandom_range(0, 99) < 5) begin
      read_row_pending = MCAST_ROW_ADDR_W'($urandom_range(0, MCAST_ROWS - 1));
      for (int entry = 0; entry < MCAST_ROW_ENTRIES; entry++) begin
        read_expected[entry] = model_table[read_row_pending*MCAST_ROW_ENTRIES+entry];
      end
      table_read_en  <= 1'b1;
      table_read_row <= read_row_pending;
      read_request_cycle = cycle;
      read_state = table_read_ready ? 2 : 1;
    end

    read_taken_now = (read_state == 2);
    if (read_taken_now) read_taken_cycle = cycle;

    // Table writes during traffic (these phases have no reads)
    table_write_en <= 1'b0;
    if (write_request) begin
      write_row(write_request_row, write_request_data);
      write_request = 1'b0;
    end else if (random_writes && $urandom_range(0, 99) < 3) begin
      chw_mcast_row_t data;
      for (int entry = 0; entry < MCAST_ROW_ENTRIES; entry++) data[entry] = random_entry();
      write_row($urandom_range(0, MCAST_ROWS - 1), data);
    end

    // Sources send when they hold a credit
    for (int port = 0; port < PORTS; port++) sent[port].id = 0;
    for (int port = 0; port < PORTS; port++) begin
      in_valid[port] <= 1'b0;
      if (probe_request && port == probe_port) begin
        serial++;
        flit = '0;
        flit.route = probe_route;
        flit.body[31:0] = serial;
        source_credits[port][VC_SPIKE]--;
        in_valid[port] <= 1'b1;
        in_vc[port] <= VC_SPIKE;
        in_flit[port] <= flit;
        model_route(int'(my_x), int'(my_y), port, flit.route, mask, kind, 1'b0);
        expected_count[RCNT_FLITS_IN]++;
        expected_count[RCNT_FLITS_OUT] += popcount(mask);
        pending[serial] = '{flit: flit, vc: 2'(VC_SPIKE), source: port, remaining: mask};
        latency_probe_start = cycle;
        latency_probe_serial = serial;
        probe_request = 1'b0;
        if (fifo_mode) sent[port] = '{VC_SPIKE, probe_route.mcast, KIND_NONE, serial};
      end else if (fifo_mode) begin
        if (bursts_on && script[port].size() == 0 && $urandom_range(0, 99) < 20) make_burst(port);
        if (script[port].size() != 0) begin
          if (script[port][0].gap > 0) begin
            script[port][0].gap--;
          end else if (source_credits[port][script[port][0].vc] > 0) begin
            item = script[port].pop_front();
            vc = item.vc;
            send_scripted(port, item, flit, kind);
            sent[port] = '{vc, item.route.mcast, kind, serial};
            in_valid[port] <= 1'b1;
            in_vc[port] <= VC_W'(vc);
            in_flit[port] <= flit;
          end
        end
      end else if (local_only && traffic_on) begin
        // The local link sends in every cycle it holds a credit of any VC
        if (port == int'(PORT_L)) begin
          vc = $urandom_range(0, VCS - 1);
          for (int step = 0; step < VCS && source_credits[port][vc] == 0; step++) begin
            vc = (vc + 1) % VCS;
          end
          if (source_credits[port][vc] > 0) begin
            serial++;
            flit = '0;
            flit.route = random_route();
            flit.body[31:0] = serial;
            flit.body[34:32] = 3'(port);
            source_credits[port][vc]--;
            in_valid[port] <= 1'b1;
            in_vc[port] <= VC_W'(vc);
            in_flit[port] <= flit;
            model_route(int'(my_x), int'(my_y), port, flit.route, mask, kind, 1'b1);
            expected_count[RCNT_FLITS_IN]++;
            if (kind != KIND_NONE) begin
              expected_count[kind]++;
            end else begin
              expected_count[RCNT_FLITS_OUT] += popcount(mask);
              pending[serial] = '{flit: flit, vc: 2'(vc), source: port, remaining: mask};
            end
          end
        end
      end else if (traffic_on && $urandom_range(0, 99) < send_percent) begin
        vc = $urandom_range(0, VCS - 1);
        if (source_credits[port][vc] > 0) begin
          serial++;
          flit = '0;
          flit.route = random_route();
          flit.body[31:0] = serial;
          flit.body[34:32] = 3'(port);
          flit.body[FLIT_BODY_W-1:FLIT_BODY_W-32] = $urandom();
          source_credits[port][vc]--;
          in_valid[port] <= 1'b1;
          in_vc[port] <= VC_W'(vc);
          in_flit[port] <= flit;
          model_route(int'(my_x), int'(my_y), port, flit.route, mask, kind, 1'b1);
          expected_count[RCNT_FLITS_IN]++;
          if (kind != KIND_NONE) begin
            expected_count[kind]++;
          end else begin
            expected_count[RCNT_FLITS_OUT] += popcount(mask);
            pending[serial] = '{flit: flit, vc: 2'(vc), source: port, remaining: mask};
          end
        end
      end
    end

    // Sends enter the model FIFOs after the loop. Noted inside it, they left the link's valid set for
    // a second cycle in the Verilator build.
    if (fifo_mode) begin
      for (int port = 0; port < PORTS; port++) begin
        if (sent[port].id != 0) begin
          note_send(port, sent[port].vc, sent[port].mcast, sent[port].kind, sent[port].id);
        end
      end
      check_running_counts();
    end
  endtask


  // Monitors and drivers run at the falling edge, away from the router's sampling edge
  always @(negedge clk) begin
    if (active) tick();
  end

  task automatic run_cycles(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain(input string phase);
    int waited = 0;
    traffic_on = 1'b0;
    random_reads = 1'b0;
    random_writes = 1'b0;
    credit_percent = 100;
    while (pending.num() != 0 || read_state != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) fail($sformatf("%s: %0d flits never delivered", phase, pending.num()));
    end
    run_cycles(8);
    for (int port = 0; port < PORTS; port++) begin
      for (int v = 0; v < VCS; v++) begin
        if (source_credits[port][v] != input_depth(v)) begin
          fail($sformatf(
               "%s: input %0d VC %0d holds %0d of its %0d credits when idle",
               phase,
               port,
               v,
               source_credits[port][v],
               input_depth(
                   v
               )
               ));
        end
      end
    end
  endtask

  task automatic check_counters(input string phase);
    for (int counter = 0; counter < ROUTER_COUNTERS; counter++) begin
      if (longint'(router_count[counter]) != expected_count[counter]) begin
        fail($sformatf(
             "%s: counter %0d is %0d, expected %0d",
             phase,
             counter,
             router_count[counter],
             expected_count[counter]
             ));
      end
    end
    if (expected_count[RCNT_ILLEGAL_MASK] + expected_count[RCNT_UNPROGRAMMED]
        + expected_count[RCNT_OFF_MESH] != drops_total) begin
      fail($sformatf("%s: %0d drops reported, the error counters expected %0d", phase, drops_total,
                     expected_count[RCNT_ILLEGAL_MASK] + expected_count[RCNT_UNPROGRAMMED]
                     + expected_count[RCNT_OFF_MESH]));
    end
  endtask

  // Reset, possibly in mid-traffic, then a flit in the first cycle after the reset ends
  task automatic start_phase(input int x, input int y);
    active = 1'b0;
    traffic_on = 1'b0;
    random_reads = 1'b0;
    random_writes = 1'b0;
    rst_n <= 1'b0;
    my_x <= COORD_W'(x);
    my_y <= COORD_W'(y);
    in_valid <= '0;
    out_credit <= '0;
    table_write_en <= 1'b0;
    table_read_en <= 1'b0;
    pending.delete();
    for (int port = 0; port < PORTS; port++) begin
      for (int v = 0; v < VCS; v++) begin
        source_credits[port][v] = input_depth(v);
        sink_held[port][v] = 0;
        sink_limit[port][v] = depth_of(port, v);
        for (int o = 0; o < PORTS; o++) last_serial[port][v][o] = 0;
      end
    end
    for (int counter = 0; counter < ROUTER_COUNTERS; counter++) expected_count[counter] = 0;
    read_state = 0;
    clear_fifo_state();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    active = 1'b1;
    probe_latency(PORT_E, unicast_route(COORD_W'(x), COORD_W'(y), 1'b0), PORT_L, 2,
                  "first cycle after reset");
    program_table();
  endtask

  // Zero-load latency from the input link to the output link
  task automatic probe_latency(input int in_port, input chw_route_t route, input int out_port,
                               input int expected, input string what);
    chw_port_mask_t mask;
    int kind;
    model_route(int'(my_x), int'(my_y), in_port, route, mask, kind, 1'b0);
    if (kind != KIND_NONE || !mask[out_port])
      fail($sformatf("latency probe %s is not routed as intended", what));
    latency_probe_port = out_port;
    latency_seen = -1;
    probe_route = route;
    probe_port = in_port;
    probe_request = 1'b1;
    run_cycles(12);
    if (latency_seen != expected) begin
      fail($sformatf("%s latency is %0d cycles, expected %0d", what, latency_seen, expected));
    end
    $display("router zero-load %s latency: %0d cycles", what, latency_seen);
  endtask

  // Waveform dump on request
  initial begin
    string dump_file;
    if ($value$plusargs("dump=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, tb_router);
    end
  end

  // Corners, edges and the inside of the mesh
  int positions[8][2] = '{
      '{0, 0},
      '{1, 0},
      '{MESH_X - 1, MESH_Y - 1},
      '{0, 2},
      '{2, 1},
      '{MESH_X - 1, 0},
      '{1, MESH_Y - 1},
      '{2, 2}
  };

  initial begin
    chw_mcast_row_t row_data;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "router_unit";
    void'($urandom(seed));
    serial = 0;
    cycle = 0;
    drop_cycles = 0;
    reads_checked = 0;
    read_waits = 0;
    latency_probe_serial = -1;
    active = 1'b0;
    probe_request = 1'b0;
    write_request = 1'b0;
    for (int i = 0; i < CASES; i++) begin
      case_hits[i] = 0;
      sole_hits[i] = 0;
    end
    legal_mcast_hits = 0;
    traffic_on = 1'b0;
    random_reads = 1'b0;
    random_writes = 1'b0;
    allow_unicast = 1'b1;
    allow_mcast = 1'b1;
    send_percent = 0;
    credit_percent = 100;

    read_latency_max = 0;
    reads_past_wait = 0;
    local_only = 1'b0;

    // Directed and random corners of the input FIFOs: double pushes at every occupancy, drops in
    // every place, stalled and released outputs, table reads on the local input
    if (test_name == "router_fifo_corners") begin
      fifo_mode = 1'b1;
      start_phase(1, 1);
      program_corner_rows();
      random_reads = 1'b1;
      for (int port = 0; port < PORTS; port++) begin
        for (int v = 0; v < VCS; v++) begin
          for (int occupancy = 0; occupancy <= input_depth(v) - 2; occupancy++) begin
            for (int pair = 0; pair < 6; pair++) begin
              fifo_corner(port, v, occupancy, pair, 1'b1);
              fifo_corner(port, v, occupancy, pair, 1'b0);
            end
          end
        end
        three_vc_corner(port, 1'b0);
        three_vc_corner(port, 1'b1);
      end
      repeat (10) local_busy_corner(200);

      foreach (positions[index]) begin
        if (index > 2) break;
        start_phase(positions[index][0], positions[index][1]);
        program_corner_rows();
        random_reads = 1'b1;
        credit_percent = 60;
        bursts_on = 1'b1;
        stall_toggling = 1'b1;
        run_cycles(4000);
        bursts_on = 1'b0;
        stall_toggling = 1'b0;
        settle_corner($sformatf("bursts at (%0d,%0d)", positions[index][0], positions[index][1]),
                      1'b0);
      end

      report_fifo_corners();
      $display("router: %0d flits, %0d table reads checked, %0d cycles", serial, reads_checked,
               cycle);
      $display("PASS %s", test_name);
      $finish;
    end

    // Directed: table reads under a flit on the local link in every cycle it has a credit
    if (test_name == "router_table_read_bound") begin
      start_phase(2, 1);
      local_only = 1'b1;
      traffic_on = 1'b1;
      credit_percent = 100;
      random_reads = 1'b1;
      run_cycles(20000);
      drain("local link busy");
      check_counters("local link busy");
      if (reads_checked < 200) fail($sformatf("only %0d table reads were checked", reads_checked));
      if (reads_past_wait == 0) fail("no table read waited past the point where credits are held");
      $display("router: %0d flits, %0d table reads, %0d waited past %0d cycles, longest %0d cycles",
               serial, reads_checked, reads_past_wait, TABLE_READ_WAIT, read_latency_max);
      $display("PASS %s", test_name);
      $finish;
    end

    foreach (positions[index]) begin
      start_phase(positions[index][0], positions[index][1]);

      // Zero-load latency at (2,1): a unicast and a multicast toward the local port
      if (positions[index][0] == 2 && positions[index][1] == 1) begin
        row_data = '0;
        row_data[0] = '{valid: 1'b1, mask: 5'b00101};
        request_write(5, row_data);
        probe_latency(PORT_W, unicast_route(2, 1, 1'b0), PORT_L, 2, "unicast");
        probe_latency(PORT_W, '{mcast: 1'b1, id: 10'd40}, PORT_L, 3, "multicast");
        drain("latency");
      end

      // Moderate load, mild backpressure, management reads at the local copy
      traffic_on = 1'b1;
      send_percent = 40;
      credit_percent = 70;
      random_reads = 1'b1;
      run_cycles(3000);
      drain("mixed");
      check_counters($sformatf(
                     "mixed traffic at (%0d,%0d)", positions[index][0], positions[index][1]));

      // Full load with heavy backpressure, ended by a reset in mid-traffic at every other position
      traffic_on = 1'b1;
      send_percent = 100;
      credit_percent = 15;
      run_cycles(3000);
      if (index % 2 == 0) begin
        start_phase(positions[index][0], positions[index][1]);
      end else begin
        drain("backpressure");
      end

      // Multicast only, with table writes under traffic
      traffic_on = 1'b1;
      allow_unicast = 1'b0;
      send_percent = 60;
      credit_percent = 50;
      random_writes = 1'b1;
      run_cycles(3000);
      allow_unicast = 1'b1;
      drain("table writes");
      check_counters($sformatf("all traffic at (%0d,%0d)", positions[index][0], positions[index][1]
                     ));
    end

    for (int i = 0; i < CASES; i++) begin
      case_e name;
      name = case_e'(i);
      if ((i == CASE_OFF_MESH_X && MESH_X == MESH_MAX) || (i == CASE_OFF_MESH_Y && MESH_Y == MESH_MAX))
        continue;
      if (case_hits[i] == 0) fail($sformatf("case %s was never exercised", name.name()));
      if (i <= CASE_MISSING_W && sole_hits[i] == 0)
        fail($sformatf("case %s was never the only fault", name.name()));
      $display("case %s seen %0d times, %0d as the only fault", name.name(), case_hits[i],
               sole_hits[i]);
    end
    if (reads_checked < 100) fail($sformatf("only %0d table reads were checked", reads_checked));
    if (read_waits == 0) fail("no table read ever waited behind a held local flit");
    if (drop_cycles == 0) fail("the router never reported a drop");
    for (int i = 0; i < CASES; i++) begin
      if (case_hits[i] == 0) continue;
      cover_case = i;
      cover_route_drop.sample();
      cover_mask_rules.sample();
    end
    if (legal_mcast_hits != 0) begin
      cover_case = CASES;
      cover_mask_rules.sample();
    end
    $display("router: %0d flits, %0d table reads checked (%0d cycles waiting), %0d cycles", serial,
             reads_checked, read_waits, cycle);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
