// Cover points of the verification plan at the top level
// The model tallies what each step really integrated, updated and routed, and the testbench takes the
// tallies after the step, so a bin is hit only when the stimulus exercised it and the step was checked.

import "DPI-C" function int model_cover_take(
  input int kind,
  input int value
);

// Tally kinds, as in the model's header
localparam int COVER_WEIGHT = 0;
localparam int COVER_EXPONENT = 1;
localparam int COVER_DELAY = 2;
localparam int COVER_DELAY_CODE = 3;
localparam int COVER_SLOTS = 4;
localparam int COVER_LIST = 5;
localparam int COVER_PAYLOAD = 6;
localparam int COVER_INPUT_PAYLOAD = 7;
localparam int COVER_COLLISION = 8;
localparam int COVER_DECAY = 9;
localparam int COVER_SATURATION = 10;
localparam int COVER_BIAS_THRESHOLD = 11;
localparam int COVER_PROFILE = 12;
localparam int COVER_RESET_MODE = 13;
localparam int COVER_PAYLOAD_KIND = 14;
localparam int COVER_TREE = 15;
localparam int COVER_COMPARTMENT = 16;
localparam int COVER_COMP_ERROR = 17;
localparam int COVER_REVERSE_PASS = 18;
localparam int COVER_JOIN_OUTCOME = 19;
localparam int COVER_KINDS = 20;
localparam int COVER_VALUES = 32;

int cover_width;
int cover_signed;
int cover_exponent;
int cover_delay;
int cover_delay_code;
int cover_shape;
int cover_integrated;
int cover_injected;
int cover_collision;
int cover_current_decay;
int cover_voltage_decay;
int cover_rail;
int cover_bias;
int cover_threshold;
int cover_profile;
int cover_fire_mode;
int cover_spike_kind;
int cover_tree;
int cover_ratio;
int cover_fire_join;
int cover_pop;
int cover_push;
int cover_comp_error;
int cover_reverse_pass;
int cover_join_outcome;

covergroup cg_weight_format;
  width: coverpoint cover_width {bins width[] = {[1 : 8]};}
  sign: coverpoint cover_signed {
    bins unsigned_field = {0};
    bins signed_field = {1};
  }
  width_by_sign: cross width, sign;
endgroup

covergroup cg_exponent;
  shift: coverpoint cover_exponent {bins shift[] = {[0 : 7]};}
endgroup

covergroup cg_delay;
  value: coverpoint cover_delay {
    bins value[] = {[0 : 15]};
    bins clamped_at_15 = {16};
  }
  group_format: coverpoint cover_delay_code {
    bins width[] = {[0 : 4]};
    bins reserved[] = {[5 : 7]};
    bins base_0 = {8};
    bins base_15 = {9};
  }
endgroup

covergroup cg_slots;
  shared: coverpoint cover_shape {bins d0_and_d15 = {0};}
endgroup

covergroup cg_list_shape;
  shape: coverpoint cover_shape {
    bins invalid_axon = {0};
    bins zero_groups = {1};
    bins zero_count_group = {2};
    bins descriptor_in_one_word = {3};
    bins width_change_in_one_word = {4};
    bins wraps_past_the_end = {5};
  }
endgroup

covergroup cg_payload;
  integrated: coverpoint cover_integrated {
    bins zero = {0};
    bins one = {1};
    bins graded = {2};
    bins top_graded = {3};
    bins binary = {4};
    bins above_256 = {5};
  }
endgroup

covergroup cg_payload_stream;
  injected: coverpoint cover_injected {
    bins zero = {0};
    bins one = {1};
    bins graded = {2};
    bins top_graded = {3};
    bins binary = {4};
    bins above_256 = {5};
  }
endgroup

covergroup cg_payload_collision;
  order: coverpoint cover_collision {
    bins later_larger = {0};
    bins later_smaller = {1};
    bins equal = {2};
  }
endgroup

covergroup cg_decay;
  current: coverpoint cover_current_decay {
    bins zero = {0};
    bins between = {1};
    bins full = {2};
  }
  voltage: coverpoint cover_voltage_decay {
    bins zero = {0};
    bins between = {1};
    bins full = {2};
  }
  both: cross current, voltage;
