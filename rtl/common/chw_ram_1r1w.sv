// One-read, one-write RAM on a single clock, built from flops up to 4,096 bits and from
// fakeregfile_128x64 macros above that. Narrow words are packed several to a 64-bit macro row and
// written through the macro's bit mask, using the fewest lanes that reach the smallest macro count
// (a 2,048 x 16 bank is four words a row in four macros). Registered bank and lane selects steer
// the read data, which holds until the next read.

module chw_ram_1r1w #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     clk,
    input  logic                     read_en,
    input  logic [$clog2(DEPTH)-1:0] read_addr,
    output logic [        WIDTH-1:0] read_data,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] write_addr,
    input  logic [        WIDTH-1:0] write_data
);

  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned MACRO_WIDTH = 64;

  function automatic int unsigned banks_for(int unsigned lanes);
    return ((DEPTH + lanes - 1) / lanes + MACRO_ROWS - 1) / MACRO_ROWS;
  endfunction

  function automatic int unsigned pick_lanes();
    int unsigned best = 1;
    for (int unsigned lanes = 2; lanes * WIDTH <= MACRO_WIDTH; lanes = lanes * 2) begin
      if (banks_for(lanes) < banks_for(best)) begin
        best = lanes;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (DEPTH * WIDTH <= FLOP_BITS_MAX);
  localparam int unsigned LANES = USE_FLOPS ? 32'd1 : pick_lanes();
  localparam int unsigned LANE_SEL_W = unsigned'($clog2((LANES > 1) ? LANES : 2));
  localparam int unsigned LANE_WIDTH = (LANES > 1) ? MACRO_WIDTH / LANES : WIDTH;
  localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = banks_for(LANES);
  localparam int unsigned ROW_W = unsigned'($clog2(MACRO_ROWS));
  localparam int unsigned BANK_W = unsigned'($clog2((BANKS > 1) ? BANKS : 2));
  localparam int unsigned LANE_BITS = unsigned'($clog2(LANES));
  localparam int unsigned FULL_W = LANE_BITS + ROW_W + BANK_W;

  if (DEPTH < 2) begin : g_depth_check
    $error("chw_ram_1r1w: DEPTH must be at least 2");
  end

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[write_addr] <= write_data;
      end
      if (read_en) begin
        read_data_q <= mem[read_addr];
      end
    end

    assign read_data = read_data_q;

  end else begin : g_macros
    logic [FULL_W-1:0] read_full;
    logic [FULL_W-1:0] write_full;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_W-1:0] write_bank;
    logic [SLICES*MACRO_WIDTH-1:0] row_write_data;
    logic [SLICES*MACRO_WIDTH-1:0] row_write_mask;
    logic [BANKS-1:0][SLICES*MACRO_WIDTH-1:0] bank_read_data;
    logic [SLICES*MACRO_WIDTH-1:0] row_read_padded;

    // Address split: lane in the low bits, then row, then bank
    always_comb begin
      read_full = '0;
      read_full[$clog2(DEPTH)-1:0] = read_addr;
      write_full = '0;
      write_full[$clog2(DEPTH)-1:0] = write_addr;
    end

    assign read_row   = read_full[LANE_BITS+:ROW_W];
    assign write_row  = write_full[LANE_BITS+:ROW_W];
    assign read_bank  = (BANKS > 1) ? read_full[LANE_BITS+ROW_W+:BANK_W] : '0;
    assign write_bank = (BANKS > 1) ? write_full[LANE_BITS+ROW_W+:BANK_W] : '0;

    if (LANES > 1) begin : g_lanes
      logic [LANE_SEL_W-1:0] write_lane;
      logic [LANE_WIDTH-1:0] lane_write_data;

      assign write_lane = write_full[LANE_SEL_W-1:0];
      always_comb begin
        lane_write_data = '0;
        lane_write_data[WIDTH-1:0] = write_data;
      end
      assign row_write_data = {LANES{lane_write_data}};

      always_comb begin
        row_write_mask = '0;
        row_write_mask[write_lane*LANE_WIDTH+:LANE_WIDTH] = '1;
      end
    end else begin : g_no_lanes
      always_comb begin
        row_write_data = '0;
        row_write_data[WIDTH-1:0] = write_data;
      end
      assign row_write_mask = '1;
    end

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_read_enable;
      logic bank_write_enable;

      assign bank_read_enable  = read_en && (read_bank == BANK_W'(unsigned'(b)));
      assign bank_write_enable = write_en && (write_bank == BANK_W'(unsigned'(b)));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (bank_read_enable),
            .raddr_in (read_row),
            .rdata_out(bank_read_data[b][s*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (bank_write_enable),
            .waddr_in (write_row),
            .wdata_in (row_write_data[s*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (row_write_mask[s*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read selects
    // Not reset, because read_data means nothing before the first read.
    if (BANKS > 1) begin : g_bank_mux
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge clk) begin
        if (read_en) begin
          read_bank_q <= read_bank;
        end
      end

      assign row_read_padded = bank_read_data[read_bank_q];
    end else begin : g_single_bank
      assign row_read_padded = bank_read_data[0];
    end

    if (LANES > 1) begin : g_lane_mux
      logic [LANE_SEL_W-1:0] read_lane_q;
      logic [LANE_WIDTH-1:0] lane_read_padded;

      always_ff @(posedge clk) begin
        if (read_en) begin
          read_lane_q <= read_full[LANE_SEL_W-1:0];
        end
      end

      assign lane_read_padded = row_read_padded[read_lane_q*LANE_WIDTH+:LANE_WIDTH];
      assign read_data = lane_read_padded[WIDTH-1:0];
    end else begin : g_slice_mux
      assign read_data = row_read_padded[WIDTH-1:0];
    end
  end

endmodule
