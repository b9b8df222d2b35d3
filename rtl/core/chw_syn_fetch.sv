// Axon fetch: reads the input axon table for each walked spike and queues its list for the
// unpacker. It runs ahead of the unpacker by up to LIST_DEPTH lists, and the head list is held in a
// register of its own, so the unpacker reads it straight from flops. An invalid axon or a list of
// no groups is dropped here, which consumes the spike. Management shares the table port and wins it
// once it has waited MGMT_WAIT_MAX cycles, which stalls the walk for that cycle. The port is
// registered in front of the table, so an entry comes two cycles after its spike is taken.

module chw_syn_fetch
  import chw_pkg::*;
#(
    parameter int unsigned LIST_DEPTH = 4,
    parameter int unsigned MGMT_WAIT_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // Walked spikes
    input  logic                 inbox_fetch_valid,
    input  logic [   AXON_W-1:0] inbox_fetch_axon,
    input  logic [PAYLOAD_W-1:0] inbox_fetch_payload,
    output logic                 fetch_inbox_ready,

    // Head of the list queue
    output logic                                 fetch_unpack_valid,
    output logic            [SYN_BIT_ADDR_W-1:0] fetch_unpack_start,
    output logic            [ GROUP_COUNT_W-1:0] fetch_unpack_groups,
    output chw_group_desc_t                      fetch_unpack_desc,
    output logic            [     PAYLOAD_W-1:0] fetch_unpack_payload,
    input  logic                                 unpack_fetch_pop,
    output logic                                 fetch_syn_idle,

    // Management window WIN_AXON_IN
    input  logic                   mgmt_axon_in_valid,
    input  logic                   mgmt_axon_in_write,
    input  logic [     AXON_W-1:0] mgmt_axon_in_addr,
    input  logic [MGMT_DATA_W-1:0] mgmt_axon_in_wdata,
    output logic                   axon_in_mgmt_ready,
    output logic                   axon_in_mgmt_rvalid,
    output logic [MGMT_DATA_W-1:0] axon_in_mgmt_rdata
);

  localparam int unsigned LIST_INDEX_W = $clog2(LIST_DEPTH);
  localparam logic [LIST_DEPTH-1:0] HEAD_FIRST = LIST_DEPTH'(1);
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_DEPTH + 1);

  typedef struct packed {
    logic [SYN_BIT_ADDR_W-1:0] start;
    logic [GROUP_COUNT_W-1:0]  groups;
    chw_group_desc_t           desc;
    logic [PAYLOAD_W-1:0]      payload;
  } list_t;

  // Table port
  logic table_req;
  logic table_write;
  logic [AXON_W-1:0] table_addr;
  chw_axon_entry_t table_read_data;

  // Queue state
  list_t [LIST_DEPTH-1:0] queue_q;
  logic [LIST_DEPTH-1:0] head_q;
  logic [LIST_DEPTH-1:0] head_after;
  list_t head_list_q;
  logic [LIST_INDEX_W-1:0] tail_q;
  logic [LIST_COUNT_W-1:0] count_q;

  // Port and read stages
  logic table_req_q;
  logic table_write_q;
  logic [AXON_W-1:0] table_addr_q;
  logic [SYN_WORD_W-1:0] table_write_data_q;
  logic read_wait_q;
  logic read_valid_q;
  logic [PAYLOAD_W-1:0] read_wait_payload_q;
  logic [PAYLOAD_W-1:0] read_payload_q;
  logic mgmt_wait_q;
  logic mgmt_read_wait_q;
  logic mgmt_read_q;
  logic mgmt_wait_expired;

  logic room;
  logic fetch_wants;
  logic mgmt_take;
  logic fetch_take;
  logic push;

  // Room counts the reads in flight, so a taken spike always finds a slot
  assign room = (LIST_COUNT_W'(count_q) + LIST_COUNT_W'(read_wait_q) +
                 LIST_COUNT_W'(read_valid_q)) < LIST_COUNT_W'(LIST_DEPTH);
  assign fetch_wants = inbox_fetch_valid && room;
  // No port takes a transfer until the first cycle after reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign axon_in_mgmt_ready = live_q && (!fetch_wants || mgmt_wait_expired);
  assign mgmt_take = mgmt_axon_in_valid && axon_in_mgmt_ready;
  assign fetch_inbox_ready = room && !mgmt_take;
  assign fetch_take = inbox_fetch_valid && fetch_inbox_ready;

  assign table_req = mgmt_take || fetch_take;
  assign table_write = mgmt_take && mgmt_axon_in_write;
  assign table_addr = mgmt_take ? mgmt_axon_in_addr : inbox_fetch_axon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_req_q   <= 1'b0;
      table_write_q <= 1'b0;
    end else begin
      table_req_q   <= table_req;
      table_write_q <= table_write;
    end
  end

  always_ff @(posedge clk) begin
    if (table_req) begin
      table_addr_q <= table_addr;
    end
    if (table_write) begin
      table_write_data_q <= SYN_WORD_W'(mgmt_axon_in_wdata);
    end
  end

  chw_ram_sp #(
      .DEPTH(AXONS),
      .WIDTH(SYN_WORD_W)
  ) u_axon_table (
      .clk       (clk),
      .req_en    (table_req_q),
      .write_en  (table_write_q),
      .addr      (table_addr_q),
      .write_data(table_write_data_q),
      .read_data (table_read_data)
  );

  // Read stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_wait_q <= 1'b0;
      read_valid_q <= 1'b0;
      mgmt_wait_q <= 1'b0;
      mgmt_read_wait_q <= 1'b0;
      mgmt_read_q <= 1'b0;
      axon_in_mgmt_rvalid <= 1'b0;
    end else begin
      read_wait_q <= fetch_take;
      read_valid_q <= read_wait_q;
      mgmt_wait_q <= mgmt_take;
      mgmt_read_wait_q <= mgmt_take && !mgmt_axon_in_write;
      mgmt_read_q <= mgmt_read_wait_q;
      axon_in_mgmt_rvalid <= mgmt_wait_q;
    end
  end

  chw_mgmt_wait #(
      .WAIT_MAX(MGMT_WAIT_MAX)
  ) u_mgmt_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .mgmt_valid  (mgmt_axon_in_valid),
      .mgmt_take   (mgmt_take),
      .wait_expired(mgmt_wait_expired)
  );

  always_ff @(posedge clk) begin
    if (fetch_take) begin
      read_wait_payload_q <= inbox_fetch_payload;
    end
    if (read_wait_q) begin
      read_payload_q <= read_wait_payload_q;
    end
  end

  assign axon_in_mgmt_rdata = mgmt_read_q ? table_read_data : '0;

  // List queue
  assign push = read_valid_q && table_read_data.valid && (table_read_data.groups != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= HEAD_FIRST;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= (tail_q == LIST_INDEX_W'(LIST_DEPTH - 1)) ? '0 : tail_q + LIST_INDEX_W'(1);
      end
      if (unpack_fetch_pop) begin
        head_q <= head_after;
      end
      count_q <= count_q + LIST_COUNT_W'(push) - LIST_COUNT_W'(unpack_fetch_pop);
    end
  end

  list_t push_list;

  assign push_list = '{
          start: table_read_data.start,
          groups: table_read_data.groups,
          desc: table_read_data.desc,
          payload: read_payload_q
      };

  always_ff @(posedge clk) begin
    if (push) begin
      queue_q[tail_q] <= push_list;
    end
  end

  // Head copy
  // The head list is kept in a register of its own, which takes the next slot on a pop and the
  // pushed list whenever it lands in the slot that is or becomes the head. The unpacker's plan
  // origin then starts at a flop, and the pop only picks between two lists ready early.
  list_t after_list;
  logic  push_to_head;
  logic  push_to_after;

  assign head_after = {head_q[LIST_DEPTH-2:0], head_q[LIST_DEPTH-1]};
  assign push_to_head = push && head_q[tail_q];
  assign push_to_after = push && head_after[tail_q];

  always_comb begin
    after_list = '0;
    for (int i = 0; i < LIST_DEPTH; i++) begin
      after_list = after_list | (queue_q[i] & {$bits(list_t) {head_after[i]}});
    end
  end

  always_ff @(posedge clk) begin
    if (unpack_fetch_pop) begin
      head_list_q <= push_to_after ? push_list : after_list;
    end else if (push_to_head) begin
      head_list_q <= push_list;
    end
  end

  assign fetch_unpack_valid = count_q != '0;
  assign fetch_unpack_start = head_list_q.start;
  assign fetch_unpack_groups = head_list_q.groups;
  assign fetch_unpack_desc = head_list_q.desc;
  assign fetch_unpack_payload = head_list_q.payload;
  assign fetch_syn_idle = !read_wait_q && !read_valid_q && (count_q == '0);

endmodule