endgroup

covergroup cg_saturation;
  rail: coverpoint cover_rail {
    bins u_high = {0};
    bins u_low = {1};
    bins v_high = {2};
    bins v_low = {3};
    bins u_high_at_expiry = {4};
    bins u_low_at_expiry = {5};
    bins v_held_at_rail_at_expiry = {6};
    bins accumulator_high = {8};
    bins accumulator_low = {9};
  }
endgroup

covergroup cg_profile;
  number: coverpoint cover_profile {bins number[] = {[0 : 15]};}
  after_fire: coverpoint cover_fire_mode {
    bins to_zero = {0};
    bins subtract = {1};
    bins keep = {2};
    bins to_zero_alt = {3};
  }
  spike_kind: coverpoint cover_spike_kind {
    bins graded_shift_0 = {0};
    bins graded_shift_31 = {1};
    bins graded_other_shift = {2};
    bins binary = {3};
  }
endgroup

covergroup cg_profile_extremes;
  bias: coverpoint cover_bias {
    bins low_rail = {0};
    bins between = {1};
    bins high_rail = {2};
  }
  threshold: coverpoint cover_threshold {
    bins low_rail = {0};
    bins between = {1};
    bins high_rail = {2};
  }
endgroup

covergroup cg_multicast_mask_trees;
  shape: coverpoint cover_tree {
    bins unicast = {0};
    bins unicast_to_host = {1};
    bins cores_only = {2};
    bins source_own_port = {3};
    bins to_host = {4};
    bins from_host = {5};
    bins four_or_more = {6};
  }
endgroup

covergroup cg_clock_ratio;
  core_to_mesh: coverpoint cover_ratio {
    bins ratio_1_4 = {0};
    bins ratio_1_3 = {1};
    bins ratio_1_2 = {2};
    bins ratio_2_3 = {3};
    bins ratio_1_1 = {4};
  }
endgroup

// Dendritic trees
covergroup cg_tree_compartment;
  fire_join: coverpoint cover_fire_join {
    bins none = {0};
    bins all_fired = {1};
    bins any_fired = {2};
  }
  pop: coverpoint cover_pop {bins count[] = {[0 : 3]};}
  push: coverpoint cover_push {
    bins kept = {0};
    bins pushed = {1};
  }
  kind: cross fire_join, pop, push;
endgroup

covergroup cg_tree_stack_error;
  kind: coverpoint cover_comp_error {
    bins empty_pop = {0};
    bins dropped_push = {1};
    bins left_on_stack = {2};
  }
endgroup

covergroup cg_tree_reverse_pass;
  event_seen: coverpoint cover_reverse_pass {
    bins pass_run = {0};
    bins popped_word_taken = {1};
    bins own_word_on_empty_pop = {2};
  }
endgroup

covergroup cg_tree_join_outcome;
  outcome: coverpoint cover_join_outcome {
    bins forced_by_or = {0};
    bins withheld_by_and = {1};
    bins refractory_in_tree = {2};
  }
endgroup

cg_weight_format cover_weight_format = new;
cg_exponent cover_exponent_group = new;
cg_delay cover_delay_group = new;
cg_slots cover_slots = new;
cg_list_shape cover_list_shape = new;
cg_payload cover_payload = new;
cg_payload_stream cover_payload_stream = new;
cg_payload_collision cover_payload_collision = new;
cg_decay cover_decay = new;
cg_saturation cover_saturation = new;
cg_profile cover_profile_group = new;
cg_profile_extremes cover_profile_extremes = new;
cg_multicast_mask_trees cover_trees = new;
cg_clock_ratio cover_clock_ratio = new;
cg_tree_compartment cover_tree_compartment = new;
cg_tree_stack_error cover_tree_stack_error = new;
cg_tree_reverse_pass cover_tree_reverse_pass = new;
cg_tree_join_outcome cover_tree_join_outcome = new;

