// Spare bits of every block read before any write after power-on

  // Bits that must read 0 in a word of a tile window. Words that keep whole 64-bit values give 0 and
  // set whole, and so do the accumulators and the fired bitmap, whose fields fill the word.
  function automatic longint tile_spare_mask(input int word, output bit whole);
    whole = 1'b0;
    if (word < WIN_STATE + WIN_STATE_WORDS) begin
      whole = 1'b1;
      return 64'd0;
    end
    if (word >= WIN_PROFILE && word < WIN_PROFILE + WIN_PROFILE_WORDS)
      return word % 2 == 1 ? ~64'h7FFF_FFFF : 64'd0;
    if (word >= WIN_CORE_REG && word < WIN_CORE_REG + WIN_CORE_REG_WORDS) begin
      case (word - WIN_CORE_REG)
        CREG_COMMAND: return ~64'd0;
        CREG_STATUS: return ~64'hF_FFFF_FFFF;
        CREG_LEARN_CONFIG: return ~64'hFFF_FFFF;
        default: return ~64'hFFFF_FFFF;
      endcase
    end
    if (word >= WIN_FIRED_PAYLOAD && word < WIN_FIRED_PAYLOAD + WIN_FIRED_PAYLOAD_WORDS) return ~64'h1FF;
    if (word >= WIN_INBOX && word < WIN_INBOX + WIN_INBOX_WORDS) return ~64'h3FF;
    if (word >= WIN_PRE_TRACE && word < WIN_POST_TRACE + WIN_POST_TRACE_WORDS) return ~64'hFFFF;
    if (word >= WIN_MCAST && word < WIN_MCAST + WIN_MCAST_WORDS) return ~64'hFFFF_FFFF_FFFF;
    if (word >= WIN_ROUTER_COUNT && word < WIN_ROUTER_COUNT + WIN_ROUTER_COUNT_WORDS) return ~64'hFFFF_FFFF;
    if (word >= WIN_TILE_CTRL && word < WIN_TILE_CTRL + WIN_TILE_CTRL_WORDS) begin
      case (word - WIN_TILE_CTRL)
        TCTL_CORE_ENABLE: return ~64'h3;
        TCTL_STATUS: return ~64'h3_FFFF_FFFF;
        default: return ~64'hFFFF_FFFF;
      endcase
    end
    return 64'd0;
  endfunction

  // Bits that must read 0 in a global register
  function automatic longint global_spare_mask(input int offset);
    case (offset)
      REG_ID: return ~64'h1_FFFF;
      REG_STOP: return ~64'd0;
      REG_STATUS: return ~64'h1FF;
      REG_INPUT_GATING, REG_ARRAY_RESET: return ~64'h1;
      REG_IRQ_STATUS, REG_IRQ_ENABLE: return ~64'hF;
      REG_LEARN_EPOCH: return ~64'hF;
      REG_LEARN_REWARD: return ~64'hFF;
      default: return ~64'hFFFF_FFFF;
    endcase
  endfunction

  int spare_words_read;
  int spare_words_refused;
  int spare_words_set;

  // Read data as it stands on the port, unknown bits kept, because the testbench's own words are
  // two-state
  bit raw_capture = 1'b0;
  logic [AXI_DATA_W-1:0] raw_rdata[$];

  always @(posedge clk_host) begin
    if (raw_capture && s_axi_rvalid && s_axi_rready) raw_rdata.push_back(s_axi_rdata);
  end

  // Reads a run of words in bursts and checks the spare bits of every answered word. A word that
  // answers an error must read 0. An unknown bit counts as set, so a simulator that starts the flops
  // from X fails on it too.
  task automatic check_spare_words(input string what, input int x, input int y, input int word, input int words);
    int done = 0;
    while (done < words) begin
      int beats = burst_beats(word + done, words - done);
      longint data[$];
      logic [1:0] resp[$];
      raw_capture = 1'b1;
      raw_rdata.delete();
      m_axi_read(tile_address(x, y, word + done), beats, data, resp);
      raw_capture = 1'b0;
      if (raw_rdata.size() != beats) fail($sformatf("%0d read beats seen for a burst of %0d", raw_rdata.size(), beats));
      for (int i = 0; i < beats; i++) begin
        bit whole;
        longint spare = tile_spare_mask(word + done + i, whole);
        if (resp[i] != AXI_RESP_OKAY) begin
          spare = ~64'd0;
          spare_words_refused++;
        end
        spare_words_read++;
        if ((raw_rdata[i] & spare) !== 64'd0) begin
          spare_words_set++;
          report_error($sformatf("%s (%0d,%0d) word %h reads %h (response %0d), bits %h must read 0", what, x, y,
                                 word + done + i, raw_rdata[i], resp[i], spare));
        end
      end
      done += beats;
    end
  endtask

  task automatic enable_every_core();
    longint value[$];
    value.push_back(1);
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) m_tile_write(x, y, WIN_TILE_CTRL + TCTL_CORE_ENABLE, value);
    end
  endtask

  // Profile high words of every core, right after the enable
  task automatic test_profile_spare_bits();
    enable_every_core();
    for (int y = 0; y < MESH_Y; y++) begin
      for (int x = 0; x < MESH_X; x++) begin
        for (int p = 0; p < WIN_PROFILE_WORDS / 2; p++)
          check_spare_words("profile high word", x, y, WIN_PROFILE + 2 * p + 1, 1);
      end
    end
    $display("%s: %0d profile high words read before any profile write, %0d with spare bits set", test_name,
             spare_words_read, spare_words_set);
  endtask

  // Words of the tile window that name a register or memory word in this build
  function automatic bit tile_word_defined(input int word);
    if (word >= WIN_CORE_REG && word < WIN_CORE_REG + WIN_CORE_REG_WORDS) begin
      int reg_word = word - WIN_CORE_REG;
      return reg_word == CREG_COMMAND || reg_word == CREG_STATUS || (reg_word == CREG_LEARN_CONFIG && LEARNING) ||
          (reg_word >= CREG_STEP_COUNT && reg_word <= CREG_TOTAL_COMP_ERRORS);
    end
    if (word >= WIN_PRE_TRACE && word < WIN_POST_TRACE + WIN_POST_TRACE_WORDS) return LEARNING;
    if (word >= WIN_ROUTER_COUNT && word < WIN_ROUTER_COUNT + WIN_ROUTER_COUNT_WORDS)
      return word - WIN_ROUTER_COUNT <= RCNT_FLITS_OUT;
    if (word >= WIN_TILE_CTRL && word < WIN_TILE_CTRL + WIN_TILE_CTRL_WORDS) return word - WIN_TILE_CTRL <= TCTL_STATUS;
    return 1'b1;
  endfunction

  function automatic bit global_word_defined(input int offset);
    if (offset == REG_LEARN_EPOCH || offset == REG_LEARN_REWARD) return LEARNING;
    return offset <= REG_STEPS_LEFT;
  endfunction

  // Blocks of the sweep, one run of words each, read from every tile at once
  typedef struct {
    string what;
    int word;
    int words;
  } spare_block_t;

  int spare_block_words[string];
  int spare_inbox;

  // Reads a block of every tile, or the global page (tile_wide 0), in bursts that go out together, and
  // checks each word's spare bits and response
  task automatic sweep_spare_block(input spare_block_t block, input bit tile_wide);
    axi_transfer bursts[$];
    int burst_x[$];
    int burst_y[$];
    int burst_word[$];
    int reads_end;
    int beat = 0;
    int done = 0;
    raw_rdata.delete();
    raw_capture = 1'b1;
    while (done < block.words) begin
      int beats = burst_beats(block.word + done, block.words - done);
      for (int y = 0; y < (tile_wide ? MESH_Y : 1); y++) begin
        for (int x = 0; x < (tile_wide ? MESH_X : 1); x++) begin
          bursts.push_back(post_read(tile_wide ? tile_address(x, y, block.word + done)
                                               : GLOBAL_BASE + AXI_ADDR_W'(8 * (block.word + done)), beats));
          burst_x.push_back(x);
          burst_y.push_back(y);
          burst_word.push_back(block.word + done);
        end
      end
      done += beats;
    end
    reads_end = reads_posted;
    wait (reads_done >= reads_end);
    raw_capture = 1'b0;

    foreach (bursts[b]) begin
      for (int i = 0; i < bursts[b].beats; i++) begin
        int word = burst_word[b] + i;
        bit whole;
        bit defined = tile_wide ? tile_word_defined(word) : global_word_defined(8 * word);
        longint spare = tile_wide ? tile_spare_mask(word, whole) : global_spare_mask(8 * word);
        logic [1:0] resp = bursts[b].resps[i];
        logic [AXI_DATA_W-1:0] data = raw_rdata[beat++];
        spare_words_read++;
        if (resp != (defined ? AXI_RESP_OKAY : AXI_RESP_DECERR))
          report_error($sformatf("%s (%0d,%0d) word %h answers %0d", block.what, burst_x[b], burst_y[b], word, resp));
        if (resp != AXI_RESP_OKAY) begin
          spare = ~64'd0;
          spare_words_refused++;
        end
        if ((data & spare) !== 64'd0) begin
          spare_words_set++;
          report_error($sformatf("%s (%0d,%0d) word %h reads %h (response %0d), bits %h must read 0", block.what,
                                 burst_x[b], burst_y[b], word, data, resp, spare));
        end
      end
    end
    if (beat != raw_rdata.size()) fail($sformatf("%0d read beats seen for %0d read", raw_rdata.size(), beat));
    spare_block_words[block.what] = beat;
  endtask

  // Every block with spare bits, before any write but the core enables. The synapse memory, the axon
  // tables and the neuron state keep whole words, and the fired bitmap and the accumulators are all
  // fields, so those are not read.
  task automatic test_spare_bits();
    spare_block_t global_page = '{"global page", 0, 512};
    spare_block_t router_blocks[] = '{
        '{"multicast table", WIN_MCAST, WIN_MCAST_WORDS},
        '{"router counters", WIN_ROUTER_COUNT, WIN_ROUTER_COUNT_WORDS},
        '{"tile control", WIN_TILE_CTRL, WIN_TILE_CTRL_WORDS}
    };
    spare_block_t core_blocks[] = '{
        '{"profiles", WIN_PROFILE, WIN_PROFILE_WORDS},
        '{"core registers", WIN_CORE_REG, WIN_CORE_REG_WORDS},
        '{"fired payloads", WIN_FIRED_PAYLOAD, WIN_FIRED_PAYLOAD_WORDS}
    };
    spare_block_t trace_blocks[] = '{
        '{"pre traces", WIN_PRE_TRACE, WIN_PRE_TRACE_WORDS},
        '{"post traces", WIN_POST_TRACE, WIN_POST_TRACE_WORDS}
    };
    spare_block_t inbox = '{"inbox", WIN_INBOX, WIN_INBOX_WORDS};

    // The global page and the router side answer with every core still disabled. The inbox alone
    // takes some 150,000 mesh cycles, so +spare_inbox=1 reads it alone, after the enables.
    if (!$value$plusargs("spare_inbox=%d", spare_inbox)) spare_inbox = 0;
    if (spare_inbox == 0) begin
      sweep_spare_block(global_page, 1'b0);
      foreach (router_blocks[i]) sweep_spare_block(router_blocks[i], 1'b1);
    end

    enable_every_core();
    if (spare_inbox != 0) begin
      sweep_spare_block(inbox, 1'b1);
    end else begin
      foreach (core_blocks[i]) sweep_spare_block(core_blocks[i], 1'b1);
      if (LEARNING) foreach (trace_blocks[i]) sweep_spare_block(trace_blocks[i], 1'b1);
    end
    foreach (spare_block_words[what]) $display("%s: %s: %0d words read", test_name, what, spare_block_words[what]);
    $display("%s: %0d words read before any write but the enables, %0d refused, %0d with spare bits set",
             test_name, spare_words_read, spare_words_refused, spare_words_set);
  endtask

  initial begin : spare_bits_tests
    wait (scenario_go);
    if (scenario == "profile_spare_bits" || scenario == "spare_bits") begin
      scenario_takers++;
      if (scenario == "profile_spare_bits") test_profile_spare_bits();
      else test_spare_bits();
      scenario_done = 1'b1;
    end
  end
