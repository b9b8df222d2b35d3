`timescale 1ns / 1ps
// Async FIFO soak with random resets of either side, of both, and in the middle of a restart

module tb_async_fifo_soak #(
    parameter int unsigned DEPTH = 16
);

  localparam int unsigned SEQ_W = 32;
  localparam int unsigned CHECK_W = 16;
  localparam int unsigned WIDTH = SEQ_W + CHECK_W;

  // Reset rules of the crossings document. A side stops by the 4th edge of its clock after the other
  // side's reset is asserted, and runs again within the restart bound after the later release. We take
  // "runs again" as the edge at which its in-reset output falls, one cycle before the first transfer.
  // The bound is a time in own and other cycles from the table "Restart bound of chw_async_fifo",
  // with up to two jitters lost on each hop of the handshake and one on the last edge.
  localparam int unsigned STOP_EDGE = 4;

  // Restart bounds in own and other cycles, and the hops of each chain
  localparam int unsigned ANSWER_EDGES = 4;
  localparam int unsigned HELD_RESET_OWN = 15;
  localparam int unsigned HELD_RESET_OTHER = 12;
  localparam int unsigned HELD_RESET_HOPS = 7;
  localparam int unsigned HELD_PEER_OWN = 12;
  localparam int unsigned HELD_PEER_OTHER = 12;
  localparam int unsigned HELD_PEER_HOPS = 6;
  localparam int unsigned SHORT_RESET_OWN = 15;
  localparam int unsigned SHORT_RESET_OTHER = 16;
  localparam int unsigned SHORT_RESET_HOPS = 8;
  localparam int unsigned SHORT_PEER_OWN = 16;
  localparam int unsigned SHORT_PEER_OTHER = 12;
  localparam int unsigned SHORT_PEER_HOPS = 7;
  localparam int unsigned SEVERAL_OWN = 19;
  localparam int unsigned SEVERAL_OTHER = 16;
  localparam int unsigned SEVERAL_HOPS = 9;

  // Clock edges fall on multiples of 4 ps. Resets are asserted and released 1 ps past such a multiple
  // and checked 2 ps past it, so no reset event shares a time step with a clock edge.
  localparam longint GRANULE = 4;
  localparam longint RELEASE_DELAY = 25;

  // A side that stays stopped this long with both resets released is stuck
  localparam int unsigned STUCK_EDGES = 4096;

  // Knobs
  string test_name = "tb_async_fifo_soak";
  int unsigned seed = 1;
  longint wr_period = 1666;
  longint rd_period = 2517;
  longint jitter = 20;
  int unsigned reset_target = 600;
  int unsigned min_reset_edges = 1;
  longint max_cycles = 2000000;

  longint trace_from = -1;
  longint trace_to = -1;

  int unsigned errors = 0;
  int unsigned restart_misses = 0;
  bit checks_on = 1'b0;

  function automatic longint now_ps();
    return longint'($realtime * 1000.0);
  endfunction

  task automatic wait_until(longint target);
    longint now = now_ps();
    if (target > now) #(real'(target - now) / 1000.0);
  endtask

  function automatic void trace(string message);
    if (now_ps() >= trace_from && now_ps() <= trace_to)
      $display("TRACE %0d ps: %s", now_ps(), message);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 40) $display("ERROR: %0d ps: %s", now_ps(), message);
    if (errors == 40) $display("ERROR: further errors not shown");
  endfunction

  function automatic logic [CHECK_W-1:0] check_of(logic [SEQ_W-1:0] seq);
    logic [31:0] mixed = seq * 32'h9E37_79B9 ^ 32'hC3A5_0F1E;
    return mixed[31:16] ^ mixed[15:0];
  endfunction

  // Device under test
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic wr_rst_n = 1'b0;
  logic rd_rst_n = 1'b0;
  logic wr_valid = 1'b0;
  logic wr_ready;
  logic [WIDTH-1:0] wr_data = '0;
  logic wr_in_reset;
  logic rd_valid;
  logic rd_ready = 1'b0;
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

  // Clocks
  // Each edge is its nominal time plus its own jitter, so jitter never accumulates.
  longint wr_phase;
  longint rd_phase;
  longint wr_edges = 0;
  longint rd_edges = 0;

  function automatic longint edge_time(longint phase, longint period, longint index);
    longint nominal = phase + (index * period) / 2;
    longint offset = longint'($urandom_range(int'(2 * jitter))) - jitter;
    return ((nominal + offset + GRANULE / 2) / GRANULE) * GRANULE;
  endfunction

  initial begin
    longint index;
    longint target;
    index = 1;
    wait (wr_phase > 0);
    forever begin
      target = edge_time(wr_phase, wr_period, index);
      if (target <= now_ps()) target = now_ps() + GRANULE;
      wait_until(target);
      wr_clk = ~wr_clk;
      index++;
    end
  end

  initial begin
    longint index;
    longint target;
    index = 1;
    wait (rd_phase > 0);
    forever begin
      target = edge_time(rd_phase, rd_period, index);
      if (target <= now_ps()) target = now_ps() + GRANULE;
      wait_until(target);
      rd_clk = ~rd_clk;
      index++;
    end
  end

  // Scoreboard
  // Entry n carries sequence number n, and entries are accepted in that order. Each reset has a write
  // cut, at its assertion for a write-side reset and at the 4th write edge for a read-side one, and a
  // read cut, placed the same way. The entries accepted before the write cut (below cut_seq) are the
  // ones in flight at the reset, and none of them may come out at or after the read cut. A side may
  // still be finishing an earlier restart in that window, so it may run and stop again inside it.
  typedef struct {
    bit     write_cut;
    bit     read_cut;
    int     write_edges;
    int     read_edges;
    longint cut_seq;
    longint asserted;
  } reset_record_t;

  reset_record_t resets[$];
  longint next_seq = 1;
  longint last_delivered = 0;
  longint first_allowed = 1;
  longint accepted_count = 0;
  longint delivered_count = 0;
  longint accepted_since_restart = 0;
  int unsigned wr_resets = 0;
  int unsigned rd_resets = 0;
  int unsigned flush_jumps = 0;

  // A read cut passed whose write cut is still open: nothing may be delivered
  function automatic bit flush_open();
    foreach (resets[i]) begin
      if (resets[i].read_cut && !resets[i].write_cut) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit write_cut_open();
    foreach (resets[i]) if (!resets[i].write_cut) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit read_cut_open();
    foreach (resets[i]) if (!resets[i].read_cut) return 1'b1;
    return 1'b0;
  endfunction

  // Records with both cuts move first_allowed up and are dropped
  function automatic void retire_resets();
    for (int i = resets.size() - 1; i >= 0; i--) begin
      if (resets[i].write_cut && resets[i].read_cut) begin
        if (resets[i].cut_seq > first_allowed) first_allowed = resets[i].cut_seq;
        resets.delete(i);
      end
    end
  endfunction

  function automatic void close_write_cuts();
    foreach (resets[i]) begin
      if (!resets[i].write_cut) begin
        resets[i].write_cut = 1'b1;
        resets[i].cut_seq   = next_seq;
      end
    end
    retire_resets();
  endfunction

  function automatic void close_read_cuts();
    foreach (resets[i]) resets[i].read_cut = 1'b1;
    retire_resets();
  endfunction

  // Restart episodes
  // An episode opens with the first reset while both sides run and closes once both run again.
  // Each side's bound counts from the later release. An episode of one reset is held when the
  // reset lasted longer than the other side takes to answer it (ANSWER_EDGES of its clock).
  bit episode_open = 1'b0;
  bit episode_held = 1'b0;
  longint episode_asserted = 0;
  string episode_events = "";
  bit episode_wr_reset = 1'b0;
  bit episode_rd_reset = 1'b0;
  longint episode_release = 0;
  bit wr_restarted = 1'b1;
  bit rd_restarted = 1'b1;
  bit wr_late_reported = 1'b0;
  bit rd_late_reported = 1'b0;
  real restart_max[4];
  real restart_max_single[4] = '{0.0, 0.0, 0.0, 0.0};
  real restart_max_held[2] = '{0.0, 0.0};
  int unsigned restart_count_held[2] = '{0, 0};
  int unsigned episode_resets = 0;
  longint restart_over[3] = '{-1000000, -1000000, -1000000};
  string restart_over_case[3];
  int unsigned restart_count[4];

  function automatic longint restart_deadline(bit write_side);
    longint own = write_side ? wr_period : rd_period;
    longint other = write_side ? rd_period : wr_period;
    bit reset_here = write_side ? episode_wr_reset : episode_rd_reset;
    longint bound;

    // Several resets, one held reset, one reset of any length
    if (episode_resets > 1) begin
      bound = SEVERAL_OWN * own + SEVERAL_OTHER * other + (2 * SEVERAL_HOPS + 1) * jitter;
    end else if (episode_held && reset_here) begin
      bound = HELD_RESET_OWN * own + HELD_RESET_OTHER * other + (2 * HELD_RESET_HOPS + 1) * jitter;
    end else if (episode_held) begin
      bound = HELD_PEER_OWN * own + HELD_PEER_OTHER * other + (2 * HELD_PEER_HOPS + 1) * jitter;
    end else if (reset_here) begin
      bound = SHORT_RESET_OWN * own + SHORT_RESET_OTHER * other + (2 * SHORT_RESET_HOPS + 1) * jitter;
    end else begin
      bound = SHORT_PEER_OWN * own + SHORT_PEER_OTHER * other + (2 * SHORT_PEER_HOPS + 1) * jitter;
    end
    return episode_release + bound + 2 * GRANULE;
  endfunction

  // A side runs again from the edge at which its in-reset output falls, the last edge that samples it
  // high
  longint wr_previous_edge = 0;
  longint rd_previous_edge = 0;

  function automatic void note_restart(bit write_side);
    longint own = write_side ? wr_period : rd_period;
    bit reset_here = write_side ? episode_wr_reset : episode_rd_reset;
    int kind = 2 * int'(write_side) + int'(reset_here);
    longint fall = write_side ? wr_previous_edge : rd_previous_edge;
    real cycles = real'(fall - episode_release) / real'(own);
    longint over = fall - restart_deadline(write_side);
    int several = episode_resets > 1 ? 1 : (episode_held ? 2 : 0);
    if (cycles > restart_max[kind]) restart_max[kind] = cycles;
    if (episode_resets == 1 && cycles > restart_max_single[kind]) restart_max_single[kind] = cycles;
    if (several == 2) begin
      if (cycles > restart_max_held[int'(reset_here)]) restart_max_held[int'(reset_here)] = cycles;
      restart_count_held[int'(reset_here)]++;
    end
    restart_count[kind]++;
    if (over > restart_over[several]) begin
      restart_over[several] = over;
      restart_over_case[several] = $sformatf("%s side running from %0d after%s",
                                             write_side ? "write" : "read", fall, episode_events);
    end
  endfunction

  function automatic void note_assertion(bit write_side);
    if (!episode_open) begin
      episode_open = 1'b1;
      episode_wr_reset = 1'b0;
      episode_rd_reset = 1'b0;
      episode_events = "";
      episode_resets = 0;
    end
    episode_resets++;
    episode_asserted = now_ps();
    episode_events = {
      episode_events, $sformatf(" %s reset at %0d,", write_side ? "write" : "read", now_ps())
    };
    if (write_side) episode_wr_reset = 1'b1;
    else episode_rd_reset = 1'b1;
    wr_restarted = 1'b0;
    rd_restarted = 1'b0;
    wr_late_reported = 1'b0;
    rd_late_reported = 1'b0;
  endfunction

  // The other side's 4th edge after the assertion comes at most ANSWER_EDGES periods and two
  // jitters later
  function automatic void note_release();
    longint other = episode_wr_reset ? rd_period : wr_period;
    episode_events = {episode_events, $sformatf(" released at %0d,", now_ps())};
    episode_held = episode_resets == 1 &&
        now_ps() - episode_asserted > longint'(ANSWER_EDGES) * other + 2 * jitter + GRANULE;
    episode_release = now_ps();
    wr_restarted = 1'b0;
    rd_restarted = 1'b0;
  endfunction

  // Resets
  bit wr_reset_since_edge = 1'b0;
  bit rd_reset_since_edge = 1'b0;

  task automatic assert_reset(bit write_side);
    reset_record_t record;
    longint now = now_ps();
    wait_until(((now + GRANULE - 1) / GRANULE) * GRANULE + 1);
    record = '{
        write_cut: 1'b0,
        read_cut: 1'b0,
        write_edges: 0,
        read_edges: 0,
        cut_seq: 0,
        asserted: now_ps()
    };
    resets.push_back(record);
    trace($sformatf("%s side reset, next entry %0d", write_side ? "write" : "read", next_seq));
    note_assertion(write_side);
    if (write_side) begin
      wr_resets++;
      wr_reset_since_edge = 1'b1;
      wr_rst_n = 1'b0;
      close_write_cuts();
    end else begin
      rd_resets++;
      rd_reset_since_edge = 1'b1;
      rd_rst_n = 1'b0;
      close_read_cuts();
    end
    #0.001;
    if (write_side && (wr_ready !== 1'b0 || wr_in_reset !== 1'b1))
      fail(
          $sformatf(
          "write side not stopped at its reset (wr_ready %b, wr_in_reset %b)", wr_ready, wr_in_reset
          ));
    if (!write_side && (rd_valid !== 1'b0 || rd_in_reset !== 1'b1))
      fail($sformatf(
           "read side not stopped at its reset (rd_valid %b, rd_in_reset %b)", rd_valid, rd_in_reset
           ));
  endtask

  // Release just after an edge of the side's own clock, as a reset synchronizer would
  task automatic release_reset(bit write_side);
    if (write_side) @(posedge wr_clk);
    else @(posedge rd_clk);
    #(real'(RELEASE_DELAY) / 1000.0);
    if (write_side) wr_rst_n = 1'b1;
    else rd_rst_n = 1'b1;
    trace($sformatf("%s side released", write_side ? "write" : "read"));
    if (wr_rst_n && rd_rst_n) note_release();
  endtask

  task automatic side_edges(bit write_side, int unsigned count);
    repeat (count) begin
      if (write_side) @(posedge wr_clk);
      else @(posedge rd_clk);
    end
  endtask

  // Asserted at a random point of the current cycle, held for `edges` edges of the side's clock
  task automatic pulse(bit write_side, int unsigned edges);
    longint period = write_side ? wr_period : rd_period;
    wait_until(now_ps() + longint'($urandom_range(int'(period) - 1)));
    assert_reset(write_side);
    side_edges(write_side, edges > min_reset_edges ? edges - 1 : min_reset_edges - 1);
    release_reset(write_side);
  endtask

  function automatic int unsigned random_length();
    int unsigned pick = $urandom_range(99);
    if (pick < 50) return 1 + $urandom_range(1);
    if (pick < 85) return 3 + $urandom_range(5);
    return 10 + $urandom_range(30);
  endfunction

  // The first edge of the side's clock at which it runs, or a stuck report
  task automatic wait_running(bit write_side);
    int unsigned waited = 0;
    do begin
      side_edges(write_side, 1);
      waited++;
    end while ((write_side ? (wr_in_reset || !wr_rst_n) : (rd_in_reset || !rd_rst_n)) &&
               waited < 2 * STUCK_EDGES);
  endtask

  // Traffic
  int unsigned wr_rate = 70;
  int unsigned rd_rate = 60;
  bit traffic_on = 1'b0;

  // Writer, which keeps its offer through resets so that an access lands on the first edge after one
  always @(posedge wr_clk) begin
    wr_edges++;
    if (wr_edges > max_cycles) begin
      $display("FAIL %s: watchdog, %0d write cycles without finishing", test_name, max_cycles);
      $fatal(1, "watchdog");
    end
    if (checks_on) check_write_edge();
    if (wr_valid && wr_ready) wr_valid <= 1'b0;
    if ((!wr_valid || wr_ready) && traffic_on && $urandom_range(99) < wr_rate) begin
      wr_valid <= 1'b1;
      wr_data  <= {SEQ_W'(next_seq), check_of(SEQ_W'(next_seq))};
    end
  end

  always @(posedge rd_clk) begin
    rd_edges++;
    if (checks_on) check_read_edge();
    rd_ready <= $urandom_range(99) < rd_rate;
  end

  // Write side checks, on the values sampled at the edge
  bit wr_stopped_before = 1'b1;
  int unsigned wr_stopped_edges = 0;
  int unsigned wr_edges_in_rd_reset = 0;

  task automatic check_write_edge();
    bit stopped = wr_in_reset === 1'b1;
    bit accept = wr_valid && wr_ready === 1'b1;

    trace($sformatf(
          "write edge: rst_n %b in_reset %b ready %b valid %b seq %0d",
          wr_rst_n,
          wr_in_reset,
          wr_ready,
          wr_valid,
          wr_data[WIDTH-1-:SEQ_W]
          ));

    if ($isunknown({wr_ready, wr_in_reset})) fail("write side outputs unknown");
    if (!wr_rst_n && (wr_ready !== 1'b0 || !stopped)) fail("write side open in its own reset");
    if (stopped && wr_ready === 1'b1) fail("wr_ready high while wr_in_reset is high");

    if (!rd_rst_n) wr_edges_in_rd_reset++;
    else wr_edges_in_rd_reset = 0;
    if (wr_edges_in_rd_reset >= STOP_EDGE && !stopped)
      fail($sformatf("write side running %0d edges into the read side's reset", wr_edges_in_rd_reset
           ));

    if (stopped && !wr_stopped_before && !wr_reset_since_edge && wr_rst_n && !write_cut_open())
      fail("write side stopped with no reset");

    if (accept) begin
      if (wr_data[WIDTH-1-:SEQ_W] != SEQ_W'(next_seq))
        fail($sformatf(
             "testbench offered entry %0d, %0d expected", wr_data[WIDTH-1-:SEQ_W], next_seq));
      next_seq++;
      accepted_count++;
      accepted_since_restart++;
    end

    // "Restart empty": fewer than DEPTH entries written since the restart always leave room
    if (!stopped && wr_ready === 1'b0 && accepted_since_restart < longint'(DEPTH))
      fail($sformatf("write side full after %0d entries since its restart", accepted_since_restart
           ));

    // Stop window of a read-side reset, then the write cut of every reset that saw the side stop
    foreach (resets[i]) begin
      if (!resets[i].write_cut) begin
        resets[i].write_edges++;
        if (!stopped && resets[i].write_edges >= STOP_EDGE)
          fail($sformatf(
               "write side still running %0d edges after the read side's reset at %0d ps",
               resets[i].write_edges,
               resets[i].asserted
               ));
      end
    end
    if (stopped) accepted_since_restart = 0;
    foreach (resets[i]) begin
      if (!resets[i].write_cut && resets[i].write_edges >= STOP_EDGE) begin
        resets[i].write_cut = 1'b1;
        resets[i].cut_seq   = next_seq;
      end
    end
    retire_resets();

    // Restart bound and stuck watchdog
    if (stopped && wr_rst_n && rd_rst_n) begin
      wr_stopped_edges++;
      if (episode_open && !wr_late_reported && now_ps() > restart_deadline(1'b1)) begin
        wr_late_reported = 1'b1;
        restart_misses++;
        fail($sformatf(
             "write side still stopped %0d ps after the release at %0d ps (bound %0d ps):%s",
             now_ps() - episode_release,
             episode_release,
             restart_deadline(
                 1'b1
             ) - episode_release,
             episode_events
             ));
      end
      if (wr_stopped_edges > STUCK_EDGES) begin
        $display("FAIL %s: write side stuck in the flush for %0d edges", test_name, STUCK_EDGES);
        $fatal(1, "stuck");
      end
    end else begin
      wr_stopped_edges = 0;
    end
    if (!stopped && wr_rst_n && rd_rst_n && !wr_restarted && episode_open && !write_cut_open()) begin
      wr_restarted = 1'b1;
      note_restart(1'b1);
      if (rd_restarted) episode_open = 1'b0;
    end

    wr_stopped_before = stopped;
    wr_reset_since_edge = 1'b0;
    wr_previous_edge = now_ps();
  endtask

  // Read side checks
  bit rd_stopped_before = 1'b1;
  bit rd_holding = 1'b0;
  logic [WIDTH-1:0] rd_held;
  int unsigned rd_stopped_edges = 0;
  int unsigned rd_edges_in_wr_reset = 0;

  task automatic check_read_edge();
    bit stopped = rd_in_reset === 1'b1;
    bit deliver = rd_valid === 1'b1 && rd_ready;

    trace($sformatf(
          "read edge: rst_n %b in_reset %b valid %b ready %b seq %0d",
          rd_rst_n,
          rd_in_reset,
          rd_valid,
          rd_ready,
          rd_data[WIDTH-1-:SEQ_W]
          ));

    if ($isunknown({rd_valid, rd_in_reset})) fail("read side outputs unknown");
    if (!rd_rst_n && (rd_valid !== 1'b0 || !stopped)) fail("read side open in its own reset");
    if (stopped && rd_valid === 1'b1) fail("rd_valid high while rd_in_reset is high");

    if (!wr_rst_n) rd_edges_in_wr_reset++;
    else rd_edges_in_wr_reset = 0;
    if (rd_edges_in_wr_reset >= STOP_EDGE && !stopped)
      fail($sformatf("read side running %0d edges into the write side's reset", rd_edges_in_wr_reset
           ));

    if (stopped && !rd_stopped_before && !rd_reset_since_edge && rd_rst_n && !read_cut_open())
      fail("read side stopped with no reset");

    // The head holds until taken unless the side stops
    if (rd_holding && !stopped && (rd_valid !== 1'b1 || rd_data !== rd_held))
      fail($sformatf("head entry %0d withdrawn without a read or a stop", rd_held[WIDTH-1-:SEQ_W]));

    foreach (resets[i]) begin
      if (!resets[i].read_cut) begin
        resets[i].read_edges++;
        if (!stopped && resets[i].read_edges >= STOP_EDGE)
          fail($sformatf(
               "read side still running %0d edges after the write side's reset at %0d ps",
               resets[i].read_edges,
               resets[i].asserted
               ));
      end
    end
    foreach (resets[i]) begin
      if (!resets[i].read_cut && resets[i].read_edges >= STOP_EDGE) resets[i].read_cut = 1'b1;
    end
    retire_resets();

    if (deliver) check_delivery(rd_data);
    rd_holding = rd_valid === 1'b1 && !rd_ready && !stopped;
    rd_held = rd_data;

    if (stopped && wr_rst_n && rd_rst_n) begin
      rd_stopped_edges++;
      if (episode_open && !rd_late_reported && now_ps() > restart_deadline(1'b0)) begin
        rd_late_reported = 1'b1;
        restart_misses++;
        fail($sformatf(
             "read side still stopped %0d ps after the release at %0d ps (bound %0d ps):%s",
             now_ps() - episode_release,
             episode_release,
             restart_deadline(
                 1'b0
             ) - episode_release,
             episode_events
             ));
      end
      if (rd_stopped_edges > STUCK_EDGES) begin
        $display("FAIL %s: read side stuck in the flush for %0d edges", test_name, STUCK_EDGES);
        $fatal(1, "stuck");
      end
    end else begin
      rd_stopped_edges = 0;
    end
    if (!stopped && wr_rst_n && rd_rst_n && !rd_restarted && episode_open && !read_cut_open()) begin
      rd_restarted = 1'b1;
      note_restart(1'b0);
      if (wr_restarted) episode_open = 1'b0;
    end

    rd_stopped_before = stopped;
    rd_reset_since_edge = 1'b0;
    rd_previous_edge = now_ps();
  endtask

  // Entries come out once, in order, and after a flush only from those accepted after its write cut.
  // A gap in the sequence is legal only as the jump to the first entry after the latest flush.
  task automatic check_delivery(logic [WIDTH-1:0] data);
    longint seq = longint'(data[WIDTH-1-:SEQ_W]);
    if ($isunknown(data)) begin
      fail("delivered entry has unknown bits");
      return;
    end
    if (data[CHECK_W-1:0] != check_of(SEQ_W'(seq)))
      fail($sformatf("entry %0d corrupted (%h)", seq, data));
    if (seq >= next_seq) fail($sformatf("entry %0d delivered but never accepted", seq));
    if (flush_open()) fail($sformatf("entry %0d delivered while a flush is open", seq));
    if (seq <= last_delivered) begin
      fail($sformatf("entry %0d delivered after entry %0d", seq, last_delivered));
    end else if (seq < first_allowed) begin
      fail(
          $sformatf(
          "entry %0d from before a reset delivered after it (first allowed %0d)", seq, first_allowed
          ));
    end else if (seq != last_delivered + 1) begin
      if (seq != first_allowed)
        fail($sformatf("entries %0d to %0d lost with no reset", last_delivered + 1, seq - 1));
      else flush_jumps++;
    end
    last_delivered = seq;
    delivered_count++;
  endtask

  // Reset patterns
  // A pattern starts at a random time with traffic running, so the other side may be anywhere in its
  // own restart as well.
  task automatic random_traffic();
    case ($urandom_range(
        4
    ))
      0: begin
        wr_rate = 100;
        rd_rate = 100;
      end
      1: begin
        wr_rate = 90;
        rd_rate = 10;
      end
      2: begin
        wr_rate = 20;
        rd_rate = 90;
      end
      3: begin
        wr_rate = 0;
        rd_rate = 100;
      end
      default: begin
        wr_rate = 60;
        rd_rate = 60;
      end
    endcase
  endtask

  task automatic run_pattern();
    bit side = 1'($urandom_range(1));
    int unsigned gap;
    random_traffic();
    case ($urandom_range(
        7
    ))
      // One side
      0, 1: pulse(side, random_length());
      // Both sides, overlapping in either order
      2: begin
        fork
          pulse(side, random_length());
          begin
            side_edges(!side, $urandom_range(4));
            pulse(!side, random_length());
          end
        join
      end
      // The same side twice or three times, the next one anywhere in the restart of the last
      3: begin
        repeat (2 + $urandom_range(
            1
        )) begin
          pulse(side, 1 + $urandom_range(2));
          side_edges(side, $urandom_range(24));
        end
      end
      // The other side reset during this side's restart
      4: begin
        pulse(side, random_length());
        side_edges(side, $urandom_range(20));
        pulse(!side, random_length());
      end
      // One side reset in the first cycles after either side runs again
      5: begin
        pulse(side, random_length());
        wait_running(1'($urandom_range(1)));
        side_edges(side, $urandom_range(3));
        pulse(1'($urandom_range(1)), random_length());
      end
      // Both sides released, then the first to run is reset again at once
      6: begin
        fork
          pulse(1'b1, random_length());
          pulse(1'b0, random_length());
        join
        wait_running(side);
        pulse(side, 1 + $urandom_range(2));
      end
      // Back-to-back on one side while the other is still in a long reset
      default: begin
        fork
          pulse(!side, 20 + $urandom_range(20));
          repeat (3) begin
            pulse(side, 1 + $urandom_range(1));
            side_edges(side, $urandom_range(6));
          end
        join
      end
    endcase

    // Then either straight into the next pattern or a run of traffic after a full restart
    gap = $urandom_range(3);
    if (gap == 0) begin
      side_edges(side, $urandom_range(8));
    end else begin
      wait_running(1'b1);
      wait_running(1'b0);
      random_traffic();
      side_edges(1'($urandom_range(1)), $urandom_range(gap == 3 ? 200 : 40));
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("wr_period=%d", wr_period));
    void'($value$plusargs("rd_period=%d", rd_period));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("resets=%d", reset_target));
    void'($value$plusargs("min_reset_edges=%d", min_reset_edges));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    void'($urandom(seed));
    if (min_reset_edges < 1) min_reset_edges = 1;
    foreach (restart_max[i]) restart_max[i] = 0.0;
    foreach (restart_count[i]) restart_count[i] = 0;
    $display("INFO %s: depth %0d, write clock %0d ps, read clock %0d ps, jitter %0d ps, %0d resets",
             test_name, DEPTH, wr_period, rd_period, jitter, reset_target);

    // Power-on reset of both sides, each clock starting at a random phase
    wr_phase = 1000 + longint'($urandom_range(int'(wr_period)));
    rd_phase = 1000 + longint'($urandom_range(int'(rd_period)));
    side_edges(1'b1, 3);
    side_edges(1'b0, 3);
    fork
      release_reset(1'b1);
      release_reset(1'b0);
    join
    wait_running(1'b1);
    wait_running(1'b0);
    checks_on  = 1'b1;
    traffic_on = 1'b1;
    side_edges(1'b1, 50);

    while (wr_resets + rd_resets < reset_target) run_pattern();

    // Drain after a full restart
    wait_running(1'b1);
    wait_running(1'b0);
    wr_rate = 60;
    rd_rate = 60;
    side_edges(1'b1, 200);
    traffic_on = 1'b0;
    rd_rate = 100;
    side_edges(1'b1, 4 * DEPTH + 20);
    side_edges(1'b0, 4 * DEPTH + 20);
    if (wr_valid) fail("the writer's last offer was never taken");
    if (last_delivered != next_seq - 1 && next_seq > first_allowed)
      fail($sformatf(
           "entries %0d to %0d, accepted after the last reset, never came out",
           last_delivered + 1,
           next_seq - 1
           ));
    if (delivered_count < accepted_count / 4)
      fail($sformatf("only %0d of %0d entries delivered", delivered_count, accepted_count));
    if (flush_jumps < reset_target / 8)
      fail($sformatf("only %0d flushes dropped entries, too few for the soak", flush_jumps));

    $display("INFO resets: %0d write side, %0d read side; entries accepted %0d, delivered %0d",
             wr_resets, rd_resets, accepted_count, delivered_count);
    $display(
        "INFO restart, write side reset: longest %0.1f own cycles after the later release (%0d)",
        restart_max[3], restart_count[3]);
    $display("INFO restart, write side not reset: longest %0.1f own cycles (%0d)", restart_max[2],
             restart_count[2]);
    $display("INFO restart, read side reset: longest %0.1f own cycles (%0d)", restart_max[1],
             restart_count[1]);
    $display("INFO restart, read side not reset: longest %0.1f own cycles (%0d)", restart_max[0],
             restart_count[0]);
    $display(
        "INFO restart after one reset, longest in own cycles: write side %0.1f if reset, %0.1f if not, read side %0.1f if reset, %0.1f if not",
        restart_max_single[3], restart_max_single[2], restart_max_single[1], restart_max_single[0]);
    $display("INFO restart after one reset: at most %0d ps past the bound, %s", restart_over[0],
             restart_over_case[0]);
    $display("INFO restart after several resets: at most %0d ps past the bound, %s",
             restart_over[1], restart_over_case[1]);
    $display(
        "INFO restart after one reset held past the answer, longest in own cycles: side reset %0.1f (%0d), other side %0.1f (%0d)",
        restart_max_held[1], restart_count_held[1], restart_max_held[0], restart_count_held[0]);
    $display("INFO restart after one held reset: at most %0d ps past the bound, %s", restart_over[2],
             restart_over_case[2]);
    if (restart_count_held[0] == 0 || restart_count_held[1] == 0)
      fail("no restart after one reset held past the other side's answer, so its bound went unchecked");

    $display("INFO errors: %0d restarts past the bound, %0d others", restart_misses,
             errors - restart_misses);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
