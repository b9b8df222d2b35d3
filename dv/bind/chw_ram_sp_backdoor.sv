// Backdoor of chw_ram_sp: copies the flops or the macro tiles to and from the memory's image
`timescale 1ns / 1ps

module chw_ram_sp_backdoor #(
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned WIDTH       = 32,
    parameter int unsigned KIND        = 0,
    parameter int unsigned MACRO_ROWS  = 256,
    parameter int unsigned MACRO_WIDTH = 256,
    parameter int unsigned SLICES      = 1,
    parameter int unsigned BANKS       = 1
) ();

  import chw_backdoor_pkg::*;

  // Kinds as chw_ram_sp numbers them
  localparam int unsigned KIND_FLOPS = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_256X64 = 2;
  localparam int unsigned KIND_256X128 = 3;

  string path;

  initial begin
    path = $sformatf("%m");
    add_memory(path, DEPTH, WIDTH);
  end

  if (SLICES * MACRO_WIDTH > IMAGE_W || WIDTH > IMAGE_W) begin : g_width_check
    $error("chw_ram_sp_backdoor: a word of %0d bits is wider than the image", WIDTH);
  end

  // The generate names differ from the wrapper's, whose blocks the copies reach by upward names
  if (KIND == KIND_FLOPS) begin : g_flop_copy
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
    for (genvar b = 0; b < BANKS; b++) begin : g_bank_copy
      for (genvar s = 0; s < SLICES; s++) begin : g_slice_copy
        if (KIND == KIND_256X256) begin : g_kind
          function automatic logic [MACRO_WIDTH-1:0] read_row(input int unsigned row);
            return g_macros.g_bank[b].g_slice[s].g_256x256.u_macro.u_model.mem[row];
          endfunction

          function automatic void write_row(input int unsigned row, input logic [MACRO_WIDTH-1:0] value);
            g_macros.g_bank[b].g_slice[s].g_256x256.u_macro.u_model.mem[row] = value;
          endfunction
        end else if (KIND == KIND_256X64) begin : g_kind
          function automatic logic [MACRO_WIDTH-1:0] read_row(input int unsigned row);
            return g_macros.g_bank[b].g_slice[s].g_256x64.u_macro.u_model.mem[row];
          endfunction

          function automatic void write_row(input int unsigned row, input logic [MACRO_WIDTH-1:0] value);
            g_macros.g_bank[b].g_slice[s].g_256x64.u_macro.u_model.mem[row] = value;
          endfunction
        end else if (KIND == KIND_256X128) begin : g_kind
          function automatic logic [MACRO_WIDTH-1:0] read_row(input int unsigned row);
            return g_macros.g_bank[b].g_slice[s].g_256x128.u_macro.u_model.mem[row];
          endfunction

          function automatic void write_row(input int unsigned row, input logic [MACRO_WIDTH-1:0] value);
            g_macros.g_bank[b].g_slice[s].g_256x128.u_macro.u_model.mem[row] = value;
          endfunction
        end else begin : g_kind
          function automatic logic [MACRO_WIDTH-1:0] read_row(input int unsigned row);
            return g_macros.g_bank[b].g_slice[s].g_2048x39.u_macro.u_model.mem[row];
          endfunction

          function automatic void write_row(input int unsigned row, input logic [MACRO_WIDTH-1:0] value);
            g_macros.g_bank[b].g_slice[s].g_2048x39.u_macro.u_model.mem[row] = value;
          endfunction
        end

        initial add_server();

        always @(fetch_request) begin
          for (int unsigned row = 0; row < MACRO_ROWS; row++) begin
            automatic int unsigned index = b * MACRO_ROWS + row;
            if (index < DEPTH) begin
              images[path][index][s*MACRO_WIDTH+:MACRO_WIDTH] = g_kind.read_row(row);
            end
          end
          served_one();
        end

        always @(store_request) begin
          if (dirty[path]) begin
            for (int unsigned row = 0; row < MACRO_ROWS; row++) begin
              automatic int unsigned index = b * MACRO_ROWS + row;
              if (index < DEPTH) g_kind.write_row(row, images[path][index][s*MACRO_WIDTH+:MACRO_WIDTH]);
            end
          end
          served_one();
        end
      end
    end
  end

endmodule

bind chw_ram_sp chw_ram_sp_backdoor #(
    .DEPTH      (DEPTH),
    .WIDTH      (WIDTH),
    .KIND       (KIND),
    .MACRO_ROWS (MACRO_ROWS),
    .MACRO_WIDTH(MACRO_WIDTH),
    .SLICES     (SLICES),
    .BANKS      (BANKS)
) u_backdoor ();
