// Backdoor load and read-back of the tile memories, through the images of chw_backdoor_pkg

  import "DPI-C" function int model_peek(
    input int tile_x,
    input int tile_y,
    input int word_addr,
    output longint data
  );

  localparam int MODEL_UNKNOWN_FLAG = 4;

  // The fail task for the functions below
  function automatic void backdoor_fail(input string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "%s failed", test_name);
  endfunction

  // Memories of a tile, each with up to eight copies or parts (lanes, halves, banks, buffers, ports)
  typedef enum int {
    MEM_SYNAPSE,
    MEM_AXON_IN,
    MEM_AXON_OUT,
    MEM_STATE,
    MEM_PROFILE,
    MEM_FIRED,
    MEM_PAYLOAD,
    MEM_ACC,
    MEM_INBOX,
    MEM_INBOX_VALID,
    MEM_PRE,
    MEM_POST,
    MEM_MCAST,
    MEM_KINDS
  } backdoor_memory_e;

  localparam int unsigned MEM_PARTS = 8;
  localparam int unsigned MCAST_COPIES = PORTS;

  // Path of each memory inside the tile
  function automatic string memory_role(input backdoor_memory_e memory, input int part);
    case (memory)
      MEM_SYNAPSE: return "u_core.u_synapse.u_rows.u_synapse_sram.u_backdoor";
      MEM_AXON_IN: return "u_core.u_synapse.u_fetch.u_axon_table.u_backdoor";
      MEM_AXON_OUT: return $sformatf("u_core.u_emitter.g_half[%0d].u_table.u_backdoor", part);
      MEM_STATE: return $sformatf("u_core.u_lanes.g_lane[%0d].u_state.u_backdoor", part);
      MEM_PROFILE: return "u_core.u_backdoor.profile";
      MEM_FIRED: return "u_core.u_backdoor.fired";
      MEM_PAYLOAD: return "u_core.u_lanes.u_payload.u_backdoor";
      MEM_ACC: return $sformatf("u_core.u_acc.g_bank[%0d].u_bank.u_ram.u_backdoor", part);
      MEM_INBOX: return $sformatf("u_core.u_synapse.u_inbox.g_payload[%0d].u_payload_ram.u_backdoor", part);
      MEM_INBOX_VALID: return "u_core.u_backdoor.inbox_valid";
      MEM_PRE: return "u_core.g_learning.u_learning.u_pre.u_pre_ram.u_backdoor";
      MEM_POST: return $sformatf("u_core.u_lanes.g_post.u_post.g_lane[%0d].u_bank.u_backdoor", part);
      default: return $sformatf("u_router.g_input[%0d].router_input.table_ram.u_backdoor", part);
    endcase
  endfunction

  function automatic int memory_key(input int x, input int y, input backdoor_memory_e memory, input int part);
    return ((16 * y + x) * int'(MEM_KINDS) + int'(memory)) * MEM_PARTS + part;
  endfunction

  // Image names by tile, memory and part, from the names the backdoor instances give themselves
  string backdoor_paths[int];

  function automatic int name_index(input string path, input string scope);
    int value = -1;
    for (int i = 0; i + scope.len() <= path.len(); i++) begin
      if (path.substr(i, i + scope.len() - 1) == scope) begin
        value = 0;
        for (int k = i + scope.len(); k < path.len() && path[k] >= "0" && path[k] <= "9"; k++)
          value = 10 * value + (path[k] - "0");
        break;
      end
    end
    return value;
  endfunction

  function automatic void backdoor_index_paths();
    string tile_scope = "u_tile.";
    string by_role[string];
    foreach (chw_backdoor_pkg::shapes[path]) begin
      int x = name_index(path, "g_column[");
      int y = name_index(path, "g_row[");
      for (int i = 0; i + tile_scope.len() <= path.len(); i++) begin
        if (x >= 0 && y >= 0 && path.substr(i, i + tile_scope.len() - 1) == tile_scope) begin
          by_role[$sformatf("%0d,%0d,%s", x, y, path.substr(i + tile_scope.len(), path.len() - 1))] = path;
          break;
        end
      end
    end
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int memory = 0; memory < int'(MEM_KINDS); memory++) begin
          for (int part = 0; part < MEM_PARTS; part++) begin
            string role = $sformatf("%0d,%0d,%s", x, y, memory_role(backdoor_memory_e'(memory), part));
            if (by_role.exists(role)) backdoor_paths[memory_key(x, y, backdoor_memory_e'(memory), part)] = by_role[role];
          end
        end
      end
    end
    if (backdoor_paths.num() == 0) backdoor_fail("no memory of the array has a backdoor");
  endfunction

  // The names are indexed once, by a process of their own, after every backdoor instance has added
  // its image at time 0
  initial begin
    #1;
    backdoor_index_paths();
  end

  task automatic backdoor_fetch();
    chw_backdoor_pkg::fetch();
  endtask

  // Place of a window word: memory, part, word index and bits. The inbox's valid bit and the copies of
  // the multicast table are handled by the callers.
  typedef struct {
    backdoor_memory_e memory;
    int part;
    int index;
    int lsb;
    int width;
  } backdoor_place_t;

  function automatic bit backdoor_place(input int word, output backdoor_place_t place);
    int offset;
    place.part = 0;
    place.lsb = 0;
    place.width = MGMT_DATA_W;
    if (word >= WIN_SYNAPSE && word < WIN_SYNAPSE + WIN_SYNAPSE_WORDS) begin
      offset = word - WIN_SYNAPSE;
      place.memory = MEM_SYNAPSE;
      place.index = offset / 4;
      place.lsb = MGMT_DATA_W * (offset % 4);
    end else if (word >= WIN_AXON_IN && word < WIN_AXON_IN + WIN_AXON_IN_WORDS) begin
      place.memory = MEM_AXON_IN;
      place.index = word - WIN_AXON_IN;
    end else if (word >= WIN_AXON_OUT && word < WIN_AXON_OUT + WIN_AXON_OUT_WORDS) begin
      offset = word - WIN_AXON_OUT;
      place.memory = MEM_AXON_OUT;
      place.part = offset % 2;
      place.index = offset / 2;
    end else if (word >= WIN_STATE && word < WIN_STATE + WIN_STATE_WORDS) begin
      offset = word - WIN_STATE;
      place.memory = MEM_STATE;
      place.part = offset % LANES;
      place.index = offset / LANES;
    end else if (word >= WIN_PROFILE && word < WIN_PROFILE + WIN_PROFILE_WORDS) begin
      place.memory = MEM_PROFILE;
      place.index = word - WIN_PROFILE;
    end else if (word >= WIN_FIRED && word < WIN_FIRED + WIN_FIRED_WORDS) begin
      place.memory = MEM_FIRED;
      place.index = word - WIN_FIRED;
    end else if (word >= WIN_FIRED_PAYLOAD && word < WIN_FIRED_PAYLOAD + WIN_FIRED_PAYLOAD_WORDS) begin
      offset = word - WIN_FIRED_PAYLOAD;
      place.memory = MEM_PAYLOAD;
      place.index = offset / LANES;
      place.lsb = PAYLOAD_W * (offset % LANES);
      place.width = PAYLOAD_W;
    end else if (word >= WIN_ACC && word < WIN_ACC + WIN_ACC_WORDS) begin
      // Neuron n's four words are in bank (n + n div 8) mod 8
      offset = word - WIN_ACC;
      place.memory = MEM_ACC;
      place.part = (offset / 4 + offset / (4 * LANES)) % LANES;
      place.index = (offset / (4 * LANES)) * 4 + offset % 4;
    end else if (word >= WIN_INBOX && word < WIN_INBOX + WIN_INBOX_WORDS) begin
      offset = word - WIN_INBOX;
      place.memory = MEM_INBOX;
      place.part = offset / AXONS;
      place.index = offset % AXONS;
      place.width = PAYLOAD_W;
    end else if (LEARNING && word >= WIN_PRE_TRACE && word < WIN_PRE_TRACE + WIN_PRE_TRACE_WORDS) begin
      offset = word - WIN_PRE_TRACE;
      place.memory = MEM_PRE;
      place.index = offset / 16;
      place.lsb = $bits(chw_trace_t) * (offset % 16);
      place.width = $bits(chw_trace_t);
    end else if (LEARNING && word >= WIN_POST_TRACE && word < WIN_POST_TRACE + WIN_POST_TRACE_WORDS) begin
      offset = word - WIN_POST_TRACE;
      place.memory = MEM_POST;
      place.part = offset % LANES;
      place.index = offset / LANES;
      place.width = $bits(chw_trace_t);
    end else if (word >= WIN_MCAST && word < WIN_MCAST + WIN_MCAST_WORDS) begin
      place.memory = MEM_MCAST;
      place.part = PORT_L;
      place.index = word - WIN_MCAST;
      place.width = $bits(chw_mcast_row_t);
    end else begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string backdoor_path(input int x, input int y, input backdoor_place_t place);
    int key = memory_key(x, y, place.memory, place.part);
    if (!backdoor_paths.exists(key))
      backdoor_fail($sformatf("tile (%0d,%0d) has no backdoor at %s", x, y, memory_role(place.memory, place.part)));
    return backdoor_paths[key];
  endfunction

  function automatic logic [MGMT_DATA_W-1:0] image_bits(input int x, input int y, input backdoor_place_t place);
    chw_backdoor_pkg::image_word_t image = chw_backdoor_pkg::images[backdoor_path(x, y, place)][place.index];
    logic [MGMT_DATA_W-1:0] mask = place.width < MGMT_DATA_W ? (64'd1 << place.width) - 1 : '1;
    return MGMT_DATA_W'(image >> place.lsb) & mask;
  endfunction

  function automatic void set_image_bits(input int x, input int y, input backdoor_place_t place,
                                         input logic [MGMT_DATA_W-1:0] value);
    string path = backdoor_path(x, y, place);
    chw_backdoor_pkg::image_word_t mask = place.width < MGMT_DATA_W ? (64'd1 << place.width) - 1 : {64{1'b1}};
    chw_backdoor_pkg::image_word_t bits = chw_backdoor_pkg::image_word_t'(value) & mask;
    chw_backdoor_pkg::images[path][place.index] = (chw_backdoor_pkg::images[path][place.index] & ~(mask << place.lsb)) |
        (bits << place.lsb);
    chw_backdoor_pkg::dirty[path] = 1'b1;
  endfunction

  // A window word from the images, as a read of the window returns it
  function automatic logic [MGMT_DATA_W-1:0] backdoor_peek(input int x, input int y, input int word);
    backdoor_place_t place;
    logic [MGMT_DATA_W-1:0] value;
    if (!backdoor_place(word, place)) backdoor_fail($sformatf("word %h has no backdoor", word));
    value = image_bits(x, y, place);
    if (place.memory == MEM_INBOX) begin
      logic valid;
      place.memory = MEM_INBOX_VALID;
      place.part = 0;
      place.index = word - WIN_INBOX;
      place.width = 1;
      valid = image_bits(x, y, place) [0];
      value = valid === 1'b1 ? {54'd0, 1'b1, value[PAYLOAD_W-1:0]} : valid === 1'b0 ? '0 : 'x;
    end
    return value;
  endfunction

  // A whole-word write as the window applies it
  function automatic void backdoor_poke(input int x, input int y, input int word, input logic [MGMT_DATA_W-1:0] value);
    backdoor_place_t place;
    if (!backdoor_place(word, place)) backdoor_fail($sformatf("word %h has no backdoor", word));
    if (place.memory == MEM_PROFILE && place.index % 2 == 1) value = MGMT_DATA_W'(value[STATE_W-1:0]);
    if (place.memory == MEM_MCAST) begin
      for (int port = 0; port < MCAST_COPIES; port++) begin
        place.part = port;
        set_image_bits(x, y, place, value);
      end
    end else begin
      set_image_bits(x, y, place, value);
    end
    if (place.memory == MEM_INBOX) begin
      place.memory = MEM_INBOX_VALID;
      place.part = 0;
      place.index = word - WIN_INBOX;
      place.width = 1;
      set_image_bits(x, y, place, MGMT_DATA_W'(value[PAYLOAD_W]));
    end
  endfunction

  // The backdoor stands in for a window access only where the window would serve it: a memory word
  // of the router, or of a core whose written enable is set and that is out of reset
  function automatic bit backdoor_serves(input int x, input int y, input int word);
    backdoor_place_t place;
    if (!backdoor_place(word, place)) return 1'b0;
    if (word >= WIN_ROUTER) return 1'b1;
    return backdoor_serves_core(x, y);
  endfunction

  function automatic bit backdoor_serves_core(input int x, input int y);
    longint control;
    void'(model_peek(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, control));
    if (control[0] != 1'b1) return 1'b0;
    void'(model_peek(x, y, WIN_TILE_CTRL + TCTL_STATUS, control));
    return control[32] == 1'b0;
  endfunction

  // Writes the words of a list that the backdoor serves into the model and the memories, and leaves
  // the others, in their order, for the window. Once a tile has an init command or an enable for the
  // window, the rest of its words follow them there, because the window applies them after every
  // backdoor write.
  function automatic void backdoor_split_list(input int list_x[$], input int list_y[$], input int list_word[$],
                                              input longint list_data[$], output int front_x[$],
                                              output int front_y[$], output int front_word[$],
                                              output longint front_data[$]);
    int served = 0;
    bit tile_in_window[int];
    foreach (list_data[i]) begin
      int tile = 16 * list_y[i] + list_x[i];
      if (list_word[i] == WIN_CORE_REG + CREG_COMMAND || list_word[i] == WIN_TILE_CTRL + TCTL_CORE_ENABLE)
        tile_in_window[tile] = 1'b1;
      if (!tile_in_window.exists(tile) && backdoor_serves(list_x[i], list_y[i], list_word[i])) begin
        int status = model_write(list_x[i], list_y[i], list_word[i], list_data[i], 8'hFF);
        if (status != MGMT_OK)
          backdoor_fail($sformatf("model refuses backdoor word %h of (%0d,%0d): %0d", list_word[i], list_x[i], list_y[i], status));
        backdoor_poke(list_x[i], list_y[i], list_word[i], list_data[i]);
        served++;
      end else begin
        front_x.push_back(list_x[i]);
        front_y.push_back(list_y[i]);
        front_word.push_back(list_word[i]);
        front_data.push_back(list_data[i]);
      end
    end
    $display("%s: %0d words written by the backdoor, %0d left for the window", test_name, served, front_data.size());
  endfunction

  // Compares words of one tile with the model, from images fetched by the caller. The copies of the
  // multicast table must all equal the model.
  function automatic int backdoor_compare(input int x, input int y, input int word, input int words,
                                          input string what);
    int mismatches = 0;
    for (int i = 0; i < words; i++) begin
      longint expected;
      logic [MGMT_DATA_W-1:0] value;
      int status = model_peek(x, y, word + i, expected);
      if ((status & 3) != MGMT_OK) begin
        report_error($sformatf("%s (%0d,%0d) word %h: the model has no such word", what, x, y, word + i));
        mismatches++;
        continue;
      end
      value = backdoor_peek(x, y, word + i);
      if (capture_reads && (what.substr(0, 4) == "fired" || what == "neuron state")) captured.push_back(value);
      if ((status & MODEL_UNKNOWN_FLAG) != 0) continue;
      if (value !== MGMT_DATA_W'(expected)) begin
        mismatches++;
        report_error($sformatf("%s (%0d,%0d) word %h is %h by the backdoor, model %h", what, x, y, word + i, value,
                               expected));
      end
      if (word + i >= WIN_MCAST && word + i < WIN_MCAST + WIN_MCAST_WORDS) begin
        backdoor_place_t place;
        void'(backdoor_place(word + i, place));
        for (int port = 0; port < MCAST_COPIES; port++) begin
          logic [MGMT_DATA_W-1:0] copy;
          place.part = port;
          copy = image_bits(x, y, place);
          if (copy !== MGMT_DATA_W'(expected)) begin
            mismatches++;
            report_error($sformatf("%s (%0d,%0d) row %0d of input %0d is %h, model %h", what, x, y,
                                   word + i - WIN_MCAST, port, copy, expected));
          end
        end
      end
    end
    if (mismatches != 0) $display("%s: %s of (%0d,%0d): %0d mismatches by the backdoor", test_name, what, x, y, mismatches);
    return mismatches;
  endfunction

  // Every memory of every tile whose backdoor serves it, against the model
  localparam int unsigned BACKDOOR_BLOCKS = 12;

  int backdoor_block_base[BACKDOOR_BLOCKS] = '{
      WIN_SYNAPSE,
      WIN_AXON_IN,
      WIN_AXON_OUT,
      WIN_STATE,
      WIN_PROFILE,
      WIN_FIRED,
      WIN_FIRED_PAYLOAD,
      WIN_ACC,
      WIN_INBOX,
      WIN_PRE_TRACE,
      WIN_POST_TRACE,
      WIN_MCAST
  };
  int backdoor_block_words[BACKDOOR_BLOCKS] = '{
      WIN_SYNAPSE_WORDS,
      WIN_AXON_IN_WORDS,
      WIN_AXON_OUT_WORDS,
      WIN_STATE_WORDS,
      WIN_PROFILE_WORDS,
      WIN_FIRED_WORDS,
      WIN_FIRED_PAYLOAD_WORDS,
      WIN_ACC_WORDS,
      WIN_INBOX_WORDS,
      WIN_PRE_TRACE_WORDS,
      WIN_POST_TRACE_WORDS,
      WIN_MCAST_WORDS
  };
  string backdoor_block_names[BACKDOOR_BLOCKS] = '{
      "synapse memory",
      "input axon table",
      "output axon table",
      "neuron state",
      "profiles",
      "fired bitmap",
      "fired payloads",
      "accumulators",
      "inbox",
      "pre traces",
      "post traces",
      "multicast table"
  };

  function automatic void backdoor_compare_memories(input string when);
    int mismatches = 0;
    int words = 0;
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int b = 0; b < BACKDOOR_BLOCKS; b++) begin
          if (!backdoor_serves(x, y, backdoor_block_base[b])) continue;
          mismatches += backdoor_compare(x, y, backdoor_block_base[b], backdoor_block_words[b],
                                         {backdoor_block_names[b], " ", when});
          words += backdoor_block_words[b];
        end
      end
    end
    $display("%s: %0d memory words compared by the backdoor %s, %0d mismatches", test_name, words, when, mismatches);
  endfunction

  // Backdoor server
  // Each call of a task that waits is inlined in Verilator with all it calls, so the tests post their
  // backdoor work to this one process, and the tasks they call only post it and wait.
  typedef enum int {
    BACKDOOR_CHECK_WORDS,
    BACKDOOR_WRITE_LIST,
    BACKDOOR_CHECK_MEMORIES
  } backdoor_job_e;

  backdoor_job_e backdoor_job;
  int backdoor_job_x;
  int backdoor_job_y;
  int backdoor_job_word;
  int backdoor_job_words;
  string backdoor_job_what;
  bit backdoor_job_window;
  int backdoor_job_list_x[$];
  int backdoor_job_list_y[$];
  int backdoor_job_list_word[$];
  longint backdoor_job_list_data[$];
  int backdoor_front_x[$];
  int backdoor_front_y[$];
  int backdoor_front_word[$];
  longint backdoor_front_data[$];
  int backdoor_jobs_posted = 0;
  int backdoor_jobs_done = 0;

  initial begin
    forever begin
      wait (backdoor_jobs_posted != backdoor_jobs_done);
      case (backdoor_job)
        BACKDOOR_CHECK_WORDS: begin
          backdoor_job_window = !backdoor_serves(backdoor_job_x, backdoor_job_y, backdoor_job_word);
          if (!backdoor_job_window)
            void'(backdoor_compare(backdoor_job_x, backdoor_job_y, backdoor_job_word, backdoor_job_words,
                                   backdoor_job_what));
        end
        BACKDOOR_WRITE_LIST: begin
          chw_backdoor_pkg::fetch();
          backdoor_split_list(backdoor_job_list_x, backdoor_job_list_y, backdoor_job_list_word, backdoor_job_list_data,
                              backdoor_front_x, backdoor_front_y, backdoor_front_word, backdoor_front_data);
          chw_backdoor_pkg::store();
        end
        default: begin
          chw_backdoor_pkg::fetch();
          backdoor_compare_memories(backdoor_job_what);
        end
      endcase
      backdoor_jobs_done++;
    end
  end

  task automatic backdoor_run_job(input backdoor_job_e job);
    backdoor_job = job;
    backdoor_jobs_posted++;
    wait (backdoor_jobs_done == backdoor_jobs_posted);
  endtask

  // Compares words of one tile from the images the caller fetched, where the backdoor serves them;
  // window is set where it does not
  task automatic backdoor_check_words(input int x, input int y, input int word, input int words, input string what,
                                      output bit window);
    backdoor_job_x = x;
    backdoor_job_y = y;
    backdoor_job_word = word;
    backdoor_job_words = words;
    backdoor_job_what = what;
    backdoor_run_job(BACKDOOR_CHECK_WORDS);
    window = backdoor_job_window;
  endtask

  task automatic backdoor_write_list(input int list_x[$], input int list_y[$], input int list_word[$],
                                     input longint list_data[$], output int front_x[$], output int front_y[$],
                                     output int front_word[$], output longint front_data[$]);
    backdoor_job_list_x = list_x;
    backdoor_job_list_y = list_y;
    backdoor_job_list_word = list_word;
    backdoor_job_list_data = list_data;
    backdoor_run_job(BACKDOOR_WRITE_LIST);
    front_x = backdoor_front_x;
    front_y = backdoor_front_y;
    front_word = backdoor_front_word;
    front_data = backdoor_front_data;
  endtask

  task automatic backdoor_check_memories(input string when);
    backdoor_job_what = when;
    backdoor_run_job(BACKDOOR_CHECK_MEMORIES);
  endtask
