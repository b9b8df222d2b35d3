// Dendritic accumulators: eight banks, neuron n in bank (n + n div 8) mod 8 at row n div 8, taking
// up to four synapse events a cycle into the bank FIFOs in stream order. We take the longest
// prefix in which no bank gets more than two entries or more than its free room, so the order of
// the adds into one slot never depends on timing. In update cycle j every bank reads and clears
// row j, and a rotator hands bank (i + j) mod 8 to lane i.

module chw_dendrite_acc
  import chw_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // Synapse events
    input  logic           [  UNPACK_WIDTH-1:0] syn_acc_valid,
    input  chw_syn_event_t [  UNPACK_WIDTH-1:0] syn_acc_event,
    output logic           [UNPACK_TAKEN_W-1:0] acc_syn_taken,

    // Phase tracking
    input  logic seq_syn_start,
    input  logic syn_seq_done,
    output logic acc_seq_idle,

    // Lane read-and-clear, the values return three cycles after the request
    input  logic                                lanes_acc_read_valid,
    input  logic [LANE_NEURON_W-1:0]            lanes_acc_read_index,
    input  logic [       SLOT_W-1:0]            lanes_acc_read_slot,
    output logic                                acc_lanes_read_valid,
    output logic [        LANES-1:0][ACC_W-1:0] acc_lanes_read_value,

    // Management window WIN_ACC
    input  logic                             mgmt_acc_valid,
    input  logic                             mgmt_acc_write,
    input  logic [$clog2(WIN_ACC_WORDS)-1:0] mgmt_acc_addr,
    input  logic [          MGMT_DATA_W-1:0] mgmt_acc_wdata,
    output logic                             acc_mgmt_ready,
    output logic                             acc_mgmt_rvalid,
    output logic [          MGMT_DATA_W-1:0] acc_mgmt_rdata,

    // Init command: every word cleared
    input  logic mgmt_acc_init,
    output logic acc_mgmt_init_busy
);

  localparam int unsigned ACC_MGMT_ADDR_W = $clog2(WIN_ACC_WORDS);
  localparam int unsigned WORD_ADDR_W = LANE_NEURON_W + ACC_SLOT_SEL_W;
  localparam int unsigned FREE_W = $clog2(FIFO_DEPTH) + 1;

  // Bank of a neuron, one-hot, from the low six bits of its number
  function automatic logic [LANES-1:0] neuron_bank(logic [2*LANE_W-1:0] neuron_low);
    return LANES'(1) << LANE_W'(neuron_low[LANE_W-1:0] + neuron_low[2*LANE_W-1:LANE_W]);
  endfunction

  // Bank of each entry, one-hot, and its rank among the entries of that bank
  // The bank rooms are registered flags, so the take decision starts from the events and flops.
  logic [UNPACK_WIDTH-1:0][LANES-1:0] entry_bank;
  logic [UNPACK_WIDTH-1:0] entry_first;
  logic [UNPACK_WIDTH-1:0] entry_second;
  logic [LANES-1:0] bank_room_one;
  logic [LANES-1:0] bank_room_two;
  logic [LANES-1:0][FREE_W-1:0] bank_free;
  logic [UNPACK_WIDTH-1:0] entry_fits;
  logic unused_free;

  // The free counts are left for the bound checker
  assign unused_free = ^bank_free;

  always_comb begin
    for (int j = 0; j < UNPACK_WIDTH; j++) begin
      entry_bank[j] = neuron_bank(syn_acc_event[j].neuron[2*LANE_W-1:0]);
    end
    for (int j = 0; j < UNPACK_WIDTH; j++) begin
      int unsigned earlier;
      earlier = 0;
      for (int i = 0; i < j; i++) begin
        if ((entry_bank[i] & entry_bank[j]) != '0) begin
          earlier++;
        end
      end
      entry_first[j] = earlier == 0;
      entry_second[j] = earlier == 1;
      entry_fits[j] = syn_acc_valid[j] &&
          ((entry_first[j] && ((entry_bank[j] & bank_room_one) != '0)) ||
           (entry_second[j] && ((entry_bank[j] & bank_room_two) != '0)));
    end
  end

  // Taken prefix, up to the first entry that does not fit
  always_comb begin
    acc_syn_taken = UNPACK_TAKEN_W'(UNPACK_WIDTH);
    for (int j = UNPACK_WIDTH - 1; j >= 0; j--) begin
      if (!entry_fits[j]) begin
        acc_syn_taken = UNPACK_TAKEN_W'(j);
      end
    end
  end

  // Steering into two push ports per bank
  // The events are picked by bank and rank alone, and only the valids wait for the take.
  logic [UNPACK_WIDTH-1:0] entry_taken;
  logic [LANES-1:0] push0_valid;
  logic [LANES-1:0] push1_valid;
  chw_syn_event_t [LANES-1:0] push0_event;
  chw_syn_event_t [LANES-1:0] push1_event;

  always_comb begin
    for (int j = 0; j < UNPACK_WIDTH; j++) begin
      entry_taken[j] = UNPACK_TAKEN_W'(j) < acc_syn_taken;
    end
    for (int b = 0; b < LANES; b++) begin
      push0_valid[b] = 1'b0;
      push1_valid[b] = 1'b0;
      push0_event[b] = syn_acc_event[0];
      push1_event[b] = syn_acc_event[1];
      for (int j = UNPACK_WIDTH - 1; j >= 0; j--) begin
        if (entry_bank[j][b] && entry_first[j]) begin
          push0_valid[b] = entry_taken[j];
          push0_event[b] = syn_acc_event[j];
        end
        if (entry_bank[j][b] && entry_second[j]) begin
          push1_valid[b] = entry_taken[j];
          push1_event[b] = syn_acc_event[j];
        end
      end
    end
  end

  // Phase tracking
  logic integrating_q;
  logic [LANES-1:0] bank_idle;
  logic banks_idle;

  assign banks_idle = &bank_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integrating_q <= 1'b0;
    end else if (seq_syn_start || syn_seq_done) begin
      integrating_q <= seq_syn_start;
    end
  end

  // Init sweep
  logic init_busy;
  logic [WORD_ADDR_W-1:0] init_addr;

  chw_sweep_count #(
      .COUNT(2 ** WORD_ADDR_W)
  ) u_init_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .sweep_start(mgmt_acc_init && !init_busy),
      .sweep_busy (init_busy),
      .sweep_index(init_addr)
  );

  assign acc_mgmt_init_busy = init_busy;
  assign acc_seq_idle = banks_idle && !init_busy;

  // Management decode: word 4n + k is slots 4k..4k+3 of neuron n
  logic [NEURON_W-1:0] mgmt_neuron;
  logic [LANE_W-1:0] mgmt_bank;
  logic [WORD_ADDR_W-1:0] mgmt_word;
  logic mgmt_accept;

  assign mgmt_neuron = mgmt_acc_addr[ACC_MGMT_ADDR_W-1:ACC_SLOT_SEL_W];
  assign mgmt_bank = LANE_W'(mgmt_neuron[LANE_W-1:0] + mgmt_neuron[2*LANE_W-1:LANE_W]);
  assign mgmt_word = {mgmt_neuron[NEURON_W-1:LANE_W], mgmt_acc_addr[ACC_SLOT_SEL_W-1:0]};
  assign acc_mgmt_ready = !integrating_q && !seq_syn_start && !init_busy &&
      !lanes_acc_read_valid && banks_idle;
  assign mgmt_accept = mgmt_acc_valid && acc_mgmt_ready;

  // Banks
  logic [LANES-1:0] bank_lane_valid;
  logic signed [LANES-1:0][ACC_W-1:0] bank_lane_value_s2;
  logic [LANES-1:0] bank_word_rvalid;
  logic [LANES-1:0][MGMT_DATA_W-1:0] bank_word_rdata;

  for (genvar b = 0; b < LANES; b++) begin : g_bank
    logic word_valid;
    logic word_write;
    logic [WORD_ADDR_W-1:0] word_addr;

    assign word_valid = init_busy || (mgmt_accept && (mgmt_bank == LANE_W'(b)));
    assign word_write = init_busy || mgmt_acc_write;
    assign word_addr  = init_busy ? init_addr : mgmt_word;

    chw_acc_bank #(
        .FIFO_DEPTH(FIFO_DEPTH)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .steer_bank_push0_valid(push0_valid[b]),
        .steer_bank_push0_index(push0_event[b].neuron[NEURON_W-1:LANE_W]),
        .steer_bank_push0_slot(push0_event[b].slot),
        .steer_bank_push0_value(push0_event[b].value),
        .steer_bank_push1_valid(push1_valid[b]),
        .steer_bank_push1_index(push1_event[b].neuron[NEURON_W-1:LANE_W]),
        .steer_bank_push1_slot(push1_event[b].slot),
        .steer_bank_push1_value(push1_event[b].value),
        .bank_steer_free(bank_free[b]),
        .bank_steer_room_one(bank_room_one[b]),
        .bank_steer_room_two(bank_room_two[b]),
        .lane_bank_valid(lanes_acc_read_valid),
        .lane_bank_index(lanes_acc_read_index),
        .lane_bank_slot(lanes_acc_read_slot),
        .bank_lane_valid(bank_lane_valid[b]),
        .bank_lane_value_s2(bank_lane_value_s2[b]),
        .word_bank_valid(word_valid),
        .word_bank_write(word_write),
        .word_bank_addr(word_addr),
        .word_bank_wdata(init_busy ? '0 : mgmt_acc_wdata),
        .bank_word_rvalid(bank_word_rvalid[b]),
        .bank_word_rdata(bank_word_rdata[b]),
        .bank_idle(bank_idle[b])
    );
  end

  // Rotator
  // The row's low bits follow the read down to stage 2, where the values are rotated ahead of
  // the output register, so the lanes see flops.
  logic lane_read_s1;
  logic lane_read_s2;
  logic [LANE_W-1:0] lane_rotate_s1;
  logic [LANE_W-1:0] lane_rotate_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_read_s1 <= 1'b0;
      lane_read_s2 <= 1'b0;
    end else begin
      lane_read_s1 <= lanes_acc_read_valid;
      lane_read_s2 <= lane_read_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (lanes_acc_read_valid) begin
      lane_rotate_s1 <= lanes_acc_read_index[LANE_W-1:0];
    end
    if (lane_read_s1) begin
      lane_rotate_s2 <= lane_rotate_s1;
    end
    if (lane_read_s2) begin
      for (int i = 0; i < LANES; i++) begin
        acc_lanes_read_value[i] <= bank_lane_value_s2[LANE_W'(i)+lane_rotate_s2];
      end
    end
  end

  assign acc_lanes_read_valid = &bank_lane_valid;

  // Management response
  // The init sweep also answers through the banks, so its pulses are masked here.
  logic init_answer_q;
  logic init_answer_s2;
  logic init_answer_s3;
  logic [LANE_W-1:0] mgmt_bank_q;
  logic [LANE_W-1:0] mgmt_bank_s2;
  logic [LANE_W-1:0] mgmt_bank_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_answer_q  <= 1'b0;
      init_answer_s2 <= 1'b0;
      init_answer_s3 <= 1'b0;
    end else begin
      init_answer_q  <= init_busy;
      init_answer_s2 <= init_answer_q;
      init_answer_s3 <= init_answer_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (mgmt_accept) begin
      mgmt_bank_q <= mgmt_bank;
    end
    mgmt_bank_s2 <= mgmt_bank_q;
    mgmt_bank_s3 <= mgmt_bank_s2;
  end

  assign acc_mgmt_rvalid = (|bank_word_rvalid) && !init_answer_s3;
  assign acc_mgmt_rdata  = bank_word_rdata[mgmt_bank_s3];

endmodule
