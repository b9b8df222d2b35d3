// Assertions on the tile management agent: one response per request, and the tracking queue.

module chw_tile_mgmt_checker
  import chw_pkg::*;
#(
    parameter int unsigned ROUTER_COUNTERS = RCNT_COUNTERS
) (
    input logic clk_mesh,
    input logic rst_mesh_n,
    input logic ni_mgmt_req_valid,
    input logic mgmt_ni_req_ready,
    input logic mgmt_ni_rsp_valid,
    input chw_mgmt_rsp_t mgmt_ni_rsp,
    input logic ni_mgmt_rsp_ready,
    input logic track_push,
    input logic track_pop,
    input logic track_full,
    input logic track_empty,
    input logic [$clog2(MGMT_TAGS + 1)-1:0] track_level_q,
    input logic agent_rsp_valid_q,
    input logic [1:0] agent_state_q,
    input logic table_read_en,
    input logic table_write_en,
    input logic core_rsp_offered,
    input logic pick_core_rsp,
    input chw_mgmt_req_t agent_req_q,
    input logic agent_in_count
);

  localparam int unsigned OPEN_W = 8;
  localparam logic [1:0] AGENT_SERVE = 2'd1;

  // Requests taken less responses given must equal the requests held somewhere in the agent
  logic [OPEN_W-1:0] open_q;
  logic [OPEN_W-1:0] held;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_q + OPEN_W'(ni_mgmt_req_valid && mgmt_ni_req_ready) -
          OPEN_W'(mgmt_ni_rsp_valid && ni_mgmt_rsp_ready);
    end
  end

  assign held = OPEN_W'(track_level_q) + OPEN_W'(agent_state_q != '0) + OPEN_W'(agent_rsp_valid_q);

  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) open_q == held)
  else $error("tile agent checker: %0d requests open but %0d held", open_q, held);

  // Tracking queue
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) !(track_push && track_full))
  else $error("tile agent checker: request tracked with the queue full");

  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) !(track_pop && track_empty))
  else $error("tile agent checker: response with no request tracked");

  // Responses wait for the router, unchanged
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      agent_rsp_valid_q && !(mgmt_ni_rsp_valid && ni_mgmt_rsp_ready) |=> agent_rsp_valid_q)
  else $error("tile agent checker: agent response lost before it was sent");

  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      mgmt_ni_rsp_valid |-> mgmt_ni_rsp.status inside {MGMT_OK, MGMT_ERR_ADDR, MGMT_ERR_CORE})
  else $error("tile agent checker: response with an unknown status");

  // A counter read names one of the router's counters
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      (agent_state_q == AGENT_SERVE) && agent_in_count |->
          (agent_req_q.addr - WIN_ROUTER_COUNT) < MGMT_ADDR_W'(ROUTER_COUNTERS))
  else $error("tile agent checker: counter read at %h, past the last counter", agent_req_q.addr);

  // One table access a cycle
  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n) !(table_read_en && table_write_en))
  else $error("tile agent checker: table read and write in one cycle");

  // Core and agent responses are taken in turn while both wait
  logic rsp_take;
  logic core_over_agent_q;
  logic agent_over_core_q;

  assign rsp_take = mgmt_ni_rsp_valid && ni_mgmt_rsp_ready;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      core_over_agent_q <= 1'b0;
      agent_over_core_q <= 1'b0;
    end else if (rsp_take) begin
      core_over_agent_q <= pick_core_rsp && agent_rsp_valid_q;
      agent_over_core_q <= !pick_core_rsp && core_rsp_offered;
    end
  end

  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      rsp_take && core_over_agent_q && agent_rsp_valid_q |-> !pick_core_rsp)
  else $error("tile agent checker: core response taken twice while the agent's waited");

  assert property (@(posedge clk_mesh) disable iff (!rst_mesh_n)
      rsp_take && agent_over_core_q && core_rsp_offered |-> pick_core_rsp)
  else $error("tile agent checker: agent response taken twice while the core's waited");

endmodule

bind chw_tile_mgmt chw_tile_mgmt_checker #(
    .ROUTER_COUNTERS(ROUTER_COUNTERS)
) u_tile_mgmt_checker (.*);
