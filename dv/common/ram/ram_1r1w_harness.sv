// Random traffic on one chw_ram_1r1w against an associative-array model

module ram_1r1w_harness #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned EXPECT_LANES = 0,
    parameter int unsigned EXPECT_SLICES = 0,
    parameter int unsigned EXPECT_BANKS = 0,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  logic read_en = 1'b0;
  logic [$clog2(DEPTH)-1:0] read_addr = '0;
  logic [WIDTH-1:0] read_data;
  logic write_en = 1'b0;
  logic [$clog2(DEPTH)-1:0] write_addr = '0;
  logic [WIDTH-1:0] write_data = '0;

  chw_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data)
  );

  logic [WIDTH-1:0] model[int unsigned];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  int unsigned reads_checked = 0;
  int unsigned collisions = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = {word, $urandom()};
    return word;
  endfunction

  // A small window half of the time, so words that share a macro row meet often
  function automatic int unsigned random_address(int unsigned base);
    if ($urandom_range(1)) return $urandom_range(DEPTH - 1);
    return (base + $urandom_range(7)) % DEPTH;
  endfunction

  initial begin
    done   = 1'b0;
    errors = 0;
    if (EXPECT_SLICES != 0 && (u_ram.LANES != EXPECT_LANES || u_ram.SLICES != EXPECT_SLICES ||
        u_ram.BANKS != EXPECT_BANKS)) begin
      $display(
          "ERROR chw_ram_1r1w %0dx%0d: %0d lanes in %0d x %0d tiles, expected %0d in %0d x %0d",
          DEPTH, WIDTH, u_ram.LANES, u_ram.SLICES, u_ram.BANKS, EXPECT_LANES, EXPECT_SLICES,
          EXPECT_BANKS);
      errors++;
    end

    for (int unsigned op = 0; op < OPERATIONS; op++) begin
      automatic int unsigned base = $urandom_range(DEPTH - 1);
      @(negedge clk);
      read_en = ($urandom_range(2) != 0);
      write_en = ($urandom_range(2) != 0);
      read_addr = $clog2(DEPTH)'(random_address(base));
      write_addr = ($urandom_range(3) == 0) ? read_addr : $clog2(DEPTH)'(random_address(base));
      write_data = random_word();

      // A read of the address written in the same cycle returns the old word
      if (read_en) begin
        expected_known = model.exists(int'(read_addr));
        if (expected_known) expected = model[int'(read_addr)];
        if (write_en && write_addr == read_addr && expected_known) collisions++;
      end
      if (write_en) model[int'(write_addr)] = write_data;
      @(posedge clk);
      #0.01;
      if (expected_known && read_data !== expected) begin
        $display("ERROR chw_ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, read_data,
                 expected);
        errors++;
      end
      if (expected_known) reads_checked++;
    end
    read_en  = 1'b0;
    write_en = 1'b0;
    if (reads_checked < OPERATIONS / 4 || collisions == 0) begin
      $display("ERROR chw_ram_1r1w %0dx%0d: only %0d reads and %0d collisions checked", DEPTH,
               WIDTH, reads_checked, collisions);
      errors++;
    end
    done = 1'b1;
  end

endmodule
