`timescale 1ns / 1ps
// Logic functions of chw_pkg against models written from the specification's rules

module tb_pkg_functions;

  import chw_pkg::*;

  localparam int unsigned RANDOM_SAMPLES = 20000;
  localparam int unsigned REPORT_LIMIT = 20;

  string test_name = "tb_pkg_functions";
  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(string name, string inputs, longint got, longint expected);
    checks++;
    if (got != expected) begin
      errors++;
      if (errors <= REPORT_LIMIT) begin
        $display("ERROR %s(%s): got %0d, expected %0d", name, inputs, got, expected);
      end
    end
  endfunction

  function automatic longint random_bits(int unsigned width);
    longint value;
    value = {$urandom(), $urandom()};
    return (width >= 64) ? value : (value & ((longint'(1) << width) - 1));
  endfunction

  // Models
  function automatic longint model_saturate(longint value, int unsigned width);
    longint lowest;
    longint highest;
    lowest = -(longint'(1) << (width - 1));
    highest = (longint'(1) << (width - 1)) - 1;
    if (value < lowest) begin
      return lowest;
    end
    if (value > highest) begin
      return highest;
    end
    return value;
  endfunction

  // Sign extension of the low width bits
  function automatic longint to_signed(longint bits, int unsigned width);
    longint value;
    value = bits & ((longint'(1) << width) - 1);
    if (value >= (longint'(1) << (width - 1))) begin
      value -= longint'(1) << width;
    end
    return value;
  endfunction

  function automatic longint model_trace_decay(longint trace, longint decay);
    return (trace * (256 - decay)) / 256;
  endfunction

  function automatic longint model_trace_step(longint trace, longint decay, longint bump,
                                              bit spiked);
    longint sum;
    sum = model_trace_decay(trace, decay) + (spiked ? bump : 0);
    return (sum > 255) ? 255 : sum;
  endfunction

  function automatic longint model_field_mask(longint width_m1);
    return (longint'(1) << (width_m1 + 1)) - 1;
  endfunction

  function automatic logic [MGMT_DATA_W-1:0] model_merge(logic [MGMT_DATA_W-1:0] old_value,
                                                         logic [MGMT_DATA_W-1:0] new_value,
                                                         logic [MGMT_STRB_W-1:0] strobe);
    logic [MGMT_DATA_W-1:0] merged;
    for (int b = 0; b < MGMT_DATA_W; b++) begin
      merged[b] = strobe[b/8] ? new_value[b] : old_value[b];
    end
    return merged;
  endfunction

  // A row is needed when a valid entry's field has a bit in it
  function automatic longint model_batch_need(logic [UNPACK_WIDTH-1:0] lane_valid,
                                              longint pos[UNPACK_WIDTH],
                                              longint width_m1[UNPACK_WIDTH]);
    longint need;
    longint first_bit;
    longint last_bit;
    need = 0;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      if (lane_valid[k]) begin
        first_bit = pos[k];
        last_bit = pos[k] + width_m1[k];
        for (int row = 0; row < SWEEP_BATCH_ROWS; row++) begin
          if ((first_bit < (row + 1) * SYN_ROW_W) && (last_bit >= row * SYN_ROW_W)) begin
            need |= longint'(1) << row;
          end
        end
      end
    end
    return need;
  endfunction

  // Unicast destination: x in bits 3:0, y in 7:4, host in 8, spare 9, mcast 10 of the route
  function automatic longint model_unicast_route(longint x, longint y, bit host);
    return x + (y << COORD_W) + (longint'(host) << (2 * COORD_W));
  endfunction

  // Checks of each function
  task automatic check_sat_state(longint value);
    logic signed [STATE_W+1:0] argument;
    argument = (STATE_W + 2)'(value);
    check("sat_state", $sformatf("%0d", to_signed(value, STATE_W + 2)),
          longint'(sat_state(argument)), model_saturate(to_signed(value, STATE_W + 2), STATE_W));
  endtask

  task automatic check_sat_acc(longint value);
    logic signed [ACC_W+1:0] argument;
    argument = (ACC_W + 2)'(value);
    check("sat_acc", $sformatf("%0d", to_signed(value, ACC_W + 2)), longint'(sat_acc(argument)),
          model_saturate(to_signed(value, ACC_W + 2), ACC_W));
  endtask

  task automatic check_trace(longint trace, longint decay, longint bump, bit spiked);
    string inputs;
    inputs = $sformatf("%0d, %0d, %0d, %0d", trace, decay, bump, spiked);
    check("trace_decay", inputs, longint'(trace_decay(TRACE_W'(trace), TRACE_W'(decay))),
          model_trace_decay(trace, decay));
    check("trace_step", inputs,
          longint'(trace_step(TRACE_W'(trace), TRACE_W'(decay), TRACE_W'(bump), spiked)),
          model_trace_step(trace, decay, bump, spiked));
  endtask

  task automatic check_merge(logic [MGMT_DATA_W-1:0] old_value, logic [MGMT_DATA_W-1:0] new_value,
                             logic [MGMT_STRB_W-1:0] strobe);
    logic [MGMT_DATA_W-1:0] got;
    logic [MGMT_DATA_W-1:0] expected;
    got = merge_bytes(old_value, new_value, strobe);
    expected = model_merge(old_value, new_value, strobe);
    checks++;
    if (got !== expected) begin
      errors++;
      if (errors <= REPORT_LIMIT) begin
        $display("ERROR merge_bytes(%h, %h, %b): got %h, expected %h", old_value, new_value, strobe,
                 got, expected);
      end
    end
  endtask

  task automatic check_batch_need(logic [UNPACK_WIDTH-1:0] lane_valid, longint pos[UNPACK_WIDTH],
                                  longint width_m1[UNPACK_WIDTH]);
    logic [UNPACK_WIDTH-1:0][SWEEP_POS_W-1:0] pos_argument;
    logic [UNPACK_WIDTH-1:0][WIDTH_CODE_W-1:0] width_argument;
    for (int k = 0; k < UNPACK_WIDTH; k++) begin
      pos_argument[k] = SWEEP_POS_W'(pos[k]);
      width_argument[k] = WIDTH_CODE_W'(width_m1[k]);
    end
    check("sweep_batch_need",
          $sformatf("%b, %p, %p", lane_valid, pos, width_m1),
          longint'(sweep_batch_need(lane_valid, pos_argument, width_argument)),
          model_batch_need(lane_valid, pos, width_m1));
  endtask

  // Saturation, every rail and its neighbours, then a random sample
  task automatic test_saturation();
    longint rails[$];
    rails = '{0, 1, -1, 2, -2};
    foreach (rails[i]) begin
      check_sat_state(rails[i]);
      check_sat_acc(rails[i]);
    end
    for (longint delta = -2; delta <= 2; delta++) begin
      check_sat_state((longint'(1) << (STATE_W - 1)) + delta);
      check_sat_state(-(longint'(1) << (STATE_W - 1)) + delta);
      check_sat_state((longint'(1) << (STATE_W + 1)) + delta);
      check_sat_acc((longint'(1) << (ACC_W - 1)) + delta);
      check_sat_acc(-(longint'(1) << (ACC_W - 1)) + delta);
      check_sat_acc((longint'(1) << (ACC_W + 1)) + delta);
    end
    for (int i = 0; i < RANDOM_SAMPLES; i++) begin
      check_sat_state(random_bits(STATE_W + 2));
      check_sat_acc(random_bits(ACC_W + 2));
    end
  endtask

  // Traces, a grid of edge values and a random sample
  task automatic test_traces();
    longint edges[$];
    edges = '{0, 1, 2, 127, 128, 129, 254, 255};
    foreach (edges[t]) begin
      foreach (edges[d]) begin
        foreach (edges[b]) begin
          check_trace(edges[t], edges[d], edges[b], 1'b0);
          check_trace(edges[t], edges[d], edges[b], 1'b1);
        end
      end
    end
    for (longint trace = 0; trace < 256; trace++) begin
      for (longint decay = 0; decay < 256; decay++) begin
        check("trace_decay", $sformatf("%0d, %0d", trace, decay),
              longint'(trace_decay(TRACE_W'(trace), TRACE_W'(decay))),
              model_trace_decay(trace, decay));
      end
    end
    for (int i = 0; i < RANDOM_SAMPLES; i++) begin
      check_trace(random_bits(TRACE_W), random_bits(TRACE_W), random_bits(TRACE_W),
                  1'(random_bits(1)));
    end
  endtask

  task automatic test_field_mask();
    for (longint width_m1 = 0; width_m1 <= longint'(WIDTH_CODE_MAX); width_m1++) begin
      check("weight_field_mask", $sformatf("%0d", width_m1),
            longint'(weight_field_mask(WIDTH_CODE_W'(width_m1))), model_field_mask(width_m1));
    end
  endtask

  // Every strobe, each with random words and with words of all ones and all zeros
  task automatic test_merge();
    for (int strobe = 0; strobe < (1 << MGMT_STRB_W); strobe++) begin
      check_merge('0, '1, MGMT_STRB_W'(strobe));
      check_merge('1, '0, MGMT_STRB_W'(strobe));
      for (int i = 0; i < 8; i++) begin
        check_merge({$urandom(), $urandom()}, {$urandom(), $urandom()}, MGMT_STRB_W'(strobe));
      end
    end
  endtask

  // One entry on each lane over every position and width, then random batches
  task automatic test_batch_need();
    longint pos[UNPACK_WIDTH];
    longint width_m1[UNPACK_WIDTH];
    logic [UNPACK_WIDTH-1:0] lane_valid;
    for (int lane = 0; lane < UNPACK_WIDTH; lane++) begin
      for (longint position = 0; position < (longint'(1) << SWEEP_POS_W); position++) begin
        for (longint width = 0; width <= longint'(WIDTH_CODE_MAX); width++) begin
          for (int k = 0; k < UNPACK_WIDTH; k++) begin
            pos[k] = random_bits(SWEEP_POS_W);
            width_m1[k] = random_bits(WIDTH_CODE_W);
          end
          pos[lane] = position;
          width_m1[lane] = width;
          lane_valid = UNPACK_WIDTH'(1) << lane;
          check_batch_need(lane_valid, pos, width_m1);
        end
      end
    end
    for (int i = 0; i < RANDOM_SAMPLES; i++) begin
      for (int k = 0; k < UNPACK_WIDTH; k++) begin
        pos[k] = random_bits(SWEEP_POS_W);
        width_m1[k] = random_bits(WIDTH_CODE_W);
      end
      lane_valid = UNPACK_WIDTH'(random_bits(UNPACK_WIDTH));
      check_batch_need(lane_valid, pos, width_m1);
    end
  endtask

  // Every destination, and every route back to its destination
  task automatic test_routes();
    chw_route_t route;
    chw_dest_t dest;
    longint bits;
    for (longint x = 0; x < (longint'(1) << COORD_W); x++) begin
      for (longint y = 0; y < (longint'(1) << COORD_W); y++) begin
        for (int host = 0; host < 2; host++) begin
          route = unicast_route(COORD_W'(x), COORD_W'(y), 1'(host));
          check("unicast_route", $sformatf("%0d, %0d, %0d", x, y, host), longint'(route),
                model_unicast_route(x, y, 1'(host)));
        end
      end
    end
    for (longint value = 0; value < (longint'(1) << $bits(chw_route_t)); value++) begin
      dest = route_dest(chw_route_t'(value));
      bits = value & ((longint'(1) << GROUP_W) - 1);
      check("route_dest", $sformatf("%0d", value), longint'(dest), bits);
      check("route_dest x", $sformatf("%0d", value), longint'(dest.x), bits % 16);
      check("route_dest y", $sformatf("%0d", value), longint'(dest.y), (bits / 16) % 16);
      check("route_dest host", $sformatf("%0d", value), longint'(dest.host), (bits / 256) % 2);
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    test_saturation();
    test_traces();
    test_field_mask();
    test_merge();
    test_batch_need();
    test_routes();

    if (errors == 0) begin
      $display("PASS %s (%0d checks)", test_name, checks);
      $finish;
    end else begin
      $display("FAIL %s: %0d of %0d checks failed", test_name, errors, checks);
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
