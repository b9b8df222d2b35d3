`timescale 1ns / 1ps
// Synchronizer model against its rule: every change out after 2 or 3 edges, in order, none lost

module tb_sync_jitter;

  localparam int unsigned BUS_W = 4;
  localparam int unsigned UNITS = 5;
  localparam int unsigned CHANGES = 4000;

  string test_name = "tb_sync_jitter";
  int unsigned seed = 1;
  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t %s", $realtime, message);
  endfunction

  // Destination clocks and one reset
  logic [UNITS-1:0] clk = '0;
  logic rst_n = 1'b0;
  realtime periods[UNITS] = '{2.0, 2.6, 1.4, 3.1, 2.0};

  for (genvar u = 0; u < UNITS; u++) begin : gen_clock
    initial begin
      #(0.13 * (u + 1));
      forever #(periods[u] / 2) clk[u] = ~clk[u];
    end
  end

  // Units: two random, one forced fast, one forced slow, and a bus. The two forces come from the
  // plusargs, so the test also checks that they are read.
  logic [BUS_W-1:0] in_async[UNITS];
  logic [BUS_W-1:0] out_sync[UNITS];
  bit checking = 1'b0;

  chw_sync2 u_random_a (
      .clk     (clk[0]),
      .rst_n   (rst_n),
      .in_async(in_async[0][0]),
      .out_sync(out_sync[0][0])
  );

  chw_sync2 u_random_b (
      .clk     (clk[1]),
      .rst_n   (rst_n),
      .in_async(in_async[1][0]),
      .out_sync(out_sync[1][0])
  );

  chw_sync2 u_forced_fast (
      .clk     (clk[2]),
      .rst_n   (rst_n),
      .in_async(in_async[2][0]),
      .out_sync(out_sync[2][0])
  );

  chw_sync2 u_forced_slow (
      .clk     (clk[3]),
      .rst_n   (rst_n),
      .in_async(in_async[3][0]),
      .out_sync(out_sync[3][0])
  );

  chw_sync2 #(
      .WIDTH(BUS_W)
  ) u_random_bus (
      .clk     (clk[4]),
      .rst_n   (rst_n),
      .in_async(in_async[4]),
      .out_sync(out_sync[4])
  );

  for (genvar u = 0; u < 4; u++) begin : gen_unused
    assign out_sync[u][BUS_W-1:1] = '0;
  end

  // Scoreboards
  chw_sync_jitter_check #(
      .WIDTH(1)
  ) u_check_random_a (
      .clk     (clk[0]),
      .rst_n   (rst_n),
      .checking(checking),
      .in_async(in_async[0][0]),
      .out_sync(out_sync[0][0])
  );

  chw_sync_jitter_check #(
      .WIDTH(1)
  ) u_check_random_b (
      .clk     (clk[1]),
      .rst_n   (rst_n),
      .checking(checking),
      .in_async(in_async[1][0]),
      .out_sync(out_sync[1][0])
  );

  chw_sync_jitter_check #(
      .WIDTH(1)
  ) u_check_forced_fast (
      .clk     (clk[2]),
      .rst_n   (rst_n),
      .checking(checking),
      .in_async(in_async[2][0]),
      .out_sync(out_sync[2][0])
  );

  chw_sync_jitter_check #(
      .WIDTH(1)
  ) u_check_forced_slow (
      .clk     (clk[3]),
      .rst_n   (rst_n),
      .checking(checking),
      .in_async(in_async[3][0]),
      .out_sync(out_sync[3][0])
  );

  chw_sync_jitter_check #(
      .WIDTH(BUS_W)
  ) u_check_random_bus (
      .clk     (clk[4]),
      .rst_n   (rst_n),
      .checking(checking),
      .in_async(in_async[4]),
      .out_sync(out_sync[4])
  );

  int unsigned widths[UNITS] = '{1, 1, 1, 1, BUS_W};

  function automatic void set_expect(input int u, input int extra);
    case (u)
      0: u_check_random_a.expect_extra = extra;
      1: u_check_random_b.expect_extra = extra;
      2: u_check_forced_fast.expect_extra = extra;
      3: u_check_forced_slow.expect_extra = extra;
      default: u_check_random_bus.expect_extra = extra;
    endcase
  endfunction

  function automatic void counts(input int u, output int unsigned on_time,
                                 output int unsigned late);
    case (u)
      0: {on_time, late} = {u_check_random_a.on_time, u_check_random_a.late};
      1: {on_time, late} = {u_check_random_b.on_time, u_check_random_b.late};
      2: {on_time, late} = {u_check_forced_fast.on_time, u_check_forced_fast.late};
      3: {on_time, late} = {u_check_forced_slow.on_time, u_check_forced_slow.late};
      default: {on_time, late} = {u_check_random_bus.on_time, u_check_random_bus.late};
    endcase
  endfunction

  // Stimulus
  // Input changes fall just after a falling edge, one to four cycles apart, so they never meet a
  // rising edge. The bus changes one bit, or several at once.
  task automatic drive(input int u, input int count);
    for (int k = 0; k < count; k++) begin
      repeat ($urandom_range(1, 4)) @(negedge clk[u]);
      #0.05;
      if (widths[u] == 1) in_async[u][0] = ~in_async[u][0];
      else if ($urandom_range(0, 3) == 0) in_async[u] = BUS_W'($urandom());
      else begin
        automatic int unsigned bit_index = $urandom_range(0, BUS_W - 1);
        in_async[u][bit_index] = ~in_async[u][bit_index];
      end
    end
  endtask

  task automatic run_all(input int count);
    fork
      drive(0, count);
      drive(1, count);
      drive(2, count);
      drive(3, count);
      drive(4, count);
    join
    repeat (5) @(posedge clk[3]);
  endtask

  // A mid-run reset clears every output at once
  task automatic reset_pulse();
    #0.37;
    rst_n = 1'b0;
    #0.001;
    for (int u = 0; u < UNITS; u++) begin
      if (out_sync[u] !== '0) fail($sformatf("unit %0d output %b in reset", u, out_sync[u]));
    end
    for (int u = 0; u < UNITS; u++) in_async[u] = '0;
    #3.3;
    rst_n = 1'b1;
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int u = 0; u < UNITS; u++) in_async[u] = '0;
    set_expect(2, 0);
    set_expect(3, 1);

    #5.0;
    rst_n = 1'b1;
    checking = 1'b1;
    run_all(CHANGES / 2);
    reset_pulse();
    run_all(CHANGES / 2);

    // The random units take both delays about equally often, and the two draw differently
    for (int u = 0; u < UNITS; u++) begin
      int unsigned on_time;
      int unsigned late;
      counts(u, on_time, late);
      $display("%s: unit %0d changes with no extra edge %0d, with one %0d", test_name, u, on_time,
               late);
      if (on_time + late < CHANGES / 4) fail($sformatf("unit %0d passed few changes", u));
      if ((u == 0 || u == 1 || u == 4) && (on_time < CHANGES / 10 || late < CHANGES / 10))
        fail($sformatf("unit %0d draws one delay much more often than the other", u));
    end

    if (u_random_a.state == u_random_b.state) fail("two instances start from the same state");

    // The instance lookups, and the change count of a watched instance
    if (chw_sync_jitter_pkg::count_matches("u_random") != 3)
      fail("u_random does not name three instances");
    if (chw_sync_jitter_pkg::find("u_forced_slow") != "tb_sync_jitter.u_forced_slow")
      fail($sformatf("u_forced_slow found as '%s'", chw_sync_jitter_pkg::find("u_forced_slow")));
    if (chw_sync_jitter_pkg::find("u_random") != "") fail("an ambiguous pattern was found");
    chw_sync_jitter_pkg::watch("u_random_a");

    // A force set while running applies from the next change
    chw_sync_jitter_pkg::set_force("u_random_a", 1);
    set_expect(0, 1);
    drive(0, 200);
    repeat (5) @(posedge clk[0]);
    if (chw_sync_jitter_pkg::outputs_of("tb_sync_jitter.u_random_a") != 200)
      fail($sformatf(
           "the watched instance passed on %0d of 200 changes",
           chw_sync_jitter_pkg::outputs_of(
               "tb_sync_jitter.u_random_a"
           )
           ));
    if (chw_sync_jitter_pkg::changes_of("tb_sync_jitter.u_random_a") != 200)
      fail($sformatf(
           "the watched instance counted %0d of 200 changes",
           chw_sync_jitter_pkg::changes_of(
               "tb_sync_jitter.u_random_a"
           )
           ));
    chw_sync_jitter_pkg::set_force("u_random_a", 0);
    set_expect(0, 0);
    drive(0, 200);
    repeat (5) @(posedge clk[0]);

    errors += u_check_random_a.errors + u_check_random_b.errors + u_check_forced_fast.errors
        + u_check_forced_slow.errors + u_check_random_bus.errors;
    if (errors != 0) begin
      $display("ERROR %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule

// Scoreboard of one synchronizer
// Each destination edge samples the input as the first flop does, and reads the output that the
// edge before left. A change sampled at edge k must therefore be read at edge k+2 or k+3, and the
// output changes only to the next pending value of the bit.
module chw_sync_jitter_check #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input bit               checking,
    input logic [WIDTH-1:0] in_async,
    input logic [WIDTH-1:0] out_sync
);

  typedef struct {
    longint edge_index;
    logic   value;
  } change_t;

  int expect_extra = -1;
  int unsigned on_time = 0;
  int unsigned late = 0;
  int unsigned errors = 0;

  change_t pending[WIDTH][$];
  logic [WIDTH-1:0] sampled = '0;
  logic [WIDTH-1:0] shown = '0;
  longint edges = 0;
  longint delay_of_sample[longint];

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t %m: %s", $realtime, message);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    change_t head;
    change_t next;
    longint  delay;
    if (!rst_n) begin
      for (int b = 0; b < WIDTH; b++) pending[b].delete();
      sampled = '0;
      shown   = '0;
    end else if (checking) begin
      edges++;
      for (int b = 0; b < WIDTH; b++) begin
        if (out_sync[b] != shown[b]) begin
          if (pending[b].size() == 0) begin
            fail($sformatf("bit %0d changed to %b with no change pending", b, out_sync[b]));
          end else begin
            head  = pending[b].pop_front();
            delay = edges - head.edge_index;
            if (head.value != out_sync[b])
              fail($sformatf("bit %0d shows %b, next pending %b", b, out_sync[b], head.value));
            if (delay == 2) on_time++;
            else if (delay == 3) late++;
            else fail($sformatf("bit %0d change read %0d edges after its sample", b, delay));
            if (chw_sync_jitter_pkg::whole_words && delay_of_sample.exists(
                    head.edge_index
                ) && delay_of_sample[head.edge_index] != delay)
              fail($sformatf("bit %0d left the bits it changed with", b));
            delay_of_sample[head.edge_index] = delay;
            if (expect_extra >= 0 && delay != expect_extra + 2)
              fail($sformatf("bit %0d forced to %0d extra, took %0d", b, expect_extra, delay - 2));
          end
          shown[b] = out_sync[b];
        end
        if (pending[b].size() != 0 && edges - pending[b][0].edge_index >= 3)
          fail($sformatf("bit %0d lost a change sampled at edge %0d", b, pending[b][0].edge_index));

        // This edge's sample, as the first flop takes it
        if (in_async[b] !== sampled[b]) begin
          next.edge_index = edges;
          next.value = in_async[b];
          pending[b].push_back(next);
          sampled[b] = in_async[b];
        end
      end
    end
  end

endmodule
