// Synapse list unpacker: plans up to four entries a cycle and cuts them out of the row buffer.
// The plan stage keeps the bit cursor and the current group's format. Entries of one group have
// equal width, so entry k of a plan starts at a multiple of that width, and a list that ends is
// followed in the same plan by the next one when it starts exactly where the first ends. The
// window and extract stages, in a module of their own, cut the plan's fields out of the rows.
// An in-stream group descriptor ends its plan. The plan stage cuts the descriptor from the row
// buffer in the same cycle when its rows have landed, so the next plan can start the group at
// once. Otherwise the descriptor comes from the window stage, which leaves one empty cycle.
// Either way the descriptor is written straight into the group state together with its decode,
// so the plan stage starts every cycle from registered offsets and entry counts.

module chw_syn_unpack
  import chw_pkg::*;
#(
    parameter bit LEARNING = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Pipeline enable
    input logic syn_unpack_advance,

    // Head of the list queue
    input  logic                                 fetch_unpack_valid,
    input  logic            [SYN_BIT_ADDR_W-1:0] fetch_unpack_start,
    input  logic            [ GROUP_COUNT_W-1:0] fetch_unpack_groups,
    input  chw_group_desc_t                      fetch_unpack_desc,
    input  logic            [     PAYLOAD_W-1:0] fetch_unpack_payload,
    output logic                                 unpack_fetch_pop,

    // Row buffer
    output logic                                     unpack_rows_move,
    output logic                                     unpack_rows_jump,
    output logic                                     unpack_rows_jump_wanted,
    output logic [SYN_ROW_ADDR_W-1:0]                unpack_rows_head,
    output logic                                     unpack_rows_fresh,
    output logic                                     unpack_rows_lead_valid,
    output logic [SYN_ROW_ADDR_W-1:0]                unpack_rows_lead_row,
    input  logic [SYN_ROW_ADDR_W-1:0]                rows_unpack_head,
    input  logic [   ROW_COUNT_W-1:0]                rows_unpack_count,
    input  logic [   ROW_COUNT_W-1:0]                rows_unpack_ready,
    input  logic [   ROW_COUNT_W-1:0]                rows_unpack_landed,
    input  logic [SYN_ROW_ADDR_W-1:0]                rows_unpack_lead_row,
    input  logic [  LEAD_COUNT_W-1:0]                rows_unpack_lead_count,
    input  logic                                     rows_unpack_lead_copy,
    input  logic [    LEAD_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_lead_data,
    input  logic [     ROW_SLOTS-1:0][SYN_ROW_W-1:0] rows_unpack_data,

    // Extracted entries
    output logic [UNPACK_WIDTH-1:0]                   unpack_weight_valid,
    output logic [UNPACK_WIDTH-1:0][    NEURON_W-1:0] unpack_weight_target,
    output logic [UNPACK_WIDTH-1:0][ DELAY_MAX_W-1:0] unpack_weight_delay,
    output logic [UNPACK_WIDTH-1:0][WEIGHT_MAX_W-1:0] unpack_weight_field,
    output logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] unpack_weight_width_m1,
    output logic [UNPACK_WIDTH-1:0]                   unpack_weight_signed,
    output logic [UNPACK_WIDTH-1:0][       EXP_W-1:0] unpack_weight_exponent,
    output logic [UNPACK_WIDTH-1:0][ DELAY_MAX_W-1:0] unpack_weight_base,
    output logic [UNPACK_WIDTH-1:0][   PAYLOAD_W-1:0] unpack_weight_payload,
    output logic                                      unpack_syn_idle,

    // Entry positions and read ranges for the sweep, learning build only. The hold applies to the
    // next cycle's plans.
    output logic [SYN_BIT_ADDR_W-1:0]                      unpack_learn_origin,
    output logic [RANGE_LENGTH_W-1:0]                      unpack_learn_length,
    output logic [  UNPACK_WIDTH-1:0][UNPACK_OFFSET_W-1:0] unpack_learn_offset,
    output logic [  UNPACK_WIDTH-1:0][   WIDTH_CODE_W-1:0] unpack_learn_delay_w,
    output logic [SYN_BIT_ADDR_W-1:0]                      unpack_learn_plan_origin,
    output logic [RANGE_LENGTH_W-1:0]                      unpack_learn_plan_length,
    output logic [ UNPACK_STAGES-1:0]                      unpack_learn_stage_valid,
    output logic [ UNPACK_STAGES-1:0][ SYN_BIT_ADDR_W-1:0] unpack_learn_stage_origin,
    output logic [ UNPACK_STAGES-1:0][ RANGE_LENGTH_W-1:0] unpack_learn_stage_length,
    input  logic                                           syn_unpack_sweep,
    input  logic                                           learn_unpack_hold
);

  localparam int unsigned WINDOW_W = UNPACK_WINDOW_W;
  localparam int unsigned OFFSET_W = UNPACK_OFFSET_W;
  localparam int unsigned ENTRY_LEN_W = 5;
  localparam int unsigned COUNT_FIELD_W = GROUP_ENTRIES_W;
  localparam int unsigned SLOT_SEL_W = ROW_SLOT_SEL_W;
  localparam int unsigned ROW_NEAR_W = SLOT_SEL_W + 1;
  localparam int unsigned LANE_SEL_W = $clog2(UNPACK_WIDTH + 1);
  localparam int unsigned OFFSETS = 2 ** LANE_SEL_W;

  localparam logic [WIDTH_CODE_W-1:0] DELAY_CODE_MAX = WIDTH_CODE_W'(DELAY_MAX_W);

  // Per-entry format carried down the pipeline
  typedef struct packed {
    logic [WIDTH_CODE_W-1:0] weight_w_m1;
    logic [WIDTH_CODE_W-1:0] delay_w;
    logic                    is_signed;
    logic [EXP_W-1:0]        exponent;
    logic [DELAY_MAX_W-1:0]  base_delay;
  } format_t;

  typedef struct packed {
    logic                 valid;
    logic [OFFSET_W-1:0]  offset;
    format_t              format;
    logic [PAYLOAD_W-1:0] payload;
  } lane_t;

  localparam int unsigned FORMAT_W = $bits(format_t);

  // The format fields sit below the count in a descriptor, in the same order. Reserved delay
  // widths 5 to 7 act as 4.
  function automatic format_t format_of(input logic [FORMAT_W-1:0] fields);
    format_t format;
    format = format_t'(fields);
    if (format.delay_w > DELAY_CODE_MAX) begin
      format.delay_w = DELAY_CODE_MAX;
    end
    return format;
  endfunction

  function automatic logic [ENTRY_LEN_W-1:0] entry_length(
      input logic [WIDTH_CODE_W-1:0] delay_w, input logic [WIDTH_CODE_W-1:0] weight_w_m1);
    return ENTRY_LEN_W'(NEURON_W) + ENTRY_LEN_W'(delay_w) + ENTRY_LEN_W'(weight_w_m1) +
        ENTRY_LEN_W'(1);
  endfunction

  // Offset of entry k of a group from the group's first entry, for every delay width code and
  // weight width. The plan looks the offsets up in this table, which keeps the entry length and
  // its multiples out of the plan stage's adds.
  localparam int unsigned FORMAT_CODES = 2 ** (2 * WIDTH_CODE_W);

  typedef logic [OFFSETS-1:0][OFFSET_W-1:0] offsets_t;
  typedef offsets_t [FORMAT_CODES-1:0] offset_table_t;

  function automatic offset_table_t offset_table();
    offset_table_t offsets;
    for (int code = 0; code < FORMAT_CODES; code++) begin
      logic [WIDTH_CODE_W-1:0] weight_w_m1;
      logic [WIDTH_CODE_W-1:0] delay_w;
      logic [OFFSET_W-1:0] length;
      weight_w_m1 = WIDTH_CODE_W'(code >> WIDTH_CODE_W);
      delay_w = (WIDTH_CODE_W'(code) > DELAY_CODE_MAX) ? DELAY_CODE_MAX : WIDTH_CODE_W'(code);
      length = OFFSET_W'(entry_length(delay_w, weight_w_m1));
      for (int k = 0; k < OFFSETS; k++) begin
        offsets[code][k] = OFFSET_W'(k) * length;
      end
    end
    return offsets;
  endfunction

  localparam offset_table_t OFFSET_TABLE = offset_table();

  function automatic offsets_t offsets_of(input logic [WIDTH_CODE_W-1:0] weight_w_m1,
                                          input logic [WIDTH_CODE_W-1:0] delay_code);
    return OFFSET_TABLE[{weight_w_m1, delay_code}];
  endfunction

  // Next plan of a group, decoded when the group state is written
  typedef struct packed {
    offsets_t              offsets;
    logic                  ends;
    logic                  desc;
    logic [LANE_SEL_W-1:0] entries;
    logic [OFFSET_W-1:0]   end_offset;
    logic [ROW_BIT_W-1:0]  step;
  } group_plan_t;

  function automatic group_plan_t group_plan_of(
      input logic [WIDTH_CODE_W-1:0] weight_w_m1, input logic [WIDTH_CODE_W-1:0] delay_code,
      input logic [COUNT_FIELD_W-1:0] left, input logic [GROUP_COUNT_W-1:0] groups_left);
    group_plan_t group;
    group.offsets = offsets_of(weight_w_m1, delay_code);
    group.ends = left <= COUNT_FIELD_W'(UNPACK_WIDTH);
    group.desc = group.ends && (groups_left != '0);
    group.entries = group.ends ? LANE_SEL_W'(left) : LANE_SEL_W'(UNPACK_WIDTH);
    group.end_offset = group.offsets[group.entries];
    group.step = ROW_BIT_W'(group.end_offset) + (group.desc ? ROW_BIT_W'(GROUP_DESC_W) : '0);
    return group;
  endfunction

  // List state
  logic list_active_q;
  logic desc_wait_q;
  logic [SYN_BIT_ADDR_W-1:0] cursor_q;
  chw_group_desc_t format_q;
  logic [COUNT_FIELD_W-1:0] group_left_q;
  logic [GROUP_COUNT_W-1:0] groups_left_q;
  logic [PAYLOAD_W-1:0] payload_q;
  group_plan_t group_q;

  // Descriptor cut by the window stage
  logic desc_back;
  chw_group_desc_t window_desc;

  // Plan stage registers
  logic plan_valid_q;
  logic [SLOT_SEL_W-1:0] plan_slot_q;
  logic [ROW_BIT_W-1:0] plan_bit_q;
  lane_t [UNPACK_WIDTH-1:0] plan_lane_q;
  logic plan_desc_q;
  logic [ROW_BIT_W:0] plan_desc_bit_q;

  // Window stage
  logic window_valid;
  logic window_entries;

  // First group of the list at the head of the queue
  logic [GROUP_COUNT_W-1:0] queued_groups_left;
  group_plan_t queued_group;
  offsets_t queued_offsets;

  assign queued_groups_left = fetch_unpack_groups - GROUP_COUNT_W'(1);
  assign queued_group = group_plan_of(
      fetch_unpack_desc.weight_w_m1,
      fetch_unpack_desc.delay_w,
      fetch_unpack_desc.count,
      queued_groups_left
  );
  assign queued_offsets = queued_group.offsets;

  // Current group
  logic plan_hold;
  logic can_plan;
  logic current_list_end;

  assign can_plan = !desc_wait_q;
  assign current_list_end = group_q.ends && !group_q.desc;

  // First segment: the current list, or a new list from the queue
  logic fresh;
  logic have_first;
  group_plan_t first_group;
  chw_group_desc_t first_format;
  logic [COUNT_FIELD_W-1:0] first_count;
  logic [GROUP_COUNT_W-1:0] first_groups_left;
  logic [PAYLOAD_W-1:0] first_payload;
  logic [SYN_BIT_ADDR_W-1:0] origin;
  format_t first_format_fields;
  logic [LANE_SEL_W-1:0] first_entries;
  logic first_desc;
  logic first_list_end;
  logic [OFFSETS-1:0][OFFSET_W-1:0] first_offset;

  assign fresh = !list_active_q;
  assign have_first = can_plan && (list_active_q || fetch_unpack_valid);
  assign first_group = fresh ? queued_group : group_q;
  assign first_format = fresh ? fetch_unpack_desc : format_q;
  assign first_count = fresh ? fetch_unpack_desc.count : group_left_q;
  assign first_groups_left = fresh ? queued_groups_left : groups_left_q;
  assign first_payload = fresh ? fetch_unpack_payload : payload_q;
  assign origin = fresh ? fetch_unpack_start : cursor_q;
  assign first_format_fields = format_of(first_format[FORMAT_W-1:0]);
  assign first_offset = first_group.offsets;
  assign first_entries = first_group.entries;
  assign first_desc = first_group.desc;
  assign first_list_end = first_group.ends && !first_group.desc;

  // Second segment: the next list, when it starts where the current list ends. Only a list in
  // progress can be joined, so the join is worked out from the current group.
  logic join_next;
  format_t second_format_fields;
  logic [COUNT_FIELD_W-1:0] second_count;
  logic [LANE_SEL_W-1:0] second_room;
  logic [LANE_SEL_W-1:0] second_entries;
  logic second_group_end;
  logic second_desc;
  logic second_list_end;
  logic [OFFSETS-1:0][OFFSET_W-1:0] second_offset;

  assign second_format_fields = format_of(fetch_unpack_desc[FORMAT_W-1:0]);
  assign second_offset = queued_offsets;
  assign second_count = fetch_unpack_desc.count;
  assign second_room = LANE_SEL_W'(UNPACK_WIDTH) - group_q.entries;
  assign second_group_end = second_count <= COUNT_FIELD_W'(second_room);
  assign second_entries = second_group_end ? LANE_SEL_W'(second_count) : second_room;
  assign second_desc = second_group_end && (fetch_unpack_groups > GROUP_COUNT_W'(1));
  assign second_list_end = second_group_end && (fetch_unpack_groups == GROUP_COUNT_W'(1));

  // Cursor arithmetic
  // A plan moves less than a row, so every sum below is taken on the bit within the row, and its
  // carry picks the row or the next one. Both rows are ready early, so no 20-bit add is on the
  // path. The end of the first segment and the start of the next list are compared the same way.
  logic [SYN_ROW_ADDR_W-1:0] cursor_row;
  logic [SYN_ROW_ADDR_W-1:0] cursor_row_next;
  logic [SYN_ROW_ADDR_W-1:0] queued_row;
  logic [SYN_ROW_ADDR_W-1:0] queued_row_next;
  logic [ROW_BIT_W-1:0] queued_bit;
  logic queued_row_same;
  logic queued_row_after;
  logic [ROW_BIT_W:0] current_end_bit;
  logic [ROW_BIT_W:0] first_next_bit;
  logic [ROW_BIT_W:0] second_next_bit;
  logic [SYN_BIT_ADDR_W-1:0] first_cursor;
  logic [SYN_BIT_ADDR_W-1:0] second_cursor;
  logic [SYN_BIT_ADDR_W-1:0] cursor_next;

  assign cursor_row = cursor_q[SYN_BIT_ADDR_W-1:ROW_BIT_W];
  assign cursor_row_next = cursor_row + SYN_ROW_ADDR_W'(1);
  assign queued_row = fetch_unpack_start[SYN_BIT_ADDR_W-1:ROW_BIT_W];
  assign queued_row_next = queued_row + SYN_ROW_ADDR_W'(1);
  assign queued_bit = fetch_unpack_start[ROW_BIT_W-1:0];
  assign queued_row_same = queued_row == cursor_row;
  assign queued_row_after = queued_row == cursor_row_next;

  assign current_end_bit = (ROW_BIT_W + 1)'(cursor_q[ROW_BIT_W-1:0]) +
      (ROW_BIT_W + 1)'(group_q.end_offset);
  assign join_next = list_active_q && current_list_end &&
      (group_q.entries < LANE_SEL_W'(UNPACK_WIDTH)) && fetch_unpack_valid &&
      (queued_bit == current_end_bit[ROW_BIT_W-1:0]) &&
      (current_end_bit[ROW_BIT_W] ? queued_row_after : queued_row_same);

  assign first_next_bit = (ROW_BIT_W + 1)'(origin[ROW_BIT_W-1:0]) +
      (ROW_BIT_W + 1)'(first_group.step);
  assign second_next_bit = (ROW_BIT_W + 1)'(queued_bit) +
      (ROW_BIT_W + 1)'(second_offset[second_entries]) +
      (second_desc ? (ROW_BIT_W + 1)'(GROUP_DESC_W) : '0);
  assign first_cursor = {
    fresh ? (first_next_bit[ROW_BIT_W] ? queued_row_next : queued_row) :
        (first_next_bit[ROW_BIT_W] ? cursor_row_next : cursor_row),
    first_next_bit[ROW_BIT_W-1:0]
  };
  assign second_cursor = {
    second_next_bit[ROW_BIT_W] ? queued_row_next : queued_row, second_next_bit[ROW_BIT_W-1:0]
  };
  assign cursor_next = join_next ? second_cursor : first_cursor;

  // Plan layout
  logic plan_desc;
  logic [OFFSET_W-1:0] plan_desc_offset;
  lane_t [UNPACK_WIDTH-1:0] plan_lane;

  assign plan_desc = join_next ? second_desc : first_desc;
  assign plan_desc_offset = first_group.end_offset +
      (join_next ? second_offset[second_entries] : OFFSET_W'(0));

  always_comb begin
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      if (LANE_SEL_W'(k) < first_entries) begin
        plan_lane[k] = '{
            valid: 1'b1,
            offset: first_offset[k],
            format: first_format_fields,
            payload: first_payload
        };
      end else begin
        plan_lane[k] = '{
            valid: join_next && (LANE_SEL_W'(k) < first_entries + second_entries),
            offset: first_offset[first_entries] + second_offset[LANE_SEL_W'(k)-first_entries],
            format: second_format_fields,
            payload: fetch_unpack_payload
        };
      end
    end
  end

  // Row residency of the 128-bit window at the origin
  // The buffer holds at most four rows, so a row's offset from the head is taken on the low row
  // bits, and the high bits must be equal, or one more than the head's when the low bits wrap.
  // This keeps a 12-bit subtract out of the residency test. Both possible origin rows are placed
  // side by side and the origin is picked last, which keeps the origin's select and fan-out off
  // the buffer's SRAM address, which the residency decides.
  typedef struct packed {
    logic                  ahead;
    logic [ROW_NEAR_W-1:0] offset;
  } row_place_t;

  function automatic row_place_t row_place(input logic [SYN_ROW_ADDR_W-1:0] row,
                                           input logic [SYN_ROW_ADDR_W-1:0] head);
    row_place_t place;
    place.offset = row[ROW_NEAR_W-1:0] - head[ROW_NEAR_W-1:0];
    place.ahead = (row[ROW_NEAR_W-1:0] < head[ROW_NEAR_W-1:0]) ?
        (row[SYN_ROW_ADDR_W-1:ROW_NEAR_W] == head[SYN_ROW_ADDR_W-1:ROW_NEAR_W] +
         (SYN_ROW_ADDR_W - ROW_NEAR_W)'(1)) :
        (row[SYN_ROW_ADDR_W-1:ROW_NEAR_W] == head[SYN_ROW_ADDR_W-1:ROW_NEAR_W]);
    return place;
  endfunction

  logic [SYN_ROW_ADDR_W-1:0] origin_row;
  row_place_t cursor_place;
  row_place_t queued_place;
  logic cursor_buffered;
  logic queued_buffered;
  logic [ROW_NEAR_W-1:0] row_offset;
  logic need_next_row;
  logic origin_buffered;
  logic lead_resident;
  logic resident;
  logic plan;

  assign origin_row = origin[SYN_BIT_ADDR_W-1:ROW_BIT_W];
  assign cursor_place = row_place(cursor_row, rows_unpack_head);
  assign queued_place = row_place(queued_row, rows_unpack_head);
  assign cursor_buffered = cursor_place.ahead &&
      (cursor_place.offset < ROW_NEAR_W'(rows_unpack_count));
  assign queued_buffered = queued_place.ahead &&
      (queued_place.offset < ROW_NEAR_W'(rows_unpack_count));
  assign row_offset = fresh ? queued_place.offset : cursor_place.offset;
  assign origin_buffered = fresh ? queued_buffered : cursor_buffered;
  assign need_next_row = origin[ROW_BIT_W-1:0] > ROW_BIT_W'(SYN_ROW_W - WINDOW_W);
  // A window in the lead slots is resident too, because the restart copies them into the buffer
  // in time for the window stage
  assign lead_resident = (origin_row == rows_unpack_lead_row) &&
      (rows_unpack_lead_count > LEAD_COUNT_W'(need_next_row));
  // The window stage reads the rows in the next cycle, so they must have left the SRAM's port
  // stage, while a row that is still on its way counts as buffered and wants no jump.
  assign resident = origin_buffered ?
      ((ROW_NEAR_W + 1)'(row_offset) + (ROW_NEAR_W + 1)'(need_next_row) <
       (ROW_NEAR_W + 1)'(rows_unpack_ready)) : lead_resident;
  assign plan = syn_unpack_advance && have_first && resident && !plan_hold;

  // Descriptor look-ahead
  // In a list in progress the descriptor that ends a group sits at the end bit worked out for the
  // join, within the cursor's row and the next, so it is cut from those two slots when both have
  // landed. A row landing in this cycle is not in its slot yet.
  logic [SLOT_SEL_W-1:0] cursor_slot;
  logic [SLOT_SEL_W-1:0] cursor_next_slot;
  logic [2*SYN_ROW_W-1:0] desc_pair;
  logic desc_two_rows;
  logic [ROW_NEAR_W:0] desc_rows_needed;
  logic desc_ahead;
  logic desc_ahead_taken;
  chw_group_desc_t desc_ahead_value;

  assign cursor_slot = cursor_row[SLOT_SEL_W-1:0];
  assign cursor_next_slot = cursor_slot + SLOT_SEL_W'(1);
  assign desc_pair = {rows_unpack_data[cursor_next_slot], rows_unpack_data[cursor_slot]};
  assign desc_ahead_value = GROUP_DESC_W'(desc_pair >> current_end_bit);
  assign desc_two_rows = current_end_bit > (ROW_BIT_W + 1)'(SYN_ROW_W - GROUP_DESC_W);
  assign desc_rows_needed = (ROW_NEAR_W + 1)'(row_offset) + (ROW_NEAR_W + 1)'(desc_two_rows) +
      (ROW_NEAR_W + 1)'(1);
  assign desc_ahead = list_active_q && origin_buffered &&
      (desc_rows_needed <= (ROW_NEAR_W + 1)'(rows_unpack_landed));
  assign desc_ahead_taken = first_desc && desc_ahead;

  // Rows behind the origin are released even when the plan must wait for the next row, because
  // that row may need their slot. An origin row that is not buffered restarts the buffer there,
  // which is never slower than fetching the rows in between.
  assign unpack_rows_move = syn_unpack_advance && have_first && origin_buffered;
  assign unpack_rows_jump_wanted = have_first && !origin_buffered;
  assign unpack_rows_jump = syn_unpack_advance && unpack_rows_jump_wanted;
  assign unpack_rows_head = origin_row;
  assign unpack_rows_fresh = fresh;
  assign unpack_rows_lead_valid = fetch_unpack_valid;
  assign unpack_rows_lead_row = queued_row;
  assign unpack_fetch_pop = plan && (fresh || join_next);

  // Next group state and its decode, for each way the group state is written
  logic [COUNT_FIELD_W-1:0] join_left;
  logic [COUNT_FIELD_W-1:0] first_left;
  logic [GROUP_COUNT_W-1:0] desc_groups_left;
  group_plan_t join_group;
  group_plan_t first_next_group;
  group_plan_t ahead_group;
  group_plan_t back_group;

  assign join_left = second_count - COUNT_FIELD_W'(second_entries);
  assign first_left = first_count - COUNT_FIELD_W'(first_entries);
  assign desc_groups_left = groups_left_q - GROUP_COUNT_W'(1);
  assign join_group = group_plan_of(
      fetch_unpack_desc.weight_w_m1, fetch_unpack_desc.delay_w, join_left, queued_groups_left
  );
  assign first_next_group = group_plan_of(
      first_format.weight_w_m1, first_format.delay_w, first_left, first_groups_left
  );
  assign ahead_group = group_plan_of(
      desc_ahead_value.weight_w_m1,
      desc_ahead_value.delay_w,
      desc_ahead_value.count,
      desc_groups_left
  );
  assign back_group = group_plan_of(
      window_desc.weight_w_m1, window_desc.delay_w, window_desc.count, desc_groups_left
  );

  // List state update
  // A descriptor goes straight into the group state, from the look-ahead with the plan that ends
  // the group before it, or from the window stage while the plan stage waits for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_active_q <= 1'b0;
      desc_wait_q <= 1'b0;
      cursor_q <= '0;
      format_q <= '0;
      group_left_q <= '0;
      groups_left_q <= '0;
      payload_q <= '0;
      group_q <= '0;
    end else if (plan) begin
      cursor_q <= cursor_next;
      if (join_next) begin
        list_active_q <= !second_list_end;
        desc_wait_q <= second_desc;
        format_q <= fetch_unpack_desc;
        group_left_q <= join_left;
        groups_left_q <= fetch_unpack_groups - GROUP_COUNT_W'(1);
        payload_q <= fetch_unpack_payload;
        group_q <= join_group;
      end else if (desc_ahead_taken) begin
        desc_wait_q <= 1'b0;
        format_q <= desc_ahead_value;
        group_left_q <= desc_ahead_value.count;
        groups_left_q <= desc_groups_left;
        group_q <= ahead_group;
      end else begin
        list_active_q <= !first_list_end;
        desc_wait_q <= first_desc;
        format_q <= first_format;
        group_left_q <= first_left;
        groups_left_q <= first_groups_left;
        payload_q <= first_payload;
        group_q <= first_next_group;
      end
    end else if (syn_unpack_advance && desc_back) begin
      desc_wait_q <= 1'b0;
      format_q <= window_desc;
      group_left_q <= window_desc.count;
      groups_left_q <= desc_groups_left;
      group_q <= back_group;
    end
  end

  // Plan register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= 1'b0;
    end else if (syn_unpack_advance) begin
      plan_valid_q <= plan;
    end
  end

  always_ff @(posedge clk) begin
    if (syn_unpack_advance) begin
      plan_slot_q <= origin_row[SLOT_SEL_W-1:0];
      plan_bit_q <= origin[ROW_BIT_W-1:0];
      plan_desc_q <= plan && plan_desc && !desc_ahead_taken;
      plan_desc_bit_q <= (ROW_BIT_W + 1)'(origin[ROW_BIT_W-1:0]) +
          (ROW_BIT_W + 1)'(plan_desc_offset);
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        plan_lane_q[k] <= plan_lane[k];
        plan_lane_q[k].valid <= plan && plan_lane[k].valid;
      end
    end
  end

  // Window and extract stages
  logic [UNPACK_WIDTH-1:0] plan_lane_valid;
  logic [UNPACK_WIDTH-1:0][OFFSET_W-1:0] plan_lane_offset;
  logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] plan_lane_width_m1;
  logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] plan_lane_delay_w;
  logic [UNPACK_WIDTH-1:0] plan_lane_signed;
  logic [UNPACK_WIDTH-1:0][EXP_W-1:0] plan_lane_exponent;
  logic [UNPACK_WIDTH-1:0][DELAY_MAX_W-1:0] plan_lane_base;
  logic [UNPACK_WIDTH-1:0][PAYLOAD_W-1:0] plan_lane_payload;

  always_comb begin
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      plan_lane_valid[k] = plan_lane_q[k].valid;
      plan_lane_offset[k] = plan_lane_q[k].offset;
      plan_lane_width_m1[k] = plan_lane_q[k].format.weight_w_m1;
      plan_lane_delay_w[k] = plan_lane_q[k].format.delay_w;
      plan_lane_signed[k] = plan_lane_q[k].format.is_signed;
      plan_lane_exponent[k] = plan_lane_q[k].format.exponent;
      plan_lane_base[k] = plan_lane_q[k].format.base_delay;
      plan_lane_payload[k] = plan_lane_q[k].payload;
    end
  end

  chw_syn_extract #(
      .LEARNING(LEARNING)
  ) u_extract (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .unpack_extract_advance       (syn_unpack_advance),
      .unpack_extract_valid         (plan_valid_q),
      .unpack_extract_slot          (plan_slot_q),
      .unpack_extract_bit           (plan_bit_q),
      .unpack_extract_desc          (plan_desc_q),
      .unpack_extract_desc_bit      (plan_desc_bit_q),
      .unpack_extract_lane_valid    (plan_lane_valid),
      .unpack_extract_offset        (plan_lane_offset),
      .unpack_extract_width_m1      (plan_lane_width_m1),
      .unpack_extract_delay_w       (plan_lane_delay_w),
      .unpack_extract_signed        (plan_lane_signed),
      .unpack_extract_exponent      (plan_lane_exponent),
      .unpack_extract_base          (plan_lane_base),
      .unpack_extract_payload       (plan_lane_payload),
      .rows_unpack_lead_copy        (rows_unpack_lead_copy),
      .rows_unpack_lead_data        (rows_unpack_lead_data),
      .rows_unpack_data             (rows_unpack_data),
      .extract_unpack_desc_valid    (desc_back),
      .extract_unpack_desc          (window_desc),
      .extract_unpack_window_valid  (window_valid),
      .extract_unpack_window_entries(window_entries),
      .unpack_weight_valid          (unpack_weight_valid),
      .unpack_weight_target         (unpack_weight_target),
      .unpack_weight_delay          (unpack_weight_delay),
      .unpack_weight_field          (unpack_weight_field),
      .unpack_weight_width_m1       (unpack_weight_width_m1),
      .unpack_weight_signed         (unpack_weight_signed),
      .unpack_weight_exponent       (unpack_weight_exponent),
      .unpack_weight_base           (unpack_weight_base),
      .unpack_weight_payload        (unpack_weight_payload),
      .unpack_learn_offset          (unpack_learn_offset),
      .unpack_learn_delay_w         (unpack_learn_delay_w)
  );

  // Entry positions and read ranges
  // The sweep rewrites each weight field in place, so it needs the plan's first bit and each
  // entry's offset from it, and each plan reads the bits from its origin up to the next cursor.
  // The sweep holds our plans of the next cycle where their bits may meet a batch it has not yet
  // merged, from registers only, so we give it a range that holds every such plan. A list in
  // progress moves less than a plan a cycle, so its next plan lies within two plans of this
  // cycle's origin. A new list's first plan lies there too when its list starts after the current
  // list's last plan and within a plan of that plan's start, and otherwise we hold it a cycle
  // ourselves, as we do after a pop.
  if (LEARNING) begin : g_learn
    localparam int unsigned PLAN_MAX_W = UNPACK_WIDTH * ENTRY_MAX_W + GROUP_DESC_W;
    localparam int unsigned PLAN_REACH = 2 * PLAN_MAX_W;

    if (PLAN_REACH >= 2 ** RANGE_LENGTH_W) begin : g_reach_check
      $error("chw_syn_unpack: the reach of two plans must fit the range length");
    end

    logic [RANGE_LENGTH_W-1:0] plan_length;
    logic [SYN_BIT_ADDR_W-1:0] plan_origin_q;
    logic [RANGE_LENGTH_W-1:0] plan_length_q;
    logic [SYN_BIT_ADDR_W-1:0] window_origin_q;
    logic [RANGE_LENGTH_W-1:0] window_length_q;
    logic plan_entries;

    // The length comes from the plan's offsets, which keeps a 20-bit subtract off the plan path
    assign plan_length = RANGE_LENGTH_W'(plan_desc_offset) +
        (plan_desc ? RANGE_LENGTH_W'(GROUP_DESC_W) : '0);

    always_ff @(posedge clk) begin
      if (syn_unpack_advance) begin
        plan_origin_q <= origin;
        plan_length_q <= plan_length;
        window_origin_q <= plan_origin_q;
        window_length_q <= plan_length_q;
        unpack_learn_origin <= window_origin_q;
        unpack_learn_length <= window_length_q;
      end
    end

    assign plan_entries = plan_lane_valid != '0;

    assign unpack_learn_plan_origin = origin;
    assign unpack_learn_plan_length = RANGE_LENGTH_W'(PLAN_REACH);
    assign unpack_learn_stage_valid = {window_entries, plan_entries};
    assign unpack_learn_stage_origin = {window_origin_q, plan_origin_q};
    assign unpack_learn_stage_length = {window_length_q, plan_length_q};

    // New list held a cycle
    // The head follows when it starts after the current group's next plan, which ends the list
    // whenever a new list is planned next, and within a plan of that plan's start. A head that
    // only just arrived, or the one behind a popped head, was not in this cycle's range.
    logic [SYN_BIT_ADDR_W-1:0] head_distance;
    logic head_follows;
    logic fresh_hold_q;

    assign head_distance = fetch_unpack_start - cursor_q;
    assign head_follows = (head_distance[SYN_BIT_ADDR_W-1:RANGE_LENGTH_W] == '0) &&
        (head_distance[RANGE_LENGTH_W-1:0] >= RANGE_LENGTH_W'(group_q.step)) &&
        (head_distance[RANGE_LENGTH_W-1:0] <= RANGE_LENGTH_W'(PLAN_REACH - PLAN_MAX_W));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_hold_q <= 1'b1;
      end else begin
        fresh_hold_q <= !fetch_unpack_valid || unpack_fetch_pop || (list_active_q && !head_follows);
      end
    end

    assign plan_hold = learn_unpack_hold || (syn_unpack_sweep && fresh && fresh_hold_q);
  end else begin : g_no_learn
    assign unpack_learn_origin = '0;
    assign unpack_learn_length = '0;
    assign unpack_learn_plan_origin = '0;
    assign unpack_learn_plan_length = '0;
    assign unpack_learn_stage_valid = '0;
    assign unpack_learn_stage_origin = '0;
    assign unpack_learn_stage_length = '0;

    logic unused_hold;
    assign unused_hold = learn_unpack_hold || syn_unpack_sweep || window_entries;
    assign plan_hold   = 1'b0;
  end

  assign unpack_syn_idle = !list_active_q && !desc_wait_q && !plan_valid_q && !window_valid &&
      (unpack_weight_valid == '0);

endmodule
