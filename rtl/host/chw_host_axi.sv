// AXI4 slave of the host interface. Each channel splits its burst into beats, one a cycle, and
// every beat is either answered at once (global registers, unmapped addresses, bad bursts) or
// becomes one management request with a tag from a pool of eight shared by both channels.
// Beats wait in a per-channel queue in address order, so read data and write responses leave
// in request order whatever order the tiles answer in.

module chw_host_axi
  import chw_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2
) (
    input logic clk_host,
    input logic rst_host_n,

    // Host-clock copy of the mesh reset, which alone resets the generation bit
    input logic generation_rst_n,

    // State of the other units
    input logic regs_axi_settled,
    input logic regs_axi_mesh_up,
    input logic regs_axi_mesh_held,

    // Write address
    input  logic [  AXI_ID_W-1:0] s_axi_awid,
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,

    // Write data
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    // Write response
    output logic [AXI_ID_W-1:0] s_axi_bid,
    output logic [         1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,

    // Read address
    input  logic [  AXI_ID_W-1:0] s_axi_arid,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,

    // Read data
    output logic [  AXI_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Global register read port
    output logic [REG_INDEX_W-1:0] axi_regs_read_index,
    input  logic [ AXI_DATA_W-1:0] regs_axi_read_data,
    input  logic [            1:0] regs_axi_read_resp,

    // Global register write port
    output logic                   axi_regs_write_valid,
    output logic [REG_INDEX_W-1:0] axi_regs_write_index,
    output logic [ AXI_DATA_W-1:0] axi_regs_write_data,
    output logic [ AXI_STRB_W-1:0] axi_regs_write_strobe,
    input  logic                   regs_axi_write_ready,
    input  logic [            1:0] regs_axi_write_resp,

    // Management requests toward the host network interface
    output logic          host_ni_req_valid,
    output chw_dest_t     host_ni_req_dest,
    output chw_mgmt_req_t host_ni_req,
    input  logic          ni_host_req_ready,

    // Management responses from the host network interface
    input  logic          ni_host_rsp_valid,
    input  chw_mgmt_rsp_t ni_host_rsp,
    output logic          host_ni_rsp_ready
);

  localparam logic [1:0] BURST_WRAP = 2'b10;
  localparam logic [1:0] BURST_RESERVED = 2'b11;
  localparam logic [2:0] SIZE_MAX = 3'd3;

  typedef enum logic [1:0] {
    BEAT_ERROR,
    BEAT_REGISTER,
    BEAT_TILE,
    BEAT_UNMAPPED
  } beat_kind_e;

  typedef struct packed {
    logic                  to_tile;
    logic [TAG_W-1:0]      tag;
    logic [1:0]            resp;
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_ID_W-1:0]   id;
    logic                  last;
  } read_entry_t;

  typedef struct packed {
    logic                to_tile;
    logic [TAG_W-1:0]    tag;
    logic [1:0]          resp;
    logic [AXI_ID_W-1:0] id;
    logic                last;
  } write_entry_t;

  function automatic beat_kind_e beat_kind(input logic [AXI_ADDR_W-1:0] addr,
                                           input logic [2:0] size, input logic [1:0] burst,
                                           input logic [7:0] len);
    logic [COORD_W-1:0] tile_x;
    logic [COORD_W-1:0] tile_y;
    logic bad_wrap;
    tile_x = addr[TILE_WINDOW_W+:COORD_W];
    tile_y = addr[TILE_WINDOW_W+COORD_W+:COORD_W];

    // AXI allows WRAP bursts of 2, 4, 8 and 16 beats only
    bad_wrap = (burst == BURST_WRAP) &&
        !(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15);
    if ((burst == BURST_RESERVED) || (size > SIZE_MAX) || bad_wrap) begin
      return BEAT_ERROR;
    end else if (addr < GLOBAL_SIZE) begin
      return BEAT_REGISTER;
    end else if ((addr[AXI_ADDR_W-1:TILE_REGION_LSB] == TILE_BASE[AXI_ADDR_W-1:TILE_REGION_LSB]) &&
                 (32'(tile_x) < MESH_X) && (32'(tile_y) < MESH_Y)) begin
      return BEAT_TILE;
    end
    return BEAT_UNMAPPED;
  endfunction

  // Reset state of the ports
  // Ready outputs come from flops that are low in reset, so nothing is accepted then.
  logic live_q;

  chw_reset_flag #(
      .IN_RESET(1'b0)
  ) u_live (
      .clk  (clk_host),
      .rst_n(rst_host_n),
      .flag (live_q)
  );

  // Generation bit
  // It must survive the host reset, so it is reset by the mesh reset only and toggles in the
  // first cycle after each host reset.
  logic generation_q;
  logic live_seen_q;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      live_seen_q <= 1'b0;
    end else begin
      live_seen_q <= live_q;
    end
  end

  always_ff @(posedge clk_host or negedge generation_rst_n) begin
    if (!generation_rst_n) begin
      generation_q <= 1'b0;
    end else if (live_q && !live_seen_q) begin
      generation_q <= !generation_q;
    end
  end

  // Burst state, from the channels below
  chw_axi_burst_t read_burst_q;
  chw_axi_burst_t write_burst_q;
  logic read_active_q;
  logic write_active_q;
  logic read_issue;
  logic write_issue;
  beat_kind_e read_kind;
  beat_kind_e write_kind;

  // Write data register
  // Write beats pass a two-entry buffer, so WREADY comes from flops and not from the grant of the
  // beat offered in the same cycle. The port opens when it takes a burst's address and closes
  // with the burst's last beat, counted at the port. A beat that finds the buffer empty goes on
  // in the same cycle, so a burst ends, and the next address is taken, as early as without it.
  localparam int unsigned WRITE_BEAT_W = AXI_DATA_W + AXI_STRB_W;

  logic write_port_open_q;
  logic [7:0] write_port_left_q;
  logic write_buffer_ready;
  logic write_port_take;
  logic write_beat_valid;
  logic [AXI_DATA_W-1:0] write_beat_data;
  logic [AXI_STRB_W-1:0] write_beat_strobe;

  assign s_axi_wready = write_port_open_q && write_buffer_ready;
  assign write_port_take = s_axi_wvalid && s_axi_wready;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      write_port_open_q <= 1'b0;
      write_port_left_q <= '0;
    end else if (s_axi_awvalid && s_axi_awready) begin
      write_port_open_q <= 1'b1;
      write_port_left_q <= s_axi_awlen;
    end else if (write_port_take) begin
      write_port_open_q <= (write_port_left_q != '0);
      write_port_left_q <= write_port_left_q - 1'b1;
    end
  end

  chw_skid_buffer #(
      .WIDTH (WRITE_BEAT_W),
      .BYPASS(1'b1)
  ) u_write_data (
      .clk      (clk_host),
      .rst_n    (rst_host_n),
      .flush    (1'b0),
      .in_valid (s_axi_wvalid && write_port_open_q),
      .in_data  ({s_axi_wdata, s_axi_wstrb}),
      .in_ready (write_buffer_ready),
      .out_valid(write_beat_valid),
      .out_data ({write_beat_data, write_beat_strobe}),
      .out_ready(write_issue)
  );

  assign read_kind = beat_kind(
      read_burst_q.addr, read_burst_q.size, read_burst_q.burst, read_burst_q.len
  );
  assign write_kind = beat_kind(
      write_burst_q.addr, write_burst_q.size, write_burst_q.burst, write_burst_q.len
  );

  // Tag pool
  logic [MGMT_TAGS-1:0] tag_busy_q;
  logic [MGMT_TAGS-1:0] tag_done_q;
  logic [1:0] tag_resp_q[MGMT_TAGS];
  logic [AXI_DATA_W-1:0] tag_data_q[MGMT_TAGS];
  logic [COORD_W-1:0] tag_x_q[MGMT_TAGS];
  logic [COORD_W-1:0] tag_y_q[MGMT_TAGS];
  logic tag_available;
  logic [TAG_W-1:0] tag_free;
  logic [MGMT_TAGS-1:0] tag_allocate;
  logic [MGMT_TAGS-1:0] tag_release;
  logic [MGMT_TAGS-1:0] tag_answer;

  always_comb begin
    tag_free = '0;
    for (int i = MGMT_TAGS - 1; i >= 0; i--) begin
      if (!tag_busy_q[i]) begin
        tag_free = TAG_W'(i);
      end
    end
  end

  assign tag_available = !(&tag_busy_q);

  // Request slot toward the network interface
  // Both channels compete for it, and the one that lost last time wins a tie.
  logic req_valid_q;
  logic req_slot_free;
  logic read_wants_tile;
  logic write_wants_tile;
  logic read_grant;
  logic write_grant;
  logic prefer_write_q;
  logic read_queue_room;
  logic write_queue_room;
  logic tile_open;

  assign tile_open = regs_axi_settled && regs_axi_mesh_up;
  assign req_slot_free = !req_valid_q || ni_host_req_ready;

  assign read_wants_tile = read_active_q && (read_kind == BEAT_TILE) && tile_open &&
      read_queue_room && tag_available && req_slot_free;
  assign write_wants_tile = write_active_q && write_beat_valid && (write_kind == BEAT_TILE) &&
      tile_open && write_queue_room && tag_available && req_slot_free;
  assign read_grant = read_wants_tile && (!write_wants_tile || !prefer_write_q);
  assign write_grant = write_wants_tile && (!read_wants_tile || prefer_write_q);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      prefer_write_q <= 1'b0;
    end else if (read_wants_tile && write_wants_tile) begin
      prefer_write_q <= read_grant;
    end
  end

  always_comb begin
    tag_allocate = '0;
    if (read_grant || write_grant) begin
      tag_allocate[tag_free] = 1'b1;
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      req_valid_q <= 1'b0;
    end else if (!regs_axi_mesh_up) begin
      req_valid_q <= 1'b0;
    end else if (read_grant || write_grant) begin
      req_valid_q <= 1'b1;
    end else if (ni_host_req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_host) begin
    if (read_grant) begin
      host_ni_req_dest <= '{
          spare: 1'b0,
          host: 1'b0,
          y: read_burst_q.addr[TILE_WINDOW_W+COORD_W+:COORD_W],
          x: read_burst_q.addr[TILE_WINDOW_W+:COORD_W]
      };
      host_ni_req <= '{
          generation: generation_q,
          tag: tag_free,
          op: MGMT_READ,
          addr: read_burst_q.addr[AXI_OFFSET_W+:MGMT_ADDR_W],
          strobe: '0,
          data: '0
      };
    end else if (write_grant) begin
      host_ni_req_dest <= '{
          spare: 1'b0,
          host: 1'b0,
          y: write_burst_q.addr[TILE_WINDOW_W+COORD_W+:COORD_W],
          x: write_burst_q.addr[TILE_WINDOW_W+:COORD_W]
      };
      host_ni_req <= '{
          generation: generation_q,
          tag: tag_free,
          op: MGMT_WRITE,
          addr: write_burst_q.addr[AXI_OFFSET_W+:MGMT_ADDR_W],
          strobe: write_beat_strobe,
          data: write_beat_data
      };
    end
  end

  assign host_ni_req_valid = req_valid_q;

  // Responses
  // A response is taken only for a tag waiting on it, of this generation and from the tile it
  // was sent to. Anything else is left over from before a reset and is dropped.
  chw_mgmt_rsp_t rsp;
  logic rsp_match;
  logic [1:0] rsp_resp;

  assign host_ni_rsp_ready = live_q;
  assign rsp = ni_host_rsp;
  assign rsp_match = ni_host_rsp_valid && live_q && regs_axi_mesh_up && tag_busy_q[rsp.tag] &&
      !tag_done_q[rsp.tag] && (rsp.generation == generation_q) && (rsp.src_x == tag_x_q[rsp.tag]) &&
      (rsp.src_y == tag_y_q[rsp.tag]);

  always_comb begin
    case (rsp.status)
      MGMT_OK:       rsp_resp = AXI_RESP_OKAY;
      MGMT_ERR_ADDR: rsp_resp = AXI_RESP_DECERR;
      default:       rsp_resp = AXI_RESP_SLVERR;
    endcase
  end

  always_comb begin
    tag_answer = '0;
    if (rsp_match) begin
      tag_answer[rsp.tag] = 1'b1;
    end
  end

  // Tag table
  // A mesh reset cuts off every request in the array, so each tag still waiting is answered
  // here with SLVERR.
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      tag_busy_q <= '0;
      tag_done_q <= '0;
    end else begin
      for (int i = 0; i < MGMT_TAGS; i++) begin
        if (tag_allocate[i]) begin
          tag_busy_q[i] <= 1'b1;
          tag_done_q[i] <= 1'b0;
        end else if (tag_release[i]) begin
          tag_busy_q[i] <= 1'b0;
          tag_done_q[i] <= 1'b0;
        end else if (tag_busy_q[i] && (tag_answer[i] || !regs_axi_mesh_up)) begin
          tag_done_q[i] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_host) begin
    for (int i = 0; i < MGMT_TAGS; i++) begin
      if (tag_allocate[i]) begin
        tag_x_q[i] <= read_grant ? read_burst_q.addr[TILE_WINDOW_W+:COORD_W] :
            write_burst_q.addr[TILE_WINDOW_W+:COORD_W];
        tag_y_q[i] <= read_grant ? read_burst_q.addr[TILE_WINDOW_W+COORD_W+:COORD_W] :
            write_burst_q.addr[TILE_WINDOW_W+COORD_W+:COORD_W];
      end
      if (tag_busy_q[i] && !tag_done_q[i]) begin
        if (tag_answer[i]) begin
          tag_resp_q[i] <= rsp_resp;
          tag_data_q[i] <= (rsp.status == MGMT_OK) ? rsp.data : '0;
        end else if (!regs_axi_mesh_up) begin
          tag_resp_q[i] <= AXI_RESP_SLVERR;
          tag_data_q[i] <= '0;
        end
      end
    end
  end

  // Immediate answers
  logic [1:0] read_now_resp;
  logic [AXI_DATA_W-1:0] read_now_data;
  logic [1:0] write_now_resp;
  logic read_register_ready;
  logic write_register_ready;

  assign axi_regs_read_index   = read_burst_q.addr[AXI_OFFSET_W+:REG_INDEX_W];
  assign axi_regs_write_index  = write_burst_q.addr[AXI_OFFSET_W+:REG_INDEX_W];
  assign axi_regs_write_data   = write_beat_data;
  assign axi_regs_write_strobe = write_beat_strobe;

  always_comb begin
    read_now_data = '0;
    case (read_kind)
      BEAT_REGISTER: begin
        read_now_resp = regs_axi_read_resp;
        read_now_data = (regs_axi_read_resp == AXI_RESP_OKAY) ? regs_axi_read_data : '0;
      end
      BEAT_UNMAPPED: read_now_resp = AXI_RESP_DECERR;
      default:       read_now_resp = AXI_RESP_SLVERR;
    endcase
  end

  always_comb begin
    case (write_kind)
      BEAT_REGISTER: write_now_resp = regs_axi_write_resp;
      BEAT_UNMAPPED: write_now_resp = AXI_RESP_DECERR;
      default:       write_now_resp = AXI_RESP_SLVERR;
    endcase
  end

  // Register beats wait until the host side has settled after its reset, and a register write
  // may be held by the register block.
  assign read_register_ready = regs_axi_settled;
  assign axi_regs_write_valid = write_active_q && write_beat_valid &&
      (write_kind == BEAT_REGISTER) && write_queue_room && regs_axi_settled;
  assign write_register_ready = regs_axi_settled && regs_axi_write_ready;

  // Beat age
  // A tile beat that finds the mesh down waits while it restarts. The view of the reset pin lags
  // by up to HOST_HOLD_CYCLES, so a beat is refused only once it has waited that long and the pin
  // still holds the mesh, which keeps a beat that came just after the release from being refused.
  logic read_wait_done;
  logic write_wait_done;

  // Beat issue
  // A tile beat while the mesh is held in reset is refused with SLVERR without taking a tag.
  logic read_tile_refused;
  logic write_tile_refused;
  logic read_immediate;
  logic write_immediate;

  assign read_tile_refused = regs_axi_settled && !regs_axi_mesh_up && regs_axi_mesh_held &&
      read_wait_done;
  assign write_tile_refused = regs_axi_settled && !regs_axi_mesh_up && regs_axi_mesh_held &&
      write_wait_done;

  always_comb begin
    case (read_kind)
      BEAT_TILE:     read_immediate = read_tile_refused;
      BEAT_REGISTER: read_immediate = read_register_ready;
      default:       read_immediate = 1'b1;
    endcase
  end

  always_comb begin
    case (write_kind)
      BEAT_TILE:     write_immediate = write_tile_refused;
      BEAT_REGISTER: write_immediate = write_register_ready;
      default:       write_immediate = 1'b1;
    endcase
  end

  assign read_issue = read_active_q && read_queue_room && (read_grant || read_immediate);
  assign write_issue = write_active_q && write_beat_valid && write_queue_room &&
      (write_grant || write_immediate);

  // Read channel
  read_entry_t read_entry;
  read_entry_t read_head;
  logic read_head_valid;
  logic read_head_ready;
  logic read_pop;

  assign read_entry = '{
      to_tile: read_grant,
      tag: tag_free,
      resp: read_now_resp,
      data: read_now_data,
      id: read_burst_q.id,
      last: (read_burst_q.left == '0)
  };

  chw_host_axi_channel #(
      .ENTRY_W($bits(read_entry_t))
  ) u_read (
      .clk_host      (clk_host),
      .rst_host_n    (rst_host_n),
      .live          (live_q),
      .addr_id       (s_axi_arid),
      .addr_addr     (s_axi_araddr),
      .addr_len      (s_axi_arlen),
      .addr_size     (s_axi_arsize),
      .addr_burst    (s_axi_arburst),
      .addr_valid    (s_axi_arvalid),
      .addr_ready    (s_axi_arready),
      .burst_active  (read_active_q),
      .burst         (read_burst_q),
      .beat_wait_done(read_wait_done),
      .issue         (read_issue),
      .issue_entry   (read_entry),
      .queue_room    (read_queue_room),
      .head_valid    (read_head_valid),
      .head_entry    (read_head),
      .pop           (read_pop)
  );

  assign read_head_ready = read_head_valid && (!read_head.to_tile || tag_done_q[read_head.tag]);
  assign read_pop = read_head_ready && s_axi_rready;

  assign s_axi_rvalid = read_head_ready;
  assign s_axi_rid = read_head.id;
  assign s_axi_rlast = read_head.last;
  assign s_axi_rresp = read_head.to_tile ? tag_resp_q[read_head.tag] : read_head.resp;
  assign s_axi_rdata = read_head.to_tile ? tag_data_q[read_head.tag] : read_head.data;

  // Write channel
  // Beats before the last retire as soon as they are answered, and the last one carries the
  // worst response of the burst, DECERR above SLVERR above OKAY, which is also the order of
  // their codes.
  write_entry_t write_entry;
  write_entry_t write_head;
  logic write_head_valid;
  logic write_head_ready;
  logic write_pop;
  logic [1:0] write_head_resp;
  logic [1:0] burst_resp_q;
  logic [1:0] burst_resp;

  assign write_entry = '{
      to_tile: write_grant,
      tag: tag_free,
      resp: write_now_resp,
      id: write_burst_q.id,
      last: (write_burst_q.left == '0)
  };

  chw_host_axi_channel #(
      .ENTRY_W($bits(write_entry_t))
  ) u_write (
      .clk_host      (clk_host),
      .rst_host_n    (rst_host_n),
      .live          (live_q),
      .addr_id       (s_axi_awid),
      .addr_addr     (s_axi_awaddr),
      .addr_len      (s_axi_awlen),
      .addr_size     (s_axi_awsize),
      .addr_burst    (s_axi_awburst),
      .addr_valid    (s_axi_awvalid),
      .addr_ready    (s_axi_awready),
      .burst_active  (write_active_q),
      .burst         (write_burst_q),
      .beat_wait_done(write_wait_done),
      .issue         (write_issue),
      .issue_entry   (write_entry),
      .queue_room    (write_queue_room),
      .head_valid    (write_head_valid),
      .head_entry    (write_head),
      .pop           (write_pop)
  );

  assign write_head_ready = write_head_valid &&
      (!write_head.to_tile || tag_done_q[write_head.tag]);
  assign write_head_resp = write_head.to_tile ? tag_resp_q[write_head.tag] : write_head.resp;
  assign burst_resp = (write_head_resp > burst_resp_q) ? write_head_resp : burst_resp_q;
  assign write_pop = write_head_ready && (!write_head.last || s_axi_bready);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      burst_resp_q <= AXI_RESP_OKAY;
    end else if (write_pop) begin
      burst_resp_q <= write_head.last ? AXI_RESP_OKAY : burst_resp;
    end
  end

  assign s_axi_bvalid = write_head_ready && write_head.last;
  assign s_axi_bid = write_head.id;
  assign s_axi_bresp = burst_resp;

  // Tags retire with their queue entry
  always_comb begin
    tag_release = '0;
    if (read_pop && read_head.to_tile) begin
      tag_release[read_head.tag] = 1'b1;
    end
    if (write_pop && write_head.to_tile) begin
      tag_release[write_head.tag] = 1'b1;
    end
  end

endmodule
