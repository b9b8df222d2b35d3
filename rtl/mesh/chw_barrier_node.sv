// Barrier node of one participant: a hop of the reduction tree and the step state of its tile.
// A sample passing down latches the participant's done flag and counts, and the node answers
// upward once its children have. A release or stop switches the tile's step and parity, applies
// a pending core enable, clears the counts and hands the release with its delivered count to
// the leaf. Messages go down through one register per hop, and answers go up through two: the
// child's output register and the parent's input register, so the sum starts from flops.

module chw_barrier_node
  import chw_pkg::*;
#(
    parameter bit HAS_EAST = 1'b0,
    parameter bit HAS_NORTH = 1'b0,
    parameter int unsigned SUM_W = BARRIER_SUM_W,
    localparam int unsigned SUM_PARTS = BARRIER_SUM_PARTS,
    localparam int unsigned PART_W = SUM_W / SUM_PARTS,
    localparam int unsigned CHUNK_W = COUNT_W / SUM_PARTS
) (
    input logic clk_mesh,
    input logic rst_mesh_n,

    // From the parent
    input logic                           parent_node_sample,
    input logic                           parent_node_release,
    input chw_release_kind_e              parent_node_kind,
    input logic              [STEP_W-1:0] parent_node_step,

    // Epoch length and reward from the parent, with every release
    input logic [ EPOCH_W-1:0] parent_node_epoch,
    input logic [REWARD_W-1:0] parent_node_reward,

    // To the parent
    output logic             node_parent_valid,
    output logic             node_parent_done,
    output logic [SUM_W-1:0] node_parent_expected,
    output logic [SUM_W-1:0] node_parent_received,

    // To the children
    output logic                           node_child_sample,
    output logic                           node_child_release,
    output chw_release_kind_e              node_child_kind,
    output logic              [STEP_W-1:0] node_child_step,

    // Epoch length and reward to the children
    output logic [ EPOCH_W-1:0] node_child_epoch,
    output logic [REWARD_W-1:0] node_child_reward,

    // From the east child
    input logic             east_node_present,
    input logic             east_node_valid,
    input logic             east_node_done,
    input logic [SUM_W-1:0] east_node_expected,
    input logic [SUM_W-1:0] east_node_received,

    // From the north child
    input logic             north_node_present,
    input logic             north_node_valid,
    input logic             north_node_done,
    input logic [SUM_W-1:0] north_node_expected,
    input logic [SUM_W-1:0] north_node_received,

    // Network interface of the tile
    input  logic [COUNT_W-1:0] ni_node_expected,
    input  logic [COUNT_W-1:0] ni_node_drained,
    input  logic [COUNT_W-1:0] ni_node_received,
    input  logic [COUNT_W-1:0] ni_node_delivered,
    input  logic               ni_node_drain_pending,
    input  logic               ni_node_part_in_reset,
    input  logic               ni_node_enable,
    output logic               node_ni_parity,
    output logic               node_ni_clear,
    output logic               node_ni_enable,
    output logic [ STEP_W-1:0] node_ni_step,
    output logic               node_ni_running,

    // Leaf of the participant
    input  logic          leaf_node_record_valid,
    input  chw_leaf_rec_t leaf_node_record,
    output logic          node_leaf_release_valid,
    output chw_release_t  node_leaf_release,
    input  logic          leaf_node_release_ready
);

  // Tile state
  logic [STEP_W-1:0] step_q;
  logic running_q;
  logic enable_q;
  logic enable_next;
  logic record_valid_q;
  chw_leaf_rec_t record_q;
  logic release_valid_q;
  chw_release_t release_q;
  logic release_open_q;
  logic record_current;
  logic tile_done;

  // Round state
  logic own_wait_q;
  logic east_wait_q;
  logic north_wait_q;
  logic east_fresh_q;
  logic north_fresh_q;
  logic east_done_q;
  logic north_done_q;
  logic [SUM_W-1:0] east_expected_q;
  logic [SUM_W-1:0] east_received_q;
  logic [SUM_W-1:0] north_expected_q;
  logic [SUM_W-1:0] north_received_q;
  logic round_complete;

  // Latest record of the leaf
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      record_valid_q <= 1'b0;
    end else if (ni_node_part_in_reset) begin
      record_valid_q <= 1'b0;
    end else if (leaf_node_record_valid) begin
      record_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (leaf_node_record_valid) begin
      record_q <= leaf_node_record;
    end
  end

  // Done at the current step
  // A release still waiting for the leaf keeps the tile from being done, and so does a drained
  // flit that the NI has not yet counted, so the expected count latched with a done flag is final
  // even for a participant that has just gone into reset. A disabled tile is done once its record
  // shows the release of this step taken and the discard walk ended, because a core that is still
  // walking would find the next step's flits in the buffer it clears.
  assign record_current = record_valid_q && (record_q.step == step_q) && record_q.done;

  assign tile_done = !release_valid_q && !ni_node_drain_pending &&
      (ni_node_part_in_reset || (!enable_q && !release_open_q) ||
       (record_current && (ni_node_drained == record_q.sent)));

  // Step, parity and core enable
  assign enable_next = ni_node_enable && !ni_node_part_in_reset;

  // While no run is active at the node, a written enable is in force at once, because no step
  // is running that it could split.
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      step_q    <= '0;
      running_q <= 1'b0;
      enable_q  <= 1'b0;
    end else begin
      if (parent_node_release) begin
        step_q    <= parent_node_step;
        running_q <= (parent_node_kind == REL_RELEASE);
      end
      if (ni_node_part_in_reset) begin
        enable_q <= 1'b0;
      end else if (parent_node_release || !running_q) begin
        enable_q <= enable_next;
      end
    end
  end

  assign node_ni_parity = step_q[0];
  assign node_ni_step = step_q;
  assign node_ni_enable = enable_q;
  assign node_ni_running = running_q;
  assign node_ni_clear = parent_node_release;

  // Release toward the leaf
  // A participant in reset gets no release: it waits for the next one after its crossing has
  // reopened, and the delivered count of that one starts from zero.
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      release_valid_q <= 1'b0;
    end else if (ni_node_part_in_reset) begin
      release_valid_q <= 1'b0;
    end else if (parent_node_release) begin
      release_valid_q <= 1'b1;
    end else if (leaf_node_release_ready) begin
      release_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (parent_node_release) begin
      release_q <= '{
          learn_epoch: parent_node_epoch,
          learn_reward: parent_node_reward,
          kind: parent_node_kind,
          step: parent_node_step,
          delivered: ni_node_delivered,
          enabled: enable_next
      };
    end
  end

  // Release open at the leaf
  // Set by every release given to a participant out of reset and cleared by the record of that
  // step with done set. A stop closes no step, so it leaves nothing open.
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      release_open_q <= 1'b0;
    end else if (ni_node_part_in_reset) begin
      release_open_q <= 1'b0;
    end else if (parent_node_release) begin
      release_open_q <= (parent_node_kind == REL_RELEASE);
    end else if (record_current) begin
      release_open_q <= 1'b0;
    end
  end

  assign node_leaf_release_valid = release_valid_q;
  assign node_leaf_release = release_q;

  // Messages toward the children
  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      node_child_sample  <= 1'b0;
      node_child_release <= 1'b0;
    end else begin
      node_child_sample  <= parent_node_sample && (HAS_EAST || HAS_NORTH);
      node_child_release <= parent_node_release && (HAS_EAST || HAS_NORTH);
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (parent_node_sample || parent_node_release) begin
      node_child_kind <= parent_node_kind;
      node_child_step <= parent_node_step;
    end
  end

  always_ff @(posedge clk_mesh) begin
    if (parent_node_release) begin
      node_child_epoch  <= parent_node_epoch;
      node_child_reward <= parent_node_reward;
    end
  end

  // Round progress
  // A child's answer is caught in an input register and added to the running sum in the next
  // cycle, so the wires between two tiles end in a flop. The round is complete once every
  // child's answer is in the sum.
  assign round_complete = own_wait_q && !east_wait_q && !north_wait_q && !east_fresh_q &&
      !north_fresh_q;

  always_ff @(posedge clk_mesh or negedge rst_mesh_n) begin
    if (!rst_mesh_n) begin
      own_wait_q    <= 1'b0;
      east_wait_q   <= 1'b0;
      north_wait_q  <= 1'b0;
      east_fresh_q  <= 1'b0;
      north_fresh_q <= 1'b0;
    end else if (parent_node_sample) begin
      own_wait_q    <= 1'b1;
      east_wait_q   <= HAS_EAST && east_node_present;
      north_wait_q  <= HAS_NORTH && north_node_present;
      east_fresh_q  <= 1'b0;
      north_fresh_q <= 1'b0;
    end else begin
      if (round_complete) begin
        own_wait_q <= 1'b0;
      end
      if (east_node_valid) begin
        east_wait_q <= 1'b0;
      end
      if (north_node_valid) begin
        north_wait_q <= 1'b0;
      end
      east_fresh_q  <= east_node_valid;
      north_fresh_q <= north_node_valid;
    end
  end

  // Children answers
  // An answer's sums stay in the input register for the one cycle after it arrives and are 0
  // in every other cycle, so both children are added in every cycle with no choice between them.
  // A choice of child ahead of the adder would fan out to every operand bit and miss the period.
  always_ff @(posedge clk_mesh) begin
    if (east_node_valid) begin
      east_done_q <= east_node_done;
    end
    if (north_node_valid) begin
      north_done_q <= north_node_done;
    end
    east_expected_q  <= east_node_valid ? east_node_expected : '0;
    east_received_q  <= east_node_valid ? east_node_received : '0;
    north_expected_q <= north_node_valid ? north_node_expected : '0;
    north_received_q <= north_node_valid ? north_node_received : '0;
  end

  // Answer upward
  // The running sum starts from the tile's own sample and is the answer itself, and the valid
  // flag is the completion of the round, decoded from flops. Each byte of the counts is summed
  // apart, in a partial sum of PART_W bits that cannot wrap on the largest mesh, because a
  // carry chain much longer than PART_W bits misses the period when synthesis builds it as a
  // ripple adder.
  function automatic logic [SUM_W-1:0] split_count(input logic [COUNT_W-1:0] count);
    logic [SUM_W-1:0] parts;
    for (int k = 0; k < SUM_PARTS; k++) begin
      parts[k*PART_W+:PART_W] = PART_W'(count[k*CHUNK_W+:CHUNK_W]);
    end
    return parts;
  endfunction

  function automatic logic [SUM_W-1:0] add_parts(
      input logic [SUM_W-1:0] a, input logic [SUM_W-1:0] b, input logic [SUM_W-1:0] c);
    logic [SUM_W-1:0] parts;
    for (int k = 0; k < SUM_PARTS; k++) begin
      parts[k*PART_W+:PART_W] = a[k*PART_W+:PART_W] + b[k*PART_W+:PART_W] + c[k*PART_W+:PART_W];
    end
    return parts;
  endfunction

  always_ff @(posedge clk_mesh) begin
    if (parent_node_sample) begin
      node_parent_done     <= tile_done;
      node_parent_expected <= split_count(ni_node_expected);
      node_parent_received <= split_count(ni_node_received);
    end else begin
      node_parent_done <= node_parent_done && (east_done_q || !east_fresh_q) &&
          (north_done_q || !north_fresh_q);
      node_parent_expected <= add_parts(node_parent_expected, east_expected_q, north_expected_q);
      node_parent_received <= add_parts(node_parent_received, east_received_q, north_received_q);
    end
  end

  assign node_parent_valid = round_complete;

endmodule
