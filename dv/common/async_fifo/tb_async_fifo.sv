`timescale 1ns / 1ps
// Async FIFO under random stalls and single-side resets, at a chosen core:mesh clock ratio

module tb_async_fifo;

  localparam int unsigned DEPTH = 16;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned CHECK_W = 16;
  localparam int unsigned WIDTH = SEQ_W + CHECK_W;

  // A side must stop within this many of its own clock edges after the other side's reset is asserted
  localparam int unsigned STOP_EDGES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Knobs
  string test_name = "tb_async_fifo";
  realtime core_period = 2.5;
  realtime mesh_period = 1.667;
  realtime core_phase = 0.37;
  int unsigned jitter_ps = 20;
  int unsigned items = 3000;
  bit core_writes = 1'b1;
  int unsigned seed = 1;
  string scenario = "mixed";

  realtime wr_period;
  realtime rd_period;
  int unsigned errors = 0;

  // Edge checks start after the power-on reset, because the state before it is arbitrary
  bit checks_on = 1'b0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t %s", $realtime, message);
  endfunction

  // Clocks and resets
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_reset_request_n = 1'b0;
  logic rd_reset_request_n = 1'b0;
  logic wr_rst_n;
  logic rd_rst_n;

  chw_reset_sync u_wr_reset_sync (
      .clk        (wr_clk),
      .rst_n_async(wr_reset_request_n),
      .rst_n_sync (wr_rst_n)
  );

  chw_reset_sync u_rd_reset_sync (
      .clk        (rd_clk),
      .rst_n_async(rd_reset_request_n),
      .rst_n_sync (rd_rst_n)
  );

  // Device under test
  logic wr_valid;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data;
  logic wr_in_reset;
  logic rd_valid;
  logic rd_ready;
  logic [WIDTH-1:0] rd_data;
  logic rd_in_reset;

  chw_async_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk     (wr_clk),
      .wr_rst_n   (wr_rst_n),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_data    (wr_data),
      .wr_in_reset(wr_in_reset),
      .rd_clk     (rd_clk),
      .rd_rst_n   (rd_rst_n),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_data    (rd_data),
      .rd_in_reset(rd_in_reset)
  );

  function automatic logic [CHECK_W-1:0] check_of(logic [SEQ_W-1:0] seq);
    logic [31:0] mixed = seq * 32'h9E37_79B9 ^ 32'h5A5A_1234;
    return mixed[31:16] ^ mixed[15:0];
  endfunction

  // Scoreboard state
  // Resets are logged by their assertion time. An item accepted at time t may be lost only if a reset of
  // either side was asserted after t, or a read-side reset after t - STOP_EDGES write periods. An item
  // accepted before a reset assertion r may only be delivered before r + STOP_EDGES read periods.
  realtime accept_time[int unsigned];
  bit delivered[int unsigned];
  realtime reset_times[$];
  realtime rd_reset_times[$];
  int unsigned next_seq = 1;
  int unsigned last_delivered = 0;
  int unsigned accepted_count = 0;
  int unsigned delivered_count = 0;
  int unsigned delivered_after_last_reset = 0;
  bit traffic_on = 1'b1;
  int unsigned wr_rate = 70;
  int unsigned rd_rate = 60;

  // Edges of each side since the other side's reset was last asserted
  int unsigned wr_edges_since_rd_reset = 0;
  int unsigned rd_edges_since_wr_reset = 0;
  bit rd_reset_seen_low = 1'b0;
  bit wr_reset_seen_low = 1'b0;

  // Writer
  // It presents an item from inside its own reset on, so an access lands in the first cycle after release.
  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_valid <= traffic_on;
      wr_data  <= {SEQ_W'(next_seq), check_of(SEQ_W'(next_seq))};
    end else begin
      if (wr_valid && wr_ready) begin
        accept_time[wr_data[WIDTH-1-:SEQ_W]] = $realtime;
        accepted_count++;
        next_seq++;
        wr_valid <= 1'b0;
      end
      if ((!wr_valid || wr_ready) && traffic_on && $urandom_range(99) < wr_rate) begin
        wr_valid <= 1'b1;
        wr_data  <= {SEQ_W'(next_seq), check_of(SEQ_W'(next_seq))};
      end
    end
  end

  // Reader
  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_ready <= 1'b1;
    end else begin
      if (rd_valid && rd_ready) begin
        check_delivery(rd_data);
      end
      rd_ready <= ($urandom_range(99) < rd_rate);
    end
  end

  task automatic check_delivery(logic [WIDTH-1:0] data);
    int unsigned seq = data[WIDTH-1-:SEQ_W];
    if (data[CHECK_W-1:0] != check_of(SEQ_W'(seq))) begin
      fail($sformatf("item %0d arrived corrupted (%h)", seq, data));
    end
    if (!accept_time.exists(seq)) begin
      fail($sformatf("item %0d was never accepted", seq));
      return;
    end
    if (seq <= last_delivered) begin
      fail($sformatf("item %0d delivered after item %0d", seq, last_delivered));
    end
    foreach (reset_times[i]) begin
      if (accept_time[seq] < reset_times[i] &&
          $realtime > reset_times[i] + STOP_EDGES * rd_period + 0.1) begin
        fail($sformatf(
             "item %0d accepted before the reset at %0t came out after it", seq, reset_times[i]));
      end
    end
    delivered[seq] = 1'b1;
    last_delivered = seq;
    delivered_count++;
    delivered_after_last_reset++;
  endtask

  // Stop rules
  // Checked on every edge: a side in reset shows nothing, and the other side stops within STOP_EDGES.
  always @(posedge wr_clk) begin
    if (checks_on) begin
      if (!rd_rst_n) begin
        if (!rd_reset_seen_low) wr_edges_since_rd_reset = 0;
        rd_reset_seen_low = 1'b1;
        wr_edges_since_rd_reset++;
      end else begin
        rd_reset_seen_low = 1'b0;
      end
      if (!wr_rst_n && (wr_ready || !wr_in_reset)) begin
        fail("write side ready during its own reset");
      end
      if (!rd_rst_n && wr_edges_since_rd_reset > STOP_EDGES && (wr_ready || !wr_in_reset)) begin
        fail("write side still ready while the read side is in reset");
      end
    end
  end

  always @(posedge rd_clk) begin
    if (checks_on) begin
      if (!wr_rst_n) begin
        if (!wr_reset_seen_low) rd_edges_since_wr_reset = 0;
        wr_reset_seen_low = 1'b1;
        rd_edges_since_wr_reset++;
      end else begin
        wr_reset_seen_low = 1'b0;
      end
      if (!rd_rst_n && (rd_valid || !rd_in_reset)) begin
        fail("read side valid during its own reset");
      end
      if (!wr_rst_n && rd_edges_since_wr_reset > STOP_EDGES && (rd_valid || !rd_in_reset)) begin
        fail("read side still valid while the write side is in reset");
      end
    end
  end

  // Clock generators with a little jitter, so sampling phases wander
  initial begin
    #(core_writes ? core_phase : 0.0);
    forever begin
      #(wr_period / 2.0 + real'($urandom_range(
          2 * jitter_ps
      )) / 1000.0 - real'(jitter_ps) / 1000.0);
      wr_clk = ~wr_clk;
    end
  end

  initial begin
    #(core_writes ? 0.0 : core_phase);
    forever begin
      #(rd_period / 2.0 + real'($urandom_range(
          2 * jitter_ps
      )) / 1000.0 - real'(jitter_ps) / 1000.0);
      rd_clk = ~rd_clk;
    end
  end

  // Watchdog in mesh cycles
  initial begin
    #(WATCHDOG_CYCLES * mesh_period);
    $display("FAIL %s: watchdog expired after %0d mesh cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Reset helpers
  // Assertion lands at a random point inside a cycle. Release goes through the reset synchronizer.
  task automatic pulse_reset(bit write_side, int unsigned own_cycles);
    realtime period = write_side ? wr_period : rd_period;
    #(real'($urandom_range(999)) / 1000.0 * period);
    reset_times.push_back($realtime);
    if (write_side) wr_reset_request_n = 1'b0;
    else begin
      rd_reset_times.push_back($realtime);
      rd_reset_request_n = 1'b0;
    end
    $display("INFO %0t reset %s side for %0d cycles", $realtime, write_side ? "write" : "read",
             own_cycles);
    #(own_cycles * period + 0.05);
    if (write_side) wr_reset_request_n = 1'b1;
    else rd_reset_request_n = 1'b1;
  endtask

  task automatic run_until_accepted(int unsigned count);
    int unsigned target = accepted_count + count;
    while (accepted_count < target) @(posedge wr_clk);
  endtask

  // Time from release of a reset until both sides run again, in cycles of each side
  task automatic report_restart(string label);
    int unsigned wr_cycles = 0;
    int unsigned rd_cycles = 0;
    fork
      begin
        @(posedge wr_rst_n or posedge rd_rst_n);
      end
    join
    fork
      while (wr_in_reset || !wr_rst_n) begin
        @(posedge wr_clk);
        wr_cycles++;
      end
      while (rd_in_reset || !rd_rst_n) begin
        @(posedge rd_clk);
        rd_cycles++;
      end
    join
    $display("INFO restart after %s: write side %0d cycles, read side %0d cycles", label,
             wr_cycles, rd_cycles);
  endtask

  // Two resets of one side a few of its cycles apart, with entries queued and the writer busy. The
  // second one sweeps the window in which that side's own flush handshake for the first is still
  // running, from the release of the first reset to past the restart.
  task automatic run_double_resets(bit write_side);
    run_until_accepted(items / 8);
    for (int unsigned round = 0; round < 96; round++) begin
      int unsigned gap = round % 24;
      rd_rate = 30;
      run_until_accepted(DEPTH / 2);
      pulse_reset(write_side, 1 + gap % 3);
      if (write_side) repeat (gap) @(posedge wr_clk);
      else repeat (gap) @(posedge rd_clk);
      pulse_reset(write_side, gap % 2);
      rd_rate = 60;
      run_until_accepted(2 + $urandom_range(DEPTH));
      repeat ($urandom_range(3 * DEPTH)) @(posedge rd_clk);
    end
    delivered_after_last_reset = 0;
    run_until_accepted(items / 8);
  endtask

  function automatic void check_losses();
    foreach (accept_time[seq]) begin
      if (!delivered.exists(seq)) begin
        bit explained = 1'b0;
        foreach (reset_times[i]) begin
          if (reset_times[i] >= accept_time[seq]) explained = 1'b1;
        end
        foreach (rd_reset_times[i]) begin
          if (rd_reset_times[i] + STOP_EDGES * wr_period + 0.1 >= accept_time[seq])
            explained = 1'b1;
        end
        if (!explained) begin
          fail($sformatf(
               "item %0d accepted at %0t was lost with no reset after it", seq, accept_time[seq]));
        end
      end
    end
  endfunction

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("core_period=%f", core_period));
    void'($value$plusargs("mesh_period=%f", mesh_period));
    void'($value$plusargs("core_phase=%f", core_phase));
    void'($value$plusargs("jitter_ps=%d", jitter_ps));
    void'($value$plusargs("items=%d", items));
    void'($value$plusargs("core_writes=%d", core_writes));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scenario=%s", scenario));
    void'($urandom(seed));
    wr_period = core_writes ? core_period : mesh_period;
    rd_period = core_writes ? mesh_period : core_period;
    $display("INFO %s: core %0.3f ns, mesh %0.3f ns, core side %s", test_name, core_period,
             mesh_period, core_writes ? "writes" : "reads");

    // Power-on reset of both sides
    #(2 * core_period + 2 * mesh_period);
    checks_on = 1'b1;
    #(core_period + mesh_period);
    wr_reset_request_n = 1'b1;
    rd_reset_request_n = 1'b1;
    report_restart("power-on");

    if (scenario == "double_write_reset") begin
      run_double_resets(1'b1);
    end else if (scenario == "double_read_reset") begin
      run_double_resets(1'b0);
    end else begin
      // Steady traffic, then a slow reader so the FIFO fills, then a fast one
      run_until_accepted(items / 4);
      rd_rate = 5;
      run_until_accepted(items / 8);
      rd_rate = 100;
      wr_rate = 100;
      run_until_accepted(items / 8);
      wr_rate = 70;
      rd_rate = 60;

      // Write side alone, then read side alone, each in mid-traffic with data queued
      rd_rate = 20;
      run_until_accepted(20);
      fork
        pulse_reset(1'b1, 1 + $urandom_range(6));
        report_restart("write-side reset");
      join
      rd_rate = 60;
      run_until_accepted(items / 8);

      rd_rate = 20;
      run_until_accepted(20);
      fork
        pulse_reset(1'b0, 1 + $urandom_range(6));
        report_restart("read-side reset");
      join
      rd_rate = 60;
      run_until_accepted(items / 8);

      // A short pulse on each side, then a second reset while the flush handshake is still running
      for (int unsigned round = 0; round < 4; round++) begin
        pulse_reset(round[0], 0);
        repeat ($urandom_range(8)) @(posedge rd_clk);
        pulse_reset(!round[0], $urandom_range(3));
        run_until_accepted(items / 32);
      end

      // Many single-side resets at random points, some long enough for the other side to stop
      for (int unsigned round = 0; round < 40; round++) begin
        run_until_accepted(1 + $urandom_range(12));
        pulse_reset($urandom_range(1), ($urandom_range(3) == 0) ? 10 + $urandom_range(20
                    ) : $urandom_range(6));
      end
      run_until_accepted(items / 16);

      // Both sides, overlapping
      fork
        pulse_reset(1'b1, 10);
        begin
          #(2 * wr_period);
          pulse_reset(1'b0, 4);
        end
      join
      delivered_after_last_reset = 0;
      run_until_accepted(items / 8);

    end

    // Drain
    traffic_on = 1'b0;
    rd_rate = 100;
    repeat (10 * DEPTH + 20) @(posedge wr_clk);
    repeat (10 * DEPTH + 20) @(posedge rd_clk);

    check_losses();
    if (delivered_after_last_reset == 0) fail("nothing was delivered after the last reset");
    if (delivered_count < accepted_count / 2) begin
      fail($sformatf("only %0d of %0d items delivered", delivered_count, accepted_count));
    end
    $display("INFO accepted %0d, delivered %0d, resets %0d", accepted_count, delivered_count,
             reset_times.size());

    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