// Takes the model's tallies of the last step and samples every bin they hit
function automatic void sample_step_coverage(input int ratio_code);
  sample_port_coverage();
  cover_ratio = ratio_code;
  cover_clock_ratio.sample();
  for (int value = 0; value < COVER_VALUES; value++) begin
    if (model_cover_take(COVER_WEIGHT, value) != 0) begin
      cover_width  = value % 8 + 1;
      cover_signed = value / 8;
      cover_weight_format.sample();
    end
    if (model_cover_take(COVER_EXPONENT, value) != 0) begin
      cover_exponent = value;
      cover_exponent_group.sample();
    end
    if (model_cover_take(COVER_DELAY, value) != 0) begin
      cover_delay = value;
      cover_delay_code = -1;
      cover_delay_group.sample();
    end
    if (model_cover_take(COVER_DELAY_CODE, value) != 0) begin
      cover_delay = -1;
      cover_delay_code = value;
      cover_delay_group.sample();
    end
    if (model_cover_take(COVER_SLOTS, value) != 0) begin
      cover_shape = value;
      cover_slots.sample();
    end
    if (model_cover_take(COVER_LIST, value) != 0) begin
      cover_shape = value;
      cover_list_shape.sample();
    end
    if (model_cover_take(COVER_PAYLOAD, value) != 0) begin
      cover_integrated = value;
      cover_payload.sample();
    end
    if (model_cover_take(COVER_INPUT_PAYLOAD, value) != 0) begin
      cover_injected = value;
      cover_payload_stream.sample();
    end
    if (model_cover_take(COVER_COLLISION, value) != 0) begin
      cover_collision = value;
      cover_payload_collision.sample();
    end
    if (model_cover_take(COVER_DECAY, value) != 0) begin
      // Values 0 to 2 count the current decay alone, 3 to 5 the voltage decay alone, 6 up both
      cover_current_decay = value < 3 ? value : value >= 6 ? (value - 6) / 3 : -1;
      cover_voltage_decay = value < 3 ? -1 : value < 6 ? value - 3 : (value - 6) % 3;
      cover_decay.sample();
    end
    if (model_cover_take(COVER_SATURATION, value) != 0) begin
      cover_rail = value;
      cover_saturation.sample();
    end
    if (model_cover_take(COVER_BIAS_THRESHOLD, value) != 0) begin
      cover_bias = value / 3;
      cover_threshold = value % 3;
      cover_profile_extremes.sample();
    end
    if (model_cover_take(COVER_PROFILE, value) != 0) begin
      cover_profile = value;
      cover_fire_mode = -1;
      cover_spike_kind = -1;
      cover_profile_group.sample();
    end
    if (model_cover_take(COVER_RESET_MODE, value) != 0) begin
      cover_profile = -1;
      cover_fire_mode = value;
      cover_spike_kind = -1;
      cover_profile_group.sample();
    end
    if (model_cover_take(COVER_PAYLOAD_KIND, value) != 0) begin
      cover_profile = -1;
      cover_fire_mode = -1;
      cover_spike_kind = value;
      cover_profile_group.sample();
    end
    if (model_cover_take(COVER_TREE, value) != 0) begin
      cover_tree = value;
      cover_trees.sample();
    end
    if (model_cover_take(COVER_COMPARTMENT, value) != 0) begin
      cover_fire_join = value / 8;
      cover_pop = value % 8 / 2;
      cover_push = value % 2;
      cover_tree_compartment.sample();
    end
    if (model_cover_take(COVER_COMP_ERROR, value) != 0) begin
      cover_comp_error = value;
      cover_tree_stack_error.sample();
    end
    if (model_cover_take(COVER_REVERSE_PASS, value) != 0) begin
      cover_reverse_pass = value;
      cover_tree_reverse_pass.sample();
    end
    if (model_cover_take(COVER_JOIN_OUTCOME, value) != 0) begin
      cover_join_outcome = value;
      cover_tree_join_outcome.sample();
    end
  end
endfunction

// Port monitors for the barrier, AXI, stream and run control groups
// These watch the ports only and never drive them. A bin is sampled at the handshake that shows the
// case, and the test that caused it compares the answer with the model or the expected response.
int cover_axi_case;
int cover_stream_case;
int cover_run_case;
int cover_barrier_case;

