// Single-port RAM, built from flops up to 4,096 bits and from ASAP7 macros above that. The macro is
// picked at elaboration as the one whose tiling of DEPTH x WIDTH takes the least area (fewer macros
// on a tie), then tiled in width slices and depth banks. Only the addressed bank is enabled, and a
// registered bank select steers the read data, which holds until the next read.

module chw_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     req_en,
    input  logic                     write_en,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] write_data,
    output logic [        WIDTH-1:0] read_data
);

  localparam int unsigned FLOP_BITS_MAX = 4096;

  // Macro catalogue
  // Areas are the LEF outlines in units of 0.01 um x 0.01 um.
  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_256X64 = 2;
  localparam int unsigned KIND_256X128 = 3;
  localparam int unsigned KIND_2048X39 = 4;
  localparam int unsigned KINDS = 5;

  function automatic int unsigned macro_rows(int unsigned kind);
    case (kind)
      KIND_2048X39: return 2048;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      KIND_256X256: return 256;
      KIND_256X64: return 64;
      KIND_256X128: return 128;
      KIND_2048X39: return 39;
      default: return WIDTH;
    endcase
  endfunction

  function automatic longint unsigned macro_area(int unsigned kind);
    case (kind)
      KIND_256X256: return 64'd3325 * 64'd8400;
      KIND_256X64: return 64'd1672 * 64'd4200;
      KIND_256X128: return 64'd1672 * 64'd8400;
      KIND_2048X39: return 64'd2033 * 64'd16660;
      default: return 64'd0;
    endcase
  endfunction

  function automatic int unsigned macro_tiles(int unsigned kind);
    return ((WIDTH + macro_width(kind) - 1) / macro_width(kind)) *
        ((DEPTH + macro_rows(kind) - 1) / macro_rows(kind));
  endfunction

  function automatic int unsigned pick_kind();
    int unsigned best = KIND_256X256;
    for (int unsigned kind = KIND_256X64; kind < KINDS; kind++) begin
      longint unsigned area = macro_area(kind) * macro_tiles(kind);
      longint unsigned best_area = macro_area(best) * macro_tiles(best);
      if (area < best_area || (area == best_area && macro_tiles(kind) < macro_tiles(best))) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = (DEPTH * WIDTH <= FLOP_BITS_MAX) ? KIND_FLOPS : pick_kind();
  localparam int unsigned MACRO_ROWS = macro_rows(KIND);
  localparam int unsigned MACRO_WIDTH = macro_width(KIND);
  localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned BANKS = (DEPTH + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam int unsigned ROW_W = unsigned'($clog2(MACRO_ROWS));
  localparam int unsigned BANK_W = unsigned'($clog2((BANKS > 1) ? BANKS : 2));

  if (DEPTH < 2) begin : g_depth_check
    $error("chw_ram_sp: DEPTH must be at least 2");
  end

  if (KIND == KIND_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk) begin
      if (req_en && write_en) begin
        mem[addr] <= write_data;
      end
      if (req_en && !write_en) begin
        read_data_q <= mem[addr];
      end
    end

    assign read_data = read_data_q;

  end else begin : g_macros
    logic [ROW_W+BANK_W-1:0] addr_full;
    logic [ROW_W-1:0] row;
    logic [BANK_W-1:0] bank;
    logic [SLICES*MACRO_WIDTH-1:0] write_data_full;
    logic [BANKS-1:0][SLICES*MACRO_WIDTH-1:0] bank_read_data;
    logic [SLICES*MACRO_WIDTH-1:0] read_data_padded;

    always_comb begin
      addr_full = '0;
      addr_full[$clog2(DEPTH)-1:0] = addr;
      write_data_full = '0;
      write_data_full[WIDTH-1:0] = write_data;
    end

    assign row  = addr_full[ROW_W-1:0];
    assign bank = (BANKS > 1) ? addr_full[ROW_W+:BANK_W] : '0;

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      logic bank_enable;

      assign bank_enable = req_en && (bank == BANK_W'(unsigned'(b)));

      for (genvar s = 0; s < SLICES; s++) begin : g_slice
        logic [MACRO_WIDTH-1:0] slice_write_data;
        logic [MACRO_WIDTH-1:0] slice_read_data;

        assign slice_write_data = write_data_full[s*MACRO_WIDTH+:MACRO_WIDTH];
        assign bank_read_data[b][s*MACRO_WIDTH+:MACRO_WIDTH] = slice_read_data;

        if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_en),
              .addr_in(row),
              .wd_in  (slice_write_data),
              .rd_out (slice_read_data)
          );
        end else if (KIND == KIND_256X64) begin : g_256x64
          fakeram_256x64 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_en),
              .addr_in(row),
              .wd_in  (slice_write_data),
              .rd_out (slice_read_data)
          );
        end else if (KIND == KIND_256X128) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_en),
              .addr_in(row),
              .wd_in  (slice_write_data),
              .rd_out (slice_read_data)
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (bank_enable),
              .we_in  (write_en),
              .addr_in(row),
              .wd_in  (slice_write_data),
              .rd_out (slice_read_data)
          );
        end
      end
    end

    // Read bank select
    // Not reset, because read_data means nothing before the first read.
    if (BANKS > 1) begin : g_read_mux
      logic [BANK_W-1:0] read_bank_q;

      always_ff @(posedge clk) begin
        if (req_en && !write_en) begin
          read_bank_q <= bank;
        end
      end

      assign read_data_padded = bank_read_data[read_bank_q];
    end else begin : g_single_bank
      assign read_data_padded = bank_read_data[0];
    end

    assign read_data = read_data_padded[WIDTH-1:0];
  end

endmodule
