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
// Axons above the generator's never spike, so their traces are sampled at the end of the window only.
task automatic learn_check(input string when);
  int errors_before = errors;
  foreach (learn_run_word[i]) begin
    tile_check(learn_run_x[i], learn_run_y[i], WIN_SYNAPSE + learn_run_word[i], learn_run_words[i],
               {"synapse memory ", when});
  end
  for (int y = 0; y < MESH_Y; y++) begin
    for (int x = 0; x < MESH_X; x++) begin
      tile_check(x, y, WIN_PRE_TRACE, learn_axons, {"pre traces ", when});
      tile_check(x, y, WIN_PRE_TRACE + AXONS - 64, 64, {"pre traces ", when});
      tile_check(x, y, WIN_POST_TRACE, NEURONS, {"post traces ", when});
      tile_check(x, y, WIN_CORE_REG + CREG_LEARN_CONFIG, 1, {"learning configuration ", when});
    end
  end
  if (errors != errors_before) $display("%s: %0d errors %s", test_name, errors - errors_before, when);
endtask

// One run per epoch, each with its own reward. The state is read at the end of every state_every runs.
task automatic learning_network_test();
  int epochs;
  learn_configure();
  epochs = steps / learn_epoch_length;
  if (epochs < 2) fail($sformatf("%0d steps hold fewer than two epochs of %0d", steps, learn_epoch_length));
  for (int e = 0; e < epochs; e++) begin
    learn_reg_write(REG_LEARN_REWARD, gen_learn_reward(e));
    run_steps(learn_epoch_length, learn_epoch_length, state_every);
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

initial begin
  wait (scenario_go);
  if (scenario == "learning" || scenario == "learning_stop" || scenario == "learning_disable") begin
    scenario_takers++;
    if (!LEARNING) fail("the learning scenarios need the learning build");
    case (scenario)
      "learning": learning_network_test();
      "learning_stop": learning_stop_test();
      default: learning_disable_test();
    endcase
    scenario_done = 1'b1;
  end
end