covergroup cg_axi;
  access: coverpoint cover_axi_case {
    bins read_fixed = {0};
    bins read_incr = {1};
    bins read_wrap = {2};
    bins write_fixed = {3};
    bins write_incr = {4};
    bins write_wrap = {5};
    bins size_1_byte = {6};
    bins size_2_bytes = {7};
    bins size_4_bytes = {8};
    bins size_8_bytes = {9};
    bins partial_strobes = {10};
    bins eight_outstanding = {11};
    bins decerr = {12};
    bins slverr = {13};
  }
endgroup

covergroup cg_streams;
  event_seen: coverpoint cover_stream_case {
    bins tready_low_after_marker_with_beat_waiting = {0};
    bins output_backpressure = {1};
    bins step_without_output_spikes = {2};
  }
endgroup

covergroup cg_run_control;
  event_seen: coverpoint cover_run_case {
    bins stop_in_run = {0};
    bins run_refused = {1};
    bins array_reset_during_traffic = {2};
  }
endgroup

covergroup cg_barrier_steps;
  event_seen: coverpoint cover_barrier_case {
    bins participant_in_reset = {0};
    bins disabled_participant = {1};
    bins watchdog = {2};
  }
endgroup

cg_axi cover_axi = new;
cg_streams cover_streams = new;
cg_run_control cover_run_control = new;
cg_barrier_steps cover_barrier_steps = new;

// The monitors count what they see, and the covergroups are sampled from the counts by the test
// thread (after each checked run and at the end of the test). Covergroups sampled in a clocked
// block upset the Verilator build of the router testbench, so none is sampled there.
localparam int PORT_AXI = 0;
localparam int PORT_STREAM = 1;
localparam int PORT_RUN = 2;
localparam int PORT_BARRIER = 3;
int port_hits[4][16];

function automatic void note_port(input int group, input int value);
  port_hits[group][value]++;
endfunction

function automatic void sample_axi(input int value);
  note_port(PORT_AXI, value);
endfunction

function automatic void sample_stream(input int value);
  note_port(PORT_STREAM, value);
endfunction

function automatic void sample_run(input int value);
  note_port(PORT_RUN, value);
endfunction

function automatic void sample_barrier(input int value);
  note_port(PORT_BARRIER, value);
endfunction

function automatic void sample_port_coverage();
  for (int value = 0; value < 16; value++) begin
    if (port_hits[PORT_AXI][value] != 0) begin
      cover_axi_case = value;
      cover_axi.sample();
    end
    if (port_hits[PORT_STREAM][value] != 0) begin
      cover_stream_case = value;
      cover_streams.sample();
    end
    if (port_hits[PORT_RUN][value] != 0) begin
      cover_run_case = value;
      cover_run_control.sample();
    end
    if (port_hits[PORT_BARRIER][value] != 0) begin
      cover_barrier_case = value;
      cover_barrier_steps.sample();
    end
    for (int group = 0; group < 4; group++) port_hits[group][value] = 0;
  end
endfunction

// AXI bursts in flight, in the order their answers come back
logic [AXI_ADDR_W-1:0] monitor_read_addr[$];
int monitor_read_beats[$];
logic [AXI_ADDR_W-1:0] monitor_write_addr[$];
longint monitor_write_data[$];
bit monitor_write_first = 1'b1;
bit monitor_run_active = 1'b0;

function automatic bit global_register(input logic [AXI_ADDR_W-1:0] addr, input logic [11:0] offset);
  return addr[AXI_ADDR_W-1:28] == GLOBAL_BASE[AXI_ADDR_W-1:28] && addr[11:0] == offset;
endfunction

