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
localparam int COVER_KINDS = 16;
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

// Takes the model's tallies of the last step and samples every bin they hit
function automatic void sample_step_coverage(input int ratio_code);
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
  end
endfunction
