// Self-test of the reference model, run through the same DPI-C path as the top-level testbench
`timescale 1ns / 1ps

module tb_refmodel;

  import "DPI-C" function int model_selftest();

  initial begin
    int failures;
    failures = model_selftest();
    if (failures != 0) begin
      $display("FAIL refmodel_selftest: %0d directed checks failed", failures);
      $fatal(1, "refmodel_selftest failed");
    end
    $display("PASS refmodel_selftest");
    $finish;
  end

  // The self-test takes no simulated time, so a run that reaches this point is stuck
  initial begin
    #1000;
    $display("FAIL refmodel_selftest: watchdog");
    $fatal(1, "refmodel_selftest watchdog");
  end

endmodule
