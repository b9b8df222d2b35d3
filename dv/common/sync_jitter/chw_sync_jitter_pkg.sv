// Seeds and forced delays of the synchronizer model

package chw_sync_jitter_pkg;

  // Plusargs, read at the first call
  bit loaded = 1'b0;
  int unsigned seed = 1;
  bit listing = 1'b0;
  bit whole_words = 1'b0;

  // Forced extra delays, the last matching pattern wins
  string force_patterns[$];
  int force_extras[$];
  int force_version = 0;

  // Every instance, and the input changes of those a test watches
  string paths[$];
  string watch_patterns[$];
  longint unsigned input_changes[string];
  longint unsigned output_changes[string];

  function automatic bit contains(input string text, input string pattern);
    if (pattern.len() == 0) return 1'b1;
    for (int i = 0; i + pattern.len() <= text.len(); i++) begin
      if (text.substr(i, i + pattern.len() - 1) == pattern) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void add_force(input string pattern, input int extra);
    if (extra != 0 && extra != 1) begin
      $error("sync_jitter: extra delay %0d for '%s' is neither 0 nor 1", extra, pattern);
      return;
    end
    force_patterns.push_back(pattern);
    force_extras.push_back(extra);
    force_version++;
  endfunction

  // One item of +sync_jitter_force, PATTERN:EXTRA
  function automatic void parse_force(input string item);
    int colon = -1;
    for (int i = 0; i < item.len(); i++) begin
      if (item[i] == ":") colon = i;
    end
    if (colon < 1 || colon != item.len() - 2
        || (item[colon+1] != "0" && item[colon+1] != "1")) begin
      $error("sync_jitter: cannot read '%s' of +sync_jitter_force, expected PATTERN:0 or PATTERN:1",
             item);
      return;
    end
    add_force(item.substr(0, colon - 1), item[colon+1] == "1");
  endfunction

  function automatic void load();
    string text;
    string mode;
    int start;
    if (loaded) return;
    loaded = 1'b1;
    if (!$value$plusargs("sync_jitter_seed=%d", seed)) begin
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
    end
    listing = $test$plusargs("sync_jitter_list");
    whole_words = $test$plusargs("sync_jitter_words");

    // A list of items separated by commas
    if ($value$plusargs("sync_jitter_force=%s", text)) begin
      start = 0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == ",") begin
          if (i > start) parse_force(text.substr(start, i - 1));
          start = i + 1;
        end
      end
    end
    mode = whole_words ? "one delay for the bits that change together" : "a delay for each bit";
    $display("sync_jitter: seed %0d, %0d forced patterns, %s", seed, force_patterns.size(), mode);
    foreach (force_patterns[i]) begin
      $display("sync_jitter: force '%s' to %0d", force_patterns[i], force_extras[i]);
    end
  endfunction

  // Forces set by a test while it runs
  function automatic void set_force(input string pattern, input int extra);
    load();
    add_force(pattern, extra);
    $display("sync_jitter: force '%s' to %0d at %0t", pattern, extra, $realtime);
  endfunction

  function automatic void clear_forces();
    load();
    force_patterns.delete();
    force_extras.delete();
    force_version++;
    $display("sync_jitter: forces cleared at %0t", $realtime);
  endfunction

  function automatic int version();
    load();
    return force_version;
  endfunction

  function automatic void register(input string path);
    load();
    paths.push_back(path);
    if (listing) $display("sync_jitter: instance %s", path);
  endfunction

  // Instances whose path contains a pattern
  function automatic int count_matches(input string pattern);
    int count = 0;
    foreach (paths[i]) count += contains(paths[i], pattern);
    return count;
  endfunction

  // The one instance a pattern names, or an empty string
  function automatic string find(input string pattern);
    string found = "";
    if (count_matches(pattern) != 1) return "";
    foreach (paths[i]) begin
      if (contains(paths[i], pattern)) found = paths[i];
    end
    return found;
  endfunction

  // A watched instance counts the changes that its first flop takes
  function automatic void watch(input string pattern);
    load();
    watch_patterns.push_back(pattern);
    force_version++;
  endfunction

  function automatic bit watched(input string path);
    foreach (watch_patterns[i]) begin
      if (contains(path, watch_patterns[i])) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned changes_of(input string path);
    return input_changes.exists(path) ? input_changes[path] : 0;
  endfunction

  function automatic longint unsigned outputs_of(input string path);
    return output_changes.exists(path) ? output_changes[path] : 0;
  endfunction

  // Extra delay forced on an instance, or -1
  function automatic int forced_extra(input string path);
    int extra = -1;
    load();
    foreach (force_patterns[i]) begin
      if (contains(path, force_patterns[i])) extra = force_extras[i];
    end
    return extra;
  endfunction

  // Start state of an instance: FNV-1a of its path, mixed with the seed
  function automatic longint unsigned start_state(input string path);
    longint unsigned hash = 64'hcbf29ce484222325;
    load();
    for (int i = 0; i < path.len(); i++) begin
      hash ^= 64'(path[i]);
      hash *= 64'h100000001b3;
    end
    hash ^= 64'(seed) * 64'h9e3779b97f4a7c15;
    if (hash == 0) hash = 64'h1;
    return hash;
  endfunction

  // Extra delays of one edge, a bit for each bit of the bus, from an instance's start state and
  // the number of its draws (the splitmix64 finalizer). It keeps no state, because Verilator's
  // optimized builds lost the updates of a state passed by reference.
  function automatic longint unsigned draw_bits(input longint unsigned start,
                                                input longint unsigned index);
    longint unsigned value = start + index * 64'h9e3779b97f4a7c15;
    value = (value ^ (value >> 30)) * 64'hbf58476d1ce4e5b9;
    value = (value ^ (value >> 27)) * 64'h94d049bb133111eb;
    return value ^ (value >> 31);
  endfunction

endpackage
