`timescale 1ns / 1ps

// 4x4 mesh of routers with sources and sinks at the local ports and a host sink at (0,0) west.
// Every flit is checked at every router output it crosses against the routing model, and the
// throughput and zero-load latency figures are measured here.
module tb_router_mesh;
  import chw_pkg::*;
  import chw_router_model_pkg::*;

  localparam int MESH_X = 4;
  localparam int MESH_Y = 4;
  localparam int NODES = MESH_X * MESH_Y;
  localparam int ROUTER_COUNTERS = RCNT_FLITS_OUT + 1;
  localparam int WATCHDOG_CYCLES = 300000;
  localparam real THROUGHPUT_TARGET = 0.4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Router ports, indexed [x][y]
  logic           [           PORTS-1:0]              in_valid         [MESH_X][MESH_Y];
  logic           [           PORTS-1:0][   VC_W-1:0] in_vc            [MESH_X][MESH_Y];
  chw_flit_t      [           PORTS-1:0]              in_flit          [MESH_X][MESH_Y];
  logic           [           PORTS-1:0][    VCS-1:0] in_credit        [MESH_X][MESH_Y];
  logic           [           PORTS-1:0]              out_valid        [MESH_X][MESH_Y];
  logic           [           PORTS-1:0][   VC_W-1:0] out_vc           [MESH_X][MESH_Y];
  chw_flit_t      [           PORTS-1:0]              out_flit         [MESH_X][MESH_Y];
  logic           [           PORTS-1:0][    VCS-1:0] out_credit       [MESH_X][MESH_Y];
  logic           [ ROUTER_COUNTERS-1:0][COUNT_W-1:0] router_count     [MESH_X][MESH_Y];

  // Testbench side of the local and host ports
  logic                                               local_valid      [MESH_X][MESH_Y];
  logic           [            VC_W-1:0]              local_vc         [MESH_X][MESH_Y];
  chw_flit_t                                          local_flit       [MESH_X][MESH_Y];
  logic           [             VCS-1:0]              local_credit     [MESH_X][MESH_Y];
  logic           [             VCS-1:0]              host_credit;

  logic                                               table_write_en;
  logic           [MCAST_ROW_ADDR_W-1:0]              table_write_row;
  chw_mcast_row_t [           NODES-1:0]              table_write_data;

  for (genvar x = 0; x < MESH_X; x++) begin : g_x
    for (genvar y = 0; y < MESH_Y; y++) begin : g_y
      localparam bit ORIGIN = (x == 0) && (y == 0);
      logic           [TILE_ERROR_W-1:0] router_drops;
      logic           table_read_ready;
      logic           table_read_valid;
      chw_mcast_row_t table_read_data;

      // Links between neighbours
      assign in_valid[x][y][PORT_L] = local_valid[x][y];
      assign in_vc[x][y][PORT_L] = local_vc[x][y];
      assign in_flit[x][y][PORT_L] = local_flit[x][y];
      assign out_credit[x][y][PORT_L] = local_credit[x][y];

      if (x + 1 < MESH_X) begin : g_east
        assign in_valid[x][y][PORT_E] = out_valid[x+1][y][PORT_W];
        assign in_vc[x][y][PORT_E] = out_vc[x+1][y][PORT_W];
        assign in_flit[x][y][PORT_E] = out_flit[x+1][y][PORT_W];
        assign out_credit[x][y][PORT_E] = in_credit[x+1][y][PORT_W];
      end else begin : g_east_edge
        assign in_valid[x][y][PORT_E] = 1'b0;
        assign in_vc[x][y][PORT_E] = '0;
        assign in_flit[x][y][PORT_E] = '0;
        assign out_credit[x][y][PORT_E] = '0;
      end

      if (x > 0) begin : g_west
        assign in_valid[x][y][PORT_W] = out_valid[x-1][y][PORT_E];
        assign in_vc[x][y][PORT_W] = out_vc[x-1][y][PORT_E];
        assign in_flit[x][y][PORT_W] = out_flit[x-1][y][PORT_E];
        assign out_credit[x][y][PORT_W] = in_credit[x-1][y][PORT_E];
      end else begin : g_west_edge
        assign in_valid[x][y][PORT_W] = 1'b0;
        assign in_vc[x][y][PORT_W] = '0;
        assign in_flit[x][y][PORT_W] = '0;
        assign out_credit[x][y][PORT_W] = ORIGIN ? host_credit : '0;
      end

      if (y + 1 < MESH_Y) begin : g_north
        assign in_valid[x][y][PORT_N] = out_valid[x][y+1][PORT_S];
        assign in_vc[x][y][PORT_N] = out_vc[x][y+1][PORT_S];
        assign in_flit[x][y][PORT_N] = out_flit[x][y+1][PORT_S];
        assign out_credit[x][y][PORT_N] = in_credit[x][y+1][PORT_S];
      end else begin : g_north_edge
        assign in_valid[x][y][PORT_N] = 1'b0;
        assign in_vc[x][y][PORT_N] = '0;
        assign in_flit[x][y][PORT_N] = '0;
        assign out_credit[x][y][PORT_N] = '0;
      end

      if (y > 0) begin : g_south
        assign in_valid[x][y][PORT_S] = out_valid[x][y-1][PORT_N];
        assign in_vc[x][y][PORT_S] = out_vc[x][y-1][PORT_N];
        assign in_flit[x][y][PORT_S] = out_flit[x][y-1][PORT_N];
        assign out_credit[x][y][PORT_S] = in_credit[x][y-1][PORT_N];
      end else begin : g_south_edge
        assign in_valid[x][y][PORT_S] = 1'b0;
        assign in_vc[x][y][PORT_S] = '0;
        assign in_flit[x][y][PORT_S] = '0;
        assign out_credit[x][y][PORT_S] = '0;
      end

      chw_router #(
          .MESH_X            (MESH_X),
          .MESH_Y            (MESH_Y),
          .WEST_SPIKE_CREDITS(ORIGIN ? NI_SPIKE_FIFO_DEPTH : SPIKE_FIFO_DEPTH),
          .WEST_MGMT_CREDITS (ORIGIN ? NI_MGMT_FIFO_DEPTH : MGMT_FIFO_DEPTH)
      ) router (
          .clk               (clk),
          .rst_n             (rst_n),
          .my_x              (COORD_W'(x)),
          .my_y              (COORD_W'(y)),
          .in_valid          (in_valid[x][y]),
          .in_vc             (in_vc[x][y]),
          .in_flit           (in_flit[x][y]),
          .in_credit         (in_credit[x][y]),
          .out_valid         (out_valid[x][y]),
          .out_vc            (out_vc[x][y]),
          .out_flit          (out_flit[x][y]),
          .out_credit        (out_credit[x][y]),
          .table_write_en    (table_write_en),
          .table_write_row   (table_write_row),
          .table_write_data  (table_write_data[y*MESH_X+x]),
          .table_read_en     (1'b0),
          .table_read_row    ('0),
          .table_read_ready  (table_read_ready),
          .table_read_valid  (table_read_valid),
          .table_read_data   (table_read_data),
          .router_count      (router_count[x][y]),
          .router_drops      (router_drops)
      );
    end
  end

  // Model state
  chw_mcast_entry_t model_table[MESH_X][MESH_Y][GROUPS];

  // Remaining (router, output) crossings of each flit in flight
  typedef struct {
    chw_flit_t  flit;
    logic [1:0] vc;
    int         source;
    int         injected;
    int         crossings;
    bit         hop_set[NODES][PORTS];
  } pending_t;

  pending_t pending[int unsigned];
  int unsigned serial;
  longint unsigned expected_count[MESH_X][MESH_Y][ROUTER_COUNTERS];

  // Sources: a queue of flits per node, sent when a credit is held
  chw_flit_t source_queue[NODES][$];
  logic [1:0] source_queue_vc[NODES][$];
  int source_credits[NODES][VCS];
  int sink_held[NODES + 1][VCS];
  int sink_percent;
  int cycle;
  longint unsigned delivered;
  longint unsigned delivered_window;
  bit active;
  int last_arrival_latency;
  int max_latency;
  int last_arrival_serial;

  int unsigned seed;
  string test_name;

  function automatic int node_of(int x, int y);
    return y * MESH_X + x;
  endfunction

  task automatic fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "%s", reason);
  endtask

  // Walks the model through the mesh and records every router output the flit must leave by
  function automatic void expect_flit(input int source, input chw_flit_t flit,
                                      input logic [1:0] vc);
    pending_t entry;
    int queue_x[$];
    int queue_y[$];
    int queue_port[$];
    entry.flit = flit;
    entry.vc = vc;
    entry.source = source;
    entry.injected = cycle;
    entry.crossings = 0;
    for (int node = 0; node < NODES; node++)
    for (int port = 0; port < PORTS; port++) entry.hop_set[node][port] = 0;
    queue_x.push_back(source % MESH_X);
    queue_y.push_back(source / MESH_X);
    queue_port.push_back(PORT_L);
    while (queue_x.size() != 0) begin
      int x = queue_x.pop_front();
      int y = queue_y.pop_front();
      int in_port = queue_port.pop_front();
      chw_port_mask_t mask;
      int kind;
      case_set_t cases;
      route_flit(MESH_X, MESH_Y, x, y, in_port, flit.route, model_table[x][y][flit.route.id], mask,
                 kind, cases);
      expected_count[x][y][RCNT_FLITS_IN]++;
      if (kind != KIND_NONE) begin
        expected_count[x][y][kind]++;
        continue;
      end
      expected_count[x][y][RCNT_FLITS_OUT] += popcount(mask);
      for (int port = 0; port < PORTS; port++) begin
        if (!mask[port]) continue;
        entry.hop_set[node_of(x, y)][port] = 1'b1;
        entry.crossings++;
        case (port)
          PORT_N: begin
            queue_x.push_back(x);
            queue_y.push_back(y + 1);
            queue_port.push_back(PORT_S);
          end
          PORT_E: begin
            queue_x.push_back(x + 1);
            queue_y.push_back(y);
            queue_port.push_back(PORT_W);
          end
          PORT_S: begin
            queue_x.push_back(x);
            queue_y.push_back(y - 1);
            queue_port.push_back(PORT_N);
          end
          PORT_W: begin
            if (x > 0) begin
              queue_x.push_back(x - 1);
              queue_y.push_back(y);
              queue_port.push_back(PORT_E);
            end
          end
          default: ;
        endcase
      end
    end
    if (entry.crossings != 0) pending[int'(flit.body[31:0])] = entry;
  endfunction

  function automatic void inject(input int source, input chw_route_t route, input logic [1:0] vc);
    chw_flit_t flit;
    serial++;
    flit = '0;
    flit.route = route;
    flit.body[31:0] = serial;
    flit.body[63:32] = $urandom();
    source_queue[source].push_back(flit);
    source_queue_vc[source].push_back(vc);
  endfunction

  // One mesh cycle of sources, sinks and checks
  int injection_percent_x10;
  bit uniform_traffic;
  bit measuring;

  task automatic tick();
    int unsigned id;
    cycle++;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog expired");

    // Every router output against the model
    for (int x = 0; x < MESH_X; x++) begin
      for (int y = 0; y < MESH_Y; y++) begin
        for (int port = 0; port < PORTS; port++) begin
          if (!out_valid[x][y][port]) continue;
          id = out_flit[x][y][port].body[31:0];
          if (!pending.exists(id))
            fail($sformatf("router (%0d,%0d) port %0d sent unknown flit %0d", x, y, port, id));
          if (!pending[id].hop_set[node_of(x, y)][port]) begin
            fail($sformatf(
                 "flit %0d left router (%0d,%0d) by port %0d outside its delivery set or twice",
                 id,
                 x,
                 y,
                 port
                 ));
          end
          if (out_flit[x][y][port] != pending[id].flit || out_vc[x][y][port] != pending[id].vc) begin
            fail($sformatf("flit %0d was changed at router (%0d,%0d)", id, x, y));
          end
          pending[id].hop_set[node_of(x, y)][port] = 1'b0;
          pending[id].crossings--;
          if (port == PORT_L || (port == PORT_W && x == 0)) begin
            int sink = (port == PORT_L) ? node_of(x, y) : NODES;
            if (port == PORT_W && y != 0) fail("a flit left the mesh on a missing west port");
            sink_held[sink][out_vc[x][y][port]]++;
            delivered++;
            if (measuring) delivered_window++;
            last_arrival_latency = cycle - pending[id].injected;
            if (measuring && last_arrival_latency > max_latency) max_latency = last_arrival_latency;
            last_arrival_serial  = id;
          end
          if ((port == PORT_E && x == MESH_X - 1) || (port == PORT_N && y == MESH_Y - 1) || (port == PORT_S && y == 0)) begin
            fail($sformatf("router (%0d,%0d) sent a flit toward a missing neighbour", x, y));
          end
          if (pending[id].crossings == 0) pending.delete(id);
        end
      end
    end

    // Credits back to the sources
    for (int x = 0; x < MESH_X; x++) begin
      for (int y = 0; y < MESH_Y; y++) begin
        for (int vc = 0; vc < VCS; vc++) begin
          if (in_credit[x][y][PORT_L][vc]) source_credits[node_of(x, y)][vc]++;
        end
      end
    end

    // Sinks free their slots, possibly late
    for (int sink = 0; sink <= NODES; sink++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        bit credit = (sink_held[sink][vc] > 0) && ($urandom_range(0, 99) < sink_percent);
        if (credit) sink_held[sink][vc]--;
        if (sink == NODES) host_credit[vc] <= credit;
        else local_credit[sink%MESH_X][sink/MESH_X][vc] <= credit;
      end
    end

    // Uniform random unicast, Bernoulli per node per cycle
    if (uniform_traffic) begin
      for (int node = 0; node < NODES; node++) begin
        if ($urandom_range(0, 999) < injection_percent_x10) begin
          int target;
          do target = $urandom_range(0, NODES - 1); while (target == node);
          inject(node, unicast_route(COORD_W'(target % MESH_X), COORD_W'(target / MESH_X), 1'b0),
                 VC_SPIKE);
        end
      end
    end

    // Sources send the head of their queue
    for (int node = 0; node < NODES; node++) begin
      int x = node % MESH_X;
      int y = node / MESH_X;
      local_valid[x][y] <= 1'b0;
      if (source_queue[node].size() != 0 && source_credits[node][source_queue_vc[node][0]] > 0) begin
        chw_flit_t flit = source_queue[node].pop_front();
        logic [1:0] vc = source_queue_vc[node].pop_front();
        source_credits[node][vc]--;
        local_valid[x][y] <= 1'b1;
        local_vc[x][y] <= vc;
        local_flit[x][y] <= flit;
        expect_flit(node, flit, vc);
      end
    end
  endtask

  // Monitors and drivers run at the falling edge, away from the router's sampling edge
  always @(negedge clk) begin
    if (active) tick();
  end

  function automatic bit queues_empty();
    for (int node = 0; node < NODES; node++) if (source_queue[node].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain(input string phase);
    int waited = 0;
    uniform_traffic = 1'b0;
    while (!queues_empty() || pending.num() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 20000) begin
        foreach (pending[id]) begin
          for (int node = 0; node < NODES; node++) begin
            for (int port = 0; port < PORTS; port++) begin
              if (pending[id].hop_set[node][port]) begin
                $display("flit %0d still due at router (%0d,%0d) port %0d", id, node % MESH_X,
                         node / MESH_X, port);
              end
            end
          end
        end
        for (int x = 0; x < MESH_X; x++) begin
          for (int y = 0; y < MESH_Y; y++) begin
            $display("router (%0d,%0d) in %0d out %0d illegal %0d unprogrammed %0d off-mesh %0d",
                     x, y, router_count[x][y][RCNT_FLITS_IN], router_count[x][y][RCNT_FLITS_OUT],
                     router_count[x][y][RCNT_ILLEGAL_MASK], router_count[x][y][RCNT_UNPROGRAMMED],
                     router_count[x][y][RCNT_OFF_MESH]);
          end
        end
        fail($sformatf("%s: %0d flits never delivered", phase, pending.num()));
      end
    end
    repeat (10) @(posedge clk);
    for (int node = 0; node < NODES; node++) begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (source_credits[node][vc] != ((vc == VC_SPIKE) ? SPIKE_FIFO_DEPTH : MGMT_FIFO_DEPTH)) begin
          fail($sformatf("%s: source %0d VC %0d did not get all its credits back", phase, node, vc
               ));
        end
      end
    end
  endtask

  task automatic check_counters(input string phase);
    for (int x = 0; x < MESH_X; x++) begin
      for (int y = 0; y < MESH_Y; y++) begin
        for (int counter = 0; counter < ROUTER_COUNTERS; counter++) begin
          if (longint'(router_count[x][y][counter]) != expected_count[x][y][counter]) begin
            fail($sformatf(
                 "%s: router (%0d,%0d) counter %0d is %0d, expected %0d",
                 phase,
                 x,
                 y,
                 counter,
                 router_count[x][y][counter],
                 expected_count[x][y][counter]
                 ));
          end
        end
      end
    end
  endtask

  // Table programming, one row of every router per cycle
  task automatic write_tables(input int row);
    chw_mcast_row_t [NODES-1:0] data;
    for (int x = 0; x < MESH_X; x++) begin
      for (int y = 0; y < MESH_Y; y++) begin
        for (int entry = 0; entry < MCAST_ROW_ENTRIES; entry++) begin
          data[node_of(x, y)][entry] = model_table[x][y][row*MCAST_ROW_ENTRIES+entry];
        end
      end
    end
    table_write_row  <= MCAST_ROW_ADDR_W'(row);
    table_write_data <= data;
    @(posedge clk);
  endtask

  // A tree from the source to every chosen sink, built as the union of X-then-Y paths
  int tree_sinks[int][$];

  task automatic build_tree(input int group, input int source, input bit include_self,
                            input bit include_host, input int extra_sinks);
    int x;
    int y;
    int targets[$];
    tree_sinks[group] = {};
    if (include_self) targets.push_back(source);
    repeat (extra_sinks) targets.push_back($urandom_range(0, NODES - 1));
    if (include_host) targets.push_back(NODES);
    foreach (targets[index]) begin
      int target_x = (targets[index] == NODES) ? 0 : targets[index] % MESH_X;
      int target_y = (targets[index] == NODES) ? 0 : targets[index] / MESH_X;
      tree_sinks[group].push_back(targets[index]);
      x = source % MESH_X;
      y = source / MESH_X;
      forever begin
        model_table[x][y][group].valid = 1'b1;
        if (target_x > x) begin
          model_table[x][y][group].mask[PORT_E] = 1'b1;
          x++;
        end else if (target_x < x) begin
          model_table[x][y][group].mask[PORT_W] = 1'b1;
          x--;
        end else if (target_y > y) begin
          model_table[x][y][group].mask[PORT_N] = 1'b1;
          y++;
        end else if (target_y < y) begin
          model_table[x][y][group].mask[PORT_S] = 1'b1;
          y--;
        end else begin
          model_table[x][y][group].mask[(targets[index]==NODES)?PORT_W : PORT_L] = 1'b1;
          break;
        end
      end
    end
  endtask

  // Zero-load latency of one flit from a source to its farthest sink, per router crossed
  task automatic probe(input int source, input chw_route_t route, input int routers,
                       input int expected_per_hop, input string name);
    real   per_hop;
    string miss;
    last_arrival_serial = 0;
    inject(source, route, VC_SPIKE);
    drain(name);
    // Sources drive and sinks sample at the same falling edge, so the difference is whole cycles
    per_hop = real'(last_arrival_latency) / real'(routers);
    miss = (per_hop == real'(expected_per_hop)) ? "" : " MISS";
    $display("FIGURE router_%s_hop_latency %0.2f cycles target == %0d%s", name, per_hop,
             expected_per_hop, miss);
  endtask

  // Waveform dump on request
  initial begin
    string dump_file;
    if ($value$plusargs("dump=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars(0, tb_router_mesh);
    end
  end

  int rates_x10[8] = '{50, 100, 200, 300, 400, 500, 700, 1000};

  initial begin
    real   best;
    string miss;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "router_mesh";
    void'($urandom(seed));
    serial = 0;
    cycle = 0;
    delivered = 0;
    active = 1'b0;
    uniform_traffic = 1'b0;
    measuring = 1'b0;
    sink_percent = 100;
    table_write_en = 1'b0;
    for (int x = 0; x < MESH_X; x++) begin
      for (int y = 0; y < MESH_Y; y++) begin
        local_valid[x][y]  = 1'b0;
        local_credit[x][y] = '0;
        for (int group = 0; group < GROUPS; group++) model_table[x][y][group] = '0;
        for (int counter = 0; counter < ROUTER_COUNTERS; counter++)
        expected_count[x][y][counter] = 0;
      end
    end
    host_credit = '0;
    for (int node = 0; node < NODES; node++)
    for (int vc = 0; vc < VCS; vc++)
    source_credits[node][vc] = (vc == VC_SPIKE) ? SPIKE_FIFO_DEPTH : MGMT_FIFO_DEPTH;
    for (int sink = 0; sink <= NODES; sink++)
    for (int vc = 0; vc < VCS; vc++) sink_held[sink][vc] = 0;

    // Multicast trees: group g from source g mod 16, some with the source itself and the host
    for (int group = 0; group < 64; group++) begin
      build_tree(group, group % NODES, group % 3 != 1, group % 4 == 0, $urandom_range(1, 6));
    end
    // Group 100 is a chain from (0,0) east along the bottom row, then north to the far corner
    model_table[0][0][100] = '{valid: 1'b1, mask: 5'b00100};
    for (int x = 1; x < MESH_X; x++) begin
      model_table[x][0][100] = '{valid: 1'b1, mask: (x == MESH_X - 1) ? 5'b00010 : 5'b00100};
    end
    for (int y = 1; y < MESH_Y; y++) begin
      model_table[MESH_X-1][y][100] = '{
          valid: 1'b1,
          mask: (y == MESH_Y - 1) ? 5'b00001 : 5'b00010
      };
    end

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    table_write_en <= 1'b1;
    for (int row = 0; row < MCAST_ROWS; row++) write_tables(row);
    table_write_en <= 1'b0;
    active = 1'b1;

    // Zero-load latency: corner to corner, unicast and along a multicast chain
    probe(0, unicast_route(MESH_X - 1, MESH_Y - 1, 1'b0), MESH_X + MESH_Y - 1, 2, "unicast");
    probe(0, '{mcast: 1'b1, id: 10'd100}, MESH_X + MESH_Y - 1, 3, "multicast");

    // Multicast trees with the source's local port and the host port, with backpressure
    sink_percent = 40;
    repeat (4000) begin
      @(posedge clk);
      if ($urandom_range(0, 99) < 30) begin
        automatic int group = $urandom_range(0, 63);
        inject(group % NODES, '{mcast: 1'b1, id: GROUP_W'(group)}, VC_SPIKE);
      end
      if ($urandom_range(0, 99) < 5) begin
        // Unprogrammed group, dropped at the source router
        automatic int node = $urandom_range(0, NODES - 1);
        inject(node, '{mcast: 1'b1, id: 10'd900}, VC_SPIKE);
      end
      if ($urandom_range(0, 99) < 10) begin
        automatic int node = $urandom_range(0, NODES - 1);
        inject(node, unicast_route(0, 0, 1'b1), 2'($urandom_range(VC_REQ, VC_RSP)));
      end
    end
    drain("multicast");
    check_counters("multicast");

    // Random unicast on every VC with heavy backpressure
    sink_percent = 10;
    repeat (3000) begin
      @(posedge clk);
      for (int node = 0; node < NODES; node++) begin
        if ($urandom_range(0, 99) < 20) begin
          automatic int target = $urandom_range(0, NODES - 1);
          inject(node, unicast_route(COORD_W'(target % MESH_X), COORD_W'(target / MESH_X), 1'b0),
                 2'($urandom_range(0, VCS - 1)));
        end
      end
    end
    sink_percent = 100;
    drain("backpressure");
    check_counters("backpressure");

    // Throughput: uniform random unicast at rising injection rates, sinks always ready
    best = 0.0;
    foreach (rates_x10[index]) begin
      real accepted;
      injection_percent_x10 = rates_x10[index];
      uniform_traffic = 1'b1;
      repeat (1000) @(posedge clk);
      measuring = 1'b1;
      delivered_window = 0;
      max_latency = 0;
      repeat (4000) @(posedge clk);
      measuring = 1'b0;
      accepted  = real'(delivered_window) / 4000.0 / real'(NODES);
      $display("offered %0.3f flits/node/cycle: accepted %0.3f, longest network latency %0d cycles",
               real'(rates_x10[index]) / 1000.0, accepted, max_latency);
      if (accepted > best) best = accepted;
      // Sources hold an unbounded queue, so nothing is refused. Drain before the next rate.
      drain("throughput");
    end
    check_counters("throughput");
    miss = (best >= THROUGHPUT_TARGET) ? "" : " MISS";
    $display("FIGURE router_throughput_4x4 %0.3f flits/node/cycle target >= 0.4%s", best, miss);
    $display("router mesh: %0d flits, %0d deliveries, %0d cycles", serial, delivered, cycle);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
