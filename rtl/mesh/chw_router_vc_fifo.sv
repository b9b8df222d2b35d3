// Input FIFO of one virtual channel, taking up to two flits a cycle (the older from the lookup
// stage). The top TAG_W bits of the head come from registers of their own (head_tag), for the
// allocators. They hold the tags of the head and of the entry behind it as they stood before the
// last cycle's pop, and a popped flag picks one, so the late pop from the allocators drives no tag
// multiplexer. The input also takes the entry behind the head, which a pop makes the head, to
// register its requests a cycle ahead.
//
// The second push comes straight from the link, late in the cycle. It therefore selects nothing
// but the write pointer's step and the head's valid flag: every other select and load enable is
// taken from registered state and the first push, which comes from the lookup stage's register.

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
    output logic [          WIDTH-1:0] next_data,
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
  logic [WIDTH-1:0] single_data;
  logic [POINTER_W-1:0] second_pointer;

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
  // the allocators therefore reaches only popped_q and the head valid flag. The write pointer's
  // next values with and without the second push are formed first, and the push picks one.
  logic [WRAP_W-1:0] head_pointer;
  logic [WRAP_W-1:0] write_pointer_first;

  assign head_pointer = read_pointer_q + WRAP_W'(popped_q);
  assign write_pointer_first = write_pointer_q + WRAP_W'(push_first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      popped_q        <= 1'b0;
    end else begin
      write_pointer_q <= push_second ? write_pointer_first + WRAP_W'(1) : write_pointer_first;
      read_pointer_q  <= head_pointer;
      popped_q        <= pop;
    end
  end

  assign stored = COUNT_W'(write_pointer_q - head_pointer);

  // The allocators start from the head's valid flag, so it is a flop of its own and not a compare
  // of the pointers. Its next value is formed from the entries stored and the first push, and the
  // second push and the pop pick it last.
  logic [COUNT_W:0] stored_first;
  logic             first_some;
  logic             first_one;
  logic             first_more;
  logic             head_valid_q;

  assign stored_first = (COUNT_W + 1)'(stored) + (COUNT_W + 1)'(push_first);
  assign first_some = (stored_first != '0);
  assign first_one = (stored_first == (COUNT_W + 1)'(1));
  assign first_more = (stored_first > (COUNT_W + 1)'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (pop) begin
      head_valid_q <= first_more || (first_one && push_second);
    end else begin
      head_valid_q <= first_some || push_second;
    end
  end

  // Head tags
  // tag_q and next_tag_q hold the tags of the entries at read_pointer_q and after it, so popped_q
  // picks next_tag_q when the head left in the last cycle. Both load in every cycle. A value they
  // take for a slot that holds no entry is never read: the head tag is read only while the head is
  // valid, and the entry after read_pointer_q exists only if two entries were stored or pushed.
  logic [TAG_W-1:0] tag_q;
  logic [TAG_W-1:0] next_tag_q;
  logic [TAG_W-1:0] single_tag;
  logic [TAG_W-1:0] second_tag;
  logic [TAG_W-1:0] stored_next_tag;

  assign single_tag = single_data[WIDTH-1-:TAG_W];
  assign second_tag = push_second_data[WIDTH-1-:TAG_W];
  assign next_data = storage_q[head_pointer[POINTER_W-1:0]+POINTER_W'(1)];
  assign stored_next_tag = next_data[WIDTH-1-:TAG_W];
  assign head_tag = popped_q ? next_tag_q : tag_q;

  // Entry after the head, which a pop makes the head
  assign next_stored = (stored > COUNT_W'(1));

  // With no entry stored the head is the first entry pushed. With one stored, the entry after the
  // head is the first pushed, and with none, the second of two pushed.
  always_ff @(posedge clk) begin
    tag_q <= (stored != '0) ? head_tag : single_tag;
    if (stored > COUNT_W'(1)) begin
      next_tag_q <= stored_next_tag;
    end else if (stored == COUNT_W'(1)) begin
      next_tag_q <= single_tag;
    end else begin
      next_tag_q <= second_tag;
    end
  end

  assign head_valid = head_valid_q;
  assign head_data = storage_q[head_pointer[POINTER_W-1:0]];
  assign count = stored;

endmodule
