// REG_STATUS, REG_STEP and REG_STEPS_LEFT polled back to back across host resets

  // The interface document gives no time for the root's answer, so the bit must be clear this long
  // after a host reset ends, about three times the round trip of the request's synchronizer and
  // two transfers of the status crossing
  localparam int STATUS_VALID_HOST_CYCLES = 32;
  localparam int STATUS_VALID_MESH_CYCLES = 16;

  // Status fields and offsets from the register header
  longint status_invalid_bit;
  longint status_running_bit;
  longint status_timeout_bit;
  longint status_report_bits;
  longint status_host_bits;
  logic [11:0] status_offsets[3];

  task automatic status_header();
    status_invalid_bit = header("CHW_STATUS_INVALID");
    status_running_bit = header("CHW_STATUS_RUNNING");
    status_timeout_bit = header("CHW_STATUS_TIMEOUT");
    status_report_bits = header("CHW_STATUS_RUNNING") | header("CHW_STATUS_TIMEOUT") |
                         header("CHW_STATUS_GATING");
    status_host_bits = header("CHW_STATUS_STOP_PENDING") | header("CHW_STATUS_ABORTED") |
                       header("CHW_STATUS_MESH_RESET") | header("CHW_STATUS_ARRAY_RESET");
    status_offsets[0] = 12'(header("CHW_REG_STATUS"));
    status_offsets[1] = 12'(header("CHW_REG_STEP"));
    status_offsets[2] = 12'(header("CHW_REG_STEPS_LEFT"));
  endtask

  // Poller
  // It drives the read channels itself, so no other read may be posted while it runs. An address is
  // offered in every cycle from the first cycle after each host reset, and rready stays high.
  class status_read;
    logic [11:0] offset;
    longint value;
    logic [1:0] resp;
    realtime taken;
  endclass

  status_read status_reads[$];
  status_read status_pending[$];
  bit status_polling = 1'b0;
  bit status_stop = 1'b0;
  int status_issued;

  task automatic status_offer();
    s_axi_arid <= '0;
    s_axi_araddr <= GLOBAL_BASE + AXI_ADDR_W'(status_offsets[status_issued % 3]);
    s_axi_arlen <= '0;
    s_axi_arsize <= 3'd3;
    s_axi_arburst <= AXI_BURST_INCR;
    s_axi_arvalid <= 1'b1;
  endtask

  initial begin : status_poller
    forever begin
      wait (status_polling);
      status_issued = 0;
      status_pending.delete();
      s_axi_rready <= 1'b1;
      while (status_polling) begin
        @(posedge clk_host);
        if (!rst_host_n) begin
          status_pending.delete();
          s_axi_arvalid <= 1'b0;
          status_issued = 0;
          if (status_stop) begin
            status_polling = 1'b0;
          end else begin
            // The first address goes out in the first cycle after the reset
            wait (rst_host_n);
            status_offer();
          end
        end else begin
          s_axi_rready <= 1'b1;
          if (s_axi_rvalid && s_axi_rready) begin
            if (status_pending.size() == 0) begin
              report_error("status poll: read data with no read outstanding");
            end else begin
              automatic status_read r = status_pending.pop_front();
              r.value = s_axi_rdata;
              r.resp = s_axi_rresp;
              status_reads.push_back(r);
            end
          end
          if (s_axi_arvalid && s_axi_arready) begin
            automatic status_read r = new();
            r.offset = status_offsets[status_issued % 3];
            r.taken = $realtime;
            status_pending.push_back(r);
            status_issued++;
          end
          if (status_stop) begin
            if (!(s_axi_arvalid && !s_axi_arready)) s_axi_arvalid <= 1'b0;
            if (status_pending.size() == 0 && !(s_axi_arvalid && !s_axi_arready))
              status_polling = 1'b0;
          end else begin
            status_offer();
          end
        end
      end
      s_axi_arvalid <= 1'b0;
      s_axi_rready <= 1'b0;
    end
  end

  // The testbench's own read processes let go of the channel one cycle after their last read
  task automatic status_poll_begin();
    while (ar_active || r_active) @(posedge clk_host);
    status_reads.delete();
    status_stop = 1'b0;
    status_polling = 1'b1;
  endtask

  // Polls until the bit has been clear since a time for the given host cycles and the bound has
  // passed, or until the watchdog
  task automatic status_poll_end(input realtime from, input realtime bound, input int cycles_after);
    longint start = host_cycles;
    longint clear_from = -1;
    int seen = 0;
    forever begin
      @(posedge clk_host);
      while (seen < status_reads.size()) begin
        if (status_reads[seen].offset == status_offsets[0] && status_reads[seen].taken > from &&
            (status_reads[seen].value & status_invalid_bit) == 0 && clear_from < 0)
          clear_from = host_cycles;
        seen++;
      end
      if (clear_from >= 0 && host_cycles - clear_from >= cycles_after && $realtime > bound) break;
      if (host_cycles - start > 20_000) break;
    end
    status_stop = 1'b1;
    wait (!status_polling);
  endtask

  // Host reset as the port tests make it, with the poller's address taken down at once
  realtime status_rise;

  task automatic status_host_reset(input int low_cycles);
    sample_reset(2, 0);
    model_host_reset();
    rst_host_n = 1'b0;
    s_axi_arvalid <= 1'b0;
    repeat (low_cycles) @(posedge clk_host);
    rst_host_n = 1'b1;
    status_rise = $realtime;
    shadow_host_reset();
  endtask

  function automatic realtime status_bound(input realtime from);
    return from + STATUS_VALID_HOST_CYCLES * host_period + STATUS_VALID_MESH_CYCLES * mesh_period;
  endfunction

  // What the reads must show once the bit is clear
  typedef struct {
    string what;
    longint lowest_step;
    longint last_step;
    bit may_run;
    bit must_run;
    bit timeout_while_running;
    bit stay_invalid;
    bit opens_at_reset;
    longint report_mask;
    longint report_want;
    longint host_mask;
    longint host_want;
  } status_expect_t;

  function automatic status_expect_t status_stopped(input string what, input longint step);
    status_expect_t e;
    e.what = what;
    e.lowest_step = step;
    e.last_step = step;
    e.may_run = 1'b0;
    e.must_run = 1'b0;
    e.timeout_while_running = 1'b0;
    e.stay_invalid = 1'b0;
    e.opens_at_reset = 1'b1;
    e.report_mask = header("CHW_STATUS_GATING");
    e.report_want = 0;
    e.host_mask = status_host_bits;
    e.host_want = 0;
    return e;
  endfunction

  function automatic status_expect_t status_running(input string what, input longint lowest,
                                                    input longint last);
    status_expect_t e = status_stopped(what, last);
    e.lowest_step = lowest;
    e.may_run = 1'b1;
    return e;
  endfunction

  // Every check shows its first errors, also past the testbench's own limit of shown errors
  int status_check_errors;

  function automatic void status_error(input string what);
    report_error(what);
    status_check_errors++;
    if (errors > 20 && status_check_errors <= 3) $display("ERROR %0t: %s", $realtime, what);
  endfunction

  // Checks of the reads taken between two times
  // A REG_STEP or REG_STEPS_LEFT read counts as taken with the bit set when the next REG_STATUS
  // read still shows it, and with the bit clear when the one before already did. One between the
  // two must show either its reset value or a present one.
  function automatic void status_check(input status_expect_t e, input realtime from,
                                       input realtime to, input realtime bound,
                                       input bit must_clear);
    status_read window[$];
    int kind[$];
    int last_status = -1;
    int next_status = -1;
    bit cleared = 1'b0;
    bit ended = 1'b0;
    longint step_seen = -1;
    longint left_seen = -1;
    int invalid_reads = 0;
    realtime clear_time = 0;
    int errors_before = errors;
    status_check_errors = 0;

    foreach (status_reads[i]) begin
      if (status_reads[i].taken > from && status_reads[i].taken < to)
        window.push_back(status_reads[i]);
    end
    // The slave need not take an address in the few cycles before a second reset
    if (window.size() == 0) begin
      if (must_clear) status_error($sformatf("%s: no status read after the host reset", e.what));
      else $display("%s: %s: no status read was taken", test_name, e.what);
      return;
    end

    // 0 bit set, 1 bit clear, 2 between
    foreach (window[i]) kind.push_back(2);
    foreach (window[i]) begin
      if (window[i].offset == status_offsets[0]) begin
        kind[i] = (window[i].value & status_invalid_bit) != 0 ? 0 : 1;
        last_status = i;
      end else if (last_status >= 0 && kind[last_status] == 1) begin
        kind[i] = 1;
      end
    end
    for (int i = window.size() - 1; i >= 0; i--) begin
      if (window[i].offset == status_offsets[0]) next_status = i;
      else if (kind[i] == 2 && next_status >= 0 && kind[next_status] == 0) kind[i] = 0;
    end
    if (e.opens_at_reset && (window[0].offset != status_offsets[0] || kind[0] != 0))
      status_error($sformatf(
                   "%s: the first read after the host reset shows REG_STATUS %h, invalid clear",
                   e.what,
                   window[0].value
                   ));

    foreach (window[i]) begin
      longint value = window[i].value;
      string where = $sformatf("%s: read %0d, %0.1f host cycles after the reset", e.what, i,
                               (window[i].taken - from) / host_period);
      if (window[i].resp != AXI_RESP_OKAY) begin
        status_error($sformatf("%s, answers %0d", where, window[i].resp));
        continue;
      end
      if (window[i].offset == status_offsets[0]) begin
        if ((value & e.host_mask) != e.host_want)
          status_error($sformatf(
                       "%s, REG_STATUS %h, host bits %h expected", where, value, e.host_want));
        if (kind[i] == 0) begin
          invalid_reads++;
          if (cleared)
            status_error($sformatf("%s, REG_STATUS %h sets the invalid bit again", where, value));
          if ((value & status_report_bits) != 0)
            status_error($sformatf("%s, REG_STATUS %h shows report bits while invalid", where, value
                         ));
          if (window[i].taken > bound)
            status_error($sformatf(
                         "%s, REG_STATUS %h still invalid %0.1f host cycles past the bound",
                         where,
                         value,
                         (window[i].taken - bound) / host_period
                         ));
        end else begin
          if (!cleared) clear_time = window[i].taken;
          cleared = 1'b1;
          if ((value & status_running_bit) != 0) begin
            if (!e.may_run)
              status_error($sformatf("%s, REG_STATUS %h shows a run that has ended", where, value));
            if (ended)
              status_error($sformatf(
                           "%s, REG_STATUS %h shows the run again after its end", where, value));
          end else begin
            if (e.must_run) status_error($sformatf("%s, REG_STATUS %h shows no run", where, value));
            ended = 1'b1;
          end
          if ((value & e.report_mask) != e.report_want)
            status_error($sformatf(
                         "%s, REG_STATUS %h, report bits %h expected under mask %h",
                         where,
                         value,
                         e.report_want,
                         e.report_mask
                         ));
          if (((value & status_timeout_bit) != 0) !=
              (e.timeout_while_running && (value & status_running_bit) != 0))
            status_error($sformatf("%s, REG_STATUS %h, timeout expected %s", where, value,
                                   e.timeout_while_running ? "exactly while running" : "clear"));
        end
      end else if (window[i].offset == status_offsets[1]) begin
        if (kind[i] == 0 && value != 0) begin
          status_error($sformatf("%s, REG_STEP %0d while invalid", where, value));
        end else if (kind[i] == 2 && value != 0 &&
                     (value < e.lowest_step || value > e.last_step)) begin
          status_error($sformatf(
                       "%s, REG_STEP %0d as the bit clears, %0d to %0d or 0 expected",
                       where,
                       value,
                       e.lowest_step,
                       e.last_step
                       ));
        end else if (kind[i] == 1) begin
          if (value < e.lowest_step || value > e.last_step || (ended && value != e.last_step))
            status_error($sformatf(
                         "%s, REG_STEP %0d, %0d to %0d expected%s",
                         where,
                         value,
                         e.lowest_step,
                         e.last_step,
                         ended ? " and the last once the run has ended" : ""
                         ));
          if (value < step_seen)
            status_error($sformatf("%s, REG_STEP %0d after %0d", where, value, step_seen));
          if (left_seen >= 0 && value < e.last_step - left_seen)
            status_error($sformatf(
                         "%s, REG_STEP %0d after REG_STEPS_LEFT %0d", where, value, left_seen));
          step_seen = value;
        end
      end else begin
        if (kind[i] == 0 && value != 0) begin
          status_error($sformatf("%s, REG_STEPS_LEFT %0d while invalid", where, value));
        end else if (kind[i] == 2 && value > e.last_step - e.lowest_step) begin
          status_error($sformatf("%s, REG_STEPS_LEFT %0d as the bit clears", where, value));
        end else if (kind[i] == 1) begin
          if (value > e.last_step - e.lowest_step || (ended && value != 0))
            status_error($sformatf(
                         "%s, REG_STEPS_LEFT %0d, at most %0d expected%s",
                         where,
                         value,
                         e.last_step - e.lowest_step,
                         ended ? " and 0 once the run has ended" : ""
                         ));
          if (left_seen >= 0 && value > left_seen)
            status_error($sformatf("%s, REG_STEPS_LEFT %0d after %0d", where, value, left_seen));
          if (step_seen >= 0 && value > e.last_step - step_seen)
            status_error($sformatf(
                         "%s, REG_STEPS_LEFT %0d after REG_STEP %0d", where, value, step_seen));
          left_seen = value;
        end
      end
    end

    if (must_clear && !cleared)
      status_error($sformatf("%s: the invalid bit never cleared", e.what));
    if (e.stay_invalid && cleared)
      status_error($sformatf(
                   "%s: the invalid bit cleared %0.1f host cycles after the reset",
                   e.what,
                   (clear_time - from) / host_period
                   ));
    $display(
        "%s: %s: %0d reads, %0d invalid, clear after %0.1f host cycles, step %0d, left %0d%s",
        test_name, e.what, window.size(), invalid_reads,
        cleared ? (clear_time - from) / host_period : -1.0, step_seen, left_seen,
        errors != errors_before ? $sformatf(", %0d errors", errors - errors_before) : "");
  endfunction

  // A host reset with the status polled from the first cycle after it
  task automatic status_reset_and_poll(input int low_cycles, input status_expect_t e);
    status_poll_begin();
    status_host_reset(low_cycles);
    status_poll_end(status_rise, status_bound(status_rise), 60);
    status_check(e, status_rise, $realtime, status_bound(status_rise), 1'b1);
  endtask

  // A second host reset a few cycles after the first, before the bit can clear
  task automatic status_double_reset(input int gap, input int first_low_cycles,
                                     input status_expect_t e);
    realtime first_rise;
    realtime second_fall;
    status_expect_t early = e;
    status_poll_begin();
    status_host_reset(first_low_cycles);
    first_rise = status_rise;
    repeat (gap) @(posedge clk_host);
    second_fall = $realtime;
    status_host_reset(20);
    status_poll_end(status_rise, status_bound(status_rise), 60);
    early.what = {e.what, ", before the second reset"};
    early.stay_invalid = 1'b1;
    status_check(early, first_rise, second_fall, status_bound(first_rise), 1'b0);
    status_check(e, status_rise, $realtime, status_bound(status_rise), 1'b1);
  endtask

  // The mesh held in reset across the host reset, so the root can answer only once it is up. The
  // host sees the mesh up within 4 mesh cycles and 3 host cycles of rst_mesh_n rising.
  task automatic status_mesh_down_reset(input int mesh_low_cycles, input status_expect_t e);
    realtime mesh_rise;
    status_poll_begin();
    sample_reset(1, 0);
    rst_mesh_n = 1'b0;
    repeat (20) @(posedge clk_host);
    status_host_reset(20);
    repeat (mesh_low_cycles) @(posedge clk_host);
    @(posedge clk_mesh);
    rst_mesh_n = 1'b1;
    mesh_rise = $realtime;
    status_poll_end(mesh_rise, status_bound(mesh_rise + 4 * mesh_period + 3 * host_period), 60);
    e.host_mask &= ~header("CHW_STATUS_MESH_RESET");
    e.stay_invalid = 1'b1;
    status_check(e, status_rise, mesh_rise, mesh_rise + 1000 * host_period, 1'b0);
    e.stay_invalid = 1'b0;
    e.opens_at_reset = 1'b0;
    e.what = {e.what, ", once the mesh is up"};
    status_check(e, mesh_rise, $realtime, status_bound(mesh_rise + 4 * mesh_period + 3 * host_period
                 ), 1'b1);
  endtask
