// Management engine, core side: serves the tile's management requests for the core's memories and
// registers, one at a time and in arrival order, with exactly one response each. A request is
// decoded into a unit mini-port and a word offset, a partial strobe becomes a read-modify-write of
// the word, and memories that a phase writes back are reached only after the sequencer has been
// held off and its phase is over. The init command clears the accumulators, the inbox buffers and
// the fired state through the units' own clear sweeps, and in the learning build the traces and
// the epoch position as well.

module chw_mgmt_engine
  import chw_pkg::*;
#(
    parameter bit LEARNING = 1'b0,
    localparam int unsigned UNITS = CORE_MGMT_UNITS,
    localparam int unsigned OFFSET_W = SYN_WORD_ADDR_W
) (
    input logic clk,
    input logic rst_n,

    // Network interface
    input  logic          ni_core_req_valid,
    input  chw_mgmt_req_t ni_core_req,
    output logic          core_ni_req_ready,
    output logic          core_ni_rsp_valid,
    output chw_mgmt_rsp_t core_ni_rsp,
    input  logic          ni_core_rsp_ready,
    input  logic          ni_core_mesh_in_reset,

    // Unit mini-ports, indexed by chw_mgmt_unit_e
    output logic [      UNITS-1:0]                  mgmt_unit_valid,
    output logic                                    mgmt_unit_write,
    output logic [   OFFSET_W-1:0]                  mgmt_unit_addr,
    output logic [MGMT_DATA_W-1:0]                  mgmt_unit_wdata,
    input  logic [      UNITS-1:0]                  unit_mgmt_ready,
    input  logic [      UNITS-1:0]                  unit_mgmt_rvalid,
    input  logic [      UNITS-1:0][MGMT_DATA_W-1:0] unit_mgmt_rdata,

    // Init command
    output logic mgmt_acc_init,
    output logic mgmt_lanes_init,
    output logic mgmt_inbox_clear,
    output logic mgmt_seq_init,
    input  logic acc_mgmt_init_busy,
    input  logic lanes_mgmt_init_busy,

    // Sequencer
    output logic                                  mgmt_seq_hold,
    input  logic                                  seq_mgmt_active,
    input  logic [       STEP_W-1:0]              seq_mgmt_step,
    input  logic                                  seq_mgmt_enabled,
    input  logic [ CORE_PHASE_W-1:0]              seq_mgmt_phase,
    input  logic                                  seq_mgmt_done,
    input  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_step_count,
    input  logic [CORE_COUNTERS-1:0][COUNT_W-1:0] seq_mgmt_total_count,
    input  logic [      COUNT_W-1:0]              seq_mgmt_step_comp_errors,
    input  logic [      COUNT_W-1:0]              seq_mgmt_total_comp_errors,

    // Learning configuration, 0 in the inference build
    output chw_learn_config_t mgmt_learn_config
);

  typedef enum logic [2:0] {
    MGMT_IDLE      = 3'd0,
    MGMT_DECIDE    = 3'd1,
    MGMT_HOLD      = 3'd2,
    MGMT_ISSUE     = 3'd3,
    MGMT_WAIT      = 3'd4,
    MGMT_CREG_HOLD = 3'd5,
    MGMT_INIT_GO   = 3'd6,
    MGMT_INIT_WAIT = 3'd7
  } mgmt_state_e;

  localparam int unsigned CREG_W = $clog2(WIN_CORE_REG_WORDS);
  localparam logic [MGMT_STRB_W-1:0] STROBE_ALL = '1;
  localparam int unsigned WINDOW_W = MGMT_ADDR_W + 1;
  localparam int unsigned CONFIG_W = $bits(chw_learn_config_t);
  localparam int unsigned CONFIG_STRB_W = (CONFIG_W + 7) / 8;

  // Address decode
  function automatic logic in_window(input logic [MGMT_ADDR_W-1:0] addr,
                                     input logic [MGMT_ADDR_W-1:0] base,
                                     input logic [MGMT_ADDR_W:0] words);
    return (addr >= base) && ({1'b0, addr} < ({1'b0, base} + words));
  endfunction

  function automatic chw_mgmt_unit_e decode_unit(input logic [MGMT_ADDR_W-1:0] addr);
    if (in_window(addr, WIN_SYNAPSE, WINDOW_W'(WIN_SYNAPSE_WORDS))) return UNIT_SYNAPSE;
    if (in_window(addr, WIN_AXON_IN, WINDOW_W'(WIN_AXON_IN_WORDS))) return UNIT_AXON_IN;
    if (in_window(addr, WIN_AXON_OUT, WINDOW_W'(WIN_AXON_OUT_WORDS))) return UNIT_AXON_OUT;
    if (in_window(addr, WIN_STATE, WINDOW_W'(WIN_STATE_WORDS))) return UNIT_STATE;
    if (in_window(addr, WIN_PROFILE, WINDOW_W'(WIN_PROFILE_WORDS))) return UNIT_PROFILE;
    if (in_window(addr, WIN_CORE_REG, WINDOW_W'(WIN_CORE_REG_WORDS))) return UNIT_CREG;
    if (in_window(addr, WIN_FIRED, WINDOW_W'(WIN_FIRED_WORDS))) return UNIT_FIRED;
    if (in_window(addr, WIN_FIRED_PAYLOAD, WINDOW_W'(WIN_FIRED_PAYLOAD_WORDS))) return UNIT_PAYLOAD;
    if (in_window(addr, WIN_ACC, WINDOW_W'(WIN_ACC_WORDS))) return UNIT_ACC;
    if (in_window(addr, WIN_INBOX, WINDOW_W'(WIN_INBOX_WORDS))) return UNIT_INBOX;
    if (LEARNING && in_window(addr, WIN_PRE_TRACE, WINDOW_W'(WIN_PRE_TRACE_WORDS))) return UNIT_PRE;
    if (LEARNING && in_window(addr, WIN_POST_TRACE, WINDOW_W'(WIN_POST_TRACE_WORDS)))
      return UNIT_POST;
    return UNIT_NONE;
  endfunction

  // Offsets are taken from the low address bits, so only the low bits of each base matter
  function automatic logic [OFFSET_W-1:0] unit_base(input chw_mgmt_unit_e unit);
    case (unit)
      UNIT_SYNAPSE: return OFFSET_W'(WIN_SYNAPSE);
      UNIT_AXON_IN: return OFFSET_W'(WIN_AXON_IN);
      UNIT_AXON_OUT: return OFFSET_W'(WIN_AXON_OUT);
      UNIT_STATE: return OFFSET_W'(WIN_STATE);
      UNIT_PROFILE: return OFFSET_W'(WIN_PROFILE);
      UNIT_CREG: return OFFSET_W'(WIN_CORE_REG);
      UNIT_FIRED: return OFFSET_W'(WIN_FIRED);
      UNIT_PAYLOAD: return OFFSET_W'(WIN_FIRED_PAYLOAD);
      UNIT_ACC: return OFFSET_W'(WIN_ACC);
      UNIT_INBOX: return OFFSET_W'(WIN_INBOX);
      UNIT_PRE: return OFFSET_W'(WIN_PRE_TRACE);
      UNIT_POST: return OFFSET_W'(WIN_POST_TRACE);
      default: return '0;
    endcase
  endfunction

  function automatic logic creg_defined(input logic [CREG_W-1:0] word);
    return (word == CREG_W'(CREG_COMMAND)) || (word == CREG_W'(CREG_STATUS)) ||
        (LEARNING && (word == CREG_W'(CREG_LEARN_CONFIG))) ||
        ((word >= CREG_W'(CREG_STEP_COUNT)) &&
         (word < CREG_W'(CREG_STEP_COUNT + CORE_COUNTERS))) ||
        ((word >= CREG_W'(CREG_TOTAL_COUNT)) &&
         (word < CREG_W'(CREG_TOTAL_COUNT + CORE_COUNTERS))) ||
        (word == CREG_W'(CREG_STEP_COMP_ERRORS)) || (word == CREG_W'(CREG_TOTAL_COMP_ERRORS));
  endfunction

  // Request register, the address kept as unit and offset
  typedef struct packed {
    logic                   generation;
    logic [TAG_W-1:0]       tag;
    chw_mgmt_op_e           op;
    logic [MGMT_STRB_W-1:0] strobe;
    logic [MGMT_DATA_W-1:0] data;
  } held_req_t;

  mgmt_state_e state_q;
  held_req_t req_q;
  chw_mgmt_unit_e unit_q;
  logic [OFFSET_W-1:0] offset_q;
  logic error_q;
  logic rmw_q;
  logic merge_q;
  logic [MGMT_DATA_W-1:0] merged_q;
  logic hold_q;
  logic drop_q;

  logic req_take;
  chw_mgmt_unit_e req_unit;
  logic [OFFSET_W-1:0] req_offset;
  logic req_error;
  logic req_creg_defined;

  // Response register
  logic rsp_valid_q;
  chw_mgmt_rsp_t rsp_q;
  logic respond;
  chw_mgmt_status_e respond_status;
  logic [MGMT_DATA_W-1:0] respond_data;

  assign core_ni_req_ready = (state_q == MGMT_IDLE) && !rsp_valid_q && !ni_core_mesh_in_reset;
  assign req_take = ni_core_req_valid && core_ni_req_ready;

  assign req_unit = decode_unit(ni_core_req.addr);
  assign req_creg_defined = creg_defined(req_offset[CREG_W-1:0]);
  assign req_offset = ni_core_req.addr[OFFSET_W-1:0] - unit_base(req_unit);
  assign req_error = (req_unit == UNIT_NONE) ||
      ((ni_core_req.op != MGMT_READ) && (ni_core_req.op != MGMT_WRITE)) ||
      ((req_unit == UNIT_CREG) && !req_creg_defined);

  // Request decisions
  logic is_write;
  logic is_protected;
  logic init_requested;
  logic config_requested;

  // A sweep rewrites the synapse memory, so during a sweep it waits like the traces do
  assign is_write = req_q.op == MGMT_WRITE;
  assign is_protected = (unit_q == UNIT_STATE) || (unit_q == UNIT_PROFILE) ||
      (unit_q == UNIT_FIRED) || (unit_q == UNIT_PAYLOAD) || (unit_q == UNIT_ACC) ||
      (unit_q == UNIT_INBOX) || (unit_q == UNIT_PRE) || (unit_q == UNIT_POST) ||
      (LEARNING && (unit_q == UNIT_SYNAPSE) && (seq_mgmt_phase == CORE_PHASE_SWEEP));
  assign init_requested = (offset_q[CREG_W-1:0] == CREG_W'(CREG_COMMAND)) && req_q.strobe[0] &&
      req_q.data[0];
  assign config_requested = LEARNING && is_write &&
      (offset_q[CREG_W-1:0] == CREG_W'(CREG_LEARN_CONFIG)) &&
      (req_q.strobe[CONFIG_STRB_W-1:0] != '0);

  // Core registers
  logic [MGMT_DATA_W-1:0] creg_data;
  logic [CREG_W-1:0] creg_word;

  assign creg_word = offset_q[CREG_W-1:0];

  always_comb begin
    creg_data = '0;
    if (creg_word == CREG_W'(CREG_STATUS)) begin
      creg_data = MGMT_DATA_W'({seq_mgmt_done, seq_mgmt_phase, seq_mgmt_enabled, seq_mgmt_step});
    end
    if (creg_word == CREG_W'(CREG_LEARN_CONFIG)) begin
      creg_data = MGMT_DATA_W'(mgmt_learn_config);
    end
    if (creg_word == CREG_W'(CREG_STEP_COMP_ERRORS)) begin
      creg_data = MGMT_DATA_W'(seq_mgmt_step_comp_errors);
    end
    if (creg_word == CREG_W'(CREG_TOTAL_COMP_ERRORS)) begin
      creg_data = MGMT_DATA_W'(seq_mgmt_total_comp_errors);
    end
    for (int k = 0; k < CORE_COUNTERS; k++) begin
      if (creg_word == CREG_W'(CREG_STEP_COUNT + k)) begin
        creg_data = MGMT_DATA_W'(seq_mgmt_step_count[k]);
      end
      if (creg_word == CREG_W'(CREG_TOTAL_COUNT + k)) begin
        creg_data = MGMT_DATA_W'(seq_mgmt_total_count[k]);
      end
    end
  end

  // Byte merge of a partial write
  logic [MGMT_DATA_W-1:0] unit_rdata;
  logic unit_ready;
  logic unit_rvalid;

  always_comb begin
    unit_rdata  = '0;
    unit_ready  = 1'b0;
    unit_rvalid = 1'b0;
    for (int u = 0; u < UNITS; u++) begin
      if (unit_q == chw_mgmt_unit_e'(u)) begin
        unit_rdata  = unit_mgmt_rdata[u];
        unit_ready  = unit_mgmt_ready[u];
        unit_rvalid = unit_mgmt_rvalid[u];
      end
    end
  end

  // State machine
  always_comb begin
    respond = 1'b0;
    respond_status = MGMT_OK;
    respond_data = '0;
    case (state_q)
      MGMT_DECIDE: begin
        if (error_q) begin
          respond = 1'b1;
          respond_status = MGMT_ERR_ADDR;
        end else if (unit_q == UNIT_CREG) begin
          respond = !(is_write && init_requested) && !config_requested;
          respond_data = is_write ? '0 : creg_data;
        end else if (is_write && (req_q.strobe == '0)) begin
          respond = 1'b1;
        end
      end
      MGMT_WAIT: begin
        if (unit_rvalid && !(rmw_q && !merge_q)) begin
          respond = 1'b1;
          respond_data = is_write ? '0 : unit_rdata;
        end
      end
      MGMT_CREG_HOLD: begin
        respond = config_requested && !seq_mgmt_active;
      end
      MGMT_INIT_WAIT: begin
        respond = !acc_mgmt_init_busy && !lanes_mgmt_init_busy;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= MGMT_IDLE;
      hold_q  <= 1'b0;
      merge_q <= 1'b0;
    end else begin
      case (state_q)
        MGMT_IDLE: begin
          if (req_take) begin
            state_q <= MGMT_DECIDE;
          end
        end
        MGMT_DECIDE: begin
          merge_q <= 1'b0;
          if (respond) begin
            state_q <= MGMT_IDLE;
          end else if (unit_q == UNIT_CREG) begin
            state_q <= MGMT_CREG_HOLD;
            hold_q  <= 1'b1;
          end else if (is_protected) begin
            state_q <= MGMT_HOLD;
            hold_q  <= 1'b1;
          end else begin
            // A sweep closes the synapse port until it ends, so a synapse access under way keeps
            // the next sweep from starting.
            state_q <= MGMT_ISSUE;
            hold_q  <= LEARNING && (unit_q == UNIT_SYNAPSE);
          end
        end
        MGMT_HOLD: begin
          if (!seq_mgmt_active) begin
            state_q <= MGMT_ISSUE;
          end
        end
        MGMT_ISSUE: begin
          if (unit_ready) begin
            state_q <= MGMT_WAIT;
          end
        end
        MGMT_WAIT: begin
          if (unit_rvalid) begin
            if (rmw_q && !merge_q) begin
              merge_q <= 1'b1;
              state_q <= MGMT_ISSUE;
            end else begin
              state_q <= MGMT_IDLE;
              hold_q  <= 1'b0;
            end
          end
        end
        MGMT_CREG_HOLD: begin
          if (respond) begin
            state_q <= MGMT_IDLE;
            hold_q  <= 1'b0;
          end else if (!seq_mgmt_active) begin
            state_q <= MGMT_INIT_GO;
          end
        end
        MGMT_INIT_GO: begin
          state_q <= MGMT_INIT_WAIT;
        end
        MGMT_INIT_WAIT: begin
          if (respond) begin
            state_q <= MGMT_IDLE;
            hold_q  <= 1'b0;
          end
        end
        default: state_q <= MGMT_IDLE;
      endcase
    end
  end

  // Request fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
      unit_q <= UNIT_NONE;
      offset_q <= '0;
      error_q <= 1'b0;
      rmw_q <= 1'b0;
    end else if (req_take) begin
      req_q <= '{
          generation: ni_core_req.generation,
          tag: ni_core_req.tag,
          op: ni_core_req.op,
          strobe: ni_core_req.strobe,
          data: ni_core_req.data
      };
      unit_q <= req_unit;
      offset_q <= req_offset;
      error_q <= req_error;
      rmw_q <= (ni_core_req.op == MGMT_WRITE) && (ni_core_req.strobe != STROBE_ALL);
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == MGMT_WAIT) && unit_rvalid && rmw_q && !merge_q) begin
      merged_q <= merge_bytes(unit_rdata, req_q.data, req_q.strobe);
    end
  end

  // A mesh reset drops the request in service: the unit access runs to its end, unanswered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= 1'b0;
    end else if (state_q == MGMT_IDLE) begin
      drop_q <= 1'b0;
    end else if (ni_core_mesh_in_reset) begin
      drop_q <= 1'b1;
    end
  end

  // Response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else if (ni_core_mesh_in_reset) begin
      rsp_valid_q <= 1'b0;
    end else if (respond && !drop_q) begin
      rsp_valid_q <= 1'b1;
    end else if (ni_core_rsp_ready) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (respond) begin
      rsp_q <= '{
          generation: req_q.generation,
          tag: req_q.tag,
          status: respond_status,
          src_y: '0,
          src_x: '0,
          data: respond_data
      };
    end
  end

  assign core_ni_rsp_valid = rsp_valid_q;
  assign core_ni_rsp = rsp_q;

  // Unit access
  logic issue;

  assign issue = state_q == MGMT_ISSUE;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      mgmt_unit_valid[u] = issue && (unit_q == chw_mgmt_unit_e'(u));
    end
  end

  assign mgmt_unit_write = is_write && (!rmw_q || merge_q);
  assign mgmt_unit_addr = offset_q;
  assign mgmt_unit_wdata = merge_q ? merged_q : req_q.data;

  // Init sweep and the sequencer hold
  assign mgmt_acc_init = state_q == MGMT_INIT_GO;
  assign mgmt_lanes_init = state_q == MGMT_INIT_GO;
  assign mgmt_inbox_clear = state_q == MGMT_INIT_GO;
  assign mgmt_seq_init = state_q == MGMT_INIT_GO;
  assign mgmt_seq_hold = hold_q;

  // Learning configuration, written between phases like the traces
  if (LEARNING) begin : g_learning
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mgmt_learn_config <= '0;
      end else if ((state_q == MGMT_CREG_HOLD) && respond) begin
        mgmt_learn_config <=
            merge_bytes(MGMT_DATA_W'(mgmt_learn_config), req_q.data, req_q.strobe) [CONFIG_W-1:0];
      end
    end
  end else begin : g_inference
    assign mgmt_learn_config = '0;
  end

endmodule
