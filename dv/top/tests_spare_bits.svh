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

  initial begin : spare_bits_tests
    wait (scenario_go);
    if (scenario == "profile_spare_bits") begin
      scenario_takers++;
      test_profile_spare_bits();
      scenario_done = 1'b1;
    end
  end
