// Backdoor of chw_ram_1r1w: copies the flops or the register-file tiles to and from the memory's image
`timescale 1ns / 1ps

module chw_ram_1r1w_backdoor #(
    parameter int unsigned DEPTH      = 128,
    parameter int unsigned WIDTH      = 64,
    parameter bit          USE_FLOPS  = 1'b1,
    parameter int unsigned LANES      = 1,
    parameter int unsigned LANE_WIDTH = 64,
    parameter int unsigned SLICES     = 1,
    parameter int unsigned BANKS      = 1,
    parameter int unsigned MACRO_ROWS = 128
) ();

  import chw_backdoor_pkg::*;

  localparam int unsigned MACRO_WIDTH = 64;

  string path;

  initial begin
    path = $sformatf("%m");
    add_memory(path, DEPTH, WIDTH);
  end

  if (SLICES * MACRO_WIDTH > IMAGE_W || WIDTH > IMAGE_W) begin : g_width_check
    $error("chw_ram_1r1w_backdoor: a word of %0d bits is wider than the image", WIDTH);
  end

  // The generate names differ from the wrapper's, whose blocks the copies reach by upward names
  if (USE_FLOPS) begin : g_flop_copy
    initial add_server();

    always @(fetch_request) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        images[path][index] = '0;
        images[path][index][WIDTH-1:0] = g_flops.mem[index];
      end
      served_one();
    end

    always @(store_request) begin
      if (dirty[path]) begin
        for (int unsigned index = 0; index < DEPTH; index++) g_flops.mem[index] = images[path][index][WIDTH-1:0];
      end
      served_one();
    end

  end else begin : g_macro_copy
    // Word index = (bank * MACRO_ROWS + row) * LANES + lane. Narrow words share a row in lanes and
    // take one slice, and wide words take a row of every slice.
    for (genvar b = 0; b < BANKS; b++) begin : g_bank_copy
      for (genvar s = 0; s < SLICES; s++) begin : g_slice_copy
        if (LANES > 1) begin : g_row_part
          function automatic logic [WIDTH-1:0] read_word(input int unsigned row, input int unsigned lane);
            return g_macros.g_bank[b].g_slice[s].u_macro.mem[row][lane*LANE_WIDTH+:WIDTH];
          endfunction

          function automatic void write_word(input int unsigned row, input int unsigned lane,
                                             input logic [WIDTH-1:0] value);
            g_macros.g_bank[b].g_slice[s].u_macro.mem[row][lane*LANE_WIDTH+:WIDTH] = value;
          endfunction
        end else begin : g_row_part
          function automatic logic [MACRO_WIDTH-1:0] read_word(input int unsigned row, input int unsigned lane);
            return g_macros.g_bank[b].g_slice[s].u_macro.mem[row];
          endfunction

          function automatic void write_word(input int unsigned row, input int unsigned lane,
                                             input logic [MACRO_WIDTH-1:0] value);
            g_macros.g_bank[b].g_slice[s].u_macro.mem[row] = value;
          endfunction
        end

        localparam int unsigned PART_W = (LANES > 1) ? WIDTH : MACRO_WIDTH;
        localparam int unsigned PART_LSB = (LANES > 1) ? 0 : s * MACRO_WIDTH;

        initial add_server();

        always @(fetch_request) begin
          for (int unsigned row = 0; row < MACRO_ROWS; row++) begin
            for (int unsigned lane = 0; lane < LANES; lane++) begin
              automatic int unsigned index = (b * MACRO_ROWS + row) * LANES + lane;
              if (index < DEPTH) images[path][index][PART_LSB+:PART_W] = g_row_part.read_word(row, lane);
            end
          end
          served_one();
        end

        always @(store_request) begin
          if (dirty[path]) begin
            for (int unsigned row = 0; row < MACRO_ROWS; row++) begin
              for (int unsigned lane = 0; lane < LANES; lane++) begin
                automatic int unsigned index = (b * MACRO_ROWS + row) * LANES + lane;
                if (index < DEPTH) g_row_part.write_word(row, lane, images[path][index][PART_LSB+:PART_W]);
              end
            end
          end
          served_one();
        end
      end
    end
  end

endmodule

bind chw_ram_1r1w chw_ram_1r1w_backdoor #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .USE_FLOPS (USE_FLOPS),
    .LANES     (LANES),
    .LANE_WIDTH(LANE_WIDTH),
    .SLICES    (SLICES),
    .BANKS     (BANKS),
    .MACRO_ROWS(MACRO_ROWS)
) u_backdoor ();
