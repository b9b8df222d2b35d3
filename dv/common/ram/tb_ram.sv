`timescale 1ns / 1ps
// RAM wrappers against array models, one instance per macro mapping

module tb_ram;

  localparam int unsigned CONFIGS = 13;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  string test_name = "tb_ram";
  int unsigned seed = 1;
  logic clk = 1'b0;
  logic [CONFIGS-1:0] done;
  int unsigned errors[CONFIGS];

  always #1.25 clk = ~clk;

  // Expected tilings follow from the macro outlines in the PDK LEFs (areas in um^2):
  // fakeram7_256x256 279.3, fakeram_256x64 70.2, fakeram_256x128 140.4, fakeram7_2048x39 338.7.
  ram_sp_harness #(
      .DEPTH(4096),
      .WIDTH(256),
      .EXPECT_MACRO_WIDTH(256),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(16)
  ) u_synapse (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  ram_sp_harness #(
      .DEPTH(4096),
      .WIDTH(48),
      .EXPECT_MACRO_WIDTH(64),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(16)
  ) u_input_axon (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  ram_sp_harness #(
      .DEPTH(1024),
      .WIDTH(128),
      .EXPECT_MACRO_WIDTH(128),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(4)
  ) u_output_axon (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  ram_sp_harness #(
      .DEPTH(4096),
      .WIDTH(9),
      .EXPECT_MACRO_WIDTH(39),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(2)
  ) u_inbox (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  ram_sp_harness #(
      .DEPTH(300),
      .WIDTH(70),
      .EXPECT_MACRO_WIDTH(128),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(2)
  ) u_odd_sp (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  ram_sp_harness #(
      .DEPTH(512),
      .WIDTH(300),
      .EXPECT_MACRO_WIDTH(64),
      .EXPECT_SLICES(5),
      .EXPECT_BANKS(2)
  ) u_wide_sp (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  ram_sp_harness #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_flops_sp (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );

  ram_1r1w_harness #(
      .DEPTH(2048),
      .WIDTH(16),
      .EXPECT_LANES(4),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(4)
  ) u_accumulator (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
  );
  ram_1r1w_harness #(
      .DEPTH(128),
      .WIDTH(64),
      .EXPECT_LANES(1),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(1)
  ) u_state (
      .clk(clk),
      .done(done[8]),
      .errors(errors[8])
  );
  ram_1r1w_harness #(
      .DEPTH(128),
      .WIDTH(40),
      .EXPECT_LANES(1),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(1)
  ) u_multicast (
      .clk(clk),
      .done(done[9]),
      .errors(errors[9])
  );
  ram_1r1w_harness #(
      .DEPTH(1024),
      .WIDTH(24),
      .EXPECT_LANES(2),
      .EXPECT_SLICES(1),
      .EXPECT_BANKS(4)
  ) u_two_lanes (
      .clk(clk),
      .done(done[10]),
      .errors(errors[10])
  );
  ram_1r1w_harness #(
      .DEPTH(256),
      .WIDTH(100),
      .EXPECT_LANES(1),
      .EXPECT_SLICES(2),
      .EXPECT_BANKS(2)
  ) u_wide_1r1w (
      .clk(clk),
      .done(done[11]),
      .errors(errors[11])
  );
  ram_1r1w_harness #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_flops_1r1w (
      .clk(clk),
      .done(done[12]),
      .errors(errors[12])
  );

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    automatic int unsigned total = 0;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    wait (&done);
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, total);
      $fatal(1, "%0d errors", total);
    end
  end

endmodule
