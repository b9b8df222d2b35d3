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
// Axons above the generator's never spike, so the window samples their traces at the end of the window
// only, unless full is set and +learn_full_traces=1 asks for all 4,096 words of every core. The
// backdoor compares all of them.
task automatic learn_check(input string when, input bit full = 1'b1);
  int errors_before = errors;
  if (backdoor != 0) backdoor_fetch();
  foreach (learn_run_word[i]) begin
    queue_memory_check(learn_run_x[i], learn_run_y[i], WIN_SYNAPSE + learn_run_word[i], learn_run_words[i],
                       {"synapse memory ", when});
  end
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      if ((full && learn_full_traces != 0) || (backdoor != 0 && backdoor_serves_core(x, y))) begin
        queue_memory_check(x, y, WIN_PRE_TRACE, AXONS, {"pre traces ", when});
      end else begin
        queue_tile_check(x, y, WIN_PRE_TRACE, learn_axons, {"pre traces ", when}, bulk_beats);
        queue_tile_check(x, y, WIN_PRE_TRACE + AXONS - 64, 64, {"pre traces ", when}, bulk_beats);
      end
      queue_memory_check(x, y, WIN_POST_TRACE, NEURONS, {"post traces ", when});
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

// Writes racing the release that ends an epoch
// Each trial runs to the end of the epoch in progress and on into the next one. The end-of-step beat
// of the epoch's last step is held back, so the root cannot release the next epoch until the test sends
// it, and the writes of REG_LEARN_REWARD and REG_LEARN_EPOCH fall before that beat is taken, between it
// and the release reaching the host, or after. The new epoch takes each value or the old one, so the
// model is rebuilt from the start once per outcome and the state read from the array picks the outcome.
// A trial stops at the first sweep that any outcome makes, so its spikes and router delivery sets are the
// same under every outcome of that trial. They depend on the outcomes of the earlier trials, which the
// model carries as matched. check_run compares them at the end of each trial with those of the first
// outcome, and a digest of each rebuild's sets shows that the matched outcome has the same.
localparam int RACE_BEFORE = -1;
localparam int RACE_AFTER = -2;

// Model part of each trial, kept for the rebuilds
int race_first[$];
int race_closing[$];
int race_opening[$];
int race_offset[$];
int race_value[$];
int race_early[$];
int race_start_epoch;
int race_start_reward;

// Digest of the router delivery sets of the last trial the model ran
longint race_trial_digest;

// Words compared after each trial
int race_word_x[$];
int race_word_y[$];
int race_word[$];

// The model's steps of trial t, with its first `early` writes placed before the release that opens the
// new epoch and the others after the run
task automatic race_model_trial(input int t, input int early, input bit live);
  int length = race_closing[t] + race_opening[t];
  void'(model_run_start(length, 1));
  for (int k = 0; k < length; k++) begin
    longint beats[$];
    int step;
    if (k == race_closing[t]) begin
      for (int w = 0; w < early; w++) model_reg_write(race_offset[2*t+w], race_value[2*t+w]);
    end
    step_inputs(race_first[t] + k, beats);
    foreach (beats[i]) model_input_beat(beats[i]);
    model_input_beat(64'(BEAT_END_OF_STEP) << 62);
    step = model_run_step();
    if (model_step_status() != 0)
      fail($sformatf("the model cannot close step %0d (status %0d)", step, model_step_status()));
    if (live) begin
      outputs += model_output_count(step);
      for (int y = 0; y < MESH_Y; y++) begin
        for (int x = 0; x < MESH_X; x++) fired += model_step_fired(x, y);
      end
    end
  end
  for (int w = early; w < 2; w++) model_reg_write(race_offset[2*t+w], race_value[2*t+w]);
endtask

// The model from its reset, through the configuration and every trial up to t, trial t with `early`
// writes before its release
task automatic race_model_rebuild(input int t, input int early);
  model_reset(MESH_X, MESH_Y, LEARNING);
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      void'(model_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, longint'(gen_core_enabled(x, y) != 0), 8'hFF));
    end
  end
  for (int index = 0; index < gen_write_count(); index++) begin
    int x;
    int y;
    int word;
    longint data;
    gen_get_write(index, x, y, word, data);
    void'(model_write(x, y, word, data, 8'hFF));
  end
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) void'(model_write(x, y, WIN_CORE_REG + CREG_COMMAND, 64'd1, 8'hFF));
  end
  model_reg_write(REG_LEARN_EPOCH, race_start_epoch);
  model_reg_write(REG_LEARN_REWARD, race_start_reward);
  for (int i = 0; i < t; i++) race_model_trial(i, race_early[i], 1'b0);
  race_trial_digest = model_delivery_digest();
  race_model_trial(t, early, 1'b0);
  race_trial_digest = model_delivery_digest() - race_trial_digest;

  // The replay's deliveries were compared when the array ran them, so the next trial is checked alone
  model_discard_deliveries();
endtask

// The synapse words in use and the traces that learn_check compares, as addresses
task automatic race_words();
  foreach (learn_run_word[i]) begin
    for (int w = 0; w < learn_run_words[i]; w++) begin
      race_word_x.push_back(learn_run_x[i]);
      race_word_y.push_back(learn_run_y[i]);
      race_word.push_back(WIN_SYNAPSE + learn_run_word[i] + w);
    end
  end
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      for (int a = 0; a < AXONS; a++) begin
        if (a < learn_axons || a >= AXONS - 64) begin
          race_word_x.push_back(x);
          race_word_y.push_back(y);
          race_word.push_back(WIN_PRE_TRACE + a);
        end
      end
      for (int n = 0; n < NEURONS; n++) begin
        race_word_x.push_back(x);
        race_word_y.push_back(y);
        race_word.push_back(WIN_POST_TRACE + n);
      end
    end
  end
endtask

// Reads every compared word from the array, through the backdoor where it serves the word, or in
// bursts of consecutive words
task automatic race_capture(output longint data[$]);
  int index = 0;
  data.delete();
  if (backdoor != 0) backdoor_fetch();
  while (index < race_word.size()) begin
    int x = race_word_x[index];
    int y = race_word_y[index];
    int word = race_word[index];
    int words = 1;
    longint burst[$];
    logic [1:0] resp[$];
    if (backdoor != 0 && backdoor_serves(x, y, word)) begin
      data.push_back(longint'(backdoor_peek(x, y, word)));
      index++;
      continue;
    end
    while (index + words < race_word.size() && race_word_x[index+words] == x &&
           race_word_y[index+words] == y && race_word[index+words] == word + words &&
           words < burst_beats(word, 256))
      words++;
    axi_read(tile_address(x, y, word), words, burst, resp);
    foreach (burst[i]) begin
      if (resp[i] != AXI_RESP_OKAY)
        report_error($sformatf("learning state (%0d,%0d) word %h answers %0d", x, y, word + i, resp[i]));
      data.push_back(burst[i]);
    end
    index += words;
  end
endtask

function automatic int race_mismatches(input longint data[$]);
  int mismatches = 0;
  foreach (race_word[i]) begin
    longint expected;
    int status = model_read(race_word_x[i], race_word_y[i], race_word[i], expected);
    if ((status & 7) != MGMT_OK || data[i] != expected) mismatches++;
  end
  return mismatches;
endfunction

function automatic string race_outcome_name(input int t, input int early);
  string first = race_offset[2*t] == REG_LEARN_EPOCH ? "epoch length" : "reward";
  string second = race_offset[2*t+1] == REG_LEARN_EPOCH ? "epoch length" : "reward";
  case (early)
    2: return "both values in the new epoch";
    1: return $sformatf("the %s in the new epoch and the %s in the one after", first, second);
    default: return "both values from the epoch after the new one";
  endcase
endfunction

// One write of the trial, with the host cycles at which it was issued and answered
task automatic race_write(input int t, input int w, output longint issued, output longint answered);
  issued = host_cycles;
  reg_write(12'(race_offset[2*t+w]), race_value[2*t+w]);
  answered = host_cycles;
endtask

task automatic learning_race_test();
  int trials;
  int gap = 0;
  int epoch_register;
  int reward_register;
  int epoch_latched;
  longint data[$];

  if (!$value$plusargs("race_trials=%d", trials)) trials = 7;
  if (trials < 3) fail("a race needs a trial before, at and after the release");
  learn_configure();
  race_start_epoch = learn_epoch_length;
  race_start_reward = 8'h40 + (gen_learn_reward(0) & 8'h3F);
  if (race_start_epoch < 1 || race_start_epoch > 2) fail("the race alternates epochs of 1 and 2 steps");
  learn_reg_write(REG_LEARN_REWARD, race_start_reward);
  epoch_register = race_start_epoch;
  reward_register = race_start_reward;
  epoch_latched = race_start_epoch;
  race_words();

  for (int t = 0; t < trials; t++) begin
    int kind;
    int position = model_epoch_position(0, 0);
    int new_epoch = 3 - epoch_register;
    int new_reward = reward_register[7] ? 8'h40 + (gen_learn_reward(t + 1) & 8'h3F) :
        8'h81 + (gen_learn_reward(t + 1) & 8'h3F);
    int allowed[3];
    longint outcome_digest[3];
    longint live_digest;
    int matched[$];
    int chosen;
    int length;
    int closing_steps;
    longint issued[2];
    longint answered[2];
    longint marker_taken = -1;
    longint release_seen = -1;
    longint start;
    longint value;
    string kind_name;
    bit epoch_first;

    // Offsets: before the marker, then spread over the gap between marker and release, then after
    kind = t == 0 ? RACE_BEFORE : t == trials - 1 ? RACE_AFTER : gap * (t - 1) / (trials > 3 ? trials - 3 : 1);
    kind_name = kind == RACE_BEFORE ? "before the marker" : kind == RACE_AFTER ? "after the release" :
        $sformatf("%0d host cycles after the marker", kind);

    // A longer epoch gets the reward written first and a shorter one its length, so that every outcome is
    // told apart where the first of them sweeps, and the run stops there with one output stream for all
    race_first.push_back(done_steps);
    race_closing.push_back((position == 0 ? epoch_register : epoch_latched) - position);
    race_opening.push_back(new_epoch < epoch_register ? new_epoch : epoch_register);
    if (new_epoch > epoch_register) begin
      race_offset.push_back(int'(REG_LEARN_REWARD));
      race_value.push_back(new_reward);
      race_offset.push_back(int'(REG_LEARN_EPOCH));
      race_value.push_back(new_epoch);
    end else begin
      race_offset.push_back(int'(REG_LEARN_EPOCH));
      race_value.push_back(new_epoch);
      race_offset.push_back(int'(REG_LEARN_REWARD));
      race_value.push_back(new_reward);
    end
    epoch_first = race_offset[2*t] == REG_LEARN_EPOCH;
    race_early.push_back(2);
    closing_steps = race_closing[t];
    length = race_closing[t] + race_opening[t];
    if (done_steps + length > steps) fail($sformatf("trial %0d needs more than %0d steps", t, steps));

    // The model runs ahead with one outcome, whose output stream every outcome shares
    live_digest = model_delivery_digest();
    race_model_trial(t, 2, 1'b1);
    live_digest = model_delivery_digest() - live_digest;

    // Every beat up to the epoch's last step, whose marker is held back
    for (int k = 0; k < closing_steps; k++) begin
      longint beats[$];
      step_inputs(done_steps + k, beats);
      foreach (beats[i]) input_beats.push_back(beats[i]);
      inputs_pending += beats.size();
      if (k < closing_steps - 1) begin
        input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
        inputs_pending++;
      end
    end
    reg_write(REG_RUN, length);
    start = mesh_cycles;
    while (!(inputs_pending == 0 && s_axis_tready)) begin
      @(posedge clk_host);
      if (mesh_cycles - start > max_mesh_cycles / 4)
        fail($sformatf("trial %0d: step %0d never took its inputs", t, done_steps + closing_steps));
    end

    // Every core done with the step and its sweep, so the marker is the last thing the root waits for
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        longint status[$];
        logic [1:0] resp[$];
        do begin
          axi_read(tile_address(x, y, WIN_CORE_REG + CREG_STATUS), 1, status, resp);
          if (mesh_cycles - start > max_mesh_cycles / 4)
            fail($sformatf("trial %0d: core (%0d,%0d) never reported done for step %0d", t, x, y,
                           done_steps + closing_steps));
        end while (!(status[0][35] && status[0][31:0] == done_steps + closing_steps));
      end
    end

    // The marker and the two writes, with the marker and the release timed at the input stream
    fork
      begin
        do @(posedge clk_host); while (!(s_axis_tvalid && s_axis_tready));
        marker_taken = host_cycles;
        do @(posedge clk_host); while (!s_axis_tready);
        release_seen = host_cycles;
      end
      begin
        if (kind == RACE_BEFORE) begin
          race_write(t, 0, issued[0], answered[0]);
          race_write(t, 1, issued[1], answered[1]);
          repeat (2) @(posedge clk_host);
        end
        input_beats.push_back(64'(BEAT_END_OF_STEP) << 62);
        inputs_pending++;
        if (kind == RACE_AFTER) begin
          wait (release_seen >= 0);
          repeat (2) @(posedge clk_host);
        end else begin
          repeat (kind > 0 ? kind : 0) @(posedge clk_host);
        end
        if (kind != RACE_BEFORE) begin
          race_write(t, 0, issued[0], answered[0]);
          race_write(t, 1, issued[1], answered[1]);
        end
      end
    join
    if (t == 0) gap = int'(release_seen - marker_taken);
    learn_queue_array_inputs(done_steps + closing_steps, race_opening[t]);

    wait_run_done(run);
    learn_wait_output(done_steps + length);
    wait_inputs_taken($sformatf("trial %0d", t));
    done_steps += length;
    check_run(run, 1'b0);
    run++;
    reg_read(REG_LEARN_EPOCH, value);
    if (value != new_epoch) report_error($sformatf("REG_LEARN_EPOCH reads %0d, %0d written", value, new_epoch));
    reg_read(REG_LEARN_REWARD, value);
    if (value != new_reward) report_error($sformatf("REG_LEARN_REWARD reads %0d, %0d written", value, new_reward));

    // Outcomes the interface document allows: a write answered before the marker was taken reaches the
    // new epoch, one issued after the release reached the host does not, and the first write reaches
    // the root no later than the second
    for (int early = 0; early <= 2; early++) begin
      allowed[early] = 1;
      for (int w = 0; w < 2; w++) begin
        if (w < early ? issued[w] > release_seen : answered[w] < marker_taken) allowed[early] = 0;
      end
    end
    $display("%s: trial %0d, writes %s: marker taken at host cycle %0d, release seen at %0d, writes issued at %0d and %0d, answered at %0d and %0d",
             test_name, t, kind_name, marker_taken, release_seen, issued[0], issued[1], answered[0],
             answered[1]);

    // The state read once, against each outcome
    race_capture(data);
    for (int early = 2; early >= 0; early--) begin
      if (early != 2) race_model_rebuild(t, early);
      outcome_digest[early] = early == 2 ? live_digest : race_trial_digest;
      if (race_mismatches(data) == 0) matched.push_back(early);
    end
    if (matched.size() == 0) begin
      chosen = allowed[2] ? 2 : allowed[1] ? 1 : 0;
      race_model_rebuild(t, chosen);
      report_error($sformatf("trial %0d: the learning state matches no outcome; compared with %s", t,
                             race_outcome_name(t, chosen)));
      learn_check($sformatf("after trial %0d", t));
      fail($sformatf("trial %0d with writes %s", t, kind_name));
    end
    chosen = -1;
    foreach (matched[i]) begin
      if (chosen < 0 && allowed[matched[i]]) chosen = matched[i];
    end
    if (chosen < 0) begin
      chosen = matched[0];
      report_error($sformatf("trial %0d: %s, which the interface document does not allow for these writes", t,
                             race_outcome_name(t, chosen)));
    end
    if (matched.size() > 1) begin
      // Outcomes that differ only in the reward of an epoch whose sweep saw no difference leave the same
      // state and the same future; outcomes that differ in the epoch length do not.
      bit epoch_differs = 1'b0;
      foreach (matched[i]) begin
        if ((epoch_first ? matched[i] >= 1 : matched[i] == 2) != (epoch_first ? chosen >= 1 : chosen == 2))
          epoch_differs = 1'b1;
      end
      if (epoch_differs) fail($sformatf("trial %0d: outcomes with different epoch lengths leave the same state", t));
      $display("%s: trial %0d: %0d outcomes leave the same state", test_name, t, matched.size());
    end
    $display("%s: trial %0d saw %s", test_name, t, race_outcome_name(t, chosen));

    // check_run compared the delivery sets with those of the first outcome, so the matched one must
    // have the same sets
    if (outcome_digest[chosen] != live_digest)
      report_error($sformatf("trial %0d: the router delivery sets of %s differ from those checked", t,
                             race_outcome_name(t, chosen)));
    race_early[t] = chosen;
    if (chosen != 0) race_model_rebuild(t, chosen);

    // The epoch that the release opened, as the outcome has it
    if (epoch_first ? chosen >= 1 : chosen == 2) epoch_latched = new_epoch;
    else epoch_latched = epoch_register;
    epoch_register = new_epoch;
    reward_register = new_reward;
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        if (model_epoch_position(x, y) != model_epoch_position(0, 0))
          fail($sformatf("model position of (%0d,%0d) differs from (0,0)", x, y));
      end
    end
  end
  if (fired == 0) report_error("no neuron fired, so the test checked little");
endtask

initial begin
  wait (scenario_go);
  if (scenario == "learning" || scenario == "learning_stop" || scenario == "learning_disable" ||
      scenario == "learning_midrun" || scenario == "learning_race") begin
    scenario_takers++;
    if (!LEARNING) fail("the learning scenarios need the learning build");
    case (scenario)
      "learning": learning_network_test();
      "learning_stop": learning_stop_test();
      "learning_midrun": learning_midrun_test();
      "learning_race": learning_race_test();
      default: learning_disable_test();
    endcase
    scenario_done = 1'b1;
  end
end
