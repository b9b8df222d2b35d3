// Synchronizer model for simulation: each change of a bit takes 2 or 3 destination edges

module chw_sync2 #(
    parameter int unsigned WIDTH = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_async,
    output logic [WIDTH-1:0] out_sync
);

  import chw_sync_jitter_pkg::*;

  string path;
  longint unsigned state;
  longint unsigned draws = 0;
  int forced = -1;
  int forced_version = -1;
  bit watching = 1'b0;

  // Changes seen by the first flop that a random draw holds for one more edge
  logic [WIDTH-1:0] meta_q;
  logic [WIDTH-1:0] sync_q;
  logic [WIDTH-1:0] held_q;
  logic [WIDTH-1:0] held_value_q;

  // Time of each bit's last change, and that time as the first flop took the change
  logic [WIDTH-1:0] last_input;
  time changed_at[WIDTH];
  time taken_at_q[WIDTH];

  // Counts for the model's own testbench
  longint unsigned changes = 0;
  longint unsigned held_changes = 0;

  initial begin
    if (WIDTH > 64) $fatal(1, "%m: the synchronizer model draws at most 64 bits an edge");
    path  = $sformatf("%m");
    state = start_state(path);
    register(path);
  end

  // Unknown bits count as changed, so an unknown input clears once it is known, as in the flops
  function automatic logic [WIDTH-1:0] differs(input logic [WIDTH-1:0] left,
                                               input logic [WIDTH-1:0] right);
    logic [WIDTH-1:0] result;
    for (int unsigned i = 0; i < WIDTH; i++) result[i] = left[i] !== right[i];
    return result;
  endfunction

  always @(in_async) begin
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (in_async[i] !== last_input[i]) changed_at[i] = $time;
    end
    last_input = in_async;
  end

  always @(posedge clk or negedge rst_n) begin
    logic [WIDTH-1:0] current;
    logic [WIDTH-1:0] latest;
    time latest_at;
    logic [WIDTH-1:0] changed;
    logic [WIDTH-1:0] extras;
    logic [WIDTH-1:0] passed;
    if (!rst_n) begin
      meta_q <= '0;
      sync_q <= '0;
      held_q <= '0;
      held_value_q <= '0;
    end else begin
      if (forced_version != version()) begin
        forced = forced_extra(path);
        watching = watched(path);
        forced_version = version();
      end
      if (watching && meta_q != in_async) input_changes[path]++;

      // A change held from the last edge goes out now, and a new change behind a held one is held
      // too, so the two keep their order
      current = (held_q & held_value_q) | (~held_q & sync_q);
      changed = differs(meta_q, current);

      // A flop resolves late only for a change that came within its aperture before the edge, so
      // a change can be late only if no other bit of the word changed after it before the first
      // flop took them. Bits that changed at the same time draw apart, as two flops would.
      latest_at = 0;
      for (int unsigned i = 0; i < WIDTH; i++) begin
        if (changed[i] && taken_at_q[i] > latest_at) latest_at = taken_at_q[i];
      end
      for (int unsigned i = 0; i < WIDTH; i++) latest[i] = changed[i] && taken_at_q[i] == latest_at;

      if (changed != 0) begin
        if (forced >= 0) extras = {WIDTH{forced[0]}};
        else if (whole_words) extras = {WIDTH{draw_bits(state, draws) > 64'h7fffffffffffffff}};
        else extras = WIDTH'(draw_bits(state, draws));
        draws++;
        if (forced < 0) extras = extras & latest;

        // With whole words, bits that change together stay together, also behind a held bit
        if (whole_words && (held_q & changed) != 0) extras = '1;
        extras = (extras | held_q) & changed;
        changes += $countones(changed);
        held_changes += $countones(extras);
      end else begin
        extras = '0;
      end

      passed = (current & ~(changed & ~extras)) | (meta_q & changed & ~extras);
      if (watching && passed !== sync_q) output_changes[path]++;
      meta_q <= in_async;
      taken_at_q <= changed_at;
      sync_q <= passed;
      held_q <= changed & extras;
      held_value_q <= meta_q;
    end
  end

  assign out_sync = sync_q;

endmodule