always @(posedge clk_host) begin
  if (!rst_host_n) begin
    monitor_read_addr.delete();
    monitor_read_beats.delete();
    monitor_write_addr.delete();
    monitor_write_data.delete();
    monitor_write_first = 1'b1;
  end else begin
    // Addresses
    if (s_axi_arvalid && s_axi_arready) begin
      monitor_read_addr.push_back(s_axi_araddr);
      monitor_read_beats.push_back(int'(s_axi_arlen) + 1);
      if (s_axi_arburst <= 2'd2) sample_axi(int'(s_axi_arburst));
      if (s_axi_arsize <= 3'd3) sample_axi(6 + int'(s_axi_arsize));
    end
    if (s_axi_awvalid && s_axi_awready) begin
      monitor_write_addr.push_back(s_axi_awaddr);
      if (s_axi_awburst <= 2'd2) sample_axi(3 + int'(s_axi_awburst));
      if (s_axi_awsize <= 3'd3) sample_axi(6 + int'(s_axi_awsize));
    end
    if (monitor_read_addr.size() + monitor_write_addr.size() >= 8) sample_axi(11);

    // Write data: the first beat of each burst is kept for the register decode
    if (s_axi_wvalid && s_axi_wready) begin
      if (s_axi_wstrb != '0 && s_axi_wstrb != '1) sample_axi(10);
      if (monitor_write_first) monitor_write_data.push_back(s_axi_wdata);
      monitor_write_first = s_axi_wlast;
    end

    // Read answers
    if (s_axi_rvalid && s_axi_rready && monitor_read_addr.size() != 0) begin
      automatic logic [AXI_ADDR_W-1:0] addr = monitor_read_addr[0];
      if (s_axi_rresp == AXI_RESP_DECERR) sample_axi(12);
      if (s_axi_rresp == AXI_RESP_SLVERR) sample_axi(13);
      if (global_register(addr, REG_IRQ_STATUS) && s_axi_rresp == AXI_RESP_OKAY) begin
        if (s_axi_rdata[IRQ_TIMEOUT]) sample_barrier(2);
        if (s_axi_rdata[IRQ_RUN_DONE] || s_axi_rdata[IRQ_ABORT]) monitor_run_active = 1'b0;
      end
      if (global_register(addr, REG_STATUS) && s_axi_rresp == AXI_RESP_OKAY && !s_axi_rdata[0])
        monitor_run_active = 1'b0;
      if (s_axi_rlast) begin
        void'(monitor_read_addr.pop_front());
        void'(monitor_read_beats.pop_front());
      end
    end

    // Write answers, with the run control registers decoded
    if (s_axi_bvalid && s_axi_bready && monitor_write_addr.size() != 0) begin
      automatic logic [AXI_ADDR_W-1:0] addr = monitor_write_addr.pop_front();
      automatic longint data = monitor_write_data.size() != 0 ? monitor_write_data.pop_front() : 0;
      if (s_axi_bresp == AXI_RESP_DECERR) sample_axi(12);
      if (s_axi_bresp == AXI_RESP_SLVERR) sample_axi(13);
      if (global_register(addr, REG_RUN)) begin
        if (s_axi_bresp == AXI_RESP_SLVERR) sample_run(1);
        else if (s_axi_bresp == AXI_RESP_OKAY && data[31:0] != 0) monitor_run_active = 1'b1;
      end
      if (global_register(addr, REG_STOP) && s_axi_bresp == AXI_RESP_OKAY && data[0] && monitor_run_active)
        sample_run(0);
      if (global_register(addr, REG_ARRAY_RESET) && s_axi_bresp == AXI_RESP_OKAY && data[0]) begin
        if (monitor_run_active || monitor_read_addr.size() != 0 || s_axis_tvalid) sample_run(2);
        monitor_run_active = 1'b0;
      end
    end
  end
end

// Streams
bit monitor_after_marker = 1'b0;
bit [CORES-1:0] monitor_core_reset_seen = '0;

always @(posedge clk_host) begin
  if (s_axis_tvalid && s_axis_tready) begin
    monitor_after_marker = s_axis_tdata[63:62] == BEAT_END_OF_STEP;
  end else if (s_axis_tvalid && !s_axis_tready && monitor_after_marker && rst_host_n && rst_mesh_n) begin
    sample_stream(0);
    monitor_after_marker = 1'b0;
  end
  if (m_axis_tvalid && !m_axis_tready) sample_stream(1);

  // A step closed: its end-of-step word went out, and the model checks it
  if (m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
    if (m_axis_tdata[61:32] == 0) sample_stream(2);
    if (monitor_core_reset_seen != 0) sample_barrier(0);
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        automatic longint enable;
        automatic int status = model_read(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
        if ((status & 7) == MGMT_OK && !enable[1]) sample_barrier(1);
      end
    end
    monitor_core_reset_seen = '0;
  end

  // Only a core reset inside a run counts, so the power-on reset does not
  if (monitor_run_active) monitor_core_reset_seen |= ~rst_core_n;
end
