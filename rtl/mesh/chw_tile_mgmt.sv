// Tile management agent on the mesh side of a core's network interface.
// Requests at WIN_ROUTER and above are served here in the mesh clock, all others are passed to
// the core through its crossing and tracked until their response returns. When the core is reset,
// disabled or draining, we answer in its place with MGMT_ERR_CORE, so every request gets exactly
// one response, and once it has left its reset a request waits while the crossing reopens. Agent
// and core responses are merged toward the router with alternating priority.

module chw_tile_mgmt
  import chw_pkg::*;
#(
    parameter int unsigned ROUTER_COUNTERS = RCNT_COUNTERS
) (
    input logic clk_mesh,
    input logic rst_mesh_n,

    input logic [COORD_W-1:0] tile_x,
    input logic [COORD_W-1:0] tile_y,

    // Requests taken from the router
    input  logic          ni_mgmt_req_valid,
    input  chw_mgmt_req_t ni_mgmt_req,
    output logic          mgmt_ni_req_ready,

    // Requests toward the core crossing
    output logic          mgmt_ni_core_req_valid,
    output chw_mgmt_req_t mgmt_ni_core_req,
    input  logic          ni_mgmt_core_req_ready,

    // Responses from the core crossing
    input  logic          ni_mgmt_core_rsp_valid,
    input  chw_mgmt_rsp_t ni_mgmt_core_rsp,
    output logic          mgmt_ni_core_rsp_ready,

    // Merged responses toward the router
    output logic          mgmt_ni_rsp_valid,
    output chw_mgmt_rsp_t mgmt_ni_rsp,
    input  logic          ni_mgmt_rsp_ready,

    // Core state and drop events
    input  logic              ni_mgmt_core_in_reset,
    input  logic              ni_mgmt_core_live,
    input  logic              ni_mgmt_spike_drop,
    input  logic              node_mgmt_core_enable,
    input  logic [STEP_W-1:0] node_mgmt_step,
    input  logic              node_mgmt_running,
    output logic              mgmt_node_core_enable,

    // Multicast table of the router
    output logic                                  table_write_en,
    output logic           [MCAST_ROW_ADDR_W-1:0] table_write_row,
    output chw_mcast_row_t                        table_write_data,
    output logic                                  table_read_en,
    output logic           [MCAST_ROW_ADDR_W-1:0] table_read_row,
    input  logic                                  table_read_ready,
    input  logic                                  table_read_valid,
    input  chw_mcast_row_t                        table_read_data,

    // Router counters
    input logic [ROUTER_COUNTERS-1:0][COUNT_W-1:0] router_mgmt_count
);

  localparam int unsigned TRACK_DEPTH = MGMT_TAGS;
  localparam int unsigned TRACK_INDEX_W = $clog2(TRACK_DEPTH);
  localparam int unsigned TRACK_LEVEL_W = $clog2(TRACK_DEPTH + 1);
  localparam int unsigned ROW_W = $bits(chw_mcast_row_t);
  localparam int unsigned ROW_BYTES = ROW_W / 8;
  localparam logic [MGMT_ADDR_W-1:0] MCAST_END = WIN_MCAST + MGMT_ADDR_W'(WIN_MCAST_WORDS);
  localparam logic [MGMT_ADDR_W-1:0] COUNT_END = WIN_ROUTER_COUNT + MGMT_ADDR_W'(ROUTER_COUNTERS);
  localparam logic [MGMT_ADDR_W-1:0] CTRL_END = WIN_TILE_CTRL + MGMT_ADDR_W'(TCTL_STATUS + 1);

  typedef enum logic [1:0] {
    AGENT_IDLE,
    AGENT_SERVE,
    AGENT_TABLE
  } agent_state_e;

  typedef struct packed {
    logic             generation;
    logic [TAG_W-1:0] tag;
  } track_entry_t;

  // Request classification
  logic                              req_for_agent;
  logic                              core_available;
  logic                              core_reopening;
  logic                              req_to_core;
  logic                              req_refused;
  logic                              req_take_agent;

  // Agent state
  agent_state_e                      agent_state_q;
  chw_mgmt_req_t                     agent_req_q;
  logic                              agent_rsp_valid_q;
  chw_mgmt_rsp_t                     agent_rsp_q;
  logic                              agent_rsp_load;
  chw_mgmt_rsp_t                     agent_rsp_next;

  // Outstanding requests at the core
  track_entry_t                      track_q            [TRACK_DEPTH];
  logic          [TRACK_INDEX_W-1:0] track_write_q;
  logic          [TRACK_INDEX_W-1:0] track_read_q;
  logic          [TRACK_LEVEL_W-1:0] track_level_q;
  logic                              track_push;
  logic                              track_pop;
  logic                              track_full;
  logic                              track_empty;
  logic                              drain_q;
  logic                              drain_issue;

  // Tile control registers
  logic                              core_enable_q;
  logic          [      COUNT_W-1:0] drop_spikes_q;
  logic                              drop_spike_q;
  logic          [      COUNT_W-1:0] drop_spikes_next;
  logic          [      COUNT_W-1:0] drop_spikes_now;
  logic          [      COUNT_W-1:0] drop_requests_q;
  logic                              drop_request_event;
  logic                              drop_request_q;
  logic          [      COUNT_W-1:0] drop_requests_next;
  logic          [      COUNT_W-1:0] drop_requests_now;

  // Response merge
  logic                              core_rsp_turn_q;
  logic                              pick_core_rsp;
  chw_mgmt_rsp_t                     core_rsp_stamped;

  // Classification
  assign req_for_agent = (ni_mgmt_req.addr >= WIN_ROUTER);
  assign core_available = !ni_mgmt_core_in_reset && core_enable_q;
  assign track_full = (track_level_q == TRACK_LEVEL_W'(TRACK_DEPTH));
  assign track_empty = (track_level_q == '0);

  assign req_to_core = ni_mgmt_req_valid && !req_for_agent && core_available && !drain_q &&
      !track_full && ni_mgmt_core_req_ready;
  // The crossing reopens some core cycles after the core has left its reset. A request that comes
  // then waits at the head rather than being refused, so an access right after a reset is served.
  assign core_reopening = ni_mgmt_core_in_reset && ni_mgmt_core_live && core_enable_q;
  assign req_refused = ni_mgmt_req_valid && !req_for_agent && !core_available && !core_reopening;

  // The agent takes one request at a time, and only with its response slot free.
  assign req_take_agent = ni_mgmt_req_valid && (agent_state_q == AGENT_IDLE) &&
      !agent_rsp_valid_q && !drain_issue && (req_for_agent || req_refused);

  assign mgmt_ni_req_ready = req_to_core || req_take_agent;

  assign mgmt_ni_core_req_valid = ni_mgmt_req_valid && !req_for_agent && core_available &&
      !drain_q && !track_full;
  assign mgmt_ni_core_req = ni_mgmt_req;

  // Tracking of requests held by the core
  assign track_push = req_to_core;
  assign drain_issue = drain_q && !track_empty && !agent_rsp_valid_q &&
      (agent_state_q == AGENT_IDLE);
  assign mgmt_ni_core_rsp_ready = !ni_mgmt_core_in_reset && !drain_q && pick_core_rsp &&
      ni_mgmt_rsp_ready;
  assign track_pop = (ni_mgmt_core_rsp_valid && mgmt_ni_core_rsp_ready) || drain_issue;

  always_ff @(posedge clk_mesh) begin
    if (track_push) begin
      track_q[track_write_q] <= '{generation: ni_mgmt_req.generation, tag: ni_mgmt_req.tag};
    end
  end

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      track_write_q <= '0;
      track_read_q  <= '0;
      track_level_q <= '0;
    end else begin
      if (track_push) begin
        track_write_q <= track_write_q + 1'b1;
      end
      if (track_pop) begin
        track_read_q <= track_read_q + 1'b1;
      end
      if (track_push != track_pop) begin
        track_level_q <= track_push ? track_level_q + 1'b1 : track_level_q - 1'b1;
      end
    end
  end

  // Drain after a core reset
  // Every request still tracked when the core side goes into reset was lost with the crossing,
  // so we answer them all before the core takes a new request, even if the reset is short.
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      drain_q <= 1'b0;
    end else if (ni_mgmt_core_in_reset && !track_empty) begin
      drain_q <= 1'b1;
    end else if (track_empty || ((track_level_q == TRACK_LEVEL_W'(1)) && drain_issue)) begin
      drain_q <= 1'b0;
    end
  end

  // Agent sequencing
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      agent_state_q <= AGENT_IDLE;
    end else begin
      case (agent_state_q)
        AGENT_IDLE: begin
          if (req_take_agent) begin
            agent_state_q <= AGENT_SERVE;
          end
        end
        AGENT_SERVE: begin
          if (!table_read_en) begin
            agent_state_q <= AGENT_IDLE;
          end else if (table_read_ready) begin
            agent_state_q <= AGENT_TABLE;
          end
        end
        AGENT_TABLE: begin
          if (table_read_valid) begin
            agent_state_q <= AGENT_IDLE;
          end
        end
        default: begin
          agent_state_q <= AGENT_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (req_take_agent) begin
      agent_req_q <= ni_mgmt_req;
    end
  end

  // Router window decode and the table read-modify-write
  logic agent_in_mcast;
  logic agent_in_count;
  logic agent_in_ctrl;
  logic agent_op_known;
  logic agent_refused_q;
  logic agent_full_row;
  logic [MGMT_ADDR_W-1:0] agent_offset;
  logic [ROW_W-1:0] merged_row;
  logic [MGMT_DATA_W-1:0] ctrl_read_data;
  logic [COUNT_W-1:0] count_read_data;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      agent_refused_q <= 1'b0;
    end else if (req_take_agent) begin
      agent_refused_q <= !req_for_agent;
    end
  end

  assign agent_in_mcast = (agent_req_q.addr >= WIN_MCAST) && (agent_req_q.addr < MCAST_END);
  assign agent_in_count = (agent_req_q.addr >= WIN_ROUTER_COUNT) && (agent_req_q.addr < COUNT_END);
  assign agent_in_ctrl  = (agent_req_q.addr >= WIN_TILE_CTRL) && (agent_req_q.addr < CTRL_END);
  assign agent_full_row = &agent_req_q.strobe[ROW_BYTES-1:0];
  assign agent_op_known = (agent_req_q.op == MGMT_READ) || (agent_req_q.op == MGMT_WRITE);

  always_comb begin
    agent_offset = '0;
    if (agent_in_ctrl) begin
      agent_offset = agent_req_q.addr - WIN_TILE_CTRL;
    end
  end

  assign table_read_en = (agent_state_q == AGENT_SERVE) && !agent_refused_q && agent_in_mcast &&
      ((agent_req_q.op == MGMT_READ) || ((agent_req_q.op == MGMT_WRITE) && !agent_full_row));
  assign table_read_row = agent_req_q.addr[MCAST_ROW_ADDR_W-1:0];

  assign merged_row =
      merge_bytes(MGMT_DATA_W'(table_read_data), agent_req_q.data, agent_req_q.strobe) [ROW_W-1:0];

  always_comb begin
    table_write_en   = 1'b0;
    table_write_data = chw_mcast_row_t'(agent_req_q.data[ROW_W-1:0]);
    if ((agent_state_q == AGENT_SERVE) && !agent_refused_q && agent_in_mcast &&
        (agent_req_q.op == MGMT_WRITE) && agent_full_row) begin
      table_write_en = 1'b1;
    end else if ((agent_state_q == AGENT_TABLE) && table_read_valid &&
                 (agent_req_q.op == MGMT_WRITE)) begin
      table_write_en   = 1'b1;
      table_write_data = chw_mcast_row_t'(merged_row);
    end
  end
  assign table_write_row = agent_req_q.addr[MCAST_ROW_ADDR_W-1:0];

  always_comb begin
    ctrl_read_data = '0;
    case (agent_offset)
      MGMT_ADDR_W'(TCTL_CORE_ENABLE):
      ctrl_read_data = MGMT_DATA_W'({node_mgmt_core_enable, core_enable_q});
      MGMT_ADDR_W'(TCTL_DROP_SPIKES): ctrl_read_data = MGMT_DATA_W'(drop_spikes_now);
      MGMT_ADDR_W'(TCTL_DROP_REQUESTS): ctrl_read_data = MGMT_DATA_W'(drop_requests_now);
      MGMT_ADDR_W'(TCTL_STATUS): begin
        ctrl_read_data = MGMT_DATA_W'({node_mgmt_running, !ni_mgmt_core_live, node_mgmt_step});
      end
      default: ctrl_read_data = '0;
    endcase
  end

  // Router counter read
  // Each counter is matched on its full address, so the read never indexes past the array.
  always_comb begin
    count_read_data = '0;
    for (int i = 0; i < ROUTER_COUNTERS; i++) begin
      if (agent_req_q.addr == WIN_ROUTER_COUNT + MGMT_ADDR_W'(i)) begin
        count_read_data = router_mgmt_count[i];
      end
    end
  end

  // Agent response
  always_comb begin
    agent_rsp_load = 1'b0;
    agent_rsp_next = '{
        generation: agent_req_q.generation,
        tag: agent_req_q.tag,
        status: MGMT_OK,
        src_y: tile_y,
        src_x: tile_x,
        data: '0
    };
    if (drain_issue) begin
      agent_rsp_load = 1'b1;
      agent_rsp_next.generation = track_q[track_read_q].generation;
      agent_rsp_next.tag = track_q[track_read_q].tag;
      agent_rsp_next.status = MGMT_ERR_CORE;
    end else if (agent_state_q == AGENT_SERVE && !table_read_en) begin
      agent_rsp_load = 1'b1;
      if (agent_refused_q) begin
        agent_rsp_next.status = MGMT_ERR_CORE;
      end else if (!agent_op_known) begin
        agent_rsp_next.status = MGMT_ERR_ADDR;
      end else if (agent_in_mcast) begin
        agent_rsp_next.status = MGMT_OK;
      end else if (agent_in_count) begin
        // Counters are read-only, and a write to one is answered and ignored.
        if (agent_req_q.op == MGMT_READ) begin
          agent_rsp_next.data = MGMT_DATA_W'(count_read_data);
        end
      end else if (agent_in_ctrl) begin
        if (agent_req_q.op == MGMT_READ) begin
          agent_rsp_next.data = ctrl_read_data;
        end
      end else begin
        agent_rsp_next.status = MGMT_ERR_ADDR;
      end
    end else if ((agent_state_q == AGENT_TABLE) && table_read_valid) begin
      agent_rsp_load = 1'b1;
      if (agent_req_q.op == MGMT_READ) begin
        agent_rsp_next.data = MGMT_DATA_W'(table_read_data);
      end
    end
  end

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      agent_rsp_valid_q <= 1'b0;
    end else if (agent_rsp_load) begin
      agent_rsp_valid_q <= 1'b1;
    end else if (mgmt_ni_rsp_valid && !pick_core_rsp && ni_mgmt_rsp_ready) begin
      agent_rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (agent_rsp_load) begin
      agent_rsp_q <= agent_rsp_next;
    end
  end

  // Core enable, applied by the barrier node at the next release or stop
  // A core reset clears the enable as it begins, not for as long as it lasts. The crossing takes
  // some cycles to reopen after the core has left its reset, and an enable written in that time,
  // as after an array reset, must not be lost.
  logic core_in_reset_q;
  logic core_reset_begins;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      core_in_reset_q <= 1'b1;
    end else begin
      core_in_reset_q <= ni_mgmt_core_in_reset;
    end
  end

  assign core_reset_begins = ni_mgmt_core_in_reset && !core_in_reset_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      core_enable_q <= 1'b0;
    end else if (core_reset_begins) begin
      core_enable_q <= 1'b0;
    end else if ((agent_state_q == AGENT_SERVE) && !agent_refused_q && agent_in_ctrl &&
                 (agent_offset == MGMT_ADDR_W'(TCTL_CORE_ENABLE)) &&
                 (agent_req_q.op == MGMT_WRITE) && agent_req_q.strobe[0]) begin
      core_enable_q <= agent_req_q.data[0];
    end
  end
  assign mgmt_node_core_enable = core_enable_q;

  // Drop counters
  // A dropped spike or request is counted one cycle later, from a flop, because the drop decision
  // settles late in the cycle and the request's comes from the tracking queue's level. A read in
  // the cycle between adds the pending drop, so it returns the same count as an immediate counter
  // would.
  assign drop_request_event = drain_issue || (agent_state_q == AGENT_SERVE && agent_refused_q);
  assign drop_spikes_next = drop_spikes_q + 1'b1;
  assign drop_spikes_now = drop_spike_q ? drop_spikes_next : drop_spikes_q;
  assign drop_requests_next = drop_requests_q + 1'b1;
  assign drop_requests_now = drop_request_q ? drop_requests_next : drop_requests_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      drop_spike_q   <= 1'b0;
      drop_request_q <= 1'b0;
    end else begin
      drop_spike_q   <= ni_mgmt_spike_drop;
      drop_request_q <= drop_request_event;
    end
  end

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      drop_spikes_q   <= '0;
      drop_requests_q <= '0;
    end else begin
      if (drop_spike_q) begin
        drop_spikes_q <= drop_spikes_next;
      end
      if (drop_request_q) begin
        drop_requests_q <= drop_requests_next;
      end
    end
  end

  // Response merge
  assign core_rsp_stamped = '{
          generation: ni_mgmt_core_rsp.generation,
          tag: ni_mgmt_core_rsp.tag,
          status: ni_mgmt_core_rsp.status,
          src_y: tile_y,
          src_x: tile_x,
          data: ni_mgmt_core_rsp.data
      };

  // The core leaves the source fields zero
  logic unused_core_source;
  assign unused_core_source = ^{ni_mgmt_core_rsp.src_y, ni_mgmt_core_rsp.src_x};

  logic core_rsp_offered;
  assign core_rsp_offered = ni_mgmt_core_rsp_valid && !ni_mgmt_core_in_reset && !drain_q;
  assign pick_core_rsp = core_rsp_offered && (core_rsp_turn_q || !agent_rsp_valid_q);
  assign mgmt_ni_rsp_valid = core_rsp_offered || agent_rsp_valid_q;
  assign mgmt_ni_rsp = pick_core_rsp ? core_rsp_stamped : agent_rsp_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      core_rsp_turn_q <= 1'b0;
    end else if (mgmt_ni_rsp_valid && ni_mgmt_rsp_ready) begin
      core_rsp_turn_q <= !pick_core_rsp;
    end
  end

endmodule
