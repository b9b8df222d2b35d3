// Input FIFO of one virtual channel, taking up to two flits a cycle (the older from the lookup stage).
// The top TAG_W bits of the head entry also come from a register of their own (head_tag), for the
// allocators.

module chw_router_vc_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned TAG_W = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push_first,
    input  logic [          WIDTH-1:0] push_first_data,
    input  logic                       push_second,
    input  logic [          WIDTH-1:0] push_second_data,
    input  logic                       pop,
    output logic                       head_valid,
    output logic [          WIDTH-1:0] head_data,
    output logic [          TAG_W-1:0] head_tag,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("chw_router_vc_fifo: DEPTH must be a power of two of at least 2");
  end

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [POINTER_W-1:0] write_pointer_q;
  logic [POINTER_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] count_q;

  // Either push alone takes the first free slot
  logic both_push;
  logic any_push;
  logic [WIDTH-1:0] single_data;
  logic [POINTER_W-1:0] second_pointer;

  assign both_push = push_first && push_second;
  assign any_push = push_first || push_second;
  assign single_data = push_first ? push_first_data : push_second_data;
  assign second_pointer = write_pointer_q + POINTER_W'(1);

  always_ff @(posedge clk) begin
    if (any_push) begin
      storage_q[write_pointer_q] <= single_data;
    end
    if (both_push) begin
      storage_q[second_pointer] <= push_second_data;
    end
  end

  // Pointers and occupancy
  // The pop comes late in the cycle from the allocators, so both counts are ready before it and
  // it only picks one.
  logic [COUNT_W-1:0] count_pushed;
  logic [COUNT_W-1:0] count_pushed_popped;

  assign count_pushed = count_q + COUNT_W'(push_first) + COUNT_W'(push_second);
  assign count_pushed_popped = count_pushed - COUNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (any_push) begin
        write_pointer_q <= write_pointer_q + (both_push ? POINTER_W'(2) : POINTER_W'(1));
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + POINTER_W'(1);
      end
      count_q <= pop ? count_pushed_popped : count_pushed;
    end
  end

  // Head tag
  // The allocators' path starts at the head's tag and ends in the pop of the same cycle, so the tag
  // is kept in a register rather than read through the mux. After a pop it is the next stored
  // entry's, or that of the first flit pushed in this cycle when only one was stored.
  logic [TAG_W-1:0] tag_q;
  logic [TAG_W-1:0] tag_after_pop;
  logic [TAG_W-1:0] single_tag;

  assign single_tag = single_data[WIDTH-1-:TAG_W];
  assign tag_after_pop = (count_q > COUNT_W'(1)) ?
      storage_q[read_pointer_q+POINTER_W'(1)][WIDTH-1-:TAG_W] : single_tag;

  always_ff @(posedge clk) begin
    if (pop) begin
      tag_q <= tag_after_pop;
    end else if (count_q == '0) begin
      tag_q <= single_tag;
    end
  end

  assign head_valid = (count_q != '0);
  assign head_data = storage_q[read_pointer_q];
  assign head_tag = tag_q;
  assign count = count_q;

endmodule
