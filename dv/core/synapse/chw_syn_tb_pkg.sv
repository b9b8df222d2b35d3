// Synapse list model for the testbenches: list encoder, bitstream decoder and contribution rules.

package chw_syn_tb_pkg;
  import chw_pkg::*;

  localparam int unsigned SYN_BITS = SYN_WORDS * SYN_WORD_W;

  typedef chw_syn_event_t event_queue_t[$];

  typedef struct {
    int unsigned target;
    int unsigned delay_field;
    int unsigned weight_field;
  } entry_t;

  class syn_group;
    chw_group_desc_t desc;
    entry_t entries[$];
  endclass

  typedef syn_group group_queue_t[$];

  // Field widths of a group as the specification gives them
  function automatic int unsigned delay_width(chw_group_desc_t desc);
    return (desc.delay_w > 3'd4) ? 4 : int'(desc.delay_w);
  endfunction

  function automatic int unsigned weight_width(chw_group_desc_t desc);
    return int'(desc.weight_w_m1) + 1;
  endfunction

  function automatic int unsigned entry_width(chw_group_desc_t desc);
    return NEURON_W + delay_width(desc) + weight_width(desc);
  endfunction

  // Contribution: value times payload over 256, toward zero, saturated to 16 bits
  function automatic int contribution(chw_group_desc_t desc, int unsigned weight_field,
                                      int unsigned payload);
    int value;
    longint product;
    longint quotient;
    int unsigned width;
    width = weight_width(desc);
    value = int'(weight_field);
    if (desc.is_signed && weight_field[width-1]) begin
      value = value - (1 << width);
    end
    value = value * (1 << desc.exponent);
    product = longint'(value) * longint'(payload);
    quotient = product / 256;
    if (quotient > 32767) quotient = 32767;
    if (quotient < -32768) quotient = -32768;
    return int'(quotient);
  endfunction

  function automatic int unsigned slot_of(chw_group_desc_t desc, int unsigned delay_field,
                                          int unsigned step);
    int unsigned delay;
    delay = int'(desc.base_delay) + delay_field;
    if (delay > 15) delay = 15;
    return (step + delay) % SLOTS;
  endfunction

  function automatic chw_syn_event_t make_event(int unsigned target, int unsigned slot, int value);
    chw_syn_event_t event_out;
    event_out.neuron = NEURON_W'(target);
    event_out.slot   = SLOT_W'(slot);
    event_out.value  = ACC_W'(value);
    return event_out;
  endfunction

  class syn_model;
    logic [SYN_WORD_W-1:0] words[SYN_WORDS];
    bit word_dirty[int];
    bit word_written[int];
    logic [SYN_WORD_W-1:0] axons[AXONS];
    bit axon_dirty[int];
    bit axon_written[int];
    int unsigned word_format_changes;
    int unsigned empty_groups;

    function new();
      foreach (words[i]) words[i] = '0;
      foreach (axons[i]) axons[i] = '0;
    endfunction

    function logic [63:0] get_bits(int unsigned address, int unsigned width);
      logic [63:0] value;
      int unsigned bit_address;
      value = '0;
      for (int unsigned i = 0; i < width; i++) begin
        bit_address = (address + i) % SYN_BITS;
        value[i] = words[bit_address/SYN_WORD_W][bit_address%SYN_WORD_W];
      end
      return value;
    endfunction

    function void put_bits(int unsigned address, int unsigned width, logic [63:0] value);
      int unsigned bit_address;
      for (int unsigned i = 0; i < width; i++) begin
        bit_address = (address + i) % SYN_BITS;
        words[bit_address/SYN_WORD_W][bit_address%SYN_WORD_W] = value[i];
        word_dirty[bit_address/SYN_WORD_W] = 1'b1;
      end
    endfunction

    function void set_axon(int unsigned axon, chw_axon_entry_t entry);
      axons[axon] = entry;
      axon_dirty[axon] = 1'b1;
    endfunction

    // Packs a list at a bit address and returns its length in bits
    function int unsigned encode(int unsigned axon, int unsigned start, group_queue_t groups);
      chw_axon_entry_t entry;
      int unsigned address;
      address = start;
      entry = '0;
      entry.valid = 1'b1;
      entry.groups = GROUP_COUNT_W'(groups.size());
      entry.start = SYN_BIT_ADDR_W'(start);
      foreach (groups[g]) begin
        chw_group_desc_t desc;
        desc = groups[g].desc;
        if (desc.count == 0) empty_groups++;
        if (g == 0) begin
          entry.desc = desc;
        end else begin
          // A new format that starts in the word of the last entry before it
          if (groups[g-1].entries.size() != 0 && (address - entry_width(
                  groups[g-1].desc
              )) / SYN_WORD_W == (address + GROUP_DESC_W) / SYN_WORD_W) begin
            word_format_changes++;
          end
          put_bits(address, GROUP_DESC_W, 64'(desc));
          address += GROUP_DESC_W;
        end
        foreach (groups[g].entries[j]) begin
          entry_t item;
          item = groups[g].entries[j];
          put_bits(address, NEURON_W, 64'(item.target));
          put_bits(address + NEURON_W, delay_width(desc), 64'(item.delay_field));
          put_bits(address + NEURON_W + delay_width(desc), weight_width(desc),
                   64'(item.weight_field));
          address += entry_width(desc);
        end
      end
      set_axon(axon, entry);
      return address - start;
    endfunction

    // Decodes the list of one axon from the memory image, as the specification reads it
    function event_queue_t decode(int unsigned axon, int unsigned payload, int unsigned step);
      event_queue_t events;
      chw_axon_entry_t entry;
      chw_group_desc_t desc;
      int unsigned address;
      entry = axons[axon];
      if (!entry.valid || entry.groups == 0) begin
        return events;
      end
      address = entry.start;
      desc = entry.desc;
      for (int unsigned g = 0; g < entry.groups; g++) begin
        if (g != 0) begin
          desc = chw_group_desc_t'(get_bits(address, GROUP_DESC_W));
          address += GROUP_DESC_W;
        end
        for (int unsigned j = 0; j < desc.count; j++) begin
          int unsigned target;
          int unsigned delay_field;
          int unsigned weight_field;
          target = int'(get_bits(address, NEURON_W));
          delay_field = int'(get_bits(address + NEURON_W, delay_width(desc)));
          weight_field = int'(get_bits(address + NEURON_W + delay_width(desc), weight_width(desc)));
          address += entry_width(desc);
          events.push_back(
              make_event(
              target, slot_of(desc, delay_field, step), contribution(desc, weight_field, payload)));
        end
      end
      return events;
    endfunction
  endclass

  // Events a list should give, straight from its description
  function automatic event_queue_t intent(group_queue_t groups, int unsigned payload,
                                          int unsigned step);
    event_queue_t events;
    foreach (groups[g]) begin
      foreach (groups[g].entries[j]) begin
        events.push_back(make_event(
                         groups[g].entries[j].target,
                         slot_of(
                             groups[g].desc, groups[g].entries[j].delay_field, step
                         ),
                         contribution(
                             groups[g].desc, groups[g].entries[j].weight_field, payload)
                         ));
      end
    end
    return events;
  endfunction

  function automatic string event_text(chw_syn_event_t event_in);
    int value;
    value = int'($signed(event_in.value));
    return $sformatf("{neuron %0d slot %0d value %0d}", event_in.neuron, event_in.slot, value);
  endfunction

endpackage
