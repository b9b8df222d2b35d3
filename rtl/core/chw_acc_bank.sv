// One dendritic accumulator bank: 128 rows by 16 slots, four slots per 64-bit word.
// Events wait in a FIFO that takes up to two entries a cycle, and a four-stage pipeline
// picks the operation, reads the word, adds with 16-bit saturation and writes it back at one
// event per cycle.
// Results still in flight are forwarded to a younger read of the same word, so back to back
// events to one neuron need no stall. Lane read-and-clear, management and the init sweep
// use the same pipeline, and the owner only issues them while the FIFO is empty.

module chw_acc_bank
  import chw_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Event pushes, the second only with the first
    input  logic                               steer_bank_push0_valid,
    input  logic        [   LANE_NEURON_W-1:0] steer_bank_push0_index,
    input  logic        [          SLOT_W-1:0] steer_bank_push0_slot,
    input  logic signed [           ACC_W-1:0] steer_bank_push0_value,
    input  logic                               steer_bank_push1_valid,
    input  logic        [   LANE_NEURON_W-1:0] steer_bank_push1_index,
    input  logic        [          SLOT_W-1:0] steer_bank_push1_slot,
    input  logic signed [           ACC_W-1:0] steer_bank_push1_value,
    output logic        [$clog2(FIFO_DEPTH):0] bank_steer_free,
    output logic                               bank_steer_room_one,
    output logic                               bank_steer_room_two,

    // Lane read-and-clear, the value leaves unregistered from stage 2
    input  logic                            lane_bank_valid,
    input  logic        [LANE_NEURON_W-1:0] lane_bank_index,
    input  logic        [       SLOT_W-1:0] lane_bank_slot,
    output logic                            bank_lane_valid,
    output logic signed [        ACC_W-1:0] bank_lane_value_s2,

    // Whole-word access for management and the init sweep
    input  logic                                    word_bank_valid,
    input  logic                                    word_bank_write,
    input  logic [LANE_NEURON_W+ACC_SLOT_SEL_W-1:0] word_bank_addr,
    input  logic [                 MGMT_DATA_W-1:0] word_bank_wdata,
    output logic                                    bank_word_rvalid,
    output logic [                 MGMT_DATA_W-1:0] bank_word_rdata,

    output logic bank_idle
);

  localparam int unsigned WORD_ADDR_W = LANE_NEURON_W + ACC_SLOT_SEL_W;
  localparam int unsigned WORDS = LANE_NEURONS * SLOTS / ACC_WORD_SLOTS;
  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned WORD_W = ACC_WORD_SLOTS * ACC_W;

  typedef struct packed {
    logic [LANE_NEURON_W-1:0] index;
    logic [SLOT_W-1:0]        slot;
    logic signed [ACC_W-1:0]  value;
  } fifo_entry_t;

  typedef enum logic [1:0] {
    OP_ADD   = 2'd0,
    OP_CLEAR = 2'd1,
    OP_WRITE = 2'd2,
    OP_READ  = 2'd3
  } op_kind_e;

  // Event FIFO
  fifo_entry_t fifo_mem_q[FIFO_DEPTH];
  logic [PTR_W-1:0] fifo_write_ptr_q;
  logic [PTR_W-1:0] fifo_read_ptr_q;
  logic [PTR_W:0] fifo_count_q;
  logic fifo_room_one_q;
  logic fifo_room_two_q;
  logic fifo_pop;

  assign bank_steer_free = FIFO_DEPTH[PTR_W:0] - fifo_count_q;
  assign bank_steer_room_one = fifo_room_one_q;
  assign bank_steer_room_two = fifo_room_two_q;

  // The entries are written whenever there is room, pushed or not, so the steering's take
  // decision reaches only the pointers and the count. A write into a free entry is harmless.
  always_ff @(posedge clk) begin
    if (fifo_room_one_q) begin
      fifo_mem_q[fifo_write_ptr_q] <= '{
          index: steer_bank_push0_index,
          slot: steer_bank_push0_slot,
          value: steer_bank_push0_value
      };
    end
    if (fifo_room_two_q) begin
      fifo_mem_q[PTR_W'(fifo_write_ptr_q+1'b1)] <= '{
          index: steer_bank_push1_index,
          slot: steer_bank_push1_slot,
          value: steer_bank_push1_value
      };
    end
  end

  // Count and rooms after none, one or two pushes
  // They are worked out ahead from the count and the pop, so the pushes, which come late from
  // the steering's take, only pick one of them.
  logic [2:0][PTR_W:0] count_after;
  logic [2:0] room_one_after;
  logic [2:0] room_two_after;
  logic [1:0] push_index;

  always_comb begin
    for (int p = 0; p < 3; p++) begin
      count_after[p] = fifo_count_q + (PTR_W + 1)'(unsigned'(p)) - (PTR_W + 1)'(fifo_pop);
      room_one_after[p] = count_after[p] < (PTR_W + 1)'(FIFO_DEPTH);
      room_two_after[p] = count_after[p] < (PTR_W + 1)'(FIFO_DEPTH - 1);
    end
  end

  assign push_index = steer_bank_push1_valid ? 2'd2 : {1'b0, steer_bank_push0_valid};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr_q <= '0;
      fifo_read_ptr_q <= '0;
      fifo_count_q <= '0;
      fifo_room_one_q <= 1'b1;
      fifo_room_two_q <= 1'b1;
    end else begin
      if (steer_bank_push0_valid) begin
        fifo_write_ptr_q <= fifo_write_ptr_q + (steer_bank_push1_valid ? PTR_W'(2) : PTR_W'(1));
      end
      if (fifo_pop) begin
        fifo_read_ptr_q <= PTR_W'(fifo_read_ptr_q + 1'b1);
      end
      fifo_count_q <= count_after[push_index];
      fifo_room_one_q <= room_one_after[push_index];
      fifo_room_two_q <= room_two_after[push_index];
    end
  end

  // Stage 0: pick the operation and read its word
  fifo_entry_t fifo_head;
  logic op_valid_s0;
  op_kind_e op_kind_s0;
  logic [WORD_ADDR_W-1:0] op_addr_s0;
  logic [ACC_SLOT_SEL_W-1:0] op_lane_s0;
  logic signed [ACC_W-1:0] op_value_s0;

  assign fifo_head = fifo_mem_q[fifo_read_ptr_q];
  assign fifo_pop  = !lane_bank_valid && !word_bank_valid && (fifo_count_q != '0);

  always_comb begin
    op_valid_s0 = 1'b1;
    op_kind_s0  = OP_ADD;
    op_addr_s0  = {fifo_head.index, fifo_head.slot[SLOT_W-1:ACC_SLOT_SEL_W]};
    op_lane_s0  = fifo_head.slot[ACC_SLOT_SEL_W-1:0];
    op_value_s0 = fifo_head.value;
    if (lane_bank_valid) begin
      op_kind_s0 = OP_CLEAR;
      op_addr_s0 = {lane_bank_index, lane_bank_slot[SLOT_W-1:ACC_SLOT_SEL_W]};
      op_lane_s0 = lane_bank_slot[ACC_SLOT_SEL_W-1:0];
    end else if (word_bank_valid) begin
      op_kind_s0 = word_bank_write ? OP_WRITE : OP_READ;
      op_addr_s0 = word_bank_addr;
    end else if (!fifo_pop) begin
      op_valid_s0 = 1'b0;
    end
  end

  // Stage 1: the read at the RAM
  // The read is registered in a copy of its own, so the RAM's pins see flops and the address
  // compares below load other flops.
  logic op_valid_s1;
  op_kind_e op_kind_s1;
  logic [WORD_ADDR_W-1:0] op_addr_s1;
  logic [ACC_SLOT_SEL_W-1:0] op_lane_s1;
  logic signed [ACC_W-1:0] op_value_s1;
  logic [WORD_W-1:0] op_wdata_s1;
  logic ram_read_en_s1;
  logic [WORD_ADDR_W-1:0] ram_read_addr_s1;
  logic [WORD_W-1:0] ram_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s1 <= 1'b0;
      ram_read_en_s1 <= 1'b0;
    end else begin
      op_valid_s1 <= op_valid_s0;
      ram_read_en_s1 <= op_valid_s0 && (op_kind_s0 != OP_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s0) begin
      op_kind_s1  <= op_kind_s0;
      op_addr_s1  <= op_addr_s0;
      op_lane_s1  <= op_lane_s0;
      op_value_s1 <= op_value_s0;
      op_wdata_s1 <= word_bank_wdata;
    end
    if (op_valid_s0 && (op_kind_s0 != OP_WRITE)) begin
      ram_read_addr_s1 <= op_addr_s0;
    end
  end

  logic ram_write_en;
  logic [WORD_ADDR_W-1:0] ram_write_addr;
  logic [WORD_W-1:0] ram_write_data;

  chw_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk(clk),
      .read_en(ram_read_en_s1),
      .read_addr(ram_read_addr_s1),
      .read_data(ram_read_data),
      .write_en(ram_write_en),
      .write_addr(ram_write_addr),
      .write_data(ram_write_data)
  );

  // Stage 2 registers
  logic op_valid_s2;
  op_kind_e op_kind_s2;
  logic [WORD_ADDR_W-1:0] op_addr_s2;
  logic [ACC_SLOT_SEL_W-1:0] op_lane_s2;
  logic signed [ACC_W-1:0] op_value_s2;
  logic [WORD_W-1:0] op_wdata_s2;
  logic forward_s3_s2;
  logic forward_s4_s2;
  logic forward_any_s2;
  logic forward_s3_s1;
  logic forward_s4_s1;

  // Stage 3 holds the word written this cycle, stage 4 the word written last cycle
  logic write_valid_s3;
  logic [WORD_ADDR_W-1:0] write_addr_s3;
  logic [WORD_W-1:0] write_data_s3;
  logic [WORD_W-1:0] write_data_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_s2 <= 1'b0;
    end else begin
      op_valid_s2 <= op_valid_s1;
    end
  end

  assign forward_s3_s1 = op_valid_s2 && (op_kind_s2 != OP_READ) && (op_addr_s2 == op_addr_s1);
  assign forward_s4_s1 = write_valid_s3 && (write_addr_s3 == op_addr_s1);

  // The RAM data's slot select has a flag of its own, so the word's select does not load it
  always_ff @(posedge clk) begin
    if (op_valid_s1) begin
      op_kind_s2 <= op_kind_s1;
      op_addr_s2 <= op_addr_s1;
      op_lane_s2 <= op_lane_s1;
      op_value_s2 <= op_value_s1;
      op_wdata_s2 <= op_wdata_s1;
      forward_s3_s2 <= forward_s3_s1;
      forward_s4_s2 <= forward_s4_s1;
      forward_any_s2 <= forward_s3_s1 || forward_s4_s1;
    end
  end

  // Stage 2: forward, then modify
  // The RAM returns old data for a word written in the cycle of the read, so both the
  // write under way now and the one of the previous cycle are forwarded. The address
  // matches are taken in stage 1 against the writes that will be in stages 3 and 4, which
  // keeps the compares off the add.
  logic [WORD_W-1:0] word_base_s2;
  logic signed [ACC_W-1:0] slot_forward_s2;
  logic signed [ACC_W-1:0] slot_read_s2;
  logic signed [ACC_W-1:0] slot_old_s2;
  logic signed [ACC_W-1:0] slot_sum_s2;
  logic slot_overflow_s2;
  logic signed [ACC_W-1:0] slot_new_s2;
  logic [ACC_WORD_SLOTS-1:0] lane_hit_s2;
  logic [WORD_W-1:0] word_new_s2;

  always_comb begin
    if (forward_s3_s2) begin
      word_base_s2 = write_data_s3;
    end else if (forward_s4_s2) begin
      word_base_s2 = write_data_s4;
    end else begin
      word_base_s2 = ram_read_data;
    end
  end

  // Lane's slot
  // The lane picks a 16-bit slot out of each source before the forward select, so the
  // flags drive one slot rather than the word, and the RAM data meets only one 2:1 mux.
  always_comb begin
    if (forward_s3_s2) begin
      slot_forward_s2 = write_data_s3[ACC_W*op_lane_s2+:ACC_W];
    end else begin
      slot_forward_s2 = write_data_s4[ACC_W*op_lane_s2+:ACC_W];
    end
  end

  assign slot_read_s2 = ram_read_data[ACC_W*op_lane_s2+:ACC_W];
  assign slot_old_s2 = forward_any_s2 ? slot_forward_s2 : slot_read_s2;

  // Saturating add
  // Overflow is taken from the operands' signs and the sum's sign, which matches sat_acc
  // and lets the saturated value be chosen before the carry settles.
  assign slot_sum_s2 = slot_old_s2 + op_value_s2;
  assign slot_overflow_s2 = (slot_old_s2[ACC_W-1] == op_value_s2[ACC_W-1])
      && (slot_sum_s2[ACC_W-1] != op_value_s2[ACC_W-1]);

  always_comb begin
    slot_new_s2 = slot_sum_s2;
    if (slot_overflow_s2) begin
      slot_new_s2 = {op_value_s2[ACC_W-1], {(ACC_W - 1) {!op_value_s2[ACC_W-1]}}};
    end
    if (op_kind_s2 == OP_CLEAR) begin
      slot_new_s2 = '0;
    end
  end

  // Insert into the word
  always_comb begin
    for (int lane = 0; lane < ACC_WORD_SLOTS; lane++) begin
      lane_hit_s2[lane] = (op_lane_s2 == ACC_SLOT_SEL_W'(lane)) && (op_kind_s2 != OP_WRITE);
    end
  end

  always_comb begin
    for (int lane = 0; lane < ACC_WORD_SLOTS; lane++) begin
      if (lane_hit_s2[lane]) begin
        word_new_s2[ACC_W*lane+:ACC_W] = slot_new_s2;
      end else if (op_kind_s2 == OP_WRITE) begin
        word_new_s2[ACC_W*lane+:ACC_W] = op_wdata_s2[ACC_W*lane+:ACC_W];
      end else begin
        word_new_s2[ACC_W*lane+:ACC_W] = word_base_s2[ACC_W*lane+:ACC_W];
      end
    end
  end

  assign bank_lane_value_s2 = slot_old_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s3   <= 1'b0;
      bank_lane_valid  <= 1'b0;
      bank_word_rvalid <= 1'b0;
    end else begin
      write_valid_s3   <= op_valid_s2 && (op_kind_s2 != OP_READ);
      bank_lane_valid  <= op_valid_s2 && (op_kind_s2 == OP_CLEAR);
      bank_word_rvalid <= op_valid_s2 && ((op_kind_s2 == OP_READ) || (op_kind_s2 == OP_WRITE));
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_s2 && (op_kind_s2 != OP_READ)) begin
      write_addr_s3 <= op_addr_s2;
      write_data_s3 <= word_new_s2;
    end
    if (write_valid_s3) begin
      write_data_s4 <= write_data_s3;
    end
    if (op_valid_s2 && (op_kind_s2 == OP_READ)) begin
      bank_word_rdata <= word_base_s2;
    end
  end

  // Stage 3: write back
  assign ram_write_en = write_valid_s3;
  assign ram_write_addr = write_addr_s3;
  assign ram_write_data = write_data_s3;

  assign bank_idle = (fifo_count_q == '0) && !op_valid_s1 && !op_valid_s2 && !write_valid_s3;

endmodule
