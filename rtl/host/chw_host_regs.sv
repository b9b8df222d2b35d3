// Global registers of the host interface, with run control and the interrupt. Run, stop, watchdog
// and learning commands cross to the barrier root by a four-phase handshake, and the root's status
// and the array's drop total come back the same way as records, which we mirror and turn into
// interrupt causes. The array reset is sequenced here, and a small part runs in the mesh clock.

module chw_host_regs
  import chw_pkg::*;
#(
    parameter int unsigned MESH_X = 2,
    parameter int unsigned MESH_Y = 2,
    parameter bit LEARNING = 1'b0,
    parameter int unsigned ERROR_INC_W = array_error_w(MESH_X * MESH_Y)
) (
    input logic clk_host,
    input logic rst_host_n,

    // Register read port
    input  logic [REG_INDEX_W-1:0] axi_regs_read_index,
    output logic [ AXI_DATA_W-1:0] regs_axi_read_data,
    output logic [            1:0] regs_axi_read_resp,

    // Register write port
    input  logic                   axi_regs_write_valid,
    input  logic [REG_INDEX_W-1:0] axi_regs_write_index,
    input  logic [ AXI_DATA_W-1:0] axi_regs_write_data,
    input  logic [ AXI_STRB_W-1:0] axi_regs_write_strobe,
    output logic                   regs_axi_write_ready,
    output logic [            1:0] regs_axi_write_resp,

    // Host-clock state for the other units
    output logic regs_host_settled,
    output logic regs_host_mesh_up,
    output logic regs_host_mesh_held,
    output logic regs_host_gating,

    // Old responses still owed after a host reset, from the host network interface
    input logic ni_host_draining,

    // Array reset: the request, and whether every domain is in reset or out of it (asynchronous)
    output logic host_array_reset,
    input  logic array_host_all_in_reset,
    input  logic array_host_all_running,

    output logic irq,

    // Mesh reset pin, before the mesh's synchronizer (asynchronous)
    input logic mesh_reset_pin_n,

    // Mesh clock domain
    input logic clk_mesh,
    input logic rst_mesh_n,

    // Run commands toward the barrier root
    output logic                       host_root_cmd_valid,
    output logic [ROOT_CMD_KIND_W-1:0] host_root_cmd_kind,
    output logic [         STEP_W-1:0] host_root_cmd_value,
    input  logic                       root_host_cmd_ready,

    // Run status from the barrier root
    input  logic                          root_host_status_valid,
    input  logic                          root_host_status_running,
    input  logic [            STEP_W-1:0] root_host_status_step,
    input  logic [            STEP_W-1:0] root_host_status_steps_left,
    input  logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_runs,
    input  logic [ROOT_EVENT_COUNT_W-1:0] root_host_status_timeouts,
    input  logic                          root_host_status_answer,
    output logic                          host_root_status_ready,
    output logic                          host_root_status_request,
    input  logic                          root_host_timeout,

    // Flits dropped by the routers of the array in this mesh cycle
    input logic [ERROR_INC_W-1:0] mesh_host_errors,

    // Some participant's crossings still reopening after a reset (asynchronous)
    input logic mesh_host_reopening
);

  localparam int unsigned CMD_W = ROOT_CMD_KIND_W + STEP_W;

  if (ERROR_INC_W < array_error_w(MESH_X * MESH_Y)) begin : g_error_inc_check
    $error("chw_host_regs: ERROR_INC_W cannot hold the drops of %0d tiles", MESH_X * MESH_Y);
  end

  typedef struct packed {
    logic                          running;
    logic                          timeout;
    logic [STEP_W-1:0]             step;
    logic [STEP_W-1:0]             steps_left;
    logic [ROOT_EVENT_COUNT_W-1:0] runs;
    logic [ROOT_EVENT_COUNT_W-1:0] timeouts;
    logic                          answer;
    logic [ROOT_EVENT_COUNT_W-1:0] runs_at_reset;
    logic [ROOT_EVENT_COUNT_W-1:0] timeouts_at_reset;
  } status_t;

  typedef enum logic [1:0] {
    ARRAY_IDLE,
    ARRAY_ASSERT,
    ARRAY_RELEASE
  } array_state_e;

  localparam int unsigned STATUS_W = $bits(status_t);

  // Mesh side: liveness and the drop total
  // The total restarts with a reset of either side, so after a host reset the host's count
  // starts from zero and takes every drop from then on. The drops already leave a flop in the
  // mesh, and errors_added_q is one more pipeline stage on their way to the adder. Removing it
  // would move the edge at which REG_ERROR_COUNT counts a drop one mesh cycle earlier.
  logic mesh_alive_q;
  logic either_rst_n;
  logic [ERROR_INC_W-1:0] errors_added_q;
  logic [COUNT_W-1:0] mesh_errors_q;
  logic error_offer_q;
  logic [COUNT_W-1:0] error_offer_total_q;
  logic error_offer_ready;

  chw_reset_flag #(
      .IN_RESET(1'b0)
  ) u_mesh_alive (
      .clk  (clk_mesh),
      .rst_n(rst_mesh_n),
      .flag (mesh_alive_q)
  );

  chw_reset_sync u_either_reset (
      .clk        (clk_mesh),
      .rst_n_async(rst_mesh_n && rst_host_n),
      .rst_n_sync (either_rst_n)
  );

  always_ff @(posedge clk_mesh or negedge either_rst_n) begin
    if (!either_rst_n) begin
      errors_added_q <= '0;
      mesh_errors_q  <= '0;
    end else begin
      errors_added_q <= mesh_host_errors;
      mesh_errors_q  <= mesh_errors_q + COUNT_W'(errors_added_q);
    end
  end

  // The offer is held down while the total restarts, so no total from before a host reset is
  // offered after it.
  always_ff @(posedge clk_mesh or negedge either_rst_n) begin
    if (!either_rst_n) begin
      error_offer_q <= 1'b0;
    end else if (error_offer_q) begin
      error_offer_q <= !error_offer_ready;
    end else begin
      error_offer_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (!error_offer_q) begin
      error_offer_total_q <= mesh_errors_q;
    end
  end

  // Status request and the counts at the host reset
  // The host asks for its status while REG_STATUS.invalid is set, which a host reset sets at once.
  // The answer carries the run and watchdog counts held when that reset fell, so events after the
  // fall still raise their causes. We follow the counts while the host has its status and take
  // them once more when a host reset is seen, two or three edges after the fall, so they pass two
  // more registers first and no change after the fall gets in.
  logic status_invalid_q;
  logic status_request;
  logic host_alive_q;
  logic host_alive_sync;
  logic host_alive_seen_q;
  logic host_reset_seen;
  logic [1:0][ROOT_EVENT_COUNT_W-1:0] runs_delayed_q;
  logic [1:0][ROOT_EVENT_COUNT_W-1:0] timeouts_delayed_q;
  logic [ROOT_EVENT_COUNT_W-1:0] runs_at_reset_q;
  logic [ROOT_EVENT_COUNT_W-1:0] timeouts_at_reset_q;
  logic timeout_q;

  chw_reset_flag #(
      .IN_RESET(1'b0)
  ) u_host_alive (
      .clk  (clk_mesh),
      .rst_n(either_rst_n),
      .flag (host_alive_q)
  );

  chw_sync2 #(
      .WIDTH(2)
  ) u_request_sync (
      .clk     (clk_mesh),
      .rst_n   (rst_mesh_n),
      .in_async({status_invalid_q, host_alive_q}),
      .out_sync({status_request, host_alive_sync})
  );

  assign host_root_status_request = status_request;
  assign host_reset_seen = host_alive_seen_q && !host_alive_sync;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      host_alive_seen_q   <= 1'b0;
      timeout_q           <= 1'b0;
      runs_delayed_q      <= '0;
      timeouts_delayed_q  <= '0;
      runs_at_reset_q     <= '0;
      timeouts_at_reset_q <= '0;
    end else begin
      host_alive_seen_q  <= host_alive_sync;
      timeout_q          <= root_host_timeout;
      runs_delayed_q     <= {runs_delayed_q[0], root_host_status_runs};
      timeouts_delayed_q <= {timeouts_delayed_q[0], root_host_status_timeouts};
      if ((host_alive_sync && !status_request) || host_reset_seen) begin
        runs_at_reset_q     <= runs_delayed_q[1];
        timeouts_at_reset_q <= timeouts_delayed_q[1];
      end
    end
  end

  // Crossings
  logic mesh_alive_sync;
  logic pin_held_sync;
  logic all_in_reset_sync;
  logic all_running_sync;
  logic reopening_sync;
  logic cmd_valid;
  logic cmd_ready;
  logic [ROOT_CMD_KIND_W-1:0] cmd_kind;
  logic [STEP_W-1:0] cmd_value;
  logic status_valid;
  status_t status_in;
  status_t status_snapshot;
  logic error_valid;
  logic [COUNT_W-1:0] error_total;

  chw_sync2 #(
      .WIDTH(5)
  ) u_sync (
      .clk(clk_host),
      .rst_n(rst_host_n),
      .in_async({
        mesh_alive_q,
        !mesh_reset_pin_n,
        array_host_all_in_reset,
        array_host_all_running,
        mesh_host_reopening
      }),
      .out_sync({
        mesh_alive_sync, pin_held_sync, all_in_reset_sync, all_running_sync, reopening_sync
      })
  );

  chw_hs_cross #(
      .WIDTH(CMD_W)
  ) u_command (
      .src_clk  (clk_host),
      .src_rst_n(rst_host_n),
      .src_valid(cmd_valid),
      .src_ready(cmd_ready),
      .src_data ({cmd_kind, cmd_value}),
      .dst_clk  (clk_mesh),
      .dst_rst_n(rst_mesh_n),
      .dst_valid(host_root_cmd_valid),
      .dst_ready(root_host_cmd_ready),
      .dst_data ({host_root_cmd_kind, host_root_cmd_value})
  );

  assign status_in = '{
          running: root_host_status_running,
          timeout: timeout_q,
          step: root_host_status_step,
          steps_left: root_host_status_steps_left,
          runs: root_host_status_runs,
          timeouts: root_host_status_timeouts,
          answer: root_host_status_answer,
          runs_at_reset: runs_at_reset_q,
          timeouts_at_reset: timeouts_at_reset_q
      };

  // The root's timeout flag rides in the record beside the running flag, a register behind it as
  // the record's own fields are, so REG_STATUS never shows one bit of a record with the other of
  // the next.
  // A host reset resets the source side too, so no record taken before the reset lands after it
  chw_hs_cross #(
      .WIDTH(STATUS_W)
  ) u_status (
      .src_clk  (clk_mesh),
      .src_rst_n(either_rst_n),
      .src_valid(root_host_status_valid),
      .src_ready(host_root_status_ready),
      .src_data (status_in),
      .dst_clk  (clk_host),
      .dst_rst_n(rst_host_n),
      .dst_valid(status_valid),
      .dst_ready(1'b1),
      .dst_data (status_snapshot)
  );

  chw_hs_cross #(
      .WIDTH(COUNT_W)
  ) u_errors (
      .src_clk  (clk_mesh),
      .src_rst_n(rst_mesh_n),
      .src_valid(error_offer_q),
      .src_ready(error_offer_ready),
      .src_data (error_offer_total_q),
      .dst_clk  (clk_host),
      .dst_rst_n(rst_host_n),
      .dst_valid(error_valid),
      .dst_ready(1'b1),
      .dst_data (error_total)
  );

  // Settling after the host reset
  // The synchronized mesh state is stale for the first cycles after the host reset, so tile
  // accesses and run commands wait this long rather than see a mesh reset that is not there.
  logic [HOST_HOLD_W-1:0] settle_q;
  logic settled;
  logic mesh_up;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign settled = (settle_q == HOST_HOLD_W'(HOST_HOLD_CYCLES));
  assign mesh_up = settled && mesh_alive_sync;
  assign regs_host_settled = settled;
  assign regs_host_mesh_up = mesh_up;

  // Register write decode
  logic write_take;
  logic [AXI_DATA_W-1:0] write_data;
  logic [AXI_STRB_W-1:0] write_strobe;
  logic write_run;
  logic write_stop;
  logic write_gating;
  logic write_watchdog;
  logic write_array_reset;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_defined;

  assign write_data   = axi_regs_write_data;
  assign write_strobe = axi_regs_write_strobe;

  always_comb begin
    write_run = 1'b0;
    write_stop = 1'b0;
    write_gating = 1'b0;
    write_watchdog = 1'b0;
    write_array_reset = 1'b0;
    write_irq_status = 1'b0;
    write_irq_enable = 1'b0;
    write_defined = 1'b1;
    case ({
      axi_regs_write_index, AXI_OFFSET_W'(0)
    })
      REG_ID, REG_STATUS, REG_STEP, REG_ERROR_COUNT, REG_STEPS_LEFT: write_defined = 1'b1;
      REG_RUN:                                                       write_run = 1'b1;
      REG_STOP:                                                      write_stop = 1'b1;
      REG_INPUT_GATING:                                              write_gating = 1'b1;
      REG_WATCHDOG:                                                  write_watchdog = 1'b1;
      REG_ARRAY_RESET:                                               write_array_reset = 1'b1;
      REG_IRQ_STATUS:                                                write_irq_status = 1'b1;
      REG_IRQ_ENABLE:                                                write_irq_enable = 1'b1;
      REG_LEARN_EPOCH, REG_LEARN_REWARD:                             write_defined = LEARNING;
      default:                                                       write_defined = 1'b0;
    endcase
  end

  // Run state
  logic status_running_q;
  logic status_timeout_q;
  logic [STEP_W-1:0] status_step_q;
  logic [STEP_W-1:0] status_steps_left_q;
  logic [ROOT_EVENT_COUNT_W-1:0] runs_seen_q;
  logic [ROOT_EVENT_COUNT_W-1:0] runs_at_start_q;
  logic [ROOT_EVENT_COUNT_W-1:0] timeouts_seen_q;
  logic run_pending_q;
  logic running;
  logic status_take;
  logic status_land;
  logic array_busy;
  logic run_refused;
  logic run_hold;
  logic [HOST_HOLD_W-1:0] run_wait_q;
  logic run_wait_done;
  logic [STEP_W-1:0] run_value;
  logic run_start;
  logic stop_request;

  assign status_take = status_valid && mesh_up;
  assign status_land = status_take && (status_snapshot.answer || !status_invalid_q);
  assign running = status_running_q || run_pending_q;

  assign run_value = merge_bytes('0, write_data, write_strobe) [STEP_W-1:0];
  // A REG_RUN write is held while the mesh restarts, as a tile access is, and refused only if
  // the mesh is still held in reset after the write has waited HOST_HOLD_CYCLES. The view of
  // the reset pin lags by that much, so a write just after the pin has risen is never refused.
  // A write that would start a run is also held while a participant's crossings reopen, because
  // its node would give it no release of the first step and count it done.

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      run_wait_q <= '0;
    end else if (!(axi_regs_write_valid && write_run) || write_take) begin
      run_wait_q <= '0;
    end else if (!run_wait_done) begin
      run_wait_q <= run_wait_q + 1'b1;
    end
  end

  assign run_wait_done = (run_wait_q == HOST_HOLD_W'(HOST_HOLD_CYCLES));
  assign run_refused = running || regs_host_mesh_held;
  assign run_hold = !settled || (regs_host_mesh_held ? !run_wait_done :
      (!mesh_up || status_invalid_q || (reopening_sync && !running)));
  assign run_start = write_take && write_run && !run_refused && (run_value != '0);
  assign stop_request = write_take && write_stop && write_strobe[0] && write_data[0] && running;

  assign regs_axi_write_ready = !(write_run && run_hold);
  assign write_take = axi_regs_write_valid && regs_axi_write_ready;

  always_comb begin
    if (!write_defined) begin
      regs_axi_write_resp = AXI_RESP_DECERR;
    end else if (write_run && run_refused) begin
      regs_axi_write_resp = AXI_RESP_SLVERR;
    end else begin
      regs_axi_write_resp = AXI_RESP_OKAY;
    end
  end

  // Status mirror
  // While the mesh is down the root is in reset, so its state is known to be zero. After a host
  // reset the mirror waits for an answer, which it compares with the counts held at the reset.
  logic [ROOT_EVENT_COUNT_W-1:0] runs_before;
  logic [ROOT_EVENT_COUNT_W-1:0] timeouts_before;
  logic run_done_event;
  logic timeout_event;

  assign runs_before = status_invalid_q ? status_snapshot.runs_at_reset : runs_seen_q;
  assign timeouts_before = status_invalid_q ? status_snapshot.timeouts_at_reset : timeouts_seen_q;
  assign run_done_event = status_land && (status_snapshot.runs != runs_before);
  assign timeout_event = status_land && (status_snapshot.timeouts != timeouts_before);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      status_invalid_q    <= 1'b1;
      status_running_q    <= 1'b0;
      status_timeout_q    <= 1'b0;
      status_step_q       <= '0;
      status_steps_left_q <= '0;
      runs_seen_q         <= '0;
      timeouts_seen_q     <= '0;
    end else if (settled && !mesh_up) begin
      status_running_q    <= 1'b0;
      status_timeout_q    <= 1'b0;
      status_step_q       <= '0;
      status_steps_left_q <= '0;
      runs_seen_q         <= '0;
      timeouts_seen_q     <= '0;
    end else if (status_land) begin
      status_invalid_q    <= 1'b0;
      status_running_q    <= status_snapshot.running;
      status_timeout_q    <= status_snapshot.timeout;
      status_step_q       <= status_snapshot.step;
      status_steps_left_q <= status_snapshot.steps_left;
      runs_seen_q         <= status_snapshot.runs;
      timeouts_seen_q     <= status_snapshot.timeouts;
    end
  end

  // A run counts as active from the write that starts it until a snapshot shows the root
  // running it or done with it, so a second write in that window is refused too.
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      run_pending_q <= 1'b0;
    end else if (!mesh_up) begin
      run_pending_q <= 1'b0;
    end else if (run_start) begin
      run_pending_q <= 1'b1;
    end else if (status_take &&
                 (status_snapshot.running || (status_snapshot.runs != runs_at_start_q))) begin
      run_pending_q <= 1'b0;
    end
  end

  // Registers
  logic [STEP_W-1:0] run_value_q;
  logic gating_q;
  logic gating_run_q;
  logic [STEP_W-1:0] watchdog_q;
  logic stop_pending_q;
  logic aborted_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [EPOCH_W-1:0] learn_epoch_q;
  logic [REWARD_W-1:0] learn_reward_q;
  logic learn_cmd_q;
  logic cmd_take;
  logic running_seen_q;
  logic abort_event;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      run_value_q     <= '0;
      runs_at_start_q <= '0;
      gating_q        <= 1'b0;
      gating_run_q    <= 1'b0;
      watchdog_q      <= '0;
      irq_enable_q    <= '0;
    end else begin
      if (run_start) begin
        run_value_q     <= run_value;
        runs_at_start_q <= runs_seen_q;
        gating_run_q    <= gating_q;
      end
      if (write_take && write_gating && write_strobe[0]) begin
        gating_q <= write_data[0];
      end
      if (write_take && write_watchdog) begin
        watchdog_q <= merge_bytes(AXI_DATA_W'(watchdog_q), write_data, write_strobe) [STEP_W-1:0];
      end
      if (write_take && write_irq_enable && write_strobe[0]) begin
        irq_enable_q <= write_data[IRQ_W-1:0];
      end
    end
  end

  if (LEARNING) begin : g_learning
    logic [EPOCH_W-1:0] epoch_written;
    logic write_learn_epoch;
    logic write_learn_reward;

    assign epoch_written = write_data[EPOCH_W-1:0];
    assign write_learn_epoch = ({axi_regs_write_index, AXI_OFFSET_W'(0)} == REG_LEARN_EPOCH);
    assign write_learn_reward = ({axi_regs_write_index, AXI_OFFSET_W'(0)} == REG_LEARN_REWARD);

    always_ff @(posedge clk_host or negedge rst_host_n) begin
      if (!rst_host_n) begin
        learn_epoch_q  <= '0;
        learn_reward_q <= '0;
      end else begin
        if (write_take && write_learn_epoch && write_strobe[0]) begin
          learn_epoch_q <= (epoch_written > EPOCH_W'(EPOCH_MAX)) ? EPOCH_W'(EPOCH_MAX) :
              epoch_written;
        end
        if (write_take && write_learn_reward && write_strobe[0]) begin
          learn_reward_q <= write_data[REWARD_W-1:0];
        end
      end
    end

    // A write in the cycle the previous value is taken sends the new value as well
    always_ff @(posedge clk_host or negedge rst_host_n) begin
      if (!rst_host_n) begin
        learn_cmd_q <= 1'b1;
      end else if (settled && !mesh_up) begin
        learn_cmd_q <= 1'b1;
      end else if (write_take && (write_learn_epoch || write_learn_reward) && write_strobe[0]) begin
        learn_cmd_q <= 1'b1;
      end else if (cmd_take) begin
        learn_cmd_q <= 1'b0;
      end
    end
  end else begin : g_inference
    assign learn_epoch_q  = '0;
    assign learn_reward_q = '0;
    assign learn_cmd_q    = 1'b0;
  end

  // Stop, abort
  // A run that was active when the mesh went down is aborted. Running is sampled a cycle late
  // because the mirror clears itself on the same edge that sees the mesh go down.
  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      running_seen_q <= 1'b0;
    end else begin
      running_seen_q <= running && mesh_up;
    end
  end

  assign abort_event = running_seen_q && settled && !mesh_up;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      stop_pending_q <= 1'b0;
      aborted_q      <= 1'b0;
    end else begin
      if (stop_request) begin
        stop_pending_q <= 1'b1;
      end else if (!running) begin
        stop_pending_q <= 1'b0;
      end
      if (abort_event) begin
        aborted_q <= 1'b1;
      end else if (run_start) begin
        aborted_q <= 1'b0;
      end
    end
  end

  // Commands to the root
  // A run goes before a stop written after it. The watchdog limit, the epoch length and the
  // reward are sent again after every reset of either side, so the root always holds the values
  // the registers show. The learning values go first, so a run written after them uses them
  // from its first release.
  logic run_cmd_q;
  logic stop_cmd_q;
  logic watchdog_cmd_q;

  assign cmd_valid = mesh_up && (learn_cmd_q || run_cmd_q || stop_cmd_q || watchdog_cmd_q);
  assign cmd_take  = cmd_valid && cmd_ready;

  always_comb begin
    if (learn_cmd_q) begin
      cmd_kind  = ROOT_CMD_LEARN;
      cmd_value = STEP_W'({learn_reward_q, learn_epoch_q});
    end else if (run_cmd_q) begin
      cmd_kind  = ROOT_CMD_RUN;
      cmd_value = run_value_q;
    end else if (stop_cmd_q) begin
      cmd_kind  = ROOT_CMD_STOP;
      cmd_value = '0;
    end else begin
      cmd_kind  = ROOT_CMD_WATCHDOG;
      cmd_value = watchdog_q;
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      run_cmd_q      <= 1'b0;
      stop_cmd_q     <= 1'b0;
      watchdog_cmd_q <= 1'b1;
    end else if (settled && !mesh_up) begin
      run_cmd_q      <= 1'b0;
      stop_cmd_q     <= 1'b0;
      watchdog_cmd_q <= 1'b1;
    end else begin
      if (run_start) begin
        run_cmd_q <= 1'b1;
      end else if (cmd_take && !learn_cmd_q && run_cmd_q) begin
        run_cmd_q <= 1'b0;
      end
      if (stop_request) begin
        stop_cmd_q <= 1'b1;
      end else if (cmd_take && !learn_cmd_q && !run_cmd_q && stop_cmd_q) begin
        stop_cmd_q <= 1'b0;
      end
      if (write_take && write_watchdog) begin
        watchdog_cmd_q <= 1'b1;
      end else if (cmd_take && !learn_cmd_q && !run_cmd_q && !stop_cmd_q) begin
        watchdog_cmd_q <= 1'b0;
      end
    end
  end

  // Array reset
  array_state_e array_state_q;

  assign array_busy = (array_state_q != ARRAY_IDLE);

  // Mesh held in reset, by its pin or by an array reset not yet seen in every domain. Once both
  // have let go, the mesh is only restarting and tile accesses wait for it.
  assign regs_host_mesh_held = settled && (pin_held_sync || (array_state_q == ARRAY_ASSERT));

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      array_state_q <= ARRAY_IDLE;
    end else begin
      case (array_state_q)
        ARRAY_IDLE: begin
          if (write_take && write_array_reset && write_strobe[0] && write_data[0]) begin
            array_state_q <= ARRAY_ASSERT;
          end
        end
        ARRAY_ASSERT: begin
          if (all_in_reset_sync) begin
            array_state_q <= ARRAY_RELEASE;
          end
        end
        default: begin
          if (all_running_sync && mesh_up) begin
            array_state_q <= ARRAY_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      host_array_reset <= 1'b0;
    end else begin
      host_array_reset <= (array_state_q == ARRAY_IDLE) ?
          (write_take && write_array_reset && write_strobe[0] && write_data[0]) :
          ((array_state_q == ARRAY_ASSERT) && !all_in_reset_sync);
    end
  end

  // Error count
  // The mesh keeps a wrapping total. We take the change of each report in one cycle and add it
  // to a saturating count in the next, which no read can tell apart from the report's own
  // timing. The total restarts from zero with every reset of either side, and the base with it.
  // A report taken while an array reset is asserted is dropped, as the count is cleared then.
  logic [COUNT_W-1:0] error_count_q;
  logic [COUNT_W-1:0] error_base_q;
  logic [COUNT_W-1:0] error_change_q;
  logic error_change_valid_q;
  logic error_take;
  logic [COUNT_W:0] error_sum;
  logic [COUNT_W-1:0] error_next;
  logic error_event;

  assign error_take = error_valid && mesh_up;

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      error_base_q         <= '0;
      error_change_valid_q <= 1'b0;
    end else begin
      if (settled && !mesh_up) begin
        error_base_q <= '0;
      end else if (error_take) begin
        error_base_q <= error_total;
      end
      error_change_valid_q <= error_take && (array_state_q != ARRAY_ASSERT);
    end
  end

  always_ff @(posedge clk_host) begin
    if (error_take) begin
      error_change_q <= error_total - error_base_q;
    end
  end

  assign error_sum   = {1'b0, error_count_q} + {1'b0, error_change_q};
  assign error_next  = error_sum[COUNT_W] ? '1 : error_sum[COUNT_W-1:0];
  assign error_event = error_change_valid_q && (error_change_q != '0) && (error_count_q != '1);

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      error_count_q <= '0;
    end else if (array_state_q == ARRAY_ASSERT) begin
      error_count_q <= '0;
    end else if (error_event) begin
      error_count_q <= error_next;
    end
  end

  // Interrupt
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_RUN_DONE] = run_done_event;
    irq_set[IRQ_ERROR] = error_event;
    irq_set[IRQ_TIMEOUT] = timeout_event;
    irq_set[IRQ_ABORT] = abort_event;
    irq_clear = (write_take && write_irq_status && write_strobe[0]) ? write_data[IRQ_W-1:0] : '0;
  end

  always_ff @(posedge clk_host or negedge rst_host_n) begin
    if (!rst_host_n) begin
      irq_status_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq          <= |(irq_status_q & irq_enable_q);
    end
  end

  // Register read
  logic [AXI_DATA_W-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[0] = running;
    status_word[1] = stop_pending_q;
    status_word[2] = aborted_q;
    status_word[3] = status_timeout_q && mesh_up && !status_invalid_q;
    status_word[4] = !mesh_up;
    status_word[5] = array_busy;
    status_word[6] = ni_host_draining;
    status_word[7] = gating_run_q && running;
    status_word[REG_STATUS_INVALID] = status_invalid_q;
  end

  always_comb begin
    regs_axi_read_data = '0;
    regs_axi_read_resp = AXI_RESP_OKAY;
    case ({
      axi_regs_read_index, AXI_OFFSET_W'(0)
    })
      REG_ID: begin
        regs_axi_read_data[0+:REG_ID_DIM_W]            = REG_ID_DIM_W'(MESH_X);
        regs_axi_read_data[REG_ID_DIM_W+:REG_ID_DIM_W] = REG_ID_DIM_W'(MESH_Y);
        regs_axi_read_data[REG_ID_LEARNING]            = LEARNING;
      end
      REG_RUN:          regs_axi_read_data[STEP_W-1:0] = run_value_q;
      REG_STOP:         regs_axi_read_data = '0;
      REG_STATUS:       regs_axi_read_data = status_word;
      REG_STEP:         regs_axi_read_data[STEP_W-1:0] = status_step_q;
      REG_INPUT_GATING: regs_axi_read_data[0] = gating_q;
      REG_WATCHDOG:     regs_axi_read_data[STEP_W-1:0] = watchdog_q;
      REG_ARRAY_RESET:  regs_axi_read_data[0] = array_busy;
      REG_IRQ_STATUS:   regs_axi_read_data[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE:   regs_axi_read_data[IRQ_W-1:0] = irq_enable_q;
      REG_ERROR_COUNT:  regs_axi_read_data[COUNT_W-1:0] = error_count_q;
      REG_LEARN_EPOCH: begin
        regs_axi_read_data[EPOCH_W-1:0] = learn_epoch_q;
        regs_axi_read_resp = LEARNING ? AXI_RESP_OKAY : AXI_RESP_DECERR;
      end
      REG_LEARN_REWARD: begin
        regs_axi_read_data[REWARD_W-1:0] = learn_reward_q;
        regs_axi_read_resp = LEARNING ? AXI_RESP_OKAY : AXI_RESP_DECERR;
      end
      REG_STEPS_LEFT:   regs_axi_read_data[STEP_W-1:0] = status_steps_left_q;
      default:          regs_axi_read_resp = AXI_RESP_DECERR;
    endcase
  end

  assign regs_host_gating = gating_run_q;

endmodule
