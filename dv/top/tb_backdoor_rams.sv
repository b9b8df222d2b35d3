// RAM wrapper backdoor: every word written through the ports read from the image, and every word
// written into the image read through the ports, for each wrapper shape the array uses
`timescale 1ns / 1ps

module tb_backdoor_rams;

  localparam int unsigned RAMS = 8;
  localparam int unsigned DATA_W = 256;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  string test_name;
  int errors = 0;

  // Shapes: synapse rows, output axon table, inbox payloads, small flops, then accumulator bank,
  // payload rows, post traces and a multicast table copy
  logic [RAMS-1:0] read_en = '0;
  logic [RAMS-1:0] write_en = '0;
  logic [11:0] address[RAMS];
  logic [DATA_W-1:0] write_data[RAMS];
  logic [DATA_W-1:0] read_data[RAMS];

  int depths[RAMS] = '{4096, 1024, 4096, 64, 512, 128, 2048, 128};
  int widths[RAMS] = '{256, 64, 9, 32, 64, 72, 16, 48};

  chw_ram_sp #(.DEPTH(4096), .WIDTH(256)) u_ram0 (
      .clk       (clk),
      .req_en    (read_en[0] || write_en[0]),
      .write_en  (write_en[0]),
      .addr      (address[0][11:0]),
      .write_data(write_data[0][255:0]),
      .read_data (read_data[0][255:0])
  );
  chw_ram_sp #(.DEPTH(1024), .WIDTH(64)) u_ram1 (
      .clk       (clk),
      .req_en    (read_en[1] || write_en[1]),
      .write_en  (write_en[1]),
      .addr      (address[1][9:0]),
      .write_data(write_data[1][63:0]),
      .read_data (read_data[1][63:0])
  );
  chw_ram_sp #(.DEPTH(4096), .WIDTH(9)) u_ram2 (
      .clk       (clk),
      .req_en    (read_en[2] || write_en[2]),
      .write_en  (write_en[2]),
      .addr      (address[2][11:0]),
      .write_data(write_data[2][8:0]),
      .read_data (read_data[2][8:0])
  );
  chw_ram_sp #(.DEPTH(64), .WIDTH(32)) u_ram3 (
      .clk       (clk),
      .req_en    (read_en[3] || write_en[3]),
      .write_en  (write_en[3]),
      .addr      (address[3][5:0]),
      .write_data(write_data[3][31:0]),
      .read_data (read_data[3][31:0])
  );
  chw_ram_1r1w #(.DEPTH(512), .WIDTH(64)) u_ram4 (
      .clk       (clk),
      .read_en   (read_en[4]),
      .read_addr (address[4][8:0]),
      .read_data (read_data[4][63:0]),
      .write_en  (write_en[4]),
      .write_addr(address[4][8:0]),
      .write_data(write_data[4][63:0])
  );
  chw_ram_1r1w #(.DEPTH(128), .WIDTH(72)) u_ram5 (
      .clk       (clk),
      .read_en   (read_en[5]),
      .read_addr (address[5][6:0]),
      .read_data (read_data[5][71:0]),
      .write_en  (write_en[5]),
      .write_addr(address[5][6:0]),
      .write_data(write_data[5][71:0])
  );
  chw_ram_1r1w #(.DEPTH(2048), .WIDTH(16)) u_ram6 (
      .clk       (clk),
      .read_en   (read_en[6]),
      .read_addr (address[6][10:0]),
      .read_data (read_data[6][15:0]),
      .write_en  (write_en[6]),
      .write_addr(address[6][10:0]),
      .write_data(write_data[6][15:0])
  );
  chw_ram_1r1w #(.DEPTH(128), .WIDTH(48)) u_ram7 (
      .clk       (clk),
      .read_en   (read_en[7]),
      .read_addr (address[7][6:0]),
      .read_data (read_data[7][47:0]),
      .write_en  (write_en[7]),
      .write_addr(address[7][6:0]),
      .write_data(write_data[7][47:0])
  );

  // Image names, from the names the backdoor instances give themselves
  function automatic string image_of(input int ram);
    string suffix = $sformatf("u_ram%0d.u_backdoor", ram);
    string found = "";
    foreach (chw_backdoor_pkg::shapes[path]) begin
      if (path.len() >= suffix.len() && path.substr(path.len() - suffix.len(), path.len() - 1) == suffix) found = path;
    end
    if (found == "") $fatal(1, "no image for RAM %0d", ram);
    return found;
  endfunction

  function automatic logic [DATA_W-1:0] word_mask(input int ram);
    return widths[ram] == DATA_W ? '1 : (DATA_W'(1) << widths[ram]) - 1;
  endfunction

  function automatic logic [DATA_W-1:0] pattern(input int ram, input int index, input int salt);
    logic [DATA_W-1:0] value;
    for (int k = 0; k < DATA_W / 32; k++) value[32*k+:32] = 32'(index * 2654435761 + k * 40503 + ram * 977 + salt);
    return value & word_mask(ram);
  endfunction

  function automatic void check(input int ram, input int index, input logic [DATA_W-1:0] value, input string how);
    logic [DATA_W-1:0] expected = pattern(ram, index, how == "image" ? 1 : 2);
    if ((value & word_mask(ram)) !== expected) begin
      errors++;
      if (errors <= 10) $display("ERROR RAM %0d word %0d by %s is %h, expected %h", ram, index, how, value, expected);
    end
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "backdoor_rams";
    repeat (2) @(negedge clk);

    // Port writes, image reads
    for (int ram = 0; ram < RAMS; ram++) begin
      for (int index = 0; index < depths[ram]; index++) begin
        write_en[ram] = 1'b1;
        address[ram] = 12'(index);
        write_data[ram] = pattern(ram, index, 1);
        @(negedge clk);
      end
      write_en[ram] = 1'b0;
    end
    chw_backdoor_pkg::fetch();
    for (int ram = 0; ram < RAMS; ram++) begin
      automatic string path = image_of(ram);
      for (int index = 0; index < depths[ram]; index++)
        check(ram, index, DATA_W'(chw_backdoor_pkg::images[path][index]), "image");
    end

    // Image writes, port reads
    for (int ram = 0; ram < RAMS; ram++) begin
      automatic string path = image_of(ram);
      for (int index = 0; index < depths[ram]; index++)
        chw_backdoor_pkg::images[path][index] = chw_backdoor_pkg::image_word_t'(pattern(ram, index, 2));
      chw_backdoor_pkg::dirty[path] = 1'b1;
    end
    chw_backdoor_pkg::store();
    for (int ram = 0; ram < RAMS; ram++) begin
      for (int index = 0; index < depths[ram]; index++) begin
        read_en[ram] = 1'b1;
        address[ram] = 12'(index);
        @(negedge clk);
        read_en[ram] = 1'b0;
        check(ram, index, read_data[ram], "port");
      end
    end

    if (errors != 0) begin
      $display("FAIL %s: %0d words wrong", test_name, errors);
      $fatal(1, "%s failed", test_name);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
