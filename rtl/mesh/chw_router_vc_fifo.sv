// Input FIFO of one virtual channel, taking up to two flits a cycle (the older from the lookup
// stage). The top TAG_W bits of the head come from registers of their own (head_tag), for the
// allocators. They hold the tags of the head and of the entry behind it as they stood before the
// last cycle's pop, and a popped flag picks one, so the late pop from the allocators drives no tag
// multiplexer. The input also takes the tag of the entry behind the head, which a pop makes the
// head, to register its requests a cycle ahead.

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
    output logic                       next_stored,
    output logic [          TAG_W-1:0] next_tag,
    output logic [$clog2(DEPTH+1)-1:0] count
);

  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned WRAP_W = POINTER_W + 1;

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
    $error("chw_router_vc_fifo: DEPTH must be a power of two of at least 2");
  end

  logic [WIDTH-1:0] storage_q[DEPTH];
  logic [WRAP_W-1:0] write_pointer_q;
  logic [WRAP_W-1:0] read_pointer_q;
  logic [COUNT_W-1:0] stored;
  logic popped_q;

  // Either push alone takes the first free slot
  logic both_push;
  logic any_push;
  logic [WIDTH-1:0] single_data;
  logic [POINTER_W-1:0] second_pointer;

  assign both_push = push_first && push_second;
  assign any_push = push_first || push_second;
  assign single_data = push_first ? push_first_data : push_second_data;
  assign second_pointer = write_pointer_q[POINTER_W-1:0] + POINTER_W'(1);

  // The free slots at the write pointer are written in every cycle, pushed or not, so the wide
  // load enables come from the pointers alone and not from the link or the lookup stage. Only a
  // push moves the pointer. The slot of the last cycle's pop counts as free, because its flit has
  // left for the switch and the read pointer passes it at the same edge.
  always_ff @(posedge clk) begin
    if (stored != COUNT_W'(DEPTH)) begin
      storage_q[write_pointer_q[POINTER_W-1:0]] <= single_data;
    end
    if (stored < COUNT_W'(DEPTH - 1)) begin
      storage_q[second_pointer] <= push_second_data;
    end
  end

  // Pointers and occupancy
  // The pointers carry a wrap bit and the count is their difference. The read pointer takes a pop
  // one cycle late, from popped_q, and until then the head is the entry after it. The late pop from
  // the allocators therefore reaches only popped_q and the head valid flag.
  logic [WRAP_W-1:0] head_pointer;

  assign head_pointer = read_pointer_q + WRAP_W'(popped_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      popped_q        <= 1'b0;
    end else begin
      if (any_push) begin
        write_pointer_q <= write_pointer_q + (both_push ? WRAP_W'(2) : WRAP_W'(1));
      end
      read_pointer_q <= head_pointer;
      popped_q <= pop;
    end
  end

  assign stored = COUNT_W'(write_pointer_q - head_pointer);

  // The allocators start from the head's valid flag, so it is a flop of its own and not a compare
  // of the pointers. Its values after a pop and after none are ready before the pop picks one.
  logic [COUNT_W-1:0] stored_pushed;
  logic               head_valid_q;

  assign stored_pushed = stored + COUNT_W'(push_first) + COUNT_W'(push_second);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else begin
      head_valid_q <= pop ? (stored_pushed > COUNT_W'(1)) : (stored_pushed != '0);
    end
  end

  // Head tags
  // tag_q and next_tag_q hold the tags of the entries at read_pointer_q and after it, so popped_q
  // picks next_tag_q when the head left in the last cycle.
  logic [TAG_W-1:0] tag_q;
  logic [TAG_W-1:0] next_tag_q;
  logic [TAG_W-1:0] single_tag;
  logic [TAG_W-1:0] second_tag;
  logic [TAG_W-1:0] stored_next_tag;

  assign single_tag = single_data[WIDTH-1-:TAG_W];
  assign second_tag = push_second_data[WIDTH-1-:TAG_W];
  assign stored_next_tag = storage_q[head_pointer[POINTER_W-1:0]+POINTER_W'(1)][WIDTH-1-:TAG_W];
  assign head_tag = popped_q ? next_tag_q : tag_q;

  // Entry after the head, which a pop makes the head
  assign next_stored = (stored > COUNT_W'(1));
  assign next_tag = stored_next_tag;

  always_ff @(posedge clk) begin
    if (stored != '0) begin
      tag_q <= head_tag;
    end else if (any_push) begin
      tag_q <= single_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (stored > COUNT_W'(1)) begin
      next_tag_q <= stored_next_tag;
    end else if (stored == COUNT_W'(1) && any_push) begin
      next_tag_q <= single_tag;
    end else if (both_push) begin
      next_tag_q <= second_tag;
    end
  end

  assign head_valid = head_valid_q;
  assign head_data = storage_q[head_pointer[POINTER_W-1:0]];
  assign count = stored;

endmodule
