// Shared widths, formats and address map of the Cahow-SNN array.

package chw_pkg;

  // Mesh geometry
  localparam int unsigned COORD_W = 4;
  localparam int unsigned MESH_MAX = 16;
  localparam int unsigned TILE_INDEX_W = 2 * COORD_W;

  // Core dimensions
  localparam int unsigned NEURONS = 1024;
  localparam int unsigned NEURON_W = 10;
  localparam int unsigned AXONS = 4096;
  localparam int unsigned AXON_W = 12;
  localparam int unsigned AXON_WORD_BITS = 64;
  localparam int unsigned AXON_WORD_INDEX_W = AXON_W - $clog2(AXON_WORD_BITS);
  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = 3;
  localparam int unsigned LANE_NEURONS = NEURONS / LANES;
  localparam int unsigned LANE_NEURON_W = NEURON_W - LANE_W;
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned TARGETS = 4;
  localparam int unsigned PROFILES = 16;
  localparam int unsigned PROFILE_W = 4;

  // Spike payload: 0 to 255 graded, 256 binary
  localparam int unsigned PAYLOAD_W = 9;
  localparam logic [PAYLOAD_W-1:0] PAYLOAD_BINARY = 9'd256;
  localparam logic [PAYLOAD_W-1:0] PAYLOAD_GRADED_MAX = 9'd255;

  // Destination count, zero meaning no target
  localparam int unsigned DCOUNT_W = 9;

  // Barrier counts and step numbers
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned STEP_W = 32;

  // Barrier sums: one partial sum per byte of a count, wide enough for the largest mesh
  localparam int unsigned BARRIER_SUM_PARTS = 4;
  localparam int unsigned BARRIER_SUM_W =
      BARRIER_SUM_PARTS * (COUNT_W / BARRIER_SUM_PARTS + TILE_INDEX_W + 1);

  // Barrier root run commands and status counts
  localparam int unsigned ROOT_CMD_KIND_W = 2;
  localparam logic [ROOT_CMD_KIND_W-1:0] ROOT_CMD_RUN = 2'd0;
  localparam logic [ROOT_CMD_KIND_W-1:0] ROOT_CMD_STOP = 2'd1;
  localparam logic [ROOT_CMD_KIND_W-1:0] ROOT_CMD_WATCHDOG = 2'd2;
  localparam logic [ROOT_CMD_KIND_W-1:0] ROOT_CMD_LEARN = 2'd3;
  localparam int unsigned ROOT_EVENT_COUNT_W = 8;

  // Core phase, as the sequencer reports it
  localparam int unsigned CORE_PHASE_W = 2;
  localparam logic [CORE_PHASE_W-1:0] CORE_PHASE_WAIT = 2'd0;
  localparam logic [CORE_PHASE_W-1:0] CORE_PHASE_INTEGRATE = 2'd1;
  localparam logic [CORE_PHASE_W-1:0] CORE_PHASE_UPDATE = 2'd2;
  localparam logic [CORE_PHASE_W-1:0] CORE_PHASE_SWEEP = 2'd3;

  // Arithmetic widths
  localparam int unsigned STATE_W = 24;
  localparam int unsigned ACC_W = 16;
  localparam int unsigned DECAY_W = 12;
  localparam int unsigned REFRACT_W = 8;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned WEIGHT_MAX_W = 8;
  localparam int unsigned EXP_W = 3;
  localparam int unsigned DELAY_MAX_W = 4;

  // Synapse memory: 128 KiB, 64-bit words, 256-bit rows
  localparam int unsigned SYN_WORDS = 16384;
  localparam int unsigned SYN_WORD_W = 64;
  localparam int unsigned SYN_ROW_W = 256;
  localparam int unsigned SYN_ROWS = 4096;
  localparam int unsigned SYN_BIT_ADDR_W = 20;
  localparam int unsigned SYN_WORD_ADDR_W = 14;
  localparam int unsigned SYN_ROW_ADDR_W = 12;
  localparam int unsigned ROW_BIT_W = SYN_BIT_ADDR_W - SYN_ROW_ADDR_W;

  // Row buffer of the synapse engine, also the slot count of the sweep's row cache
  localparam int unsigned ROW_SLOTS = 4;
  localparam int unsigned ROW_SLOT_SEL_W = $clog2(ROW_SLOTS);
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_SLOTS + 1);
  localparam int unsigned LEAD_SLOTS = 2;
  localparam int unsigned LEAD_COUNT_W = $clog2(LEAD_SLOTS + 1);

  // Network ports, mask bit i is port i
  localparam int unsigned PORTS = 5;
  localparam int unsigned PORT_SEL_W = 3;
  typedef enum logic [PORT_SEL_W-1:0] {
    PORT_L = 3'd0,
    PORT_N = 3'd1,
    PORT_E = 3'd2,
    PORT_S = 3'd3,
    PORT_W = 3'd4
  } chw_port_e;
  typedef logic [PORTS-1:0] chw_port_mask_t;

  // Virtual channels, one per message class
  localparam int unsigned VCS = 3;
  localparam int unsigned VC_W = 2;
  typedef enum logic [VC_W-1:0] {
    VC_SPIKE = 2'd0,
    VC_REQ   = 2'd1,
    VC_RSP   = 2'd2
  } chw_vc_e;

  // Router buffering
  localparam int unsigned SPIKE_FIFO_DEPTH = 4;
  localparam int unsigned MGMT_FIFO_DEPTH = 2;

  // Network interface crossings
  localparam int unsigned NI_SPIKE_FIFO_DEPTH = 16;
  localparam int unsigned NI_MGMT_FIFO_DEPTH = 4;

  // Network interface input buffers, which the router's local credits count
  localparam int unsigned NI_INPUT_SPIKE_DEPTH = 4;
  localparam int unsigned NI_INPUT_MGMT_DEPTH = 2;

  // Router drops of one tile in one cycle, one at most per input
  localparam int unsigned TILE_ERROR_W = $clog2(PORTS + 1);

  // Router drops of a number of tiles in one cycle
  function automatic int unsigned array_error_w(input int unsigned tiles);
    return $clog2(tiles * PORTS + 1);
  endfunction

  // Multicast table: 1,024 groups in 128 rows of eight entries
  localparam int unsigned GROUP_W = 10;
  localparam int unsigned GROUPS = 1024;
  localparam int unsigned MCAST_ROWS = 128;
  localparam int unsigned MCAST_ROW_ADDR_W = 7;
  localparam int unsigned MCAST_ROW_ENTRIES = 8;
  localparam int unsigned MCAST_ENTRY_W = 3;

  typedef struct packed {
    logic           valid;
    chw_port_mask_t mask;
  } chw_mcast_entry_t;

  typedef chw_mcast_entry_t [MCAST_ROW_ENTRIES-1:0] chw_mcast_row_t;

  // Unicast destination, x grows east and y grows north
  typedef struct packed {
    logic               spare;
    logic               host;
    logic [COORD_W-1:0] y;
    logic [COORD_W-1:0] x;
  } chw_dest_t;

  // Route of every flit: a group, or a chw_dest_t when mcast is clear
  typedef struct packed {
    logic               mcast;
    logic [GROUP_W-1:0] id;
  } chw_route_t;

  // Spike class body
  typedef struct packed {
    logic                 parity;
    logic [AXON_W-1:0]    axon;
    logic [PAYLOAD_W-1:0] payload;
  } chw_spike_t;

  // Management
  localparam int unsigned TAG_W = 3;
  localparam int unsigned MGMT_TAGS = 8;
  localparam int unsigned MGMT_ADDR_W = 17;
  localparam int unsigned MGMT_DATA_W = 64;
  localparam int unsigned MGMT_STRB_W = MGMT_DATA_W / 8;

  typedef enum logic [1:0] {
    MGMT_READ  = 2'd0,
    MGMT_WRITE = 2'd1
  } chw_mgmt_op_e;

  // Code 3 is reserved by the response format and never sent
  typedef enum logic [1:0] {
    MGMT_OK        = 2'd0,
    MGMT_ERR_ADDR  = 2'd1,
    MGMT_ERR_CORE  = 2'd2,
    MGMT_ERR_ABORT = 2'd3
  } chw_mgmt_status_e;

  typedef struct packed {
    logic                   generation;
    logic [TAG_W-1:0]       tag;
    chw_mgmt_op_e           op;
    logic [MGMT_ADDR_W-1:0] addr;
    logic [MGMT_STRB_W-1:0] strobe;
    logic [MGMT_DATA_W-1:0] data;
  } chw_mgmt_req_t;

  typedef struct packed {
    logic                   generation;
    logic [TAG_W-1:0]       tag;
    chw_mgmt_status_e       status;
    logic [COORD_W-1:0]     src_y;
    logic [COORD_W-1:0]     src_x;
    logic [MGMT_DATA_W-1:0] data;
  } chw_mgmt_rsp_t;

  // Flit: route plus the widest class body, class given by its VC
  localparam int unsigned FLIT_BODY_W = $bits(chw_mgmt_req_t);
  localparam int unsigned FLIT_W = $bits(chw_route_t) + FLIT_BODY_W;

  typedef struct packed {
    chw_route_t             route;
    logic [FLIT_BODY_W-1:0] body;
  } chw_flit_t;

  // Outbound spike at a network interface: the count stays on the mesh side
  typedef struct packed {
    logic [DCOUNT_W-1:0] dcount;
    chw_route_t          route;
    chw_spike_t          spike;
  } chw_out_spike_t;

  // Barrier leaf record and release
  typedef struct packed {
    logic [STEP_W-1:0]  step;
    logic               done;
    logic [COUNT_W-1:0] sent;
  } chw_leaf_rec_t;

  typedef enum logic [1:0] {
    REL_RELEASE = 2'd0,
    REL_STOP    = 2'd1,
    REL_ABORT   = 2'd2
  } chw_release_kind_e;

  // Learning build: traces, histories, epochs and the reward
  localparam int unsigned TRACE_W = 8;
  localparam int unsigned EPOCH_MAX = 8;
  localparam int unsigned EPOCH_W = 4;
  localparam int unsigned EPOCH_POS_W = 3;
  localparam int unsigned REWARD_W = 8;
  localparam int unsigned LEARN_SHIFT_W = 4;

  // Sweep: an entry's bit position from the start of its batch's first row, and the batches
  // whose rows the row cache fetches ahead, the last chain stages and the field stages after them
  localparam int unsigned SWEEP_POS_W = ROW_BIT_W + 1;
  localparam int unsigned SWEEP_FIELD_STAGES = 3;
  localparam int unsigned SWEEP_AHEAD_CHAIN = 3;
  localparam int unsigned SWEEP_AHEAD = SWEEP_AHEAD_CHAIN + SWEEP_FIELD_STAGES;
  localparam int unsigned SWEEP_BATCH_ROWS = 2;

  // The epoch length and reward ride on every release, 0 in the inference build
  typedef struct packed {
    logic [EPOCH_W-1:0]  learn_epoch;
    logic [REWARD_W-1:0] learn_reward;
    chw_release_kind_e   kind;
    logic [STEP_W-1:0]   step;
    logic [COUNT_W-1:0]  delivered;
    logic                enabled;
  } chw_release_t;

  typedef struct packed {
    logic [TRACE_W-1:0] history;
    logic [TRACE_W-1:0] start;
  } chw_trace_t;

  typedef struct packed {
    logic [LEARN_SHIFT_W-1:0] shift;
    logic [TRACE_W-1:0]       bump;
    logic [TRACE_W-1:0]       decay_post;
    logic [TRACE_W-1:0]       decay_pre;
  } chw_learn_config_t;

  // Synapse group descriptor, first field in the stream at the LSB
  localparam int unsigned GROUP_ENTRIES_W = 11;
  localparam int unsigned WIDTH_CODE_W = 3;
  localparam logic [WIDTH_CODE_W-1:0] WIDTH_CODE_MAX = WIDTH_CODE_W'(WEIGHT_MAX_W - 1);

  typedef struct packed {
    logic [GROUP_ENTRIES_W-1:0] count;
    logic [WIDTH_CODE_W-1:0]    weight_w_m1;
    logic [WIDTH_CODE_W-1:0]    delay_w;
    logic                       is_signed;
    logic [EXP_W-1:0]           exponent;
    logic [DELAY_MAX_W-1:0]     base_delay;
  } chw_group_desc_t;

  localparam int unsigned GROUP_DESC_W = $bits(chw_group_desc_t);
  localparam int unsigned GROUP_COUNT_W = 8;
  localparam int unsigned ENTRY_MAX_W = NEURON_W + DELAY_MAX_W + WEIGHT_MAX_W;

  // Synapse event handed from the synapse engine to the accumulators
  typedef struct packed {
    logic [NEURON_W-1:0]     neuron;
    logic [SLOT_W-1:0]       slot;
    logic signed [ACC_W-1:0] value;
  } chw_syn_event_t;

  localparam int unsigned UNPACK_WIDTH = 4;
  localparam int unsigned UNPACK_TAKEN_W = $clog2(UNPACK_WIDTH + 1);

  // Unpacker window and offsets, and the bit ranges its stages read for the sweep
  localparam int unsigned UNPACK_WINDOW_W = 128;
  localparam int unsigned UNPACK_OFFSET_W = $clog2(UNPACK_WINDOW_W);
  localparam int unsigned UNPACK_STAGES = 2;
  localparam int unsigned RANGE_LENGTH_W = 8;

  // Accumulator words: four 16-bit slots in a 64-bit word
  localparam int unsigned ACC_WORD_SLOTS = MGMT_DATA_W / ACC_W;
  localparam int unsigned ACC_SLOT_SEL_W = $clog2(ACC_WORD_SLOTS);

  // Input axon table entry, one 64-bit word per axon
  typedef struct packed {
    logic [9:0]                spare;
    logic                      valid;
    logic [GROUP_COUNT_W-1:0]  groups;
    logic [SYN_BIT_ADDR_W-1:0] start;
    chw_group_desc_t           desc;
  } chw_axon_entry_t;

  // Output axon target, four per neuron
  typedef struct packed {
    logic [DCOUNT_W-1:0] dcount;
    logic                unicast;
    logic [GROUP_W-1:0]  dest;
    logic [AXON_W-1:0]   axon;
  } chw_target_t;

  typedef chw_target_t [TARGETS-1:0] chw_target_row_t;

  // Dendritic trees: each lane's stack and the pop count a neuron may ask for
  localparam int unsigned TREE_STACK_DEPTH = 9;
  localparam int unsigned POP_W = 2;
  localparam int unsigned JOIN_SHIFT_W = 3;
  localparam int unsigned LIF_LANE_LATENCY = 7;

  // Compartment errors of one neuron: empty pops, a dropped push, and at the lane's last
  // neuron the entries left on its stack
  localparam int unsigned LANE_ERRORS_W = 4;

  // A neuron's tree bits as the learning build's reverse pass reads them
  typedef struct packed {
    logic             learn_from_root;
    logic [POP_W-1:0] pop;
    logic             push;
  } chw_tree_bits_t;

  // Neuron state word, identical in both builds
  typedef struct packed {
    logic                      spare;
    logic [POP_W-1:0]          pop;
    logic                      push;
    logic [PROFILE_W-1:0]      profile;
    logic [REFRACT_W-1:0]      refractory;
    logic signed [STATE_W-1:0] voltage;
    logic signed [STATE_W-1:0] current;
  } chw_neuron_state_t;

  typedef enum logic [1:0] {
    RESET_ZERO     = 2'd0,
    RESET_SUBTRACT = 2'd1,
    RESET_NONE     = 2'd2,
    RESET_ZERO_ALT = 2'd3
  } chw_reset_mode_e;

  // Neuron profile, two 64-bit words
  typedef struct packed {
    logic [DECAY_W-1:0]        decay_current;
    logic [DECAY_W-1:0]        decay_voltage;
    logic signed [STATE_W-1:0] bias;
    logic [REFRACT_W-1:0]      refractory_period;
    chw_reset_mode_e           reset_mode;
    logic                      graded;
    logic [SHIFT_W-1:0]        payload_shift;
  } chw_profile_lo_t;

  typedef enum logic [1:0] {
    FIRE_JOIN_NONE     = 2'd0,
    FIRE_JOIN_AND      = 2'd1,
    FIRE_JOIN_OR       = 2'd2,
    FIRE_JOIN_NONE_ALT = 2'd3
  } chw_fire_join_e;

  typedef struct packed {
    logic [32:0]               spare;
    logic                      learn_from_root;
    chw_fire_join_e            fire_join;
    logic                      voltage_join;
    logic [JOIN_SHIFT_W-1:0]   join_shift;
    logic signed [STATE_W-1:0] threshold;
  } chw_profile_hi_t;

  typedef struct packed {
    chw_profile_hi_t hi;
    chw_profile_lo_t lo;
  } chw_profile_t;

  // Host stream beats
  typedef enum logic [1:0] {
    BEAT_SPIKE       = 2'd0,
    BEAT_END_OF_STEP = 2'd1
  } chw_beat_kind_e;

  typedef struct packed {
    chw_beat_kind_e       kind;
    logic [20:0]          spare;
    logic [DCOUNT_W-1:0]  dcount;
    chw_route_t           route;
    logic [AXON_W-1:0]    axon;
    logic [PAYLOAD_W-1:0] payload;
  } chw_in_beat_t;

  typedef struct packed {
    chw_beat_kind_e       kind;
    logic [40:0]          spare;
    logic [AXON_W-1:0]    axon;
    logic [PAYLOAD_W-1:0] payload;
  } chw_out_spike_beat_t;

  // End-of-step beat: the delivered count takes the bits left beside the step
  localparam int unsigned EOS_COUNT_W = 30;

  typedef struct packed {
    chw_beat_kind_e     kind;
    logic [EOS_COUNT_W-1:0] count;
    logic [STEP_W-1:0]  step;
  } chw_out_eos_beat_t;

  // AXI
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_OFFSET_W = $clog2(AXI_STRB_W);
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // AXI burst being split into beats
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            left;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic [7:0]            len;
  } chw_axi_burst_t;

  // Host cycles that the synchronized view of the mesh reset lags behind the pin
  localparam int unsigned HOST_HOLD_CYCLES = 3;
  localparam int unsigned HOST_HOLD_W = $clog2(HOST_HOLD_CYCLES + 1);

  // Address map: global registers, then one 1 MiB window per tile
  localparam logic [AXI_ADDR_W-1:0] GLOBAL_BASE = 32'h0000_0000;
  localparam logic [AXI_ADDR_W-1:0] GLOBAL_SIZE = 32'h0000_1000;
  localparam logic [AXI_ADDR_W-1:0] TILE_BASE = 32'h1000_0000;
  localparam int unsigned TILE_WINDOW_W = 20;
  localparam int unsigned TILE_REGION_LSB = TILE_WINDOW_W + TILE_INDEX_W;
  localparam int unsigned REG_INDEX_W = $clog2(GLOBAL_SIZE / AXI_STRB_W);

  // Global registers, byte offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_RUN = 12'h008;
  localparam logic [11:0] REG_STOP = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h018;
  localparam logic [11:0] REG_STEP = 12'h020;
  localparam logic [11:0] REG_INPUT_GATING = 12'h028;
  localparam logic [11:0] REG_WATCHDOG = 12'h030;
  localparam logic [11:0] REG_ARRAY_RESET = 12'h038;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h048;
  localparam logic [11:0] REG_ERROR_COUNT = 12'h050;
  localparam logic [11:0] REG_LEARN_EPOCH = 12'h058;
  localparam logic [11:0] REG_LEARN_REWARD = 12'h060;
  localparam logic [11:0] REG_STEPS_LEFT = 12'h068;

  // REG_STATUS bit set from a host reset until the root's answer has landed
  localparam int unsigned REG_STATUS_INVALID = 8;

  localparam int unsigned IRQ_RUN_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_TIMEOUT = 2;
  localparam int unsigned IRQ_ABORT = 3;
  localparam int unsigned IRQ_W = 4;

  // REG_ID fields
  localparam int unsigned REG_ID_DIM_W = 8;
  localparam int unsigned REG_ID_LEARNING = 2 * REG_ID_DIM_W;

  // Tile window, word offsets (byte offset divided by 8)
  localparam logic [MGMT_ADDR_W-1:0] WIN_SYNAPSE = 17'h00000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_AXON_IN = 17'h04000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_AXON_OUT = 17'h05000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_STATE = 17'h06000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_PROFILE = 17'h06400;
  localparam logic [MGMT_ADDR_W-1:0] WIN_CORE_REG = 17'h06600;
  localparam logic [MGMT_ADDR_W-1:0] WIN_FIRED = 17'h06800;
  localparam logic [MGMT_ADDR_W-1:0] WIN_FIRED_PAYLOAD = 17'h06880;
  localparam logic [MGMT_ADDR_W-1:0] WIN_ACC = 17'h08000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_INBOX = 17'h0C000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_PRE_TRACE = 17'h0E000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_POST_TRACE = 17'h0F000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_ROUTER = 17'h1E000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_MCAST = 17'h1E000;
  localparam logic [MGMT_ADDR_W-1:0] WIN_ROUTER_COUNT = 17'h1E200;
  localparam logic [MGMT_ADDR_W-1:0] WIN_TILE_CTRL = 17'h1E400;

  localparam int unsigned WIN_SYNAPSE_WORDS = SYN_WORDS;
  localparam int unsigned WIN_AXON_IN_WORDS = AXONS;
  localparam int unsigned WIN_AXON_OUT_WORDS = 2 * NEURONS;
  localparam int unsigned WIN_STATE_WORDS = NEURONS;
  localparam int unsigned WIN_PROFILE_WORDS = 2 * PROFILES;
  localparam int unsigned WIN_CORE_REG_WORDS = 32;
  localparam int unsigned WIN_FIRED_WORDS = NEURONS / 64;
  localparam int unsigned WIN_FIRED_PAYLOAD_WORDS = NEURONS;
  localparam int unsigned WIN_ACC_WORDS = NEURONS * SLOTS / 4;
  localparam int unsigned WIN_INBOX_WORDS = 2 * AXONS;
  localparam int unsigned WIN_PRE_TRACE_WORDS = AXONS;
  localparam int unsigned WIN_POST_TRACE_WORDS = NEURONS;
  localparam int unsigned WIN_MCAST_WORDS = MCAST_ROWS;
  localparam int unsigned WIN_ROUTER_COUNT_WORDS = 16;
  localparam int unsigned WIN_TILE_CTRL_WORDS = 8;

  // Management units of a core: the units' own ports first, then the core registers, which the
  // management engine serves itself
  localparam int unsigned CORE_MGMT_UNITS = 11;
  typedef enum logic [3:0] {
    UNIT_SYNAPSE  = 4'd0,
    UNIT_AXON_IN  = 4'd1,
    UNIT_AXON_OUT = 4'd2,
    UNIT_STATE    = 4'd3,
    UNIT_PROFILE  = 4'd4,
    UNIT_FIRED    = 4'd5,
    UNIT_PAYLOAD  = 4'd6,
    UNIT_ACC      = 4'd7,
    UNIT_INBOX    = 4'd8,
    UNIT_PRE      = 4'd9,
    UNIT_POST     = 4'd10,
    UNIT_CREG     = 4'd11,
    UNIT_NONE     = 4'd12
  } chw_mgmt_unit_e;

  // Core registers, word index inside WIN_CORE_REG
  localparam int unsigned CREG_COMMAND = 0;
  localparam int unsigned CREG_STATUS = 1;
  localparam int unsigned CREG_LEARN_CONFIG = 2;
  localparam int unsigned CREG_STEP_COUNT = 8;
  localparam int unsigned CREG_TOTAL_COUNT = 16;
  localparam int unsigned CORE_COUNTERS = 8;
  localparam int unsigned CCNT_SPIKES_IN = 0;
  localparam int unsigned CCNT_SYN_EVENTS = 1;
  localparam int unsigned CCNT_FIRED = 2;
  localparam int unsigned CCNT_FLITS_OUT = 3;
  localparam int unsigned CCNT_STALLS = 4;
  localparam int unsigned CCNT_COLLISIONS = 5;
  localparam int unsigned CCNT_INTEGRATE_CYCLES = 6;
  localparam int unsigned CCNT_UPDATE_CYCLES = 7;

  // Compartment errors sit after the two counter blocks, step count first
  localparam int unsigned CCNT_COMP_ERRORS = 8;
  localparam int unsigned CREG_STEP_COMP_ERRORS = 24;
  localparam int unsigned CREG_TOTAL_COMP_ERRORS = 25;

  // Router counters, word index inside WIN_ROUTER_COUNT
  localparam int unsigned RCNT_ILLEGAL_MASK = 0;
  localparam int unsigned RCNT_UNPROGRAMMED = 1;
  localparam int unsigned RCNT_OFF_MESH = 2;
  localparam int unsigned RCNT_FLITS_IN = 3;
  localparam int unsigned RCNT_FLITS_OUT = 4;
  localparam int unsigned ROUTER_ERROR_COUNTERS = 3;
  localparam int unsigned RCNT_COUNTERS = RCNT_FLITS_OUT + 1;

  // Tile control, word index inside WIN_TILE_CTRL
  localparam int unsigned TCTL_CORE_ENABLE = 0;
  localparam int unsigned TCTL_DROP_SPIKES = 1;
  localparam int unsigned TCTL_DROP_REQUESTS = 2;
  localparam int unsigned TCTL_STATUS = 3;

  // Strobed write: bytes with their strobe set come from the new value
  function automatic logic [MGMT_DATA_W-1:0] merge_bytes(input logic [MGMT_DATA_W-1:0] old_value,
                                                         input logic [MGMT_DATA_W-1:0] new_value,
                                                         input logic [MGMT_STRB_W-1:0] strobe);
    logic [MGMT_DATA_W-1:0] merged;
    for (int i = 0; i < MGMT_STRB_W; i++) begin
      merged[8*i+:8] = strobe[i] ? new_value[8*i+:8] : old_value[8*i+:8];
    end
    return merged;
  endfunction

  // Signed saturation of a wide value to a narrower width
  function automatic logic signed [STATE_W-1:0] sat_state(input logic signed [STATE_W+1:0] value);
    if (value > $signed({{3{1'b0}}, {(STATE_W - 1) {1'b1}}})) begin
      return {1'b0, {(STATE_W - 1) {1'b1}}};
    end else if (value < $signed({{3{1'b1}}, {(STATE_W - 1) {1'b0}}})) begin
      return {1'b1, {(STATE_W - 1) {1'b0}}};
    end
    return value[STATE_W-1:0];
  endfunction

  function automatic logic signed [ACC_W-1:0] sat_acc(input logic signed [ACC_W+1:0] value);
    if (value > $signed({{3{1'b0}}, {(ACC_W - 1) {1'b1}}})) begin
      return {1'b0, {(ACC_W - 1) {1'b1}}};
    end else if (value < $signed({{3{1'b1}}, {(ACC_W - 1) {1'b0}}})) begin
      return {1'b1, {(ACC_W - 1) {1'b0}}};
    end
    return value[ACC_W-1:0];
  endfunction

  // One step of a trace: decay by (256 - decay) / 256, truncated, then bump on a spike, saturating
  // at 255
  function automatic logic [TRACE_W-1:0] trace_decay(input logic [TRACE_W-1:0] trace,
                                                     input logic [TRACE_W-1:0] decay);
    logic [2*TRACE_W-1:0] product;
    product = (2 * TRACE_W)'(trace) * ((2 * TRACE_W)'(1 << TRACE_W) - (2 * TRACE_W)'(decay));
    return TRACE_W'(product >> TRACE_W);
  endfunction

  function automatic logic [TRACE_W-1:0] trace_step(input logic [TRACE_W-1:0] trace,
                                                    input logic [TRACE_W-1:0] decay,
                                                    input logic [TRACE_W-1:0] bump,
                                                    input logic spiked);
    logic [TRACE_W:0] sum;
    sum = {1'b0, trace_decay(trace, decay)} + (spiked ? {1'b0, bump} : '0);
    return sum[TRACE_W] ? {TRACE_W{1'b1}} : sum[TRACE_W-1:0];
  endfunction

  // Mask of a weight field from its width code, the width minus one
  function automatic logic [WEIGHT_MAX_W-1:0] weight_field_mask(
      input logic [WIDTH_CODE_W-1:0] width_m1);
    return {WEIGHT_MAX_W{1'b1}} >> (WIDTH_CODE_MAX - width_m1);
  endfunction

  // Rows a sweep batch writes: its first row where an entry's field starts in it, and the next
  // row where a field reaches past the first
  function automatic logic [SWEEP_BATCH_ROWS-1:0] sweep_batch_need(
      input logic [UNPACK_WIDTH-1:0] lane_valid,
      input logic [UNPACK_WIDTH-1:0][SWEEP_POS_W-1:0] pos,
      input logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] width_m1);
    logic [SWEEP_BATCH_ROWS-1:0] need;
    need = '0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      if (lane_valid[k]) begin
        need[0] = need[0] || !pos[k][SWEEP_POS_W-1];
        need[1] = need[1] || (({1'b0, pos[k]} + (SWEEP_POS_W + 1)'(width_m1[k])) >=
                              (SWEEP_POS_W + 1)'(SYN_ROW_W));
      end
    end
    return need;
  endfunction

  // Unicast route helpers
  function automatic chw_route_t unicast_route(input logic [COORD_W-1:0] x,
                                               input logic [COORD_W-1:0] y,
                                               input logic host);
    chw_dest_t dest;
    dest = '{spare: 1'b0, host: host, y: y, x: x};
    return '{mcast: 1'b0, id: dest};
  endfunction

  function automatic chw_dest_t route_dest(input chw_route_t route);
    return chw_dest_t'(route.id);
  endfunction

endpackage
