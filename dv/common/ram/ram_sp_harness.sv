// Random traffic on one chw_ram_sp against an associative-array model

module ram_sp_harness #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned EXPECT_MACRO_WIDTH = 0,
    parameter int unsigned EXPECT_SLICES = 0,
    parameter int unsigned EXPECT_BANKS = 0,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  logic req_en = 1'b0;
  logic write_en = 1'b0;
  logic [$clog2(DEPTH)-1:0] addr = '0;
  logic [WIDTH-1:0] write_data = '0;
  logic [WIDTH-1:0] read_data;

  chw_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .req_en    (req_en),
      .write_en  (write_en),
      .addr      (addr),
      .write_data(write_data),
      .read_data (read_data)
  );

  logic [WIDTH-1:0] model[int unsigned];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  int unsigned reads_checked = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = {word, $urandom()};
    return word;
  endfunction

  // Addresses cluster on a few banks half of the time, so reads and writes meet in one bank
  function automatic int unsigned random_address();
    if ($urandom_range(1)) return $urandom_range(DEPTH - 1);
    return $urandom_range(7) * (DEPTH / 8) + $urandom_range(3);
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    if (EXPECT_SLICES != 0 && (u_ram.MACRO_WIDTH != EXPECT_MACRO_WIDTH ||
        u_ram.SLICES != EXPECT_SLICES || u_ram.BANKS != EXPECT_BANKS)) begin
      $display(
          "ERROR chw_ram_sp %0dx%0d: macro width %0d in %0d x %0d tiles, expected %0d in %0d x %0d",
          DEPTH, WIDTH, u_ram.MACRO_WIDTH, u_ram.SLICES, u_ram.BANKS, EXPECT_MACRO_WIDTH,
          EXPECT_SLICES, EXPECT_BANKS);
      errors++;
    end

    for (int unsigned op = 0; op < OPERATIONS; op++) begin
      automatic int unsigned kind = $urandom_range(9);
      @(negedge clk);
      req_en = (kind < 8);
      write_en = (kind < 4);
      addr = $clog2(DEPTH)'(random_address());
      write_data = random_word();
      if (kind >= 4 && kind < 8) begin
        expected_known = model.exists(int'(addr));
        if (expected_known) expected = model[int'(addr)];
      end
      if (kind < 4) model[int'(addr)] = write_data;
      @(posedge clk);
      #0.01;
      // The read data must hold until the next read, through writes and idle cycles
      if (expected_known && read_data !== expected) begin
        $display("ERROR chw_ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data,
                 expected);
        errors++;
      end
      if (expected_known) reads_checked++;
    end
    req_en = 1'b0;
    if (reads_checked < OPERATIONS / 4) begin
      $display("ERROR chw_ram_sp %0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads_checked);
      errors++;
    end
    done = 1'b1;
  end

endmodule
