// One channel of the AXI4 slave. It takes a burst's address, steps through the burst one beat
// per issue, counts how long the current beat has waited and queues the issued beats in address
// order until the port takes them. The queue entry is the channel's own and only passes through.

module chw_host_axi_channel
  import chw_pkg::*;
#(
    parameter int unsigned ENTRY_W = 1
) (
    input logic clk_host,
    input logic rst_host_n,

    // Ports open once the host side is out of reset
    input logic live,

    // Address
    input  logic [  AXI_ID_W-1:0] addr_id,
    input  logic [AXI_ADDR_W-1:0] addr_addr,
    input  logic [           7:0] addr_len,
    input  logic [           2:0] addr_size,
    input  logic [           1:0] addr_burst,
    input  logic                  addr_valid,
    output logic                  addr_ready,

    // Burst being split into beats
    output logic           burst_active,
    output chw_axi_burst_t burst,
    output logic           beat_wait_done,

    // Beat issue, into the queue
    input  logic               issue,
    input  logic [ENTRY_W-1:0] issue_entry,
    output logic               queue_room,

    // Queue head
    output logic               head_valid,
    output logic [ENTRY_W-1:0] head_entry,
    input  logic               pop
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // The queue pointers wrap at a power of two
  if (QUEUE_DEPTH < 2 || (QUEUE_DEPTH & (QUEUE_DEPTH - 1)) != 0) begin : g_queue_check
    $error("chw_host_axi_channel: QUEUE_DEPTH must be a power of two of at least 2");
  end

  // Address of the beat after this one, as AXI defines it
  function automatic logic [AXI_ADDR_W-1:0] next_address(
      input logic [AXI_ADDR_W-1:0] addr, input logic [2:0] size, input logic [1:0] burst_type,
      input logic [7:0] len);
    logic [AXI_ADDR_W-1:0] bytes;
    logic [AXI_ADDR_W-1:0] aligned;
    logic [AXI_ADDR_W-1:0] wrap_mask;
    bytes = AXI_ADDR_W'(1) << size;
    aligned = addr & ~(bytes - 1'b1);
    wrap_mask = ((AXI_ADDR_W'(len) + 1'b1) << size) - 1'b1;
    if (burst_type == BURST_FIXED) begin
      return addr;
    end else if (burst_type == BURST_WRAP) begin
      return (addr & ~wrap_mask) | ((aligned + bytes) & wrap_mask);
    end
    return aligned + bytes;
  endfunction

  // Burst state
  logic addr_take;
  logic burst_last;

  assign addr_ready = live && !burst_active;
  assign addr_take = addr_valid && addr_ready;
  assign burst_last = (burst.left == '0);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      burst_active <= 1'b0;
    end else if (addr_take) begin
      burst_active <= 1'b1;
    end else if (issue && burst_last) begin
      burst_active <= 1'b0;
    end
  end

  always_ff @(posedge clk_host) begin
    if (addr_take) begin
      burst <= '{
          id: addr_id,
          addr: addr_addr,
          left: addr_len,
          size: addr_size,
          burst: addr_burst,
          len: addr_len
      };
    end else if (issue) begin
      burst.addr <= next_address(burst.addr, burst.size, burst.burst, burst.len);
      burst.left <= burst.left - 1'b1;
    end
  end

  // Beat age
  logic [HOST_HOLD_W-1:0] wait_q;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      wait_q <= '0;
    end else if (addr_take || issue) begin
      wait_q <= '0;
    end else if (burst_active && !beat_wait_done) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign beat_wait_done = (wait_q == HOST_HOLD_W'(HOST_HOLD_CYCLES));

  // Beat queue
  logic [ENTRY_W-1:0] queue_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] head_q;
  logic [QUEUE_PTR_W-1:0] tail_q;
  logic [QUEUE_COUNT_W-1:0] count_q;

  assign queue_room = (count_q != QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign head_valid = (count_q != '0);
  assign head_entry = queue_q[head_q];

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (issue) begin
        tail_q <= tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= head_q + 1'b1;
      end
      if (issue != pop) begin
        count_q <= issue ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_host) begin
    if (issue) begin
      queue_q[tail_q] <= issue_entry;
    end
  end

endmodule
