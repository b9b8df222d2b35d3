// Learning build tests at the top level

import "DPI-C" function void model_reg_write(
  input int offset,
  input longint value
);
import "DPI-C" function void model_run_stop();
import "DPI-C" function int model_epoch_position(
  input int tile_x,
  input int tile_y
);
import "DPI-C" function int gen_learn_epoch();
import "DPI-C" function int gen_learn_reward(input int step_index);

localparam int unsigned LEARN_PHASE_SWEEP = 3;

// Synapse words the generator wrote, as runs of consecutive words of one tile
int learn_run_x[$];
int learn_run_y[$];
int learn_run_word[$];
int learn_run_words[$];
int learn_epoch_length;
int learn_axons;
int learn_full_traces;
int learn_split;

task automatic learn_reg_write(input logic [11:0] offset, input longint value);
  reg_write(offset, value);
  model_reg_write(int'(offset), value);
endtask

task automatic learn_configure();
  int writes;
  int value;
  void'(gen_set_knob("learning", 1));
  if ($value$plusargs("learn_epoch=%d", value)) void'(gen_set_knob("learn_epoch", value));
  if (!$value$plusargs("gen_axons=%d", learn_axons)) learn_axons = 256;
  if (!$value$plusargs("learn_full_traces=%d", learn_full_traces)) learn_full_traces = 0;
  if (!$value$plusargs("learn_split=%d", learn_split)) learn_split = 0;
  configure();
  learn_epoch_length = gen_learn_epoch();
  writes = gen_write_count();
  for (int index = 0; index < writes; index++) begin
    int x;
    int y;
    int word;
    longint data;
    int last;
    gen_get_write(index, x, y, word, data);
    if (word >= int'(WIN_SYNAPSE_WORDS)) continue;
    last = learn_run_word.size() - 1;
    if (last >= 0 && learn_run_x[last] == x && learn_run_y[last] == y &&
        learn_run_word[last] + learn_run_words[last] == word) begin
      learn_run_words[last]++;
    end else begin
      learn_run_x.push_back(x);
      learn_run_y.push_back(y);
      learn_run_word.push_back(word);
      learn_run_words.push_back(1);
    end
  end
  learn_reg_write(REG_LEARN_EPOCH, learn_epoch_length);
  $display("%s: epoch of %0d steps, %0d synapse runs to check", test_name, learn_epoch_length,
           learn_run_word.size());
  start_array();
endtask

// The synapse words in use, both trace windows and the configuration of every tile against the model
// Axons above the generator's never spike, so their traces are sampled at the end of the window only,
// unless full is set and +learn_full_traces=1 asks for all 4,096 words of every core.
task automatic learn_check(input string when, input bit full = 1'b1);
  int errors_before = errors;
  foreach (learn_run_word[i]) begin
    queue_tile_check(learn_run_x[i], learn_run_y[i], WIN_SYNAPSE + learn_run_word[i], learn_run_words[i],
                     {"synapse memory ", when}, bulk_beats);
  end
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      if (full && learn_full_traces != 0) begin
        queue_tile_check(x, y, WIN_PRE_TRACE, AXONS, {"pre traces ", when}, bulk_beats);
      end else begin
        queue_tile_check(x, y, WIN_PRE_TRACE, learn_axons, {"pre traces ", when}, bulk_beats);
        queue_tile_check(x, y, WIN_PRE_TRACE + AXONS - 64, 64, {"pre traces ", when}, bulk_beats);
      end
      queue_tile_check(x, y, WIN_POST_TRACE, NEURONS, {"post traces ", when}, bulk_beats);
      queue_tile_check(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG, 1, {"learning configuration ", when}, bulk_beats);
    end
  end
  run_segments();
  if (errors != errors_before) $display("%s: %0d errors %s", test_name, errors - errors_before, when);
endtask

// One run per epoch, each with its own reward. The state is read at the end of every state_every runs.
// With +learn_split=k each epoch is two runs, of k steps and of the rest, and the learning state is
// also read between them, while the histories are set. The full trace windows are read at the end of
// each epoch only, to keep the test short.
task automatic learning_network_test();
  int epochs;
  learn_configure();
  epochs = steps / learn_epoch_length;
  if (epochs < 2) fail($sformatf("%0d steps hold fewer than two epochs of %0d", steps, learn_epoch_length));
  if (learn_split >= learn_epoch_length) fail($sformatf("a split after %0d steps of an epoch of %0d", learn_split,
                                                        learn_epoch_length));
  for (int e = 0; e < epochs; e++) begin
    learn_reg_write(REG_LEARN_REWARD, gen_learn_reward(e));
    if (learn_split > 0) begin
      run_steps(learn_split, learn_split, state_every);
      learn_check($sformatf("in epoch %0d", e), 1'b0);
      check_timing_counters($sformatf("in epoch %0d", e), 1'b0);
      run_steps(learn_epoch_length - learn_split, learn_epoch_length, state_every);
      check_timing_counters($sformatf("at the end of epoch %0d", e), 1'b0);
    end else begin
      run_steps(learn_epoch_length, learn_epoch_length, state_every);
    end
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        if (model_epoch_position(x, y) != 0) fail($sformatf("model position of (%0d,%0d) is not 0", x, y));
      end
    end
    learn_check($sformatf("after epoch %0d", e));
  end
  if (fired == 0) report_error("no neuron fired, so the test checked little");
endtask

// Input beats of the given steps, queued to the array and to the model
task automatic learn_queue_inputs(input int first, input int count);
  for (int k = first; k < first + count; k++) begin
    longint beats[$];
    step_inputs(k, beats);
    foreach (beats[i]) begin
      model_input_beat(beats[i]);
      input_beats.push_back(beats[i]);
    end
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending += beats.size() + 1;
  end
endtask

task automatic learn_model_steps(input int count);
  for (int k = 0; k < count; k++) begin
    int step = model_run_step();
    if (model_step_status() != 0)
      fail($sformatf("the model cannot close step %0d (status %0d)", step, model_step_status()));
    outputs += model_output_count(step);
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) fired += model_step_fired(x, y);
    end
  end
endtask

// Polls the status of core (x, y) over AXI until it sweeps at the given step
task automatic learn_wait_sweep(input int x, input int y, input int step);
  longint start = mesh_cycles;
  forever begin
    longint data[$];
    logic [1:0] resp[$];
    axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
    if (data[0][34:33] == 2'(LEARN_PHASE_SWEEP) && data[0][31:0] == step) return;
    if (data[0][31:0] > step) fail($sformatf("core (%0d,%0d) passed step %0d and no sweep was seen", x, y, step));
    if (mesh_cycles - start > max_mesh_cycles / 4) fail("no sweep seen");
  end
endtask

task automatic learn_wait_output(input int step);
  longint start = mesh_cycles;
  while (eos_step != step) begin
    @(posedge clk_host);
    if (mesh_cycles - start > 200_000) fail($sformatf("end of step %0d never reached the output", step));
  end
endtask

// A stop written while core (0,0) sweeps ends the run after that step: the step cannot close before the
// sweep ends, and the stop reaches the root first. The model runs ahead of the array, because the output
// stream is checked as it arrives.
task automatic learning_stop_test();
  int length;
  longint value;
  int stopped;
  learn_configure();
  length = 3 * learn_epoch_length;
  learn_reg_write(REG_LEARN_REWARD, gen_learn_reward(0));
  learn_queue_inputs(0, length);
  void'(model_run_start(length, 1));
  learn_model_steps(learn_epoch_length);
  model_run_stop();
  reg_write(REG_RUN, length);
  learn_wait_sweep(0, 0, learn_epoch_length);
  reg_write(REG_STOP, 1);
  wait_run_done(run);
  run++;
  reg_read(REG_STEP, value);
  stopped = int'(value);
  $display("%s: stop written in the sweep of step %0d, the run ended after step %0d", test_name,
           learn_epoch_length, stopped);
  if (stopped != learn_epoch_length)
    fail($sformatf("a stop written in the sweep of step %0d ended the run after step %0d", learn_epoch_length,
                   stopped));
  learn_wait_output(stopped);
  done_steps = stopped;
  check_run(run, 1'b1);
  learn_check("after the stopped run");

  // The rest of the steps in a second run, with the epochs going on where they were
  void'(model_run_start(length - stopped, 1));
  learn_model_steps(length - stopped);
  reg_write(REG_RUN, length - stopped);
  wait_run_done(run);
  run++;
  learn_wait_output(length);
  done_steps = length;
  check_run(run, 1'b1);
  learn_check("after the second run");
endtask

// A disable written while core (1,0) sweeps takes effect at the next boundary, and the sweep finishes
task automatic learning_disable_test();
  int length;
  longint data[$];
  logic [1:0] resp[$];
  longint enable[$];
  learn_configure();
  length = 3 * learn_epoch_length;
  learn_reg_write(REG_LEARN_REWARD, gen_learn_reward(0));
  learn_queue_inputs(0, length);
  void'(model_run_start(length, 1));
  learn_model_steps(learn_epoch_length);
  reg_write(REG_RUN, length);
  learn_wait_sweep(1, 0, learn_epoch_length);
  enable.push_back(64'd0);
  tile_write(1, 0, WIN_TILE_CTRL + TCTL_CORE_ENABLE, enable);
  // The write must land before the next release, or the test has not tested the case. The core refuses
  // requests once its written enable is 0, so the tile control word tells: the enable in force (bit 1) changes
  // only at a release.
  axi_read(tile_address(1, 0, WIN_TILE_CTRL + TCTL_CORE_ENABLE), 1, data, resp);
  if (data[0][1:0] != 2'b10)
    fail($sformatf("the sweep of step %0d ended before the disable landed (enable word %0h)",
                   learn_epoch_length, data[0]));
  learn_model_steps(length - learn_epoch_length);
  wait_run_done(run);
  run++;
  learn_wait_output(length);
  done_steps = length;
  check_run(run, 1'b1);
  learn_check("after a disable in the sweep");
endtask

// Writes of REG_LEARN_REWARD and REG_LEARN_EPOCH in one run. The reward of the second epoch is written
// while core (0,0) sweeps at the end of the first, and the epoch length and reward of the third while the
// second epoch's first step is held open at the host by its withheld marker. Each reaches the root
// before the next epoch starts, so every core must take the new values at that epoch and no earlier,
// which the model does. The state of every core is compared with the model after the run.
task automatic learning_midrun_test();
  int first_length;
  int next_length;
  int length;
  int reward[3];
  longint value;
  longint data[$];
  logic [1:0] resp[$];

  learn_configure();
  first_length = learn_epoch_length;
  if (!$value$plusargs("learn_epoch_next=%d", next_length)) next_length = 2;
  if (first_length < 2 || next_length < 1 || next_length > EPOCH_MAX || next_length == first_length)
    fail($sformatf("epochs of %0d and then %0d steps do not test the case", first_length, next_length));
  length = 2 * first_length + 2 * next_length;

  // Three different rewards, so an epoch that takes the wrong one shows in the weights
  foreach (reward[i]) reward[i] = gen_learn_reward(i);
  if (reward[1] == reward[0]) reward[1] = (reward[0] + 77) & 8'hFF;
  reward[2] = (reward[1] ^ 8'h80) == reward[0] ? (reward[1] + 35) & 8'hFF : reward[1] ^ 8'h80;
  $display("%s: epochs of %0d, %0d, %0d and %0d steps with rewards %0d, %0d, %0d and %0d", test_name, first_length,
           first_length, next_length, next_length, reward[0], reward[1], reward[2], reward[2]);
  learn_reg_write(REG_LEARN_REWARD, reward[0]);

  // The model runs ahead with each write placed at the epoch it must reach
  void'(model_run_start(length, 1));
  for (int k = 0; k < length; k++) begin
    longint beats[$];
    step_inputs(k, beats);
    foreach (beats[i]) model_input_beat(beats[i]);
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
  end
  learn_model_steps(first_length);
  model_reg_write(REG_LEARN_REWARD, reward[1]);
  learn_model_steps(1);
  model_reg_write(REG_LEARN_EPOCH, next_length);
  model_reg_write(REG_LEARN_REWARD, reward[2]);
  learn_model_steps(length - first_length - 1);

  // The array gets every beat up to the second epoch's first step, whose marker is held back
  for (int k = 0; k <= first_length; k++) begin
    longint beats[$];
    step_inputs(k, beats);
    foreach (beats[i]) input_beats.push_back(beats[i]);
    inputs_pending += beats.size();
    if (k < first_length) begin
      input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
      inputs_pending++;
    end
  end
  reg_write(REG_RUN, length);

  // The reward, written in the sweep that ends the first epoch. The core must still be sweeping after
  // the write was answered, or the test has not tested the case.
  learn_wait_sweep(0, 0, first_length);
  reg_write(REG_LEARN_REWARD, reward[1]);
  axi_read(tile_address(0, 0, WIN_CORE_REG + CREG_STATUS), 1, data, resp);
  if (data[0][34:33] != 2'(LEARN_PHASE_SWEEP) || data[0][31:0] != first_length)
    fail($sformatf("the sweep of step %0d ended before the reward write was answered (status %h)", first_length,
                   data[0]));

  // The epoch length and reward of the third epoch, once the root has released the second epoch's
  // first step, which cannot close before its marker is sent
  begin
    longint start = mesh_cycles;
    do begin
      reg_read(REG_STEP, value);
      if (mesh_cycles - start > max_mesh_cycles / 4) fail($sformatf("step %0d never started", first_length + 1));
    end while (value != first_length + 1);
  end
  reg_write(REG_LEARN_EPOCH, next_length);
  reg_write(REG_LEARN_REWARD, reward[2]);
  reg_read(REG_LEARN_EPOCH, value);
  if (value != model_reg_read(REG_LEARN_EPOCH)) report_error($sformatf("REG_LEARN_EPOCH reads %0d", value));
  reg_read(REG_LEARN_REWARD, value);
  if (value != model_reg_read(REG_LEARN_REWARD)) report_error($sformatf("REG_LEARN_REWARD reads %0d", value));
  reg_read(REG_STEP, value);
  if (value != first_length + 1)
    fail($sformatf("step %0d closed with its marker held back (REG_STEP %0d)", first_length + 1, value));
  input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
  inputs_pending++;
  learn_queue_array_inputs(first_length + 1, length - first_length - 1);

  wait_run_done(run);
  learn_wait_output(length);
  wait_inputs_taken("run with learning writes");
  done_steps = length;
  check_run(run, 1'b1);
  run++;
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      if (model_epoch_position(x, y) != 0) fail($sformatf("model position of (%0d,%0d) is not 0", x, y));
    end
  end
  learn_check("after the run");
  check_timing_counters("in the last step, which sweeps", 1'b0);
  if (fired == 0) report_error("no neuron fired, so the test checked little");
endtask

// Input beats of the given steps to the array alone, the model having had them
task automatic learn_queue_array_inputs(input int first, input int count);
  for (int k = first; k < first + count; k++) begin
    longint beats[$];
    step_inputs(k, beats);
    foreach (beats[i]) input_beats.push_back(beats[i]);
    input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
    inputs_pending += beats.size() + 1;
  end
endtask

initial begin
  wait (scenario_go);
  if (scenario == "learning" || scenario == "learning_stop" || scenario == "learning_disable" ||
      scenario == "learning_midrun") begin
    scenario_takers++;
    if (!LEARNING) fail("the learning scenarios need the learning build");
    case (scenario)
      "learning": learning_network_test();
      "learning_stop": learning_stop_test();
      "learning_midrun": learning_midrun_test();
      default: learning_disable_test();
    endcase
    scenario_done = 1'b1;
  end
end
