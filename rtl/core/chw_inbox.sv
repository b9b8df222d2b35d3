// Inbox: two spike buffers selected by flit parity, each a valid bitmap in flops and a payload RAM.
// A flit to an axon that is already valid in its buffer is a collision, and we keep the larger
// payload by a read-compare-write that holds the network interface for two cycles. Integrate walks
// the previous step's bitmap a word at a time, clears each word as it is loaded and hands the set
// axons to the synapse fetch in ascending order, once the buffer holds the flits the sequencer
// asks for. The payload RAMs take every access from registers, a cycle after it is chosen.

module chw_inbox
  import chw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Inbound spikes
    input  logic       ni_core_spike_valid,
    input  chw_spike_t ni_core_spike,
    output logic       core_ni_spike_ready,

    // Walk control
    input  logic               seq_syn_start,
    input  logic               syn_inbox_phase,
    input  logic               syn_inbox_parity,
    input  logic [COUNT_W-1:0] seq_syn_needed,
    input  logic               ni_core_mesh_in_reset,
    output logic               inbox_syn_busy,
    output logic               inbox_syn_walk_done,
    output logic [COUNT_W-1:0] inbox_syn_spikes,
    output logic [COUNT_W-1:0] inbox_syn_collisions,

    // Walked spikes
    output logic                 inbox_fetch_valid,
    output logic [   AXON_W-1:0] inbox_fetch_axon,
    output logic [PAYLOAD_W-1:0] inbox_fetch_payload,
    input  logic                 fetch_inbox_ready,

    // Management window WIN_INBOX
    input  logic                   mgmt_inbox_valid,
    input  logic                   mgmt_inbox_write,
    input  logic [       AXON_W:0] mgmt_inbox_addr,
    input  logic [MGMT_DATA_W-1:0] mgmt_inbox_wdata,
    output logic                   inbox_mgmt_ready,
    output logic                   inbox_mgmt_rvalid,
    output logic [MGMT_DATA_W-1:0] inbox_mgmt_rdata,
    input  logic                   mgmt_inbox_clear,

    // Walked words for the pre trace histories, learning build only
    output logic                         inbox_learn_word_valid,
    output logic [AXON_WORD_INDEX_W-1:0] inbox_learn_word_index,
    output logic [   AXON_WORD_BITS-1:0] inbox_learn_word_bits,
    input  logic                         learn_inbox_stall
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned WORD_BITS = AXON_WORD_BITS;
  localparam int unsigned WORDS = AXONS / WORD_BITS;
  localparam int unsigned WORD_INDEX_W = AXON_WORD_INDEX_W;
  localparam int unsigned BIT_SEL_W = $clog2(WORD_BITS);

  // Bitmaps and counters
  logic [BUFFERS-1:0][WORDS-1:0][WORD_BITS-1:0] valid_q;
  logic [BUFFERS-1:0][COUNT_W-1:0] accepted_q;
  logic [BUFFERS-1:0][COUNT_W-1:0] stored_q;
  logic [BUFFERS-1:0][COUNT_W-1:0] collisions_q;

  // Payload RAM ports
  logic [BUFFERS-1:0] ram_req;
  logic [BUFFERS-1:0] ram_write;
  logic [BUFFERS-1:0][AXON_W-1:0] ram_addr;
  logic [BUFFERS-1:0][PAYLOAD_W-1:0] ram_write_data;
  logic [BUFFERS-1:0][PAYLOAD_W-1:0] ram_read_data;
  logic [BUFFERS-1:0] ram_req_q;
  logic [BUFFERS-1:0] ram_write_q;
  logic [BUFFERS-1:0][AXON_W-1:0] ram_addr_q;
  logic [BUFFERS-1:0][PAYLOAD_W-1:0] ram_write_data_q;

  // Walk state
  logic walk_wait_q;
  logic walking_q;
  logic walk_parity_q;
  logic [WORD_INDEX_W-1:0] walk_next_word_q;
  logic [WORD_INDEX_W-1:0] walk_word_q;
  logic walk_loaded_all_q;
  logic [WORD_BITS-1:0] walk_bits_q;

  // Collision read-compare-write
  logic collide_wait_q;
  logic collide_q;
  logic collide_parity_q;
  logic [AXON_W-1:0] collide_axon_q;
  logic [PAYLOAD_W-1:0] collide_payload_q;

  // Management
  logic mgmt_take;
  logic mgmt_wait_q;
  logic mgmt_read_wait_q;
  logic mgmt_read_q;
  logic mgmt_buffer_q;
  logic mgmt_valid_bit_q;

  // Arrivals
  logic arrive_parity;
  logic arrive_bit;
  logic arrive_take;
  logic arrive_collides;
  logic walk_ready;

  // Needed count reached, per buffer
  logic [BUFFERS-1:0] reached_q;
  logic needed_zero;

  // No port takes a transfer until the first cycle after reset
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign inbox_mgmt_ready = live_q && !syn_inbox_phase && !inbox_syn_busy && !collide_wait_q &&
      !collide_q && !mgmt_wait_q && !mgmt_inbox_clear;
  assign mgmt_take = mgmt_inbox_valid && inbox_mgmt_ready;

  assign arrive_parity = ni_core_spike.parity;
  assign arrive_bit = valid_q[arrive_parity][ni_core_spike.axon[AXON_W-1-:WORD_INDEX_W]]
      [ni_core_spike.axon[BIT_SEL_W-1:0]];

  // The walked buffer takes no flit from the moment it holds the needed count until its walk is
  // over, so an extra flit can never slip behind the walk. The other parity goes on meanwhile.
  assign needed_zero = seq_syn_needed == '0;
  assign walk_ready = walk_wait_q && (reached_q[walk_parity_q] || needed_zero);
  assign core_ni_spike_ready = live_q && !collide_wait_q && !collide_q && !mgmt_take &&
      !mgmt_inbox_clear &&
      !((walking_q || walk_ready) && (arrive_parity == walk_parity_q));
  assign arrive_take = ni_core_spike_valid && core_ni_spike_ready;
  assign arrive_collides = arrive_take && arrive_bit;

  // Walk issue
  logic walk_start;
  logic issue_ok;
  logic issue;
  logic [BIT_SEL_W-1:0] issue_bit;
  logic [WORD_BITS-1:0] walk_bits_after;
  logic walk_load;
  logic walk_finish;

  // Walk output queue
  // A walked payload lands two cycles after its read, so the output is a queue of three that
  // also counts the two reads in flight, which keeps one issue a cycle under a ready fetch.
  localparam int unsigned OUT_DEPTH = 3;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_INDEX_W = $clog2(OUT_DEPTH);

  logic issue_wait_q;
  logic issue_land_q;
  logic [AXON_W-1:0] issue_wait_axon_q;
  logic [AXON_W-1:0] issue_land_axon_q;
  logic [OUT_DEPTH-1:0][AXON_W-1:0] out_axon_q;
  logic [OUT_DEPTH-1:0][PAYLOAD_W-1:0] out_payload_q;
  logic [OUT_INDEX_W-1:0] out_head_q;
  logic [OUT_INDEX_W-1:0] out_tail_q;
  logic [OUT_COUNT_W-1:0] out_count_q;
  logic out_pop;
  logic [OUT_COUNT_W-1:0] out_in_flight;

  assign out_pop = (out_count_q != '0) && fetch_inbox_ready;
  assign out_in_flight = out_count_q + OUT_COUNT_W'(issue_wait_q) + OUT_COUNT_W'(issue_land_q);

  assign walk_start = walk_ready && !collide_wait_q && !collide_q;
  assign issue_ok = (out_in_flight < OUT_COUNT_W'(OUT_DEPTH)) || out_pop;

  always_comb begin
    issue_bit = '0;
    for (int i = WORD_BITS - 1; i >= 0; i--) begin
      if (walk_bits_q[i]) begin
        issue_bit = BIT_SEL_W'(i);
      end
    end
  end

  // An issue clears the lowest set bit, which keeps the bits that have a set bit below them. The
  // bits below are found by a prefix OR in six doubling steps, where a decrement would ripple
  // through the word.
  logic [WORD_BITS-1:0] walk_bits_below;

  always_comb begin
    walk_bits_below = walk_bits_q << 1;
    for (int step = 1; step < WORD_BITS; step = 2 * step) begin
      walk_bits_below = walk_bits_below | (walk_bits_below << step);
    end
  end

  assign issue = walking_q && issue_ok && (walk_bits_q != '0);
  assign walk_bits_after = issue ? (walk_bits_q & walk_bits_below) : walk_bits_q;
  assign walk_load = walking_q && (walk_bits_after == '0) && !walk_loaded_all_q &&
      !learn_inbox_stall;
  assign walk_finish = walking_q && walk_loaded_all_q && (walk_bits_q == '0) &&
      !issue_wait_q && !issue_land_q &&
      ((out_count_q == '0) || ((out_count_q == OUT_COUNT_W'(1)) && fetch_inbox_ready));

  // Payload RAM requests
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      ram_req[b] = 1'b0;
      ram_write[b] = 1'b0;
      ram_addr[b] = ni_core_spike.axon;
      ram_write_data[b] = ni_core_spike.payload;

      if (collide_q && (collide_parity_q == b[0])) begin
        ram_req[b] = ram_read_data[b] < collide_payload_q;
        ram_write[b] = 1'b1;
        ram_addr[b] = collide_axon_q;
        ram_write_data[b] = collide_payload_q;
      end else if (mgmt_take && (mgmt_inbox_addr[AXON_W] == b[0])) begin
        ram_req[b] = 1'b1;
        ram_write[b] = mgmt_inbox_write;
        ram_addr[b] = mgmt_inbox_addr[AXON_W-1:0];
        ram_write_data[b] = mgmt_inbox_wdata[PAYLOAD_W-1:0];
      end else if (issue && (walk_parity_q == b[0])) begin
        ram_req[b]  = 1'b1;
        ram_addr[b] = {walk_word_q, issue_bit};
      end else if (arrive_take && (arrive_parity == b[0])) begin
        ram_req[b]   = 1'b1;
        ram_write[b] = !arrive_bit;
      end
    end
  end

  // Port stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_req_q   <= '0;
      ram_write_q <= '0;
    end else begin
      ram_req_q   <= ram_req;
      ram_write_q <= ram_req & ram_write;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BUFFERS; b++) begin
      if (ram_req[b]) begin
        ram_addr_q[b] <= ram_addr[b];
      end
      if (ram_req[b] && ram_write[b]) begin
        ram_write_data_q[b] <= ram_write_data[b];
      end
    end
  end

  for (genvar b = 0; b < BUFFERS; b++) begin : g_payload
    chw_ram_sp #(
        .DEPTH(AXONS),
        .WIDTH(PAYLOAD_W)
    ) u_payload_ram (
        .clk       (clk),
        .req_en    (ram_req_q[b]),
        .write_en  (ram_write_q[b]),
        .addr      (ram_addr_q[b]),
        .write_data(ram_write_data_q[b]),
        .read_data (ram_read_data[b])
    );
  end

  // Bitmaps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (mgmt_inbox_clear) begin
      valid_q <= '0;
    end else begin
      if (walk_load) begin
        valid_q[walk_parity_q][walk_next_word_q] <= '0;
      end
      if (arrive_take) begin
        valid_q[arrive_parity][ni_core_spike.axon[AXON_W-1-:WORD_INDEX_W]]
            [ni_core_spike.axon[BIT_SEL_W-1:0]] <= 1'b1;
      end
      if (mgmt_take && mgmt_inbox_write) begin
        valid_q[mgmt_inbox_addr[AXON_W]][mgmt_inbox_addr[AXON_W-1-:WORD_INDEX_W]]
            [mgmt_inbox_addr[BIT_SEL_W-1:0]] <= mgmt_inbox_wdata[PAYLOAD_W];
      end
    end
  end

  // Buffer counters
  // The accepted count is what the needed count is compared with, and the flits it holds are also
  // in a delivered count that a release adds to the needed count, so only the walk and a mesh
  // reset, which clears the needed count too, restart it. The init empties the buffers and
  // restarts the stored count, which the walk reports as the spikes integrated.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= '0;
      stored_q <= '0;
      collisions_q <= '0;
      inbox_syn_spikes <= '0;
      inbox_syn_collisions <= '0;
    end else begin
      if (walk_start) begin
        inbox_syn_spikes <= stored_q[walk_parity_q];
        inbox_syn_collisions <= collisions_q[walk_parity_q];
        accepted_q[walk_parity_q] <= '0;
        stored_q[walk_parity_q] <= '0;
        collisions_q[walk_parity_q] <= '0;
      end
      if (arrive_take) begin
        accepted_q[arrive_parity] <= accepted_q[arrive_parity] + COUNT_W'(1);
        stored_q[arrive_parity]   <= stored_q[arrive_parity] + COUNT_W'(1);
      end
      // A collision is counted from the collision stage, two cycles later, because the buffer's
      // valid bit settles late. No walk starts while a collision is under way.
      if (collide_q) begin
        collisions_q[collide_parity_q] <= collisions_q[collide_parity_q] + COUNT_W'(1);
      end
      if (ni_core_mesh_in_reset) begin
        accepted_q <= '0;
      end
      if (mgmt_inbox_clear) begin
        stored_q <= '0;
        collisions_q <= '0;
      end
    end
  end

  // The compare of each accepted count with the needed count is registered, which keeps a 32-bit
  // compare out of the flit ready. We work it out from the next accepted count. The needed count
  // changes only while no walk waits, but for its clear on a mesh reset, which the zero test sees
  // in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reached_q <= '1;
    end else begin
      for (int b = 0; b < BUFFERS; b++) begin
        if (arrive_take && (arrive_parity == b[0])) begin
          reached_q[b] <= ((COUNT_W + 1)'(accepted_q[b]) + (COUNT_W + 1)'(1)) >=
              (COUNT_W + 1)'(seq_syn_needed);
        end else if (walk_start && (walk_parity_q == b[0])) begin
          reached_q[b] <= needed_zero;
        end else begin
          reached_q[b] <= accepted_q[b] >= seq_syn_needed;
        end
      end
    end
  end

  // Collision stages, the read at the RAM and then the compare
  // A collision still in these stages when the init clears the buffers is dropped with them, so it
  // is neither counted nor written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collide_wait_q <= 1'b0;
      collide_q <= 1'b0;
    end else begin
      collide_wait_q <= arrive_collides;
      collide_q <= collide_wait_q && !mgmt_inbox_clear;
    end
  end

  // Every flit taken is held here, because the valid bit that tells a collision settles late. No
  // flit is taken while a collision waits, so its own record stays.
  always_ff @(posedge clk) begin
    if (arrive_take) begin
      collide_parity_q <= arrive_parity;
      collide_axon_q <= ni_core_spike.axon;
      collide_payload_q <= ni_core_spike.payload;
    end
  end

  // Walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_wait_q <= 1'b0;
      walking_q <= 1'b0;
      walk_parity_q <= 1'b0;
      walk_next_word_q <= '0;
      walk_word_q <= '0;
      walk_loaded_all_q <= 1'b0;
      walk_bits_q <= '0;
    end else begin
      if (seq_syn_start) begin
        walk_wait_q   <= 1'b1;
        walk_parity_q <= syn_inbox_parity;
      end else if (walk_start) begin
        walk_wait_q <= 1'b0;
        walking_q <= 1'b1;
        walk_next_word_q <= '0;
        walk_loaded_all_q <= 1'b0;
        walk_bits_q <= '0;
      end else if (walk_finish) begin
        walking_q <= 1'b0;
      end else if (walking_q) begin
        walk_bits_q <= walk_bits_after;
        if (walk_load) begin
          walk_bits_q <= valid_q[walk_parity_q][walk_next_word_q];
          walk_word_q <= walk_next_word_q;
          walk_next_word_q <= walk_next_word_q + WORD_INDEX_W'(1);
          walk_loaded_all_q <= (walk_next_word_q == WORD_INDEX_W'(WORDS - 1));
        end
      end
    end
  end

  // Walk output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_wait_q <= 1'b0;
      issue_land_q <= 1'b0;
      out_head_q   <= '0;
      out_tail_q   <= '0;
      out_count_q  <= '0;
    end else begin
      issue_wait_q <= issue;
      issue_land_q <= issue_wait_q;
      if (issue_land_q) begin
        out_tail_q <= (out_tail_q == OUT_INDEX_W'(OUT_DEPTH - 1)) ? '0 : out_tail_q + 1'b1;
      end
      if (out_pop) begin
        out_head_q <= (out_head_q == OUT_INDEX_W'(OUT_DEPTH - 1)) ? '0 : out_head_q + 1'b1;
      end
      out_count_q <= out_count_q + OUT_COUNT_W'(issue_land_q) - OUT_COUNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      issue_wait_axon_q <= {walk_word_q, issue_bit};
    end
    if (issue_wait_q) begin
      issue_land_axon_q <= issue_wait_axon_q;
    end
    if (issue_land_q) begin
      out_axon_q[out_tail_q] <= issue_land_axon_q;
      out_payload_q[out_tail_q] <= ram_read_data[walk_parity_q];
    end
  end

  assign inbox_fetch_valid = out_count_q != '0;
  assign inbox_fetch_axon = out_axon_q[out_head_q];
  assign inbox_fetch_payload = out_payload_q[out_head_q];
  assign inbox_syn_busy = walk_wait_q || walking_q;
  assign inbox_syn_walk_done = walk_finish;
  assign inbox_learn_word_valid = walk_load;
  assign inbox_learn_word_index = walk_next_word_q;
  assign inbox_learn_word_bits = valid_q[walk_parity_q][walk_next_word_q];

  // Management response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inbox_mgmt_rvalid <= 1'b0;
      mgmt_wait_q <= 1'b0;
      mgmt_read_wait_q <= 1'b0;
      mgmt_read_q <= 1'b0;
      mgmt_buffer_q <= 1'b0;
      mgmt_valid_bit_q <= 1'b0;
    end else begin
      mgmt_wait_q <= mgmt_take;
      mgmt_read_wait_q <= mgmt_take && !mgmt_inbox_write;
      inbox_mgmt_rvalid <= mgmt_wait_q;
      mgmt_read_q <= mgmt_read_wait_q;
      if (mgmt_take) begin
        mgmt_buffer_q <= mgmt_inbox_addr[AXON_W];
        mgmt_valid_bit_q <= valid_q[mgmt_inbox_addr[AXON_W]]
            [mgmt_inbox_addr[AXON_W-1-:WORD_INDEX_W]][mgmt_inbox_addr[BIT_SEL_W-1:0]];
      end
    end
  end

  // The walk clears only the valid bits, so a payload whose bit is clear reads as 0.
  assign inbox_mgmt_rdata = (mgmt_read_q && mgmt_valid_bit_q) ?
      MGMT_DATA_W'({1'b1, ram_read_data[mgmt_buffer_q]}) : '0;

endmodule
