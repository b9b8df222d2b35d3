`timescale 1ns / 1ps
// Four-phase crossing under random stalls and single-side resets, at a chosen core:mesh clock ratio

module tb_hs_cross;

  // With the flush, a record held at the destination is dropped at a source reset
  parameter bit FLUSH_ON_SOURCE_RESET = 1'b0;

  localparam int unsigned SEQ_W = 32;
  localparam int unsigned CHECK_W = 33;
  localparam int unsigned WIDTH = SEQ_W + CHECK_W;

  // The source must stop within this many of its own clock edges after the destination's reset is asserted
  localparam int unsigned STOP_EDGES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Knobs
  string test_name = "tb_hs_cross";
  realtime core_period = 2.5;
  realtime mesh_period = 1.667;
  realtime core_phase = 0.37;
  int unsigned jitter_ps = 20;
  int unsigned items = 600;
  bit core_sends = 1'b1;
  int unsigned seed = 1;
  string scenario = "mixed";

  realtime src_period;
  realtime dst_period;
  int unsigned errors = 0;

  // Edge checks start after the power-on reset, because the state before it is arbitrary
  bit checks_on = 1'b0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t %s", $realtime, message);
  endfunction

  // Clocks and resets
  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  logic src_reset_request_n = 1'b0;
  logic dst_reset_request_n = 1'b0;
  logic src_rst_n;
  logic dst_rst_n;

  chw_reset_sync u_src_reset_sync (
      .clk        (src_clk),
      .rst_n_async(src_reset_request_n),
      .rst_n_sync (src_rst_n)
  );

  chw_reset_sync u_dst_reset_sync (
      .clk        (dst_clk),
      .rst_n_async(dst_reset_request_n),
      .rst_n_sync (dst_rst_n)
  );

  // Device under test
  logic src_valid;
  logic src_ready;
  logic [WIDTH-1:0] src_data;
  logic dst_valid;
  logic dst_ready;
  logic [WIDTH-1:0] dst_data;

  chw_hs_cross #(
      .WIDTH(WIDTH),
      .FLUSH_ON_SOURCE_RESET(FLUSH_ON_SOURCE_RESET)
  ) u_dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_ready(src_ready),
      .src_data (src_data),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_ready(dst_ready),
      .dst_data (dst_data)
  );

  function automatic logic [CHECK_W-1:0] check_of(logic [SEQ_W-1:0] seq);
    logic [63:0] mixed = {seq, ~seq} * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63-:CHECK_W];
  endfunction

  // Scoreboard state
  // A transfer accepted at time t may be lost only if a reset of either side was asserted after t, or a
  // destination reset was asserted after t - STOP_EDGES source periods. A transfer accepted before a
  // destination reset never comes out after it.
  realtime accept_time[int unsigned];
  bit delivered[int unsigned];
  realtime reset_times[$];
  realtime dst_reset_times[$];
  realtime src_reset_times[$];
  realtime flushed_before = -1.0;
  int unsigned next_seq = 1;
  int unsigned last_delivered = 0;
  int unsigned accepted_count = 0;
  int unsigned delivered_count = 0;
  int unsigned delivered_after_last_reset = 0;
  bit traffic_on = 1'b1;
  int unsigned src_rate = 70;
  int unsigned dst_rate = 60;
  int unsigned src_edges_since_dst_reset = 0;
  bit dst_reset_seen_low = 1'b0;

  // Source, presenting a record from inside its own reset on
  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_valid <= traffic_on;
      src_data  <= {SEQ_W'(next_seq), check_of(SEQ_W'(next_seq))};
    end else begin
      if (src_valid && src_ready) begin
        accept_time[src_data[WIDTH-1-:SEQ_W]] = $realtime;
        accepted_count++;
        next_seq++;
        src_valid <= 1'b0;
      end
      if ((!src_valid || src_ready) && traffic_on && $urandom_range(99) < src_rate) begin
        src_valid <= 1'b1;
        src_data  <= {SEQ_W'(next_seq), check_of(SEQ_W'(next_seq))};
      end
    end
  end

  // Destination
  // With the flush, a record accepted before a source reset is not delivered after the first
  // destination edge that follows that reset.
  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ready <= 1'b1;
    end else begin
      if (checks_on && dst_valid && dst_ready) begin
        check_delivery(dst_data);
      end
      dst_ready <= ($urandom_range(99) < dst_rate);
    end
    foreach (src_reset_times[i]) begin
      if (src_reset_times[i] < $realtime && src_reset_times[i] > flushed_before) begin
        flushed_before = src_reset_times[i];
      end
    end
  end

  task automatic check_delivery(logic [WIDTH-1:0] data);
    int unsigned seq = data[WIDTH-1-:SEQ_W];
    if (data[CHECK_W-1:0] != check_of(SEQ_W'(seq))) begin
      fail($sformatf("record %0d arrived corrupted (%h)", seq, data));
    end
    if (!accept_time.exists(seq)) begin
      fail($sformatf("record %0d was never accepted", seq));
      return;
    end
    if (seq <= last_delivered) begin
      fail($sformatf("record %0d delivered after record %0d", seq, last_delivered));
    end
    if (FLUSH_ON_SOURCE_RESET && (accept_time[seq] < flushed_before)) begin
      fail($sformatf(
           "record %0d accepted before the source reset at %0t came out after it",
           seq,
           flushed_before
           ));
    end
    foreach (dst_reset_times[i]) begin
      if (accept_time[seq] < dst_reset_times[i]) begin
        fail($sformatf(
             "record %0d accepted before the destination reset at %0t came out after it",
             seq,
             dst_reset_times[i]
             ));
      end
    end
    delivered[seq] = 1'b1;
    last_delivered = seq;
    delivered_count++;
    delivered_after_last_reset++;
  endtask

  // Stop rules
  always @(posedge src_clk) begin
    if (checks_on) begin
      if (!dst_rst_n) begin
        if (!dst_reset_seen_low) src_edges_since_dst_reset = 0;
        dst_reset_seen_low = 1'b1;
        src_edges_since_dst_reset++;
      end else begin
        dst_reset_seen_low = 1'b0;
      end
      if (!src_rst_n && src_ready) fail("source ready during its own reset");
      if (!dst_rst_n && src_edges_since_dst_reset > STOP_EDGES && src_ready) begin
        fail("source still ready while the destination is in reset");
      end
    end
  end

  always @(posedge dst_clk) begin
    if (checks_on) begin
      if (!dst_rst_n && dst_valid) fail("destination valid during its own reset");
    end
  end

  // Clock generators with a little jitter
  initial begin
    #(core_sends ? core_phase : 0.0);
    forever begin
      #(src_period / 2.0 + real'($urandom_range(
          2 * jitter_ps
      )) / 1000.0 - real'(jitter_ps) / 1000.0);
      src_clk = ~src_clk;
    end
  end

  initial begin
    #(core_sends ? 0.0 : core_phase);
    forever begin
      #(dst_period / 2.0 + real'($urandom_range(
          2 * jitter_ps
      )) / 1000.0 - real'(jitter_ps) / 1000.0);
      dst_clk = ~dst_clk;
    end
  end

  initial begin
    #(WATCHDOG_CYCLES * mesh_period);
    $display("FAIL %s: watchdog expired after %0d mesh cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  task automatic pulse_reset(bit source_side, int unsigned own_cycles);
    realtime period = source_side ? src_period : dst_period;
    #(real'($urandom_range(999)) / 1000.0 * period);
    reset_times.push_back($realtime);
    if (source_side) begin
      src_reset_times.push_back($realtime);
      src_reset_request_n = 1'b0;
    end else begin
      dst_reset_times.push_back($realtime);
      dst_reset_request_n = 1'b0;
    end
    $display("INFO %0t reset %s side for %0d cycles", $realtime,
             source_side ? "source" : "destination", own_cycles);
    #(own_cycles * period + 0.05);
    if (source_side) src_reset_request_n = 1'b1;
    else dst_reset_request_n = 1'b1;
  endtask

  task automatic run_until_accepted(int unsigned count);
    int unsigned target = accepted_count + count;
    while (accepted_count < target) @(posedge src_clk);
  endtask

  // The destination is reset just after it delivered a record, while the source still holds the
  // request up for it. Settled out of reset, the destination must answer that request without
  // delivering the record again. Later records must still arrive.
  task automatic run_dst_resets_after_delivery();
    run_until_accepted(items / 8);
    for (int unsigned round = 0; round < 64; round++) begin
      src_rate = 100;
      dst_rate = 100;
      run_until_accepted(1 + $urandom_range(3));
      @(posedge dst_clk iff (dst_valid && dst_ready));
      repeat (round % 3) @(posedge dst_clk);
      pulse_reset(1'b0, 1 + round % 4);
      run_until_accepted(2 + $urandom_range(4));
    end
    src_rate = 70;
    dst_rate = 60;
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
        foreach (dst_reset_times[i]) begin
          if (dst_reset_times[i] + STOP_EDGES * src_period + 0.1 >= accept_time[seq])
            explained = 1'b1;
        end
        if (!explained) begin
          fail($sformatf(
               "record %0d accepted at %0t was lost with no reset after it", seq, accept_time[seq]
               ));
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
    void'($value$plusargs("core_sends=%d", core_sends));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("scenario=%s", scenario));
    void'($urandom(seed));
    src_period = core_sends ? core_period : mesh_period;
    dst_period = core_sends ? mesh_period : core_period;
    $display("INFO %s: core %0.3f ns, mesh %0.3f ns, core side %s", test_name, core_period,
             mesh_period, core_sends ? "sends" : "receives");

    #(2 * core_period + 2 * mesh_period);
    checks_on = 1'b1;
    #(core_period + mesh_period);
    src_reset_request_n = 1'b1;
    dst_reset_request_n = 1'b1;

    if (scenario == "dst_reset_after_delivery") begin
      run_dst_resets_after_delivery();
    end else begin
      // Steady traffic, a stalled destination, then a fast one
      run_until_accepted(items / 4);
      dst_rate = 5;
      run_until_accepted(items / 16);
      dst_rate = 100;
      src_rate = 100;
      run_until_accepted(items / 8);
      src_rate = 70;
      dst_rate = 60;

      // Each side alone in mid-traffic, many times at random phases of the handshake, mostly short
      for (int unsigned round = 0; round < 80; round++) begin
        run_until_accepted(1 + $urandom_range(6));
        repeat ($urandom_range(12)) @(posedge dst_clk);
        pulse_reset(round[0], ($urandom_range(3) == 0) ? 10 + $urandom_range(20) : $urandom_range(6));
      end
      run_until_accepted(items / 8);

      // Destination resets with the source idle, which must then see it as not ready
      for (int unsigned round = 0; round < 4; round++) begin
        traffic_on = 1'b0;
        repeat (40) @(posedge src_clk);
        fork
          pulse_reset(1'b0, 20 + $urandom_range(20) + int'(8.0 * src_period / dst_period));
          begin
            @(negedge dst_rst_n);
            repeat (STOP_EDGES + 1 + $urandom_range(3)) @(posedge src_clk);
            traffic_on = 1'b1;
          end
        join
        run_until_accepted(8);
      end

    end

    // Both sides, overlapping
    fork
      pulse_reset(1'b1, 8);
      begin
        #(2 * src_period);
        pulse_reset(1'b0, 3);
      end
    join
    delivered_after_last_reset = 0;
    run_until_accepted(items / 8);

    // Drain
    traffic_on = 1'b0;
    dst_rate   = 100;
    repeat (40) @(posedge src_clk);
    repeat (40) @(posedge dst_clk);

    check_losses();
    if (delivered_after_last_reset == 0) fail("nothing was delivered after the last reset");
    if (delivered_count < accepted_count / 2) begin
      fail($sformatf("only %0d of %0d records delivered", delivered_count, accepted_count));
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
