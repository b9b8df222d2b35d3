=================
Verification plan
=================

We verify Cahow-SNN against one transaction-level reference model, written in
C from the `Specification <spec.rst>`_ and the `Interface <interface.rst>`_ by
people who have not read the RTL. Where the model and the RTL disagree, the
specification decides which one is fixed. Only the hardest units get a
testbench of their own. Everything else is checked at the top level, where the
model predicts every step.

Every test is self-checking, runs on a fixed seed with assertions on, prints
``PASS <name>`` or ``FAIL <name>: <reason>``, and has a cycle watchdog that fails
it. Every test runs in the simulator and in Verilator, except the top-level
tests listed under Regression run time. A test that measures a
target prints a ``FIGURE`` line with the target beside the value, and fails if
it cannot produce it. A test that fails stays in the list and is recorded in
the `Known issues <known_issues.rst>`_ list until it passes.

Expected values come from the reference model or from an independent model in
the testbench, never from the design. All tests below are planned until the
test exists, and the status column is updated as they land.


Reference model
===============

The reference model is timestep-exact and is called from the testbench over
DPI. It holds an image of every tile window and computes, for each step:

* the inbox contents after delivery, with the collision rule;
* the synapse events of every spike, in stream order, from the bitstream
  decode, the weight and delay decode and the contribution rule;
* the accumulator slots with 16-bit saturation in stream order;
* the LIF update of every neuron, to the bit;
* the fired set and payloads, and the flits each fired neuron emits;
* the delivery set of every flit at every router, from the unicast rule and
  the multicast tables, with drops for illegal masks, unprogrammed groups and
  off-mesh destinations;
* the spikes reaching the host port, as a set per step, with the end-of-step
  count;
* the per-step core counters that do not depend on timing
  (``CCNT_SPIKES_IN``, ``CCNT_SYN_EVENTS``, ``CCNT_FIRED``, ``CCNT_FLITS_OUT``,
  ``CCNT_COLLISIONS``) and the router counters.

It does not model timing, the order of flits within a step, the stall counter,
the phase lengths (``CCNT_INTEGRATE_CYCLES``, ``CCNT_UPDATE_CYCLES``), or the
contents of crossings during a reset. The tests hold those three counters to
the rules that the specification does give (see ``top_power_on``). A test that resets a domain in
mid-traffic checks the rules that do not depend on timing (the run ends, no
step hangs, the counts and error responses are as specified) and then an
array reset and a clean run that the model checks bit-exactly.

A random network generator in C, a test aid and not a mapping tool, builds
configurations (tables, lists in every format, profiles, states) and writes
them through the AXI slave. A NumPy floating-point model of the LIF update
checks sub-threshold trajectories over 1,000 steps against the rounding bound
in the specification.


Unit tests
==========

The tests below are named as ``make test`` runs them (``TESTS=name`` runs
one). "Exists" means the test is in the suite and passes in both simulators,
unless the `Known issues <known_issues.rst>`_ list says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 22 48 20 10

   * - Test
     - Checks
     - Requirement
     - Status
   * - ``fifo_out_ratio_1_4``, ``_1_3``, ``_2_3``, ``_1_1`` and ``fifo_in_ratio_1_4`` to ``_1_1``
     - Asynchronous FIFO with the core writing (out) and reading (in) at each
       core:mesh ratio, random stalls on both sides, a reset of each side in
       mid-traffic and an access in the first cycle after each reset. Order, no
       loss outside a reset, no duplicate.
     - Clock-crossing NI, resets
     - exists
   * - ``fifo_double_wr_reset_ratio_1_4``, ``_1_1``
     - Two write-side resets a few write cycles apart, swept over the window in
       which the read side still acknowledges the first flush, with entries
       queued and the writer busy. The checker's ordering assertions and the
       scoreboard: no flushed entry delivered, nothing read that was never
       written.
     - Clock-crossing NI, resets
     - exists
   * - ``fifo_double_rd_reset_ratio_1_4``, ``_1_1``
     - The same sweep with two read-side resets a few read cycles apart, so
       the second lands at each point of the read side's own flush handshake
       for the first, from its release to past its restart. The read side is
       the core side, so at 1:4 it is the slow one.
     - Clock-crossing NI, resets
     - exists
   * - ``fifo_soak_1_4``, ``_3_1``, ``_2_3``, ``_1_1``, ``_odd``,
       ``_odd_slow_write`` and ``_depth_4_odd``, each with ``_seed_1`` to
       ``_seed_3``
     - Asynchronous FIFO driven at its ports alone, with 1,500 random resets a
       run: of either side, of both overlapping, back to back on one side, of
       one side during the other's restart and in the first cycles after a
       restart. The name gives the write to read clock ratio, and the odd pairs
       are 1,666 ps and 2,517 ps, with 20 ps of jitter on every edge. The
       scoreboard holds every rule of the Reset behaviour table in the
       Clock-domain crossings document: a side in reset or with its in-reset
       output high takes and shows nothing, the other side stops by its 4th
       edge, no entry from before a reset comes out after that window, entries
       come out once and in order, a gap is only the jump past a flush, fewer
       than ``DEPTH`` entries since a restart always fit, and each side runs
       again within the restart bound of that document, with the row for a
       reset held past the other side's answer (longer than 4 of its cycles)
       where it applies. A run fails if it met no such reset on either side.
     - Clock-crossing NI, resets
     - exists
   * - ``hs_cross_ratio_1_4``, ``_1_3``, ``_2_3``, ``_1_1``
     - Four-phase crossing at the same ratios (the core sending at 1:4 and 2:3,
       receiving at 1:3 and 1:1), with stalls and resets. No transfer delivered
       twice or half.
     - Barrier handshakes, resets
     - exists
   * - ``hs_cross_dst_reset_ratio_1_4``
     - The destination reset just after it delivered a record, while the
       source still holds the request up. The record is not delivered again,
       and later records arrive.
     - Barrier handshakes, resets
     - exists
   * - ``hs_cross_flush_ratio_1_4``, ``_1_1``
     - The same crossing with ``FLUSH_ON_SOURCE_RESET``, the mesh side sending
       as in the barrier leaf's releases. Beside the rules above, no record
       accepted before a source reset comes out after the first destination
       edge that follows that reset.
     - Barrier handshakes, resets
     - exists
   * - ``ram_wrappers``
     - Every macro mapping of the RAM wrappers against a plain array, random
       traffic, read-during-write returning old data.
     - Wrappers
     - exists
   * - ``pkg_functions``
     - Every logic function of the package (``merge_bytes``, ``sat_state``,
       ``sat_acc``, ``trace_decay``, ``trace_step``, ``weight_field_mask``,
       ``sweep_batch_need``, ``unicast_route`` and ``route_dest``) called
       directly and checked against a model in the testbench, written from
       the specification's rules: both rails of each saturation and the
       values next to them, every trace and decay pair, every strobe with
       eight random word pairs, every width code, destination and route, and
       one entry on each lane at every position and width. The saturations,
       the trace step and the batch rows also take 20,000 random arguments
       each. The test runs in zero simulated time, so it has no cycle
       watchdog, and the run's time limit stands in for one.
     - Accumulators, neuron lanes, learning, management, router
     - exists
   * - ``router_unit``, ``router_unit_16x16``
     - One router against an independent routing model: per-flit delivery
       sets, every illegal-mask kind, unprogrammed groups, off-mesh unicasts,
       trees including L and the host port, random backpressure, table reads
       and writes under traffic, a reset in mid-traffic. Every counter is
       checked against the model, and the router's per-cycle drops, summed,
       against the model's error counters. The second runs at full-width
       coordinates.
     - Router
     - exists
   * - ``router_fifo_corners``
     - The input FIFOs of one router at their corners: on every input and
       VC, at every occupancy from empty to two short of full, a multicast
       flit leaving the lookup stage and a unicast flit from the link enter
       in the same cycle (each good or dropped for each error kind), with the
       outputs stalled by withheld credits and released fast or slow, then
       all three VCs of an input stalled at once, table reads on a busy local
       link, and random bursts and stalls at four places in the mesh. The
       testbench keeps its own copy of every FIFO and checks that copies leave
       from its head, that each credit returns in the cycle of its flit's last
       copy, and the counters at 323 settle points against the routing model.
       It fails if any of its 62 corner tallies stays at zero.
     - Router
     - exists
   * - ``router_table_read_bound``
     - Table reads at the local copy while the local link carries a flit in
       every cycle that has a credit: every read answers within the bound of
       the specification (20 cycles from request to data), and the flits are
       checked against the routing model (none lost, duplicated or
       reordered), with every credit back at the end.
     - Router, management
     - exists
   * - ``router_mesh``
     - 4x4 mesh of routers with sources and sinks in the mesh clock, every flit
       checked at every output it crosses. Uniform random unicast at rising
       load with nothing lost (``FIGURE router_throughput_4x4``, target >= 0.4
       flits/node/cycle), and zero-load latency per hop
       (``FIGURE router_unicast_hop_latency``, target 2 cycles, and
       ``router_multicast_hop_latency``, 3 cycles).
     - Router targets
     - exists
   * - ``ni_ratio_1_4``, ``ni_ratio_1_3``, ``ni_ratio_2_3``, ``ni_ratio_1_1``
     - A core-role and a host-role NI joined link to link at each ratio:
       credits, parity acceptance and early flits, the four counts against a
       scoreboard, drops to a core in reset or disabled, core, host and mesh
       resets in mid-traffic with requests held, enable changes at the
       boundary, the router window through the tile agent, a first-cycle
       access.
     - Clock-crossing NI, barrier counts, management, resets
     - exists
   * - ``ni_contention``
     - Core spikes toward the link, core responses held and released, and
       agent reads of every router counter offset (and the word past the
       window) at once, at 1:1. The checkers require the link grant to rotate
       among the VCs and the agent and core responses to be taken in turn,
       and each counter read returns its own counter.
     - Clock-crossing NI, management
     - exists
   * - ``ni_reopen_hold``
     - Three core resets at 1:4, each followed by an enable write and six core
       requests sent once the core's side is out of reset and while its
       crossing still reopens. At least one core request must reach the tile
       in that window, and every one must be served by the core, not refused.
     - Clock-crossing NI, management, resets
     - exists
   * - ``ni_agent_reserved_op``
     - Requests with the reserved operation codes 2 and 3 to a multicast row
       (a partial and a full strobe), a router counter and two tile control
       words. Each must be answered ``MGMT_ERR_ADDR``, and the core enable
       must still read as written afterwards, with the node's bit as the
       testbench's node model gives it.
     - Management
     - exists
   * - ``ni_rate_1_1``
     - Both spike sources offer every cycle and both sinks always take, at
       1:1 with the host side at the mesh rate. Spikes taken from and
       delivered to the core per core cycle over 4,000 core cycles
       (``FIGURE ni_core_inbound_rate_1_1`` and
       ``ni_core_outbound_rate_1_1``, target 1.0 flits/core cycle).
     - Clock-crossing NI
     - exists
   * - ``barrier_4x4_r2_3``, ``barrier_4x4_r1_3``, ``barrier_8x8_r2_3``,
       ``barrier_8x8_r1_3``
     - Barrier on 4x4 and 8x8 with stub participants and a modelled network: no
       release while a flit is undelivered, participant reset in mid-step,
       enable changes at the boundary and at once while stopped, done
       published before the last flit drains, slow and disabled participants
       holding the step, the watchdog once per step, and the latency from the
       last delivered flit to the last release handshake
       (``FIGURE barrier_latency_4x4_r2_3`` and ``_r1_3``, target <= 128 mesh
       cycles, ``FIGURE barrier_latency_8x8_r2_3`` and ``_r1_3``, target <= 176).
       Every release and stop a participant takes carries the epoch length and
       reward the root held when it sent it, which is 0 here. A status request
       of one mesh cycle, four times with the root stopped and five times in a
       run, must give exactly one record marked as an answer, showing no step
       older than the last release before the request.
       Two runs of 0x2_0000 and 0x8000_0000 steps, whose counts have a zero
       low half, are held in their first step by a participant that does not
       take its release. The status must show N - 1 steps left, and a stop
       must then end the run after that step with 0 left.
     - Barrier, barrier target
     - exists
   * - ``barrier_learning_r1_3``
     - The same sequence in the learning build, with learning commands sent at
       random points of a run: each release and stop reaching each participant
       carries the values of the last command the root took before sending it.
     - Barrier, learning build
     - exists
   * - ``ni_reset_delivered``
     - A run stops with flits delivered to a core, the core is reset and
       enabled while stopped, and the next release carries a delivered count
       of 0. A host reset in mid-step does the same for the host. Review
       case 16.
     - Resets
     - exists
   * - ``ni_disable_mid_step``
     - Core enable written to 0 in mid-step: spikes are still delivered until
       the release, then dropped and counted, and the reverse. Review case 17.
     - Core enable
     - exists
   * - ``ni_host_reset_twice``
     - A request held in a core across two host resets, a new request with the
       same tag and generation held until the old response is dropped, and a
       mesh reset flushing the requests held for the core. Review case 18.
     - Resets, management
     - exists
   * - ``barrier_disable_boundary_r1_4``
     - A core disabled by reset and by an enable write at a step boundary at
       1:4, with stalls on its release handshake, for three steps or more. The
       termination model's counterexample.
     - Barrier
     - exists
   * - ``barrier_disable_mid_step_r1_4``
     - Core enable cleared at 1:4 while the core is still in its step. Review
       case 17.
     - Core enable
     - exists
   * - ``barrier_disabled_lag_r1_4``, ``_r1_3``, ``_r1_1``
     - Disabled participants that walk after every release and stop, with
       leaves slow to take them, in runs of quickly closing steps written back
       to back, one of them enabled in mid-run, then every core disabled. Every
       close must find every participant out of reset done at that step with
       its walk over, every release and stop must be taken in order, and first
       releases of a run must meet a leaf still busy with the last stop.
     - Barrier, core enable
     - exists
   * - ``leaf_release_reset_r1_4``, ``_r2_3``, ``_r1_1``
     - A barrier leaf and a core sequencer, with the core's reset flag and its
       datapath played by the testbench. A release of the run that a mesh
       reset aborts waits in the leaf while the sequencer is busy with a
       disabled step, or idle with the flag already up as after a core reset,
       or with the flag falling just before the reset and rising for it. The
       reset is asserted at four phases of a core cycle, the sequencer becomes
       ready from two edges before to five edges after, and the flag rises at
       the assertion or 0 to 4 core edges after it, 280 cases a run. The
       release must never be taken once the sequencer has seen the flag, a
       step taken before must not reach update or done, and the next run's
       release, sent after the reset, must run to done. A release of the next
       run that arrives while the flag is up must wait for it and then run.
     - Core sequencer, barrier, resets
     - exists
   * - ``syn_unpack``, ``syn_unpack_seed2``
     - Synapse fetch and unpack against an independent list model: every
       format, random layouts, invalid and empty axons, random accumulator
       stalls and management traffic within its bound.
     - Synapse engine
     - exists
   * - ``syn_inbox``
     - Collisions with payloads 0, 255 and 256, a triple, walk order, the walk
       waiting for the needed count, both parities, management and init of the
       inbox.
     - Semantics, payload encoding
     - exists
   * - ``syn_reset``
     - Core reset in the middle of a walk with flits and management in
       flight, then an access in the first cycle after the reset.
     - Resets
     - exists
   * - ``syn_row_write``
     - A management write into a row held in the row buffer while the engine
       stalls before it: the whole stream follows the new contents.
     - Management
     - exists
   * - ``syn_mgmt_wait``
     - Axon table reads during walks of invalid and empty axons, which want
       the table port in every cycle. Each read must wait exactly the bound of
       8 cycles before it takes the walk's cycle, and in every test of this
       testbench a held read must find the port in use by the walk.
     - Management
     - exists
   * - ``syn_bench``
     - Full synapse memory of 8-bit weights and 4-bit delays, every axon
       spiking, random targets, into the accumulators. It reports the events
       per cycle over the step's delivery and integrate
       (``FIGURE synapse_step_events_per_cycle``, target >= 3.2) and over
       integrate alone (``FIGURE synapse_integrate_events_per_cycle``).
     - Synapse target
     - exists
   * - ``syn_bench_sparse``
     - The benchmark with every eighth axon spiking, so most lists start away
       from the previous one. Reports its rates with no target.
     - Synapse engine
     - exists
   * - ``dendrite_acc``, ``dendrite_acc_stalls``, ``dendrite_acc_no_gaps``
     - Event stream against an array model with sat16 adds: both rails,
       random and heavy stalls, four entries every cycle so every stall is a
       bank conflict, read-and-clear through the lane port, management, init,
       a core reset in mid-integrate.
     - Accumulators
     - exists
   * - ``neuron_lanes``
     - Lanes and emitter against the testbench's LIF model: random states and
       profiles, every reset mode, graded and binary, a core reset in mid-step,
       and window reads made while the update runs, which wait for their ports
       (``FIGURE neuron_update_cycles``, target <= 140).
     - Neuron lanes, update target
     - exists
   * - ``neuron_lanes_learning``
     - The same in the learning build, plus the post traces against the
       specification's trace rule: every word after each update and close
       pass, random sweep reads on every lane, epochs of 1 to 8 steps and
       learning off, decay 0 and 255 and a saturating bump, configuration and
       epoch length changed under a close pass, management writes with spare
       bits set, and init (``FIGURE neuron_update_cycles_learning``, target
       <= 140).
     - Neuron lanes in the learning build, update target
     - exists
   * - ``spike_emitter_full_rate``, ``spike_emitter_backpressure``
     - Emitter at full rate with axon-table management waiting its full bound,
       and under heavy NI backpressure: flits and counts against the model.
       The emitter checker holds every fired neuron to its service bound of
       (row + 1) x 8 picks, here and in every test with a core.
     - Spike emitter
     - exists
   * - ``lif_lane_trees``
     - One lane against a compartment model in the testbench, written from the
       specification: every join, the rails, resets after OR-forced spikes,
       the three error kinds and the negative-rail threshold, over 300
       updates.
     - Neuron lanes, trees
     - new
   * - ``lif_lane_trees_gaps``, ``lif_lane_trees_overflow``
     - The same lane and model with idle cycles (valid low for 1 to 12
       cycles, the other inputs random) before 40 or 20 percent of the
       neurons and between updates, and updates back to back. The overflow
       test adds layouts that fill the stack: pops of 1 to 3 with a push at a
       full stack, dropped pushes, pops past the bottom, a dropped push at the
       last neuron, refractory pops, the complete ternary tree of 121
       compartments (no error) and the 94-compartment tree listed deepest
       first (10 entries needed).
     - Neuron lanes, trees
     - new
   * - ``lane_trees``, ``lane_trees_random``
     - The lanes against the testbench's own compartment model and the
       reference model's lane update, step by step: every fire join with the
       voltage join on and off and shifts 0 and 7, pops 0 to 3 with and
       without push, empty pops, full pushes and leftovers with the error
       count, the complete ternary tree of 121 compartments (all 9 entries)
       beside the 94-compartment tree that overflows when listed deepest
       first, a refractory parent that pops, OR-forced spikes in every reset
       mode at both rails, the negative-rail threshold of a point neuron, and
       graded and binary somas. The random test runs 40 steps of random
       layouts, some of them breaking the listing rule
       (``FIGURE neuron_update_cycles_trees``, target <= 140).
     - Neuron lanes, trees, update target
     - new
   * - ``lane_trees_learning``
     - The same in the learning build, with four reverse passes read back
       through the post trace window against the reference model's pass
       (``FIGURE neuron_update_cycles_trees_learning``, target <= 140).
     - Learn from root
     - new
   * - ``acc_skew``, ``acc_skew_stalls``
     - Every neuron and slot written by management and read out through the
       rotator (lane i in update cycle j gets neuron 8j + i three cycles after
       the read), at most two events per skewed bank a cycle, forwarding into
       one word, and lists on consecutive compartments of one lane against
       lists on one bank, with random stalls in the second test.
     - Accumulator bank skew
     - new
   * - ``syn_bench_trees``
     - ``syn_bench`` with every list aimed at consecutive compartments of one
       lane (``FIGURE synapse_step_events_per_cycle_trees``, target >= 3.2,
       and ``FIGURE synapse_integrate_events_per_cycle_trees``).
     - Synapse target with trees
     - new
   * - ``lif_float_bound``
     - Sub-threshold trajectories of 1,000 steps for the decay pairs of the
       specification's table, checked by the floating-point model against the
       bound. Runs as a program, not in a simulator.
     - Floating-point model
     - exists
   * - ``refmodel_selftest``
     - The reference model against hand-worked cases.
     - Reference model
     - exists
   * - ``core``, ``core_backpressure``, ``core_full_rate``, ``core_inbox_clear``
     - One core with the NI and leaf played by the testbench, against a
       timestep model: every window, directed cases, random networks over 20
       steps, management against running phases, a disabled step, a stop, a
       mesh reset in update, a mesh reset that the sequencer first sees in the
       cycle it would start update, and whole inbox words after init. The phase
       lengths are held to the bounds of the specification and their totals to
       the sum of the steps.
     - Core, management engine
     - exists
   * - ``core_mesh_reset_integrate``, ``core_mesh_reset_integrate_learning``
     - A mesh reset around the release of step 2, with the spikes of step 1
       waiting in the buffer it walks. The core first sees the reset in the
       integrate start cycle, in the cycle after it, and in the cycle the
       release is offered, and at 0, 1 and 4 cycles from the start with a
       delivered count two flits above those that arrived, so that integrate is
       still waiting when it sees the reset. Four more cases put the reset on
       the cycles around the first event offered to the accumulators, and one 8
       cycles after it. After each aborted step the neuron state, fired state,
       every accumulator word, both inbox buffers, the step counters and the
       totals are read back against the model. The accumulators must hold a
       prefix of the step's events in stream order, none of them when the reset
       is seen within a cycle of the start. A release still offered in the cycle
       the core first sees the reset must not be taken while the core sees it,
       and the testbench, as the leaf would, withdraws it: no phase runs, and the
       status, state, accumulators, inbox and counters stay those of step 1.
       The second test runs the learning build with learning off.
       ``CCNT_SYN_EVENTS`` must count only the events that reached the
       accumulators before the abort.
     - Core sequencer, synapse engine, accumulators
     - exists
   * - ``core_mesh_reset_buffer``
     - Two spike flits of the parity that integrate walks, taken by the core's
       input buffer while the walk refuses them, when the core sees a mesh
       reset. Neither may reach the inbox: both buffers are read back against
       the model once the walk has ended. After an init, four steps are run and
       the neuron state, fired state and accumulators must equal the model.
     - Core, resets
     - exists
   * - ``core_profile_spare``
     - The high word of every profile read right after reset, before any
       write, from whatever the flops hold at power-up (random in Verilator,
       X in the simulator, where an unknown bit counts as set). Bits 63:31 are
       spare and must read 0.
     - Core, tile window
     - exists
   * - ``core_init_during_run``, ``core_init_during_run_learning``
     - Init commands during a run of 78 steps: served before the release with
       the rest of the previous step landing during the init, with the request
       from three cycles after the release to five cycles before it (the test
       requires at least one init served in the cycle the release is taken),
       during integrate while it waits for held flits, during update, and
       during a disabled step's discard walk, once with the held flits landing
       after the init has finished. Flits of the current step land before each
       init and after it. Every step must end within 20,000 cycles, and its
       ``CCNT_SPIKES_IN``, ``CCNT_COLLISIONS`` and ``CCNT_SYN_EVENTS`` must
       equal the inbox model, in which the init empties both buffers. In the
       races either order of init and integrate is accepted. Three plain steps
       follow each init, each with flits held until the next release, and at
       the end both buffers are read back against the model. The second test
       runs the learning build with learning off.
     - Core sequencer, inbox, management engine
     - exists
   * - ``host_if``, ``host_if_slow_mesh``
     - Host interface against models of its NI, root and leaf: registers,
       holes, bursts of every type and size, eight in flight, both streams,
       gating on and off, stop, watchdog, error count, host, mesh and array
       resets. The second runs the mesh clock at a quarter of its speed.
     - Host interface
     - exists
   * - ``host_wrap_lengths``
     - WRAP bursts of every length from 1 to 16 beats at every size (and one
       oversize), written then read back. Lengths 2, 4, 8 and 16 wrap as AXI
       defines, every other length answers SLVERR on every beat and changes
       nothing.
     - Host interface
     - exists
   * - ``host_irq_clear_race``
     - An error cause swept across the write-one-to-clear of its interrupt
       bit, then held on the cycles around the point where their order
       changed, until the two meet in one host cycle (the test fails if they
       never do). The bit stays set when they meet, and is cleared only when the
       cause came first.
     - Host interface
     - exists
   * - ``host_errors_across_reset``
     - Router drops before, during and after twelve host resets. Drops up to
       the end of each reset are cleared with the count, and drops from the
       fourth mesh clock edge after it, the first of them ahead of the first
       report from the mesh, must all be in ``REG_ERROR_COUNT`` and set the
       error cause (the test fails if no attempt puts a drop ahead of that
       report).
     - Host interface
     - exists
   * - ``host_error_saturation``
     - The drop input is built 31 bits wide, and 0x7000_0000 drops arrive in
       one mesh cycle, four times. After each, ``REG_ERROR_COUNT`` must read
       the sum, up to its limit of 2^32 - 1, where it stays.
     - Host interface
     - exists
   * - ``host_run_restart``
     - ``REG_RUN`` while the mesh reset pin is held answers SLVERR, and a
       write issued at eight offsets up to 4 mesh cycles after the pin rises is
       held if the mesh is still restarting and starts a run of one step. In an array reset whose last domain enters the reset
       late, a write answers SLVERR, and one issued after every domain has
       entered it is held and served. The test fails if no write met the
       mesh restarting.
     - Host interface
     - exists
   * - ``host_irq_across_reset``, ``host_irq_across_reset_slow_mesh``
     - Run-done and timeout events at the root, swept mesh edge by mesh edge
       from 120 host cycles before a host reset of 2 or 40 host cycles to
       150 ns after it. An event after ``rst_host_n`` falls, in the reset or
       ahead of the root's answer, must set its cause, and one more than a
       mesh cycle before the fall must not. ``irq`` follows the enables
       written after the reset, and ``REG_STATUS`` and ``REG_STEPS_LEFT`` come
       from the answer. The root model loads a new record in every cycle and
       marks answers, as the barrier root does. The test fails if no event
       fell in the reset or ahead of the answer. The second runs the mesh
       clock at a quarter of its speed.
     - Host interface
     - exists
   * - ``host_status_after_reset``, ``host_status_after_reset_slow_mesh``
     - ``REG_STATUS``, ``REG_STEP`` and ``REG_STEPS_LEFT`` read from the first
       cycles after host resets: each read must show ``invalid`` with the
       root's fields at 0, or the root model's present state. Sixteen resets
       of 2 or 30 host cycles with the root's state changed just after the
       fall, half with the answer held back, must never show the state from
       before and must raise the run-done cause. With the answer held back,
       the request must be up, the registers must stay at their reset values
       and a ``REG_RUN`` write must be held until the answer, then start the
       run. A second host reset before the answer clears a run end between
       the two falls and sets the cause of a watchdog in the second reset.
       With the mesh held in reset over the host's release, ``invalid`` and
       ``mesh_reset`` stay set and no request reaches the root until the mesh
       is released at six offsets. A mesh reset with the status valid leaves
       ``invalid`` clear. The second runs the mesh clock at a quarter of its
       speed.
     - Host interface
     - exists
   * - ``host_reg_map``, ``host_reg_map_learning``
     - The register header, read through DPI, against ``chw_pkg`` and the
       interface document: every global offset and register field, window and
       word index, and the document's address example. Every field of the
       memory words, core and tile registers, routes and stream beats is
       compared with the same field set to ones in the packed type of
       ``chw_pkg``, and the word macros and the beat functions with the
       package's indices and types. Then, through the header's
       offsets, every global register's reset value after the first reset and
       after a host reset with each register away from it, writes of all ones
       to the read-only and read-write registers, narrow ``REG_RUN`` writes,
       and a read and a write of every hole of the page (DECERR). The second
       is the learning build.
     - Host interface, register header
     - exists
   * - ``host_if_learning``
     - The learning build: the learning registers with clamping and strobes,
       the root's copy after each write, after a write in mid-run and after
       host, mesh and array resets, and at every run command the root holding
       the values written before it.
     - Host interface, learning registers
     - exists
   * - ``learn_sweep``, ``learn_sweep_seed2``, ``learn_history``, ``learn_overlap``
     - The learning engine with the synapse engine, the testbench playing the
       lanes and the sequencer, against the learning rule computed in the
       testbench from the specification: random lists in every format and in
       random order, random traces, decays, bump, shift, reward and E, the
       whole synapse memory and every pre trace word read back after the sweep.
       ``learn_history`` marks histories by three integrate walks and reads
       them back, over two rounds of new memory. ``learn_overlap`` gives the
       next axon a list that shares or starts inside the one before it.
     - Learning engine, sweep mode of the synapse engine
     - exists
   * - ``learn_sweep_empty``
     - The same testbench with no valid axon and an empty synapse memory.
       Every pre trace word is still rebuilt from its written start and
       history, and the synapse memory and every pre trace word are read back
       against the rule computed in the testbench. The sweep's length with
       nothing to sweep is printed (``FIGURE learn_sweep_cycles_empty``).
     - Learning engine
     - exists
   * - ``learn_sweep_bench``
     - The synapse benchmark's full memory swept with E = 8
       (``FIGURE learn_sweep_entries_per_cycle``, target >= 1.0, and
       ``FIGURE learn_sweep_cycles``).
     - Learning engine, sweep throughput
     - exists
   * - ``core_learning_off``
     - The core testbench on the learning build, where every release carries
       E = 0, against the inference model.
     - Core, learning build
     - exists
   * - ``learn_stdp_pairs``
     - One core of the learning build with the NI and leaf played by the
       testbench. The second review's example both ways round and with pre
       and post in the same step, each with rewards 1, 0 and -1, checked
       against the model and against the weights and traces worked by hand.
       Then lists of every weight width 1 to 8, signed and unsigned, pushed
       to both ends of their range.
     - Learning engine
     - exists
   * - ``learn_sweep_shared_rows``
     - Short lists packed so that every row holds several, lists duplicated
       so that a later one rewrites what an earlier one left, and lists that
       start inside another one, each on the axon after the list it
       shares. Trace words with history bits at and above E are written at
       some epoch starts. Synapse memory and both trace windows against the
       model after every epoch.
     - Learning engine, review case 12
     - exists
   * - ``learn_epoch_1``, ``learn_epoch_8``, ``learn_decays``,
       ``learn_random``
     - Epochs of 1 and 8 steps. Decays 0 and 255 and bumps 0 and 255, with
       whole and partial writes to both trace windows. Random lists,
       configuration, epoch lengths and rewards, where every release carries
       its own length and reward and only those at an epoch start count, with
       disabled steps in mid-epoch and trace words written at epoch starts.
     - Learning engine
     - exists
   * - ``learn_sweep_mgmt``, ``learn_sweep_mesh_reset``,
       ``learn_sweep_core_reset``
     - Events while the sweep runs, found by polling the core status. Reads
       and writes of the synapse memory and both trace windows wait for the
       sweep and the close pass. A mesh reset lets the sweep finish. A core
       reset leaves every row either as it was or as the sweep wrote it, and
       an init and a clean epoch follow.
     - Learning engine, resets
     - exists
   * - ``learn_sweep_hold``
     - Two profile reads issued while the status shows the update of an
       epoch's last step. The first waits out the update and is served while
       the sweep is due, so it holds the sweep's start. The reads must match
       the model, the sweep must still run, and the synapse memory and both
       trace windows must match the model after it, three times over.
     - Learning engine, management engine
     - exists


Top-level tests
===============

All run on a 2x2 mesh unless noted, against the reference model, with random
AXI-Stream stalls.

The testbench's AXI master runs each channel in its own process, so many
bursts are in flight, with random gaps on W and random stalls of B and R
ready. Answers are matched to bursts in the order the addresses were
accepted, and each one's ID, length, ``rlast`` and response are checked. The
configuration and the checks that read every tile (after each run, at the end
of a test, and of the learning state) queue the words of every tile and issue
them as bursts of two beats (``+bulk_beats``), the tiles in turn, so that all
cores serve requests at once. Every word read is still compared with the
model, and a tile's writes go out, and into the model, in their own order.
The pace is then set by the eight requests the array holds at a time and
their round trip, rather than by one core. At 1:1, ``top_ratio_1_1`` wrote
its 19,724 configuration words in about 93,000 mesh cycles, 4.7 a word, so a
request takes about 38 mesh cycles from the host and back (``make test``).

Most tests load the memories of their network, and read them back for the
checks, through a backdoor instead (``+backdoor=1``, the default). A module
bound into each RAM wrapper (``chw_ram_sp``, ``chw_ram_1r1w``) copies the
wrapper's flops or macro models to and from an image of the memory in
``chw_backdoor_pkg``, and one bound into the core does the same for the
profiles, the fired bitmap and the inbox's valid bits. The testbench maps each
window word to its memory, word and bits as the management engine and the
units pack them, puts every write into the model as the window would, and
compares every word it reads with the model. The table below gives the
blocks.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - Block
     - Memory of the tile
     - Word w of the block
   * - synapse memory
     - ``u_core.u_synapse.u_rows.u_synapse_sram``
     - row w / 4, bits 64 (w mod 4) up
   * - input axon table
     - ``u_core.u_synapse.u_fetch.u_axon_table``
     - word w
   * - output axon table
     - ``u_core.u_emitter.g_half[w mod 2].u_table``
     - word w / 2
   * - neuron state
     - ``u_core.u_lanes.g_lane[w mod 8].u_state``
     - word w / 8
   * - profiles
     - ``u_core.u_lanes.profile_q``
     - profile w / 2, low word or threshold
   * - fired bitmap
     - ``u_core.u_lanes.fired_q``
     - bits 64 w up
   * - fired payloads
     - ``u_core.u_lanes.u_payload``
     - row w / 8, bits 9 (w mod 8) up
   * - accumulators
     - ``u_core.u_acc.g_bank[(w / 4) mod 8].u_bank.u_ram``
     - word 4 (w / 32) + w mod 4
   * - inbox
     - ``u_core.u_synapse.u_inbox.g_payload[w / 4096].u_payload_ram`` and
       ``valid_q``
     - payload w mod 4096, and its valid bit
   * - pre traces
     - ``u_core.g_learning.u_learning.u_pre.u_pre_ram``
     - row w / 16, bits 16 (w mod 16) up
   * - post traces
     - ``u_core.u_lanes.g_post.u_post.g_lane[w mod 8].u_bank``
     - word w / 8
   * - multicast table
     - ``u_router.g_input[p].router_input.table_ram``, all five inputs
     - row w, every copy

A memory word goes through the backdoor only where the window would serve it:
in the router's table, or in a core whose written enable is set and that is
out of reset. Every other word, the core enables, the core and router
registers, ``CREG_LEARN_CONFIG``, the init command and the global registers
still go through the window, so a refused access still counts its drop. The
init command clears the accumulators, the inbox, the fired state and the
traces after the load, as it does after a load through the window. With the
backdoor on, the checks after a run read the fired bitmap, every fired
payload and the neuron state through it, the learning checks every synapse
word in use and all 4,096 pre trace and 1,024 post trace words, and the final
checks every word of every memory of every tile, where the window read the
state, the accumulators and the inbox. A test with ``+backdoor=0`` makes
every access through the window and then compares every memory through the
backdoor at the end as well. The management tests, ``top_ratio_2_3`` and
``top_learning_2_3`` keep the window, so its path keeps its coverage, and
``top_mgmt_all_memories`` checks the backdoor's map against it. The netlist
test has no backdoor, because synthesis flattens the wrappers and turns the
small arrays into gates.

.. list-table::
   :header-rows: 1
   :widths: 22 48 20 10

   * - Test
     - Checks
     - Requirement
     - Status
   * - ``top_ratio_1_4``, ``top_ratio_1_3``, ``top_ratio_1_2``, ``top_ratio_2_3``, ``top_ratio_1_1``
     - A random network from the host stream through every unit and back, at
       each ratio, with random stalls. Each step against the model: output
       multiset per step, state. The 1:1 network has thresholds of at most
       6,000, so that neurons of nearly every profile fire.
     - Build order, semantics, bit-exact across ratios
     - exists
   * - ``top_ratio_sweep``
     - One random network and input run three times, separated by array
       resets, at 1:4 without stalls, 1:1 with 40% random stalls and 1:2 with
       bursts of stalls. Each pass against the model, and the fired bitmaps,
       payloads and neuron states read in every pass equal to those of the
       first.
     - Bit-exact across ratios and backpressure
     - exists
   * - ``top_range_formats``
     - A random network with five groups a list, a quarter of the groups on
       the reserved delay width codes, and input payloads of 0, 1, 255, 256,
       257 and 511 among the random ones.
     - Range
     - exists
   * - ``top_range_decay``
     - A random network where each profile has one decay at 0 or 4,095 and the
       other in between, and profiles at the four corners of bias and
       threshold and at payload shifts 0 and 31, with bursts of stalls. The
       other thresholds are at most 20,000, so the shift 0 and 31 profiles
       fire.
     - Range
     - exists
   * - ``top_multistep``
     - Runs of four steps, output stream and state checked at the end of each
       run.
     - Run control
     - exists
   * - ``top_decay_0``, ``top_decay_4095``, ``top_weight_1``, ``top_no_stalls``
     - Decays at 0 and 4,095, 1-bit weights with no delay field, no stalls.
     - Range
     - exists
   * - ``top_disabled``
     - Random networks with 40% of the cores disabled. The writes to the
       disabled cores go through the window and answer SLVERR.
     - Core enable
     - exists
   * - ``top_mesh_3x2``
     - A mesh that is not square. Runs in the simulator only.
     - Mesh parameters
     - exists
   * - ``top_learning_off``
     - The learning build with learning off against the model.
     - Two builds
     - exists
   * - ``top_learning_2_3``, ``top_learning_1_3``, ``top_learning_3x2``
     - Random learning networks over several epochs, one run per epoch with
       its own reward, at the ratios 2:3 and 1:3 on 2x2 and at 1:3 on 3x2.
       After every epoch the synapse memory in use, both trace windows and
       the learning configuration of every tile are read (over AXI in
       ``top_learning_2_3``, through the backdoor in the others) and compared
       with the model. The 3x2 run is in the simulator only.
     - Learning, bit-exact across ratios
     - exists
   * - ``top_learning_stop``, ``top_learning_disable``
     - A stop, and a core disable, written while a core sweeps (found by
       polling its status over AXI). The run ends after the sweeping step or
       the next one, and the disable takes effect at the next boundary. Both
       continue against the model.
     - Learning, run control, core enable
     - exists
   * - ``top_learning_midrun_1_1``, ``top_learning_midrun_1_3``
     - One run of four epochs at 1:1 and at 1:3 on 2x2. The reward of the
       second epoch is written while core (0,0) sweeps at the end of the
       first (the core must still be sweeping after the write is answered),
       and the epoch length and reward of the third are written while the
       second epoch's first step is held open at the host by its withheld
       marker. Every core must apply each value from the next epoch, as the
       model does, so the synapse memory, the traces of the axons in use and
       of every neuron, and the state are compared after the run. The registers read
       back, and the step counters of the last step, which sweeps, keep the
       timing rules below.
     - Learning, run control
     - exists
   * - ``top_learning_race_1_1``, ``top_learning_race_1_3``
     - Seven trials at 1:1 and at 1:3 on 2x2, with epochs of one and two
       steps in turn. Each trial runs to the end of the epoch in progress,
       holding back the end-of-step beat of its last step until every core
       reports done, so the release that opens the next epoch waits for that
       beat alone. ``REG_LEARN_REWARD`` and ``REG_LEARN_EPOCH`` are then
       written before the beat is taken, at five offsets spread from 0 to the
       host cycles that the first trial measured from the beat being taken to
       ``s_axis_tready`` rising again, or after that rise. A longer epoch gets
       the reward written first and a shorter one its length, and the run
       stops where the first outcome sweeps, so every outcome gives the same
       output stream. The synapse
       words in use and both trace windows are then compared with the model
       rebuilt for each order of the release and the two writes. The test
       prints the outcome it saw, and fails when the state matches none, or
       only one that the Interface document rules out for the cycles at which
       the beat was taken, the release reached the host and the writes were
       issued and answered. The router delivery sets of each trial are
       compared with the model's for the first outcome, with the matched
       outcomes of the earlier trials. They are the same for every outcome of
       the trial, because it stops before any sweep that differs, and a digest
       of the sets of each rebuilt outcome shows it for the one matched.
     - Learning, run control
     - exists
   * - ``top_learning_traces``
     - Two epochs of two steps at 1:2, each split into two runs of one
       step. After each epoch all 4,096 pre trace words and the 1,024 post
       trace words of every core, with the synapse memory in use, are
       compared with the model. Between the two runs of an epoch the post
       traces and the pre traces of the axons in use are compared, so the
       histories are seen in mid-epoch.
     - Learning
     - exists
   * - ``top_power_on``
     - The power-on reset, left one domain at a time. In the host's first
       cycle a register read and a tile write (refused after 3 host cycles,
       the mesh being held), and the input beats of the first step wait on
       the stream. In the first cycle after the mesh reset a tile read and a
       core enable written while the core is in reset (held, then served).
       In the first cycle after each core's reset a read of
       ``CREG_LEARN_CONFIG`` and a synapse word write, both to be served.
       Then four runs of one step against the model. After every step the
       three counters the model does not predict are held to the rules of
       the specification: ``CCNT_UPDATE_CYCLES`` from 128 (each lane takes
       its neurons one a cycle) to 140, ``CCNT_SYN_EVENTS`` at most four
       times ``CCNT_INTEGRATE_CYCLES``, ``CCNT_STALLS`` at most
       ``CCNT_INTEGRATE_CYCLES`` and 0 in a step without synapse events, and
       all three 0 for a disabled core. The totals must equal the sums of
       the step counters. The top-level port checkers run from power-on.
     - Resets, interface, core counters
     - exists
   * - ``top_multicast``
     - A tree from a core through its own local port to two other cores, a
       tree from a core to three cores and the host port, a tree from the host
       to every core, and a tree to the source core alone. Delivery sets per
       router, the output stream, and the receiving neurons' state.
     - Router, corner cases
     - exists
   * - ``top_formats``
     - One list with the sixteen weight formats, every exponent and every
       delay width code (the reserved ones acting as 4), crossing a row
       boundary. A 4-bit delay field with every delay from 0 to 15. A 3-bit
       entry, a descriptor and an 8-bit entry in one synapse word. A list
       that runs past the end of the synapse memory. Input payloads 0, 1, 255,
       256, 300 and 511, and collisions with the larger payload first, last
       and equal.
     - Range, corner cases
     - exists
   * - ``top_axon_empty``
     - Spikes to a valid axon with no groups, to an invalid entry whose other
       fields are not zero, and to a list whose group has a count of 0, beside
       a list that works. Synapse events, counters and state.
     - Corner cases
     - exists
   * - ``top_delay_slot``
     - Delay 15 (by base delay, by base plus field, and clamped from 18) from
       a spike integrated in step 2 and delay 0 from one integrated in step 17,
       summed in one slot before update reads it, up to both accumulator
       rails.
     - Corner cases
     - exists
   * - ``top_mgmt_all_memories``
     - The first, last and a middle word of every block of each tile window
       written whole, with a random strobe and with no strobe, and read back
       against the model, and small blocks read whole. Every global register,
       with byte and word strobes on the writable ones. INCR and FIXED bursts
       of sizes 1 to 8 bytes and up to 256 beats, WRAP of 2, 4, 8 and 16 beats
       at every size, the reserved burst type, 16-byte beats and WRAP of 3, 5
       and 7 beats answering SLVERR on every beat. DECERR for holes, tiles
       outside the mesh, unmapped space and the learning registers, and in a
       burst that runs off a block. SLVERR from a disabled core, with the
       router blocks still served. Twenty reads and twelve writes in flight.
       Two writes to one word in flight, and a read beside a write to one word.
       The backdoor's map: in tile (1,1) the first 32 words of every memory
       block (every lane, half, row word and bank of the low bits), its last
       word and 16 random ones, and 8 random words a block in the other
       tiles, written through the window and compared through the backdoor,
       then as many written through the backdoor and read through the window,
       and every memory word compared through the backdoor at the end.
       ``top_mgmt_all_memories_learning`` runs the same on the learning
       build, with the trace windows and the learning registers.
     - Management, interface, testbench backdoor
     - exists
   * - ``backdoor_rams``
     - The backdoor of the RAM wrappers alone, on the eight shapes the array
       uses (flops, the four macro kinds of ``chw_ram_sp``, banks, slices and
       lanes of ``chw_ram_1r1w``): every word written through the ports is
       read from the image, and every word written into the image is read
       through the ports.
     - Testbench backdoor
     - exists
   * - ``top_gating_eos_1_4``, ``_1_3``, ``_1_2``, ``_2_3``, ``_1_1``
     - At each ratio, a run whose next run's beats wait behind its last
       marker and are not taken between the runs, that next run, a run with
       gating off in which ``s_axis_tready`` stays low and nothing is taken,
       and a run with gating on that starts with the beats left waiting. Every
       step against the model. Review case 1.
     - Barrier, host stream
     - exists
   * - ``top_core_reset_integrate``, ``top_core_reset_emit``
     - At 1:3, each step is held open at the host (marker withheld) until core
       (1,0) is seen in integrate, or in update and emit. Eight state reads are
       issued to it and the core is reset: each read answers OKAY or SLVERR,
       reads in the reset answer SLVERR and ``TCTL_DROP_REQUESTS`` counts every
       refusal, the router blocks are served. In the first host cycle after
       the reset a tile read and write and the held step's marker, and the run
       completes with ``REG_STEP`` at its end. Then an array reset, a reload
       and a clean run against the model. Review cases 2 and 3.
     - Resets, management
     - exists
   * - ``top_host_reset_reads``
     - Eight reads in flight to every core when the host is reset with the
       array stopped: every ready, valid and ``irq`` output low in the reset,
       in the first host cycle after it a tile read, a tile write and a
       register read, old answers never seen, ten reads in flight, and the
       next run's first end-of-step word of count 0 for the previous run's
       last step, then the run against the model. Review case 3.
     - Resets, management
     - exists
   * - First cycle after each reset
     - A tile read and a tile write issued in the first host cycle after the
       reset ends, in ``top_core_reset_integrate``, ``top_core_reset_emit``,
       ``top_host_reset_reads``, ``top_host_reset_mid_step`` and
       ``top_mesh_reset_mgmt``, and after the power-on reset of each domain
       in ``top_power_on``. Review case 7.
     - Resets
     - exists
   * - ``top_payload_mix``
     - Binary and graded sources into one axon with payloads 0, 255 and 256,
       from three cores and the host, into a negative weight. Review case 5.
     - Payload encoding
     - exists
   * - ``top_broadcast``
     - On a 4x4 mesh, a tree from core (3,3) to every core and the host
       (count 17) and a tree from the host to every core (count 16), X then
       Y, over three steps. Each step must close, the host must get the
       spike of step 2, and the receiving neurons, the outputs and the router
       delivery sets must match the model. The simulator only. Review case 6.
     - Destination count
     - exists
   * - ``top_watchdog_array_reset``
     - After two clean steps, a host spike into a group whose entry at (0,0)
       asks for S. ``RCNT_ILLEGAL_MASK`` of (0,0) and ``REG_ERROR_COUNT`` must
       read 1, the error and timeout causes come with ``running`` and
       ``timeout`` set and no ``run_done``. Then an array reset: the abort
       cause, step 0, both counts 0, and after a reload a three-step run, the
       state and the counters against the model. Review case 13.
     - Errors, recovery
     - exists
   * - ``top_reset_stopped_core``
     - After a two-step run, the core with the most spikes in its inbox (in
       the model) is reset with the array stopped. Its state reads answer
       SLVERR in the reset and its enable is 0 after it. It is enabled,
       initialized and its state reloaded, and a three-step run must close
       and match the model, with the state and the counters. Review case
       16.
     - Resets
     - exists
   * - ``top_host_reset_mid_step``, ``top_host_reset_update``
     - Host reset in step 3 of a five-step run after the step's beats were
       taken and with its marker withheld, with core (0,0) seen in integrate
       (at 1:3), or in update and emit (at 1:2). The run goes on without the host,
       the next end-of-step word has count 0 and no spikes before it, and
       every later step, the state and the counters match the model. Review
       case 16.
     - Resets
     - exists
   * - ``top_disable_mid_step``
     - Core (1,1) disabled while step 2 is held open at the host with the
       core in integrate: ``TCTL_CORE_ENABLE`` shows the write but not yet the
       change, the change comes at the release of step 3 as the model has it,
       and the run, the state and the counters match the model. Enabled again
       while stopped for a clean run. Review case 17.
     - Core enable
     - exists
   * - ``top_host_double_reset``, ``top_host_double_reset_1_4``
     - On a dense network at 2:3 and at 1:4, a profile read issued to core
       (1,1) while it integrates, then two host resets, with ``REG_STATUS.draining`` set
       between them. In the first cycle after the second reset eight reads to
       other profile words of the core, so one has the held read's tag: each
       must return its own word. The run goes on, its end-of-step word has
       count 0, and it and a clean run match the model. Review case 18.
     - Resets, management
     - exists
   * - ``top_mesh_reset_mgmt``
     - Mesh reset in integrate of step 3 with eight state reads at core (1,1).
       In the reset: tile reads answer SLVERR, ``REG_STATUS.mesh_reset`` is
       set, ``REG_RUN`` answers SLVERR, ``s_axis_tready`` is low. After it: a
       tile read and write in the first host cycle, the abort cause, step 0,
       every enable and tile counter 0, then an array reset, a reload and a
       clean run against the model. Input beats of step 3 that the port had
       not taken before the reset stay queued at the host, and the model takes
       them in the clean run's first step as the array does. Review cases 13
       and 18.
     - Resets, management
     - exists
   * - ``top_reset_core_wait``, ``top_reset_mesh_phases``, ``top_reset_array_phases``
     - At 1:2 on a small network, each step is held open at the host until
       core (1,0) is seen in the phase asked for. A core reset while it waits
       for a release, as in ``top_core_reset_integrate``. A mesh reset while
       it waits, integrates, and updates and emits, one after another, and an
       array reset while it integrates, and updates and emits. After each
       mesh or array reset the abort cause, step 0, every tile control word,
       then an array reset, a reload and a three-step run against the model,
       and at the end the final checks. A write of ``REG_RUN`` in each held
       run must answer SLVERR, and ``REG_STATUS.mesh_reset`` is read during
       each mesh reset. Written for the reset cover points.
       ``top_reset_core_wait_1_4`` repeats the core reset at 1:4, where the
       reload after the array reset meets the core's access window, which the
       tile agent holds.
     - Resets
     - exists
   * - ``top_axi_bursts``
     - The burst checks of ``top_mgmt_all_memories`` alone on tile (1,1),
       a hole answering DECERR, a disabled core answering SLVERR and twelve
       reads in flight, for the AXI cover points. It was written while
       ``top_mgmt_all_memories`` still failed in Verilator.
     - Management, interface
     - exists
   * - ``top_array_reset_enable``
     - A run, an array reset 0, 2, 5 or 9 host cycles after its end, then
       every core enabled while stopped, and the neuron state read back as the
       run left it. The state is then reloaded (tile (0,1) one word per burst)
       and read back, the enable of tile (0,1) alone is cleared and written
       again, and the state is read again, and again after an init command:
       enables never change it.
     - Resets, core enable
     - exists
   * - ``top_array_reset_first_access``
     - Four array resets at 1:4. After each, one core is enabled once the mesh
       is up, and a synapse word is written and read back as soon as
       ``REG_ARRAY_RESET`` reads 0, while the core's crossing may still be
       reopening. Both must answer OKAY.
     - Resets, management
     - exists
   * - ``top_release_held_mesh_reset``
     - On the dense network at 1:4, core (1,1) is disabled while step 2 is
       held open at the host, so the stop that ends the run finds it
       disabled and it walks its buffer. As soon as ``run_done`` is seen the
       core is enabled again, a run is written, and once ``REG_STEP`` reads 3
       and the core's status still shows the stop of step 2 the mesh is
       reset. Before the reset the status must read phase 1 with done set
       for step 2 and the enable clear, as the core is still in its walk.
       After the reset the status must reach phase 0 with step 2 and done
       clear, and the core's neuron state, fired bitmap and step counters
       must be those of step 2 in the model. A one-step run with the core
       enabled must then end. An array reset, a reload and a clean run follow.
     - Resets, core enable
     - exists
   * - ``top_release_window``
     - The case of ``top_release_held_mesh_reset``, with core (1,1)'s own
       walk of step 1's spikes, and the mesh reset swept over the release's
       arrival at the core. A first round polls the core's status after the
       run's write to find the span in which it takes the release, and the
       reset then falls at the write, halfway to that span, and at nine
       points spread evenly from 20 host cycles before the span to 20 after
       it. In every round the core must end up waiting for a release at step
       1 or 2 with done clear, the enable of the last release or stop it
       took, and the neuron state and fired bitmap of step 1. Its step
       counters must be those of step 1, or with the release taken, show no
       spike, event, fired neuron, flit or collision. A one-step run with the
       core enabled alone must then end, and an array reset and a reload
       follow. A clean run and the final checks end the test.
     - Resets, core enable
     - exists
   * - ``top_mesh_reset_delivery_1_4``, ``top_mesh_reset_delivery_1_1``
     - A mesh reset while the cores receive spike flits. A reference step
       gives the mesh cycles from a run's write to ``run_done`` (946 at 1:4
       and 294 at 1:1 in the simulator), and the reset then falls at 16
       points spread evenly over them, each in a one-step run whose
       end-of-step marker is withheld, so the step is still open at the
       reset. After each reset, ``aborted`` and the abort cause must be set,
       ``REG_STEP`` and ``REG_STEPS_LEFT`` read 0, and every tile's control
       words and router drop counters read as the specification leaves them
       after a mesh reset. Twice the reference length later, and again one
       length after that, every core must wait for a release at the aborted
       step or the one before, with done clear, and its step counters must
       not have moved. The enables, the init command and the state from the
       generator then follow, the inbox and accumulators must read as
       cleared, and a two-step run from the start of the network, with the
       input beats the port had not taken going first, must match the model
       in its rasters, state, counters, accumulators and inbox. The core
       totals count the aborted steps, so an array reset precedes the final
       clean run and checks.
     - Resets
     - exists
   * - ``top_enable_while_behind_s4``, ``top_enable_while_behind_s5``
     - One core alone enabled, at 1:4 (6.8 ns against a mesh of 1.70 ns),
       with the host and the other cores near the mesh rate. Its 72 axons
       have lists of up to three groups of up to 60 entries. In step s-1 of a
       gated run of nine steps the host sends a binary spike to each axon and
       clears the core's enable, so the release of s finds the core disabled
       and it walks that buffer. Steps s and s+1 have markers only, sent as
       soon as ``s_axis_tready`` rises. In step s+2, held open, the enable is
       written again, and the core's status must then show the release of
       s+1 or a later one. From s+3 on the host sends eight spikes a step to
       the core. The run must end after step 9 and match the model in its
       output, state and counters, so the spikes of s+3 are integrated at
       s+4. Core (1,1) with s = 4, and core (0,0), whose node is the root's,
       with s = 5.
     - Core enable, clock ratios
     - exists
   * - ``top_disabled_runs_1_3_1_4``, ``top_disabled_runs_1_2``
     - Every core disabled, the host near the mesh rate, and twelve runs of
       six steps, gated and ungated in turn. In the first test each core has
       its own period between 1:3 and 1:4, rotated every run, and most runs
       are written a few host cycles after the previous one ended. After
       every third run, and in the second test, with every core at 1:2,
       after every run, each core is enabled with the array stopped so that
       its status can be read, and its ``CREG_STATUS.step`` must be the
       run's last step. The enables are then cleared again. The barrier
       checkers must stay quiet, and at the end every core must reach phase
       0 and the stopped array must match the model.
     - Core enable, run control
     - exists
   * - ``top_run_after_mesh_reset_1760``, ``top_run_after_mesh_reset_3450``
     - The array stopped and every core disabled, with the mesh at 1.70 ns and
       the host at 1.76 ns (cores at 1:4) or 3.45 ns (cores at 1:1).
       ``rst_mesh_n`` is held low for 1 to 6, 8, 10, 13, 16, 19 or 20 mesh
       cycles and rises at one of ten points of a mesh cycle, and a
       ``REG_RUN`` = 1 write goes out 0 to 10 host cycles after the pin rises,
       gated with one marker waiting on ``s_axis``, and ungated. The write
       must answer OKAY, the run must end with run_done alone and, with
       gating on, only after taking the marker, and exactly one end-of-step
       word must follow, for step 1. Then the same with the write 0 to 40
       host cycles after a write of ``REG_ARRAY_RESET``. A write refused
       there is written again once the array reset has ended, and the test
       fails if every such write was refused.
     - Run control, resets
     - exists
   * - ``top_enable_after_mesh_reset``
     - Core (0,0) at 1:4 (6.8 ns) with the host at 1.78 ns, on a random
       network whose neurons have no targets. With the array stopped,
       ``rst_mesh_n`` is held low for 1 to 20 mesh cycles, the core's enable
       goes out 0 to 3 host cycles after the pin rises (0 or 1 after a reset
       longer than 4 cycles), and after a write of ``REG_INPUT_GATING`` and a
       read of ``REG_IRQ_STATUS`` a two-step run is written with 8 spikes to
       the core in step 1. ``TCTL_DROP_SPIKES`` must read 0 and
       ``CCNT_SPIKES_IN`` of step 2 must be 8. Every fourth round and the
       last also match the model in the state and counters. The test ends
       its sweep at the first point that fails.
     - Core enable, resets
     - exists
   * - ``top_run_hold_fast_host``, ``top_run_hold_slow_host``
     - The mesh at 1.70 ns, the cores at 1:4 and the host at 1.78 ns or
       3.45 ns, on a random network whose neurons have no targets. In 22
       rounds ``rst_mesh_n`` is held low for 1 to 20 mesh cycles and a
       ``REG_RUN`` write goes out 0 to 10 host cycles after the pin rises,
       with gating on and off. Step 1 must take the end-of-step beat, exactly
       one end-of-step word must come for each step, ``REG_STEP`` must show
       the run's last step, and no ``REG_STATUS`` read issued after the
       Interface document's bound may show ``draining``. In 4 more rounds
       core (0,0) is enabled in the first host cycle after the rise and a
       run takes 8 spikes to it in step 1: ``TCTL_DROP_SPIKES`` must read 0
       and exactly 8 spikes must come in at step 2.
     - Run control, resets
     - exists
   * - ``top_stop_during_run``
     - Three runs of four steps, each with ``REG_STOP`` written a random number
       of host cycles after ``REG_RUN``. The last step of the run must lie
       between the step ``REG_STEP`` showed just before the stop and the step
       after the one it showed just after it, with ``stop_pending`` set while the run is active and
       ``REG_STEPS_LEFT`` 0. The model runs as many steps, and the state and
       counters are checked (the output words of these runs are not). A last
       run takes the beats left waiting and is checked in full, output
       included.
     - Run control
     - exists
   * - ``top_barrier_mgmt``
     - A four-step run with reads and writes to the multicast tables, synapse
       memories and axon tables of every tile, and reads of neuron state,
       until after the run has ended, so steps close and the run stops with
       requests in flight. Writes put back the word the model holds or carry
       no strobe. Each state read must equal the model's value at one of the
       run's step boundaries, and the run, the state and the counters match
       the model.
     - Corner cases, management
     - exists
   * - ``top_core_figures``
     - A dense 2x2 network (1,024 axons a core, lists of up to 80 entries of
       8-bit weights and 4-bit delays to random neurons, about 200 input beats
       a step) run one step at a time. Core (1,1)'s step counters are read
       through the AXI slave after each step, its synapse events against the
       model, and the synapse events over the integrate cycles of all steps
       (``FIGURE top_synapse_events_per_cycle``, target >= 3.2) and the
       largest update cycle count (``FIGURE top_neuron_update_cycles``,
       target <= 140) are printed. Needs ``CCNT_INTEGRATE_CYCLES`` and
       ``CCNT_UPDATE_CYCLES``.
     - Synapse and update targets
     - exists
   * - ``top_axi_write_rate``
     - The AXI write channel driven with its valids held high and
       ``s_axi_bready`` high. An INCR burst of 16 beats with no strobe to the
       global registers must pass one beat a host cycle
       (``FIGURE top_axi_write_beats_per_cycle``, target == 1.0), answer
       DECERR for its two beats past ``REG_STEPS_LEFT`` and leave
       ``REG_WATCHDOG`` and ``REG_IRQ_ENABLE`` as they were. Two such bursts back to back, and 16 and twice 16 beats to a
       synapse memory, print the beat rate and the host cycles from a burst's
       last beat to the next address and to the next beat, with no bound,
       since the Interface document gives none and tile beats wait for tags.
       Throughout, ``s_axi_wready`` may be high only while a taken address
       has beats to come, and no beat may be taken in its address's cycle or
       before it.
     - Interface
     - exists
   * - ``top_axi_data_before_address``
     - Synapse bursts of 1, 4, 16 and 2 beats whose data is offered 0, 1, 3
       and 20 host cycles ahead of the address, and a register write and a
       state burst whose data all goes out 8 cycles ahead of the first
       address. ``s_axi_wready`` stays low until each address is taken, every
       burst answers OKAY, and the words read back as the model has them. A
       clean run follows. Review case 28.
     - Interface
     - exists
   * - ``top_write_buffer_mesh_reset``, ``top_write_buffer_host_reset``
     - First, write data is offered with its address held back and the reset
       falls 20 cycles into it: no beat may be taken before the address, and
       after a mesh reset the same beats go with their address to the router
       counters and answer OKAY. Then at 1:4 a burst of 64 beats to core
       (1,1)'s synapse memory runs out of tags, and the reset falls once
       ``s_axi_wready`` has been low for three cycles with a beat offered. In
       the mesh reset every beat is still taken and the burst answers SLVERR.
       In the host reset the burst gets no response and nothing answers for 300
       host cycles, ``REG_STATUS.draining`` clears and the global registers
       read their reset values. After either, every word of the burst holds its
       old value or the written one, and the last beat taken before the reset
       and every later one hold the old value. The mesh reset leaves step 0, no
       abort cause and every enable 0. A burst written and read back and a
       clean run follow. Review case 29.
     - Resets, interface
     - exists
   * - ``top_out_stream_mesh_reset``
     - A network with many spikes to the host, run one step at a time until
       a step sends at least three. ``m_axis_tready`` is held low from before
       that step's run, and the mesh is reset with the step stuck. The
       offered beat must stay offered and unchanged in the reset and after
       it, the abort cause and ``REG_STATUS.aborted`` must be set, and once
       ``m_axis_tready`` rises exactly that one beat leaves in 3,000 host
       cycles and in the array reset after them. A clean run then checks the
       output stream against the model. Review case 20.
     - Resets, interface
     - exists
   * - ``top_irq_host_reset``
     - Host resets around the ends of runs, with the causes read before
       ``REG_IRQ_ENABLE`` is written again and ``irq`` following the enable
       and the clear. A step held open by its withheld end-of-step marker and
       a run of four steps with gating off that ends inside a reset three
       times its length must each set ``run_done``. A run ended, and a
       watchdog expired, 300 host cycles before the reset must leave no cause
       (the latter's run ends after the reset, so ``run_done`` alone). A
       watchdog that expires inside a 4,000-cycle reset, on a step held open
       by a unicast spike with a wrong count, must set ``timeout`` alone, and
       an array reset then sets ``abort``. A sixteen-step run with gating off
       also goes on through a reset of about eight of its steps and is checked
       against the model at its end. After every reset ``REG_STATUS``,
       ``REG_STEP`` and ``REG_STEPS_LEFT`` are read in turn from the first
       host cycle, back to back, with ``rready`` held high. The first read
       must show ``invalid`` set, and ``invalid`` must never set again once
       clear. The interface document gives no time for the root's answer, so
       the test requires it within 32 host cycles plus 16 mesh cycles of
       ``rst_host_n`` rising, about three times the round trip of the
       request's synchronizer and two transfers of the status crossing.
       While ``invalid`` is set, ``running``, ``timeout`` and ``gating``,
       ``REG_STEP`` and ``REG_STEPS_LEFT`` must read 0. Once it is clear,
       each value must be one the run can show from the test's own count of
       steps: no run after one that ended in the reset, the step of a stopped
       array, a step at least two past the one read just before the reset for
       the run going on, a step that never falls and steps left that never
       rise, the two consistent with the run's last step, and ``timeout``
       exactly while a step whose watchdog expired is still running. The
       host's own ``stop_pending``, ``aborted``, ``mesh_reset`` and
       ``array_reset`` must read 0 throughout, and ``draining`` is not
       checked. The names of the bits and registers come from the register
       header.
     - Interrupt, resets, run control
     - exists
   * - ``top_irq_host_reset_double``
     - The same polling across two host resets, the second falling 1, 3 and 6
       host cycles after the first ends, with the array stopped, and 2 cycles
       after a first reset in which a run of four steps ended. A read that
       completes before the second reset must show ``invalid`` set. After the second reset the checks of
       ``top_irq_host_reset`` apply.
     - Resets, run control
     - exists
   * - ``top_irq_host_reset_mesh_down``
     - The mesh is reset 20 host cycles before a host reset and held for 300
       host cycles after it, once in a sixteen-step run and once with the
       array stopped. ``invalid`` must stay set while the mesh is in reset,
       and clear within the time of ``top_irq_host_reset`` after the host sees
       the mesh up (4 mesh and 3 host cycles after ``rst_mesh_n`` rises). The
       status must then show step 0, no run and no steps left. Whether the
       host still shows ``aborted`` for an abort before its own reset is not
       given, so that bit is not checked. An array reset, a reload and a
       clean run follow.
     - Resets, run control
     - exists
   * - ``top_header_network``
     - A small 2x2 network built in C from the register header alone: every
       tile and global address, every field of the profiles, neuron states,
       input axon entries, descriptors, output targets, multicast entries and
       input beats, and the enables and init command. Only the synapse entry,
       for which the header has no macro, is packed as the specification
       gives it, and the testbench clears the memories through the backdoor
       first. After a one-step run and a two-step run, each ended by
       ``run_done`` alone, 176 words read through the header's addresses
       (fired bitmaps, fired payloads, neuron states, accumulators, core
       status and counters, router counters and tile control) must match the
       model, and 14 and then 22 of them must match values worked out by hand
       from the LIF update, the delay slots and the weight decode. The fired
       counter must equal the bits of the fired bitmap, and the output
       stream is checked by the model.
     - Interface, register header
     - exists
   * - ``top_host_reset_array_reset``
     - A host reset and then an array reset, once with the array stopped and
       once in a step held open at the host, each followed by a two-step run.
       The first end-of-step word after the array reset is that of step 1 and
       counts its spikes (150 in both cases), since no word is sent for step 0.
       The abort cause follows the second array reset alone.
     - Resets, output stream
     - exists
   * - ``top_host_reset_window``
     - A one-step run held open at the host, whose marker is sent when the
       cores are done. The host reset falls 0 and 1 host cycles after the
       marker was taken, and then at every cycle from 40 cycles before the
       point where ``irq`` showed ``run_done`` in a first run to 3 cycles past
       it. Then the same for a 600-cycle watchdog, timed from the run's write,
       whose held step closes after every reset. A cause seen on ``irq``
       before the reset must not be set after it, and one not seen may be set
       once. ``run_done`` must be set after the two resets next to the marker
       and after every reset of the watchdog rounds. Once cleared, no cause may come again, and
       ``REG_STATUS``, ``REG_STEP`` and ``REG_STEPS_LEFT`` must show the run
       over. Each sweep must have rounds on both sides of ``irq``.
     - Interrupt, resets
     - exists
   * - ``top_saturation_refractory``
     - Current at both rails in the step in which the refractory period
       expires, voltage at both rails in the next, accumulators at both rails,
       and profiles at the rails of bias and threshold.
     - Corner cases
     - exists
   * - ``top_core_reset_held``
     - One core held in reset over a step of a run: its accesses answer
       SLVERR, ``TCTL_STATUS`` shows the reset, its spikes are dropped and
       counted, and the array runs on. After the reset the core is disabled
       with its counters cleared, and after an enable and an init it matches
       the model again.
     - Resets
     - exists
   * - ``top_range_joins``, ``top_range_joins_learning``, ``top_range_tree_profiles``
     - All sixteen profiles of core (0,0) take their join fields from a table
       in which every fire join meets the voltage join off and on, every
       join shift from 0 to 7 appears and learn from root is set in half.
       Each lane holds two trees rooted in profiles l and l + 8, of four
       shapes between them, so that every pop count from 0 to 3 comes with
       push set and clear, and a point neuron after them. The children take
       other profiles, and host spikes reach every compartment through one
       list per tree, so compartments fire in some of the six steps and not
       in others. The state, accumulators and profiles are compared with the
       model after every step, and the model must count no compartment
       error. The learning build runs the same network with learning off.
       ``top_range_tree_profiles`` takes the decay and profile knobs of
       ``top_range_decay`` at 1:4, with trees in 60% of each lane and every
       profile drawing its join fields.
     - Range, dendritic trees
     - exists
   * - ``top_trees_2x2_r1_4``, ``top_trees_2x2_r1_1``, ``top_trees_ternary_2x2``
     - Random networks in which the generator places 60% and 90% of each
       lane's neurons in random trees that keep the listing rule (up to 128
       compartments at 1:1), and complete ternary trees that fill every lane
       at 2:3. Every profile draws its join fields. Each step is checked as
       in the ratio tests, with both compartment error counters of every
       core, and the model must count no error. Its count of the last step
       must also equal the generator's own walk of the stacks.
     - Dendritic trees, bit-exact across ratios
     - exists
   * - ``top_trees_learning_2x2``, ``top_trees_3x2``
     - Trees in 60% of each lane in the learning build, with learn from root
       in half the profiles, over two epochs of three steps at 1:3, checked
       as in ``top_learning_1_3``. On a 3x2 mesh at 1:2 in the inference
       build, in the simulator only.
     - Dendritic trees, learning, mesh parameters
     - exists
   * - ``top_trees_overflow``, ``top_trees_orphan_pop``, ``top_trees_leftover_learning``
     - The generator's rule-breaking cases in one lane of every core: the
       94-compartment tree with its children ordered by depth, which needs
       10 entries (1:1), a pop where the stack is empty (1:3), and
       compartments that push at the end of a lane (1:2, learning build
       with learn from root in every profile, so that the reverse pass pops
       an empty stack). Both counters of every core are compared with the
       model after every step, the model must count errors, and its count
       of the last step must equal the generator's.
     - Compartment errors
     - exists
   * - ``top_tree_errors``
     - On core (1,0), lane 0 pushes ten leaves and pops none, so the tenth
       push is dropped and nine entries are left. Lane 1 pops three entries
       from an empty stack. Lane 2 holds a five-level tree whose leaves are
       listed ahead of the deeper child, so its eleven leaves overflow the
       stack by two and its root finds one entry for three pops. The model
       must count 17 errors a step and 68 in four steps, and both counters
       and the state are compared with it after every step.
     - Compartment errors, review case 17
     - exists
   * - ``top_tree_or_rails``
     - Somas on core (0,0) that pop a child firing every step, with the OR
       join and no voltage join. Two rest at 0 under a threshold at the high
       rail, in subtract and zero mode, and are forced three steps in a row.
       Two sit at the low rail under the same threshold and two one below
       it, one crosses a threshold at the low rail from the high rail in
       subtract mode (the subtract saturates high) and one from the low rail
       in zero mode. One
       has a refractory period of 2, and one under AND pops a child that
       never fires. Point neurons with threshold -2^23 sit at the low rail
       with u = -10 in reset modes none and subtract, and a soma with the
       same threshold joins a child's voltage at the low rail. Four steps
       are checked against the model, which must leave the somas at rest at
       0, those at the low rail and the point neuron in reset mode none at
       -2^23, and the somas below the high rail at 2^23 - 2 in subtract mode
       and 0 in zero mode. Review cases 16 and 19.
     - Dendritic trees, saturation
     - exists
   * - ``top_tree_learn_from_root``
     - Learning build, two epochs of three steps with reward 100. Dendrite 0
       (learn from root set, never fires) feeds soma 8 through the voltage
       join, and dendrite 1 (the flag clear) feeds soma 9 in the same way.
       Host spikes on axon 1 reach both dendrites, and the somas fire. After
       each epoch the synapse word, the post and pre traces and the state are
       compared with the model, which must move the flagged dendrite's
       weight and leave the other's. A flagged compartment of lane 2 pushes
       with no parent, so the reverse pass gives it its own word. Review
       case 15.
     - Learning, dendritic trees
     - exists
   * - ``top_tree_figure``
     - Every neuron of all four cores in a tree. Each lane holds the complete
       ternary tree of 121 compartments, which needs all nine stack entries,
       and a tree of seven. Sixteen lists a core spread about ten host
       spikes a step over every compartment. Four one-step runs at 2:3
       without stalls are checked against the model, and after each the
       update cycle counter of every core is read over AXI. The largest is
       printed as ``FIGURE top_tree_update_cycles`` (target <= 140). It was
       137 in both simulators. Review case 17.
     - Update target with trees
     - exists
   * - ``top_init_during_run``, ``top_init_during_run_1_4``, ``top_init_phases``
     - Three cores enabled and core (1,1) a sink that only the host's
       unicast spikes reach (24 a step, to distinct axons), in gated runs of
       6 to 9 steps, one run a point. In one step of each run the host holds
       its marker and writes the init command to (1,1): 0, 60, 150 and 400
       host cycles after the release has reached it (``s_axis_tready``
       rising) at 2:3, 0, 30, 120 and 300 at 1:4, and at 1:2 once (1,1)
       reads integrate, update and done, and 250 cycles after the release.
       A third of the spikes to (1,1) goes at the release, a third as the
       init write goes out and a third after its answer. The write must be
       answered OKAY and every run must end. Before the marker goes, the
       state of (1,1) must equal the model's update of the step, or an
       update that found its slot cleared, for all neurons alike, and the
       step's spikes left in its inbox must be the last ones sent. The model
       takes that outcome and the init, and every later step, the state and
       the counters of all cores are compared with it, except the total
       counters of (1,1), which hold the free step. A step number that
       stands for 40,000 mesh cycles fails the test as a hang.
     - Interface, where requests meet
     - exists
   * - ``top_profile_spare_bits``
     - After power-on, with no write to any core but its enable, the high
       word of every profile of all four cores is read at 1:1. Bits 63:31
       are spare and must read 0. Verilator starts the flops from random
       values and the simulator from X, and an unknown bit counts as set.
     - Interface, tile window
     - exists
   * - ``top_spare_bits``, ``top_spare_bits_learning``, ``top_spare_bits_inbox``
     - After power-on, with every core disabled, every word of the global
       page and, in every tile, of the multicast table, the router counters
       and the tile control words is read at 1:1. After the core enables,
       the only writes, the same follows for the profiles, the core
       registers and the fired payloads, in the learning build for the pre
       and post traces as well, and in a test of its own for the inbox of
       every tile. A word that the interface names must answer OKAY and any
       other DECERR, and every bit outside the listed fields must read 0,
       the whole word where the read fails. The synapse memory, the axon
       tables and the neuron state keep whole words, and the fired bitmap
       and the accumulators are fields throughout, so they are not read.
       An unknown bit counts as set.
     - Interface, tile window and global registers
     - exists
   * - ``top_netlist_smoke``
     - The 2x2 array in gates, from the routed netlists of the array and the
       core that ``make pnr`` writes (or, with ``NETLIST_SMOKE_FROM=synth``,
       the netlists of its units that ``make synth`` writes), with the SRAM
       macros as their behavioural
       models and the cells as the kit's models, runs the directed case of
       ``top_multicast`` at the 2:3 ratio in four states from X. The
       outputs and the state are compared with the model as on RTL, without
       the per-router delivery check, which needs the RTL's router monitor.
       A random network of two steps would take some 770,000 mesh cycles,
       one and a half to three hours in gates, so it is not the test.
       The port checkers require every valid, ready and ``irq`` output, and
       the response codes and last flags with their valid, to be known once
       every domain has left its first reset. ``make netlist-smoke``, outside
       CI.
     - Sign-off
     - exists, outside CI


Synchronizer jitter
===================

A two-flop synchronizer in silicon passes a change on the second or the third
destination edge, depending on where the change falls against the clock and
on how fast the first flop settles. ``chw_sync2`` in simulation always takes
two, so the tests never see one crossing's change overtake another's. The
jitter builds close that gap. They read copies of the file lists under
``dv/common/sync_jitter``, which list the RTL with
``dv/common/sync_jitter/chw_sync2.sv`` in place of ``rtl/common/chw_sync2.sv``.
The product and its own file lists do not change.

The model has the ports, parameter and flop names of ``chw_sync2``, so the
checkers bound to the crossings still find them. Each change that its first
flop takes is held for one more edge when a draw says so. A change behind a
held one is held too, so the changes of a bit keep their order, none is lost,
and each value shows for at least one edge. Only the latest of the changes
that the first flop takes at one edge can be held, and bits that changed at
the same time draw apart, because a flop resolves late only for a change
within its aperture before the edge, and the crossing constraints keep two
changes of a word from arriving within one aperture. Every change therefore reaches the
output on the second or third edge after it, and a reset clears the flops at
once, as in the RTL. The draws come from a seed mixed with the instance's path,
so two instances differ, and the same seed gives the same draws in both
simulators.

.. list-table:: Plusargs of the synchronizer model
   :header-rows: 1
   :widths: 40 60

   * - Plusarg
     - Effect
   * - ``+sync_jitter_seed=N``
     - Seed of the draws. Without it the model takes the test's ``+seed``.
   * - ``+sync_jitter_force=PATTERN:E,...``
     - Every instance whose path contains ``PATTERN`` takes ``E`` (0 or 1)
       extra edges for every change. Where several patterns match, the last
       one wins.
   * - ``+sync_jitter_words``
     - One draw for all the bits of an instance that change at the same
       edge, so a word that changes in several bits is never seen mixed.
       Without it each bit has its own draw.
   * - ``+sync_jitter_list``
     - Prints the path of every instance at time 0, for choosing a pattern.

A testbench can also set a force while it runs, find the one instance a
pattern names, and count the changes that a watched instance's first flop
takes and that it passes on (``set_force``, ``find``, and ``watch`` with
``changes_of`` and ``outputs_of``, in ``chw_sync_jitter_pkg``). A force that
names no instance would test nothing, so the release tests below fail when
one of their patterns does not name exactly one synchronizer.

Jitter tests
------------

Each jitter test is a copy of a test of the suite, run in both simulators at
two seeds of the model, with ``_s1`` and ``_s2`` ending its name. The copies
are made in ``dv/common/sync_jitter.tests.mk`` and ``dv/top/jitter.tests.mk``
and keep the original's own seed, knobs and time-out, so they differ from it
only in the synchronizer. Every copy draws for each bit, and only the
release tests below draw once for the bits that change together.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Tests
     - Why they are in the set
   * - ``sync_jitter_model``, ``sync_jitter_model_words``
     - The model against its rule on five instances at clocks of 1.4 to
       3.1 ns: every change read 2 or 3 edges after the first flop took it,
       in order and none lost, the forced instances at exactly 2 and 3, both
       delays drawn often on the others, outputs cleared in a reset, a force
       set while running, the lookups and the change count. The second runs
       with ``+sync_jitter_words`` and also requires the bits that change
       together to come out together.
   * - ``jitter_hs_cross_ratio_*``, ``jitter_hs_cross_dst_reset_ratio_1_4``
     - The four-phase crossing at every ratio and through the resets of
       either side.
   * - ``jitter_fifo_out_ratio_*``, ``jitter_fifo_in_ratio_*``,
       ``jitter_fifo_double_*_reset_ratio_*``
     - The asynchronous FIFO both ways at every ratio, and its flush
       handshake under two resets in a row.
   * - ``jitter_ni_ratio_*``, ``jitter_ni_reset_delivered``,
       ``jitter_ni_disable_mid_step``, ``jitter_ni_host_reset_twice``,
       ``jitter_ni_contention``, ``jitter_ni_reopen_hold``
     - The network interface, whose four FIFOs and core-live flag cross in
       each direction, at every ratio and through every domain reset.
   * - ``jitter_barrier_4x4_r2_3``, ``jitter_barrier_4x4_r1_3``,
       ``jitter_barrier_disable_boundary_r1_4``,
       ``jitter_barrier_disable_mid_step_r1_4``,
       ``jitter_barrier_disabled_lag_r1_4``
     - The barrier leaves, whose record and release crossings race the
       flits' FIFOs, with the disable and reset cases of the termination
       model and disabled participants slower than the mesh.
   * - ``jitter_host_if``, ``jitter_host_if_slow_mesh``,
       ``jitter_host_run_restart``, ``jitter_host_errors_across_reset``,
       ``jitter_host_irq_across_reset``,
       ``jitter_host_irq_across_reset_slow_mesh``
     - The host interface, whose status, command and error crossings and
       draining flag cross from the mesh, at both mesh clocks and through
       host and mesh resets.
   * - ``jitter_top_core_reset_integrate``
     - A core reset in integrate, at 1:3.
   * - ``jitter_top_mesh_reset_mgmt``
     - A mesh reset with management traffic, at 2:3.
   * - ``jitter_top_host_reset_mid_step``
     - A host reset in a step, at 1:3.
   * - ``jitter_top_array_reset_first_access``
     - Four array resets and a core access right after each, at 1:4.
   * - ``jitter_top_ratio_sweep``
     - One network at 1:4, 1:1 and 1:2 with equal rasters. With the tests
       above, every ratio from 1:4 to 1:1 runs.
   * - ``jitter_top_stop_during_run``
     - A stop in a run, at 1:3.
   * - ``jitter_top_release_held_slow_release``,
       ``jitter_top_release_held_slow_flag``
     - Core (1,1) walks its buffer after a stop that found it disabled, so
       the release of the next run waits in its leaf, and the mesh is reset.
       The core's release synchronizer and the four FIFO synchronizers whose
       flush state is its mesh-reset flag are forced to opposite delays, one
       way round in each test. The reset falls 0 to 14 mesh cycles after the
       release's request reaches the core's first flop, in 8 points 2 mesh
       cycles apart at 1:4. After each reset the core must still show the
       stop of step 2, with its neuron state, fired bitmap and step counters
       those of step 2 in the model, so it ran no step of the aborted run and
       emitted nothing, and a run of the core alone must end. An array
       reset, an init and a clean run checked by the model follow each
       point. Each point also notes whether the release had passed the
       core's synchronizer when the reset fell, and the sweep must see it
       both still in the synchronizer and through it. Every other request synchronizer of a four-phase crossing is
       forced to no extra edge. The force was put in while the record
       crossings of the leaves could deliver a record twice at the mesh reset
       with an extra edge, which the crossing's settle counts have since
       fixed, and the tests still keep it.

The set leaves out the 8x8 barrier tests and the learning builds, which would
each need a build of their own, the FIFO soaks, and the router, which has no
synchronizer. The top-level copies share one Verilator build of the
top-level testbench with the model.

Both release tests pass all 8 points in both simulators, so the core ran no
step of the aborted run in either order. With the release's synchronizer
slow, the release was still in it at the resets 0 to 6 mesh cycles after its
arrival and through it from 8 cycles on. With the flag's synchronizers slow,
it was through from 4 cycles on. The tests do not see whether the leaf had
already offered the release to the core. The failures of the other jitter
tests are listed in Known issues, Defects.

Run time
--------

The table gives the processor time of each part of the set, in both
simulators, from ``/usr/bin/time`` around ``make`` with three jobs on a
machine that other work kept loaded to about 30 jobs on eight cores. A test
that fails ends early, so the failing copies will take longer once they
pass. Their originals took 0 to 14 s a run (``dv/test_seconds.txt``).

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Part
     - Processor time
     - Elapsed
   * - Unit copies and the model's tests, 74 tests, with their six
       Verilator builds (``make test``)
     - 318 s
     - 353 s
   * - Verilator build of the top-level testbench with the model
     - 642 s
     - 1,036 s on two compile jobs
   * - Top-level copies in the simulator, 14 runs
     - 392 s
     - 888 s
   * - Top-level copies in Verilator, 14 runs
     - about 200 s
     - 330 s, summed over the runs
   * - Whole set
     - about 1,550 s
     -

The Verilator runs' figure is the sum of the processor time that Verilator
reports at the end of each passing run (192 s, of which the two release
tests took 80 s and 79 s), and the elapsed seconds of the five failing runs,
0 s to 4 s each. The top-level Verilator build is the largest part of the
set, and the two release tests the next. The simulator's 392 s were measured
with each release test taking 668 s elapsed under that load.

CI must stay within half an hour on eight cores and two hours on two, and the
set is given about 2,500 processor-seconds of that. It takes about 1,550 s as measured, and about
100 s more once the failing top-level copies run to their end, going by
their originals' times.


Invariants
==========

These are concurrent assertions in bound checker modules, and run in every
test that contains the unit.

* Every spike reaches each destination of its tree exactly once, before its
  step's barrier completes.
* No step is released while a flit of the step is in flight (received sum
  below expected sum).
* No flit is accepted in the wrong step.
* Credits stay within the receiver's depth, and no FIFO is written full or
  read empty. A router input returns a credit in the cycle after each
  dequeue, and a held one in the cycle after its hold ends, and none while
  it holds them back.
* Handshakes: valid holds until ready, data is stable while valid or req is
  high.
* Mesh-side counts never decrease within a step, no flit is taken or drained
  in the cycle before a release (whose clear would lose its count), and a
  node never counts its tile as done while a drained flit is not yet counted.
* Every index is in its array's range: the NI's link priority names one of
  the three VCs, and a router counter read names one of the five counters.
* The synapse stream is never reordered, and an untaken event is offered again
  first.
* The neuron lanes report an update done only while a start of theirs is
  unanswered, so a done pulse out of reset or a second done is an error.
* A group descriptor that the unpacker cuts ahead from the row buffer equals
  the one the window stage cuts from the same plan a cycle later. The
  unpacker's registered decode of a group in progress (entry offsets, entries
  of the next plan, step to the next cursor) matches the group's format and
  counts. A lead read of the row buffer uses the SRAM port only in a cycle
  nothing else does, and a restart onto the lead slots leaves the buffer
  holding their rows.
* Every management request gets exactly one response, with the request's
  tag and generation. A tile sends no request, and each of its responses
  goes to the host and names the tile as its source.
* Each two-entry register buffer at a unit boundary (the core's inbound
  spikes, the AXI write data, the output stream's spikes) hands on its entries
  in order and unchanged, offers only an entry it holds or, with its bypass,
  one it takes in the same cycle, holds the offer until it is taken, and shows
  ready whenever its spare entry has been free for a cycle. That no combinational
  path runs through a unit is checked by ``make synth`` on the units' timing
  abstracts, not in simulation.
* No port takes or offers a transfer while the logic behind it is in reset:
  at the top, every ready, valid and ``irq`` output is low in the host reset
  and ``s_axis_tready`` is low from four host edges into a mesh reset, and at
  every ``chw_async_fifo`` and ``chw_hs_cross`` a side in reset neither
  accepts nor offers, and the other side stops within four of its own clock
  edges. These checkers connect to the ports only. In the top-level
  testbench they run from power-on, skipping the first two edges of each
  clock, because the testbench lowers every reset before the first edge.
* Once every domain has left its first reset, no valid, ready or ``irq``
  output of the top is X or Z, at host and at mesh clock edges, and no
  response code or last flag is while its valid is high. This checker
  connects to the ports only, so it runs on the gate-level netlist as well.


Cover points
============

Each is a covergroup bin or a cover property, and the coverage target counts
them.

============================  =======================================================
Group                         Bins
============================  =======================================================
weight format                 widths 1 to 8, crossed with signed and unsigned
exponent                      0 to 7
delay                         delay widths 0 to 4, base delays 0 and 15, saturation at 15
slots                         delay 0 and 15 landing in one slot
list shape                    invalid axon, zero groups, zero-count group, descriptor in a word, width change in a word, list sharing a row, lists sharing a cycle
lead slots                    new list planned from them with its window in one row, and in two rows, new list waiting for lead rows not yet read
group descriptor              cut ahead from one row, cut ahead across two rows, cut ahead in two plans running, from the window stage in a list's first plan, from the window stage while its rows are read
payload                       0, 1 to 254, 255, 256, collision in each order
decay                         du and dv each at 0, 4,095 and between
profile                       all 16 in use, every reset mode, graded and binary, shift 0 and 31
saturation                    u and v at each rail, accumulator at each rail, refractory expiry in the same step
multicast mask                legal, empty, U-turn, E or W after N or S, each missing neighbour, W at (0,0) from N
route                         unprogrammed group, off-mesh x, off-mesh y, host bit away from (0,0)
clock ratio                   1:4, 1:3, 1:2, 2:3, 1:1
reset                         each domain in mid-traffic, first-cycle access after each, and which phase of core (1,0), (0,0) or (1,1) each domain's reset hit (core, mesh, host, array by waiting, integrate, update and emit)
barrier                       a round with unequal sums, a round with changed sums, a participant in reset, a disabled participant, the watchdog
AXI                           each burst type, each size, partial strobes, 8 outstanding, DECERR, SLVERR
streams                       TREADY low after marker with a beat waiting, output backpressure, step with no output spikes
run control                   stop in mid-step, run refused, array reset during traffic
request wait                  a state, a profile and a payload read waiting for its port in an update
learning configuration        changed by management between phases
tree compartment              fire join none, AND and OR, crossed with pop counts 0 to 3 and push set and clear, for compartments updated outside their refractory period
tree stack error              pop from an empty stack, push dropped on a full stack, entry left at the end of a lane
tree reverse pass             pass run, flagged compartment given a popped word, flagged compartment given its own word by an empty pop
tree join outcome             spike forced by OR below threshold, crossing withheld by AND, refractory compartment with pop or push
============================  =======================================================


Formal proofs and model checking
================================

SymbiYosys proves at small sizes, with one-expression assertions that are also
written as concurrent SVA in the checkers.

``make formal`` runs every proof, and the Formal proofs document gives each
proof's properties, invariants and engine. An undecided proof,
one stopped at its time limit with no counterexample, fails the target like a
failed one. The known-failures list can excuse a proof only while it is
undecided, and a counterexample or any other error fails the target even for
a listed proof.

The router proof is unbounded (k-induction at depth 2, with the invariants it
needs stated as assertions) on a router at 2x2 coordinates with 2-deep FIFOs
and a 2-row table, and shows:

* flit conservation per input and per VC,
* credit counters within their bounds, no send without a credit, and credits
  conserved across the link in both directions, including the credits the
  local input holds back while a table read waits,
* a credit returned one cycle after its dequeue, except at the local input,
  where a credit is never returned ahead of its dequeue and no more are owed
  than the FIFO holds,
* grants only within the head flit's request,
* a flit leaving its FIFO only when its residual mask is empty,
* each FIFO's head valid flag and tag registers agreeing with its stored
  entries, including the slot of the entry popped in the last cycle.

Four cover properties pass as well. Flit contents and FIFO order are checked in
simulation only.

The asynchronous FIFO proofs (order, no overflow, no underflow, no entry
discarded outside a reset) are split by when resets may come: at the start
only, while both sides run, or at any time. With resets at any time a further
task proves the flush handshake alone: a side drops its flush request only on
an answer to a word it sent since its last reset, and runs again only once the
other side has settled on such a word, or holds no older one.

The four-phase crossing proof (``formal/hs_cross``) holds ``chw_hs_cross``
between two free clocks with resets of either side at any time, a
synchronizer whose every bit change takes 2 or 3 edges and reset
synchronizers that release on the second or third edge. It checks that no
record is captured or delivered twice, that none from before a reset of
either side is delivered after it, and that, with no reset after a record was
accepted, the source sees its acknowledgement only once the record was
captured and the record is then held until taken.

The sweep's row cache proof (``formal/learn_cache``) holds the learning
engine's row cache with its inputs free and shows that a slot holds only a row
of its own number, that only a dirty row is written back, to its own address,
and that the cache reports itself clean only with no dirty row. It also shows
that the copy of each slot's row less one, which the merge matches against a
batch's upper row, stays equal to the row for every slot that is valid or
filling. The task ``prove_present`` shows by induction that each candidate's
registered match, from which the pick starts, equals the match of its row
against the slots as they stand.

Each proof is a test named ``formal_<proof>_<task>``. The known-failures list
names one of them, as undecided.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Proof
     - Result
   * - ``formal_router_prove``, ``formal_router_cover``,
       ``formal_async_fifo_prove_start``, ``formal_async_fifo_prove_running``,
       ``formal_async_fifo_cover``, ``formal_learn_cache_prove``,
       ``formal_hs_cross_prove``, ``formal_hs_cross_cover``
     - Pass in the last ``.ci/run`` (``make formal``).
   * - ``formal_learn_cache_prove_present``
     - Passes alone through sby (about 10 s). Not yet run in ``.ci/run``.
   * - ``formal_async_fifo_cover_running``
     - Passes in ``make formal`` with the FIFO proofs alone (193 s, depth
       96). It shows that the running task has resets after the start in it.
   * - ``formal_async_fifo_prove_restart``
     - Passes in ``make formal`` with the FIFO proofs alone (``abc pdr``,
       82 s).
   * - ``formal_async_fifo_prove_any``
     - Runs in ``make formal`` with a limit of its own of 1,500 s, and is
       listed as a known failure while undecided. ``abc pdr`` proved it on
       one job in three runs, in 1,309 s, 2,023 s and 1,463 s, the last
       within the limit.

The termination protocol is model-checked with rumur on a 2x2 mesh with the
host by ``make model``, outside CI. Its contents, what it leaves out and its
results are in `Termination model <termination_model.rst>`_. Each of its
counterexamples is a directed test in the list above.


Coverage
========

Verilator measures line and branch coverage over the test list. The target is
90% of the RTL's lines and branches, with every exclusion listed with its
reason, and every cover point above hit.

``make test`` builds every Verilator test with line and user coverage, and each
Verilator run writes its coverage data into its result folder. The builds read
``dv/coverage/exclusions.vlt``, which turns line and branch points off, with a
comment giving each reason, for the testbenches, checkers and monitors under
``dv/``, for the std package that comes with Verilator, for the memory macros'
simulation models and for the clock gate wrapper. The cover properties and
covergroups of the testbenches stay.

``make coverage`` merges the data files with ``verilator_coverage``, which
also writes the line points and the branch points as lcov files, and
annotated sources. ``lcov --summary`` gives the totals from those files. It
counts a line as covered when a point on it was hit in any instance of its
module. Branches it counts from the records that the tool writes, one or more
for each branch point of each instance, so a branch that the edge routers of a
mesh never take counts as missed there even where the inner routers take it. The target is then held by
``dv/coverage/check.py``, which fails below 90% of the lines or branches, on a
line or branch point outside ``rtl/``, on a Verilator test of ``make test``
that failed without being a known failure or passed without a data file, on a
summary or point line that it cannot read, and on a cover point of the table
that was not hit, unless it is listed with a reason in
``dv/coverage/missed_points.txt``. A cover point counts as hit when any
instance hit it.

``verilator_coverage`` prints a summary of its own, which counts every point
of every instance, and its percentages are not the ones the target is held
to.

Only Verilator's runs count, so a test that runs in the simulator alone adds
nothing, and each cover point must be hit by a test that runs in Verilator.
``make coverage`` collects the covergroups and cover properties with
``--coverage-user`` and reports, for each group of the table, how many of its
points were hit. The table below gives where each group is collected.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Group
     - Collected by
   * - weight format, exponent, delay, slots, list shape, payload, decay,
       profile, saturation, clock ratio
     - Covergroups of the top-level testbench (``top_coverage.svh``). The
       reference model counts what each step really integrated, updated and
       routed, and the testbench takes the counts after the run's checks, so
       a bin is hit only by stimulus that reached the datapath and was
       compared. The profile bins count the profiles of neurons that fired.
   * - multicast mask, route
     - Covergroups of the router testbench, sampled at the end of each run
       from its counts of the rules every flit met against its routing
       model. A drop at the top level leaves its step unable to close, so the
       top tests meet few of these cases. ``make TESTS=router_unit coverage``
       hit 13 of 13 mask points and 4 of 4 route points. The multicast tree
       shapes of the top-level testbench (unicast, to the host, from the
       host, through the source's own port, four or more destinations) count
       in the multicast mask group as well.
   * - reset
     - The covergroup of domain and phase in the management tests, sampled by
       the test when it applies the reset, with the phase the watched core
       showed in ``CREG_STATUS`` just before. Two cover properties of the top
       port checker see an address taken in the first host cycles after the
       host reset and a read answered while the mesh is in reset.
   * - barrier
     - Two cover properties on the barrier root's ports, for a round whose
       expected and received sums differ and for a round whose sums differ
       from the last round of the same step. A covergroup of the testbench
       counts an end-of-step word after a core was in reset during the run,
       one with a core not enabled, and a read of ``REG_IRQ_STATUS`` with the
       timeout cause.
   * - AXI, streams, run control
     - Covergroups fed by monitors of the top's ports, which decode the burst
       type and size of each address, the strobes of each write beat, the
       bursts in flight, the responses, the stream handshakes and the
       end-of-step word's count, and the writes of ``REG_RUN``, ``REG_STOP``
       and ``REG_ARRAY_RESET`` with their answers. A stop counts while a run
       is active, as the monitor sees from the run write's answer and the
       status reads. The tests that cause these cases compare every answer.
   * - list shape (a list sharing a row, lists sharing a cycle)
     - Only the unpacker sees these, so they are cover properties of its
       checker (``c_list_sharing_row``, a list starting in the row where the
       one before it ended, and ``c_lists_sharing_cycle``, two lists in one
       plan). In a coverage run of the synapse tests both were hit by
       ``syn_unpack``, ``syn_unpack_seed2`` and ``syn_bench``, and neither by
       ``syn_bench_sparse``.
   * - lead slots, group descriptor
     - Cover properties of the unpacker's checker, whose labels hold the
       group's name (``c_lead_slots_plan_one_row``,
       ``c_lead_slots_plan_two_rows``, ``c_lead_slots_row_missing``,
       ``c_group_descriptor_ahead_one_row``,
       ``c_group_descriptor_ahead_two_rows``,
       ``c_group_descriptor_ahead_twice``,
       ``c_group_descriptor_window_first_plan`` and
       ``c_group_descriptor_window_rows_unread``). A plan from the lead slots
       is a new list's plan whose origin is not in the buffer, and a
       descriptor cut ahead is written into the group state by the plan that
       ends the group before it. In a coverage run of the seven synapse
       tests all eight were hit by ``syn_unpack`` and ``syn_unpack_seed2``,
       the three lead slot points by ``syn_bench_sparse``, and none by
       ``syn_bench``, whose lists start where the one before ends and have
       one group each.
   * - request wait
     - Cover properties of the neuron lanes' checker (``c_request_wait_state``,
       ``c_request_wait_profile`` and ``c_request_wait_payload``), for a
       management request held while the update or the emitter has its
       port. In every step without a mesh reset or an axon table probe, the
       neuron lane tests read a state word, a profile word and a payload word
       while the update runs, and compare each with the model. The profile
       and payload points count in the profile and payload groups as well,
       because their labels hold those names. Verilator runs of
       ``neuron_lanes`` and ``neuron_lanes_learning`` hit all three.
   * - learning configuration
     - A cover property of the management engine's checker
       (``c_learning_configuration_changed``), for a management write that
       changes the learning configuration. Verilator runs of
       ``learn_sweep_mgmt`` and ``core_learning_off`` hit it.

Mutants
=======

Thirty one-line faults are drawn once with ``shuf`` from the RTL lines across
the units, half of them in control logic. A script draws the lines and picks
each one's fault from a fixed list of operators (invert a condition, swap a
comparison, change a constant by one, drop a term of an enable, tie a bit, swap
mux inputs, change a logical operator). The table of old text, new text and the
test that should catch each one is committed before any run, a row leaves it
only if it does not build or its line is gone, and later draws only add rows.

Each mutant is applied to a copy of the RTL and run against its tests, one at
a time and shortest first, until one of them fails, so a survivor has passed
every test of its row. The host and top rows name ``top_ratio_1_1``, whose
memories are loaded by backdoor, in place of the drawn ``top_ratio_2_3``, and
``make mutant-<id>`` with that test alone killed each of them. A survivor gets
a new test, or is shown equivalent with eqy or mcy, and at most two are
waived, each with its reason. A unit's share of the thirty joins CI in the
landing where its own tests first pass. The drawing script, the runner,
``make mutants`` and ``make mutant-equiv-<id>``, which runs eqy on a surviving
row, exist.

Rows m41 to m44 were chosen by hand for the credit return of the router's
local input, which no draw had reached: the registered pop stuck at 0, a pop
passed over while credits are held back and never returned, the held count's
subtraction turned round, and a dequeue's credit passed to the held count and
returned a cycle late. The router checker catches m41 in both tests its row
names, and ``router_table_read_bound`` alone catches m42 and m43, because only
it keeps the local link busy while table reads wait past the point where
credits are held (``router_unit`` passes with either). The router input
checker asserts the credit timing of the specification, which catches m44 in
``router_unit`` and ``router_table_read_bound``, in both simulators.

The network interface rows (m04, m07, m14, m15, m17, m18) are all caught, m04
and m14 by the checks of ``ni_contention``. Row m09 of the four-phase crossing
survives every test, including ``hs_cross_dst_reset_ratio_1_4``: the
destination's discard flag only matters in the first cycle it is settled, in
which it answers the request it finds either way, so the fault changes no
output. This holds for any synchronizer delay since the destination's settle
count outlasts the request's synchronizer, and a copy of the crossing with the
row applied passes ``hs_cross/prove`` and ``hs_cross/prove_flush``.

Row m45 was chosen by hand for the FIFO checker's ``runs_after_answer``, not
drawn. It cuts the flush request of ``chw_async_fifo`` to a single step, so a
side reset again during its restart can drop its request on the other side's
answer to its earlier attempt. ``fifo_double_wr_reset_ratio_1_4`` catches
it, first through the checker's ``rd_drop_on_last_step``, and with every other
assertion of the checker disabled through ``runs_after_answer`` alone, while
the test's own scoreboard finds nothing. The stale answers that the fault
needs take a late synchronizer bit, which simulation does not produce, so the
proofs see that fault and the checker's step checks catch the changed count.
``make mutants`` runs the row with the unit ``async_fifo``.

Rows m46 to m57 cover the shared modules and the package's functions, which
had no row, and the spike emitter, which had one. Each shared module and the
package is a unit of its own, and each was drawn with seed 12 from its own file
(``draw.py --files``): one row in each of ``chw_reset_flag``,
``chw_mgmt_wait``, ``chw_sweep_count``, ``chw_skid_buffer`` and
``chw_rr_arbiter``, four in ``chw_pkg`` and two in the emitter. The five
shared modules hold control lines alone, and the emitter's one datapath line
that an operator applies to is its management read data, so eight rows are
control and three datapath. Row m57 was drawn from the emitter alone, again
with seed 12.

No drawn test reaches the negative rail of ``sat_acc`` (m51), because its
only caller never goes below -32,704. ``pkg_functions`` (Unit tests) checks
the package's logic functions on their own, and every package row names that
test beside the tests of the units that call its function.

The rows m46 to m57 are caught as follows in the simulator:

.. list-table::
   :header-rows: 1
   :widths: 8 14 26 14 38

   * - Row
     - Unit
     - Fault
     - Operator
     - Result
   * - m46
     - reset_flag
     - the flag stays in its reset state
     - negate
     - caught by ``host_errors_across_reset`` (cycle watchdog), 107 s
   * - m47
     - mgmt_wait
     - the wait counts by two, so it expires after 4 cycles
     - off_by_one
     - caught by the axon table check of ``syn_unpack``, 60 s
   * - m48
     - sweep_count
     - the index moves only while the sweep is not busy
     - negate
     - caught by ``dendrite_acc_stalls`` (cycle watchdog), 40 s
   * - m49
     - skid_buffer
     - the spare entry loads on every cycle
     - const_swap
     - caught by ``host_if`` (skid buffer checker), 36 s
   * - m50
     - rr_arbiter
     - every requester ranks ahead of itself
     - const_swap
     - caught by ``neuron_lanes`` (arbiter checker), 90 s
   * - m51
     - package
     - ``sat_acc`` gives 0x4000 on its negative rail
     - off_by_one
     - caught by ``pkg_functions``, 35 s
   * - m52
     - package
     - ``trace_step`` saturates at 0 instead of 255
     - off_by_one
     - caught by ``learn_sweep``, 29 s
   * - m53
     - package
     - ``sweep_batch_need`` never needs the first row
     - drop_term
     - caught by ``learn_sweep``, 30 s
   * - m54
     - package
     - ``sat_acc``'s positive compare with a negative replication count
     - sub_swap
     - does not elaborate, removed
   * - m55
     - spike_emitter
     - the done pulse is set in reset
     - const_swap
     - caught by ``neuron_lanes`` (emitter checker), 7 s
   * - m56
     - spike_emitter
     - a write's response data is all ones
     - const_swap
     - caught by ``neuron_lanes`` (the emitter checker's
       ``a_mgmt_write_answer``), 2 s
   * - m57
     - spike_emitter
     - a flit is counted when either valid or ready is set
     - logic_swap
     - caught by ``neuron_lanes`` (emitter checker), 12 s

The package rows name the tests of the units that call their function and
``pkg_functions``, so m51 and m54 name the synapse tests and m52 and m53 the
learning tests. A row stops at its first failing test, so ``learn_sweep``
catches m52 and m53 before ``pkg_functions`` runs.

The management engine answers every write with data 0 whatever the emitter
returns, so m56 reaches no port of the core. The specification states that
every unit answers a write with zero data (Management engine), and the
emitter's checker holds its port to that rule, so ``neuron_lanes`` catches
m56.

Rows m58 to m85 come from one draw of ``draw.py --files`` for each of four RTL
changes, from the files that change touched: the
core's registered memory ports, the router's registered allocation, the flush
of a held release at a mesh reset, and the host's status request. A draw from
whole files can land on their older lines, so where every row of a draw did,
the same files were drawn again with the next seed until a row landed on the
change's new logic. The memory ports took seeds 13 to 16 (m58 to m65), and
seed 16 put m64 on the pre trace memory's registered wait for a management
write's merge. The router's first draw put m67 on the new switch after the
output registers (m66 and m67). The release flush took seeds 13 to 15 (m68 to
m73) before m72 landed on the crossing's live gate, and its files hold so few
datapath lines that all six rows are control. The status request took seeds 13
to 18 (m74 to m85) before m84 landed on ``REG_STATUS`` bit 3, which the new
logic holds low while the status is invalid. Of the 28 rows, 17 are control
and 11 datapath, and a line marked new below holds the change's new logic.

The rows m58 to m85 are caught as follows in the simulator:

.. list-table::
   :header-rows: 1
   :widths: 8 14 30 14 34

   * - Row
     - Unit
     - Line
     - Operator
     - Result
   * - m58
     - synapse
     - ``chw_syn_unpack.sv:169``
     - const_swap
     - ``syn_inbox`` (unpacker checker), 5 s
   * - m59
     - synapse
     - ``chw_syn_rows.sv:387``
     - sub_swap
     - ``syn_reset`` (event mismatch), 10 s
   * - m60
     - neuron_lanes
     - ``chw_neuron_lanes.sv:284``
     - const_swap
     - ``neuron_lanes`` (lanes checker), 13 s
   * - m61
     - learning
     - ``chw_learn_cache.sv:75``
     - off_by_one
     - ``learn_sweep`` (cache checker), 19 s
   * - m62
     - synapse
     - ``chw_syn_rows.sv:284``
     - sub_swap
     - ``syn_inbox`` (row checker), 6 s
   * - m63
     - synapse
     - ``chw_syn_unpack.sv:295``
     - const_swap
     - ``syn_bench`` (event mismatch), 8 s
   * - m64
     - learning
     - ``chw_learn_pre.sv:441`` (new)
     - logic_swap
     - ``learn_sweep`` (cycle watchdog), 20 s
   * - m65
     - synapse
     - ``chw_syn_fetch.sv:215``
     - drop_term
     - ``syn_inbox`` (row checker), 6 s
   * - m66
     - router
     - ``chw_router_input.sv:201``
     - const_swap
     - line rewritten, removed (m99 holds its fault)
   * - m67
     - router
     - ``chw_router.sv:289`` (new)
     - drop_term
     - line rewritten, removed (m100 holds its fault)
   * - m68
     - core
     - ``chw_core_seq.sv:166``
     - stuck_enable
     - ``learn_sweep_hold`` (management checker), 59 s
   * - m69
     - core
     - ``chw_core_seq.sv:206``
     - off_by_one
     - ``core`` (accumulator checker), 16 s
   * - m70
     - core
     - ``chw_core_seq.sv:400``
     - logic_swap
     - ``learn_epoch_8`` (synapse memory mismatch), 93 s
   * - m71
     - core
     - ``chw_core_seq.sv:332``
     - const_swap
     - ``core`` (step counter after reset), 20 s
   * - m72
     - hs_cross
     - ``chw_hs_cross.sv:146`` (new)
     - drop_term
     - ``hs_cross_ratio_1_4`` (crossing checker), 1 s
   * - m73
     - core
     - ``chw_core_seq.sv:280``
     - off_by_one
     - ``core`` (sequencer checker), 18 s
   * - m74
     - host
     - ``chw_host_regs.sv:545``
     - off_by_one
     - ``host_reg_map_learning``, 72 s
   * - m75
     - barrier
     - ``chw_barrier_root.sv:147``
     - sub_swap
     - ``barrier_4x4_r2_3`` (root checker), 57 s
   * - m76
     - barrier
     - ``chw_barrier_root.sv:456``
     - off_by_one
     - ``barrier_4x4_r2_3`` (watchdog did not fire), 17 s
   * - m77
     - host
     - ``chw_host_regs.sv:716``
     - sub_swap
     - ``host_irq_clear_race``, 65 s
   * - m78
     - host
     - ``chw_host_regs.sv:435``
     - const_swap
     - ``host_status_after_reset``, 99 s
   * - m79
     - host
     - ``chw_host_regs.sv:752``
     - drop_term
     - ``host_irq_clear_race``, 68 s
   * - m80
     - host
     - ``chw_host_regs.sv:346``
     - const_swap
     - ``host_reg_map_learning``, 62 s
   * - m81
     - host
     - ``chw_host_regs.sv:720``
     - const_swap
     - ``host_irq_clear_race``, 66 s
   * - m82
     - barrier
     - ``chw_barrier_root.sv:205``
     - const_swap
     - ``barrier_disable_boundary_r1_4``, and proved equivalent at the root's ports by eqy in 133 s
   * - m83
     - barrier
     - ``chw_barrier_root.sv:284``
     - const_swap
     - ``barrier_disable_boundary_r1_4`` (root checker), 25 s
   * - m84
     - host
     - ``chw_host_regs.sv:765`` (new)
     - logic_swap
     - ``host_reg_map_learning``, 111 s
   * - m85
     - host
     - ``chw_host_regs.sv:721``
     - const_swap
     - ``host_error_saturation``, 74 s

Five rows are caught only by a test or check that holds the rule the fault
breaks, beyond the drawn tests:

* m60 sets the lanes' done flag in reset, so a done pulse leaves the lanes
  before any start. The lanes' checker requires that every done answers a
  start.
* m68 moves the sequencer into the sweep without the start pulse when a
  management access holds it. The drawn core tests run no sweep.
  ``learn_sweep_hold`` sends a profile read that waits out the update of an
  epoch's last step, so the read holds the sweep's start, and the management
  engine's checker then sees a protected memory served during a phase.
* m70 runs a sweep after every update of a learning epoch. The drawn core
  tests run no epoch, and ``learn_epoch_8`` finds the wrong synapse memory.
  The row names the core tests of the learning build.
* m75 takes 1 - H in place of H - 1 for the high half of a run count whose
  low half is zero. The barrier testbench holds
  runs of 0x2_0000 and 0x8000_0000 steps in their first step and checks the
  steps left. The root checker reports the stale count first.
* m85 lets ``REG_ERROR_COUNT`` wrap to 0 at its limit, which a 9-bit drop
  input cannot reach in a test's time. ``host_error_saturation`` builds the
  host interface with a 31-bit drop input and drives the count past
  2^32 - 1. The row names that test ahead of the drawn ones.

Row m100 survives every test, and both m100 and m82 are equivalent at their
unit's ports in every state the design can reach.
``barrier_disable_boundary_r1_4`` still catches m82.

* In m100 the switch takes the output VC of the last matching input and VC
  in place of an OR over all of them. The grants of an output and of an
  input's VCs are one-hot or empty, because an arbiter grants at most one
  request whatever its priority state, so at most one term ever matches.
* In m82 the barrier root's round end is set in reset. In the first cycle
  after reset it only loads the previous-round flag, which nothing reads
  before a run starts, and a run start clears it.

A row is proved with eqy from a config of its own (``dv/mutants/equiv/``),
and ``make mutants`` runs the proof of every selected row that has one and
counts a survivor whose proof passes as proved. For m100 the config cuts the
router inputs out of both designs, so their outputs are free inputs and the
proof covers any value of them, keeps only ``out_vc`` as an output, and
leaves the allocator and the credit counts it reads unmatched, so they share
the partition of the ``out_vc`` register's input. eqy proved all 115
partitions with the PDR engine in 170 s of processor time (``make
mutant-equiv-m100``). For m82 the config leaves
the round end, the previous-round flag and the running flag unmatched, so
every partition that reads one of them holds both designs' copies of all
three, and eqy proved all 146 partitions in 133 s. A config that keeps the
router inputs as black boxes does not serve for m100, because the allocator's
grants that feed them become free partition inputs and the two designs then
differ. Every active row is in a unit of ``MUTANT_UNITS``, and ``make
mutants`` runs the two proofs beside the rows, one job each.

Rows m86 to m97 were chosen by hand for the tree logic: the lane's push
onto a full stack (m86), the shift of a pop (m87), a join of an entry that
was not there (m88), the join shift (m89), the AND join (m90), the fire
decision at the minimum threshold (m91), the reset of a spike below
threshold (m92), the count of leftovers (m93), the rotator (m94), the
management map of the skewed banks (m95) and the reverse pass's stack (m96,
m97). They are caught as follows:

.. list-table::
   :header-rows: 1
   :widths: 8 14 30 14 34

   * - Row
     - Unit
     - Line
     - Operator
     - Outcome
   * - m86
     - neuron_lanes
     - ``chw_lif_lane.sv:461``
     - drop_term
     - ``lif_lane_trees``, 5 s
   * - m87
     - neuron_lanes
     - ``chw_lif_lane.sv:448``
     - off_by_one
     - ``lif_lane_trees``, 5 s
   * - m88
     - neuron_lanes
     - ``chw_lif_lane.sv:380``
     - drop_term
     - ``lif_lane_trees`` (lane checker), 4 s
   * - m89
     - neuron_lanes
     - ``chw_lif_lane.sv:346``
     - off_by_one
     - ``lif_lane_trees``, 5 s
   * - m90
     - neuron_lanes
     - ``chw_lif_lane.sv:425``
     - var_swap
     - ``lif_lane_trees``, 4 s
   * - m91
     - neuron_lanes
     - ``chw_lif_lane.sv:413``
     - drop_term
     - ``lif_lane_trees``, 5 s
   * - m92
     - neuron_lanes
     - ``chw_lif_lane.sv:609``
     - drop_term
     - ``lif_lane_trees``, 6 s
   * - m93
     - neuron_lanes
     - ``chw_lif_lane.sv:506``
     - var_swap
     - ``lif_lane_trees``, 4 s
   * - m94
     - dendrite_acc
     - ``chw_dendrite_acc.sv:247``
     - sub_swap
     - ``acc_skew`` (accumulator checker), 5 s
   * - m95
     - dendrite_acc
     - ``chw_dendrite_acc.sv:168``
     - drop_term
     - ``core``, 13 s
   * - m96
     - learning
     - ``chw_post_traces.sv:317``
     - off_by_one
     - ``lane_trees_learning``, 61 s
   * - m97
     - learning
     - ``chw_post_traces.sv:311``
     - drop_term
     - ``lane_trees_learning``, 61 s

Row m98 holds m84's fault on the rewritten line of the status timeout bit,
and ``host_reg_map_learning`` catches it. Row m99 holds m66's fault on the
rewritten line of the router's local route bit, and
``router_table_read_bound`` catches it (its first latency after reset is not
the specification's two cycles). Row m100 holds m67's fault on the rewritten
line of the switch's output VC, which now feeds the output register, and is
proved equivalent as above.

The unmutated copy runs after the rows, and only the tests that caught one,
because a test that caught nothing decides no verdict. The table holds 100
rows: 80 drawn, m41 to m45 and m86 to m100 chosen by hand, and 20 marked
removed, each with its reason.

Regression run time
===================

``.ci/run`` is meant to finish in half an hour on eight cores, and must finish
within CI's two hours on a machine of two. It runs ``make lint``, then
``make test`` on every core, and then ``make coverage``, which merges what the
Verilator runs wrote. Beside the tests run two chains, ``make formal`` then
``make elab``, and ``make mutants``, each on a quarter of the cores (at least
one). Every job count comes from ``nproc``: ``make`` runs as many jobs as there
are cores unless ``JOBS`` says otherwise, and each Verilator build compiles on
half as many. ``.ci/run`` prints each target's result and time, and a table of
them at the end.

``make test`` starts its jobs longest first. Each test run and each Verilator
build has its seconds in ``dv/test_seconds.txt``, which ``make test-seconds``
writes from the results of the last ``make test``. A build is ranked by its own
seconds plus those of its longest test, so the two top-level builds start
first, with the longest simulator runs beside them, and the short unit tests
fill the cores at the end. A test that the table does not know yet is ranked
by its own time-out. make passes over a Verilator test whose build is still
running, and the test runs are niced below the builds so that the compiles on
the critical path are not slowed by them.

The simulator's runs of one build key share its cache of the compiled
design, in ``build/test/sim/_cache``, and under ``make test`` the other runs
of a key wait for its shortest run, which fills the cache. The simulator keeps
no compile of a design that loads C code, so the runs of the top-level, host
interface, learning core and reference model testbenches still compile the
design each time. A warm cache saves a unit test's run 1.4 s of processor
time or less, so the shared cache saves about 20 core-seconds of a
``make test``. Each run compiles on one thread beside the simulation, which
took 20% to 36% less processor time than the default threads in the
top-level runs that were measured (Tools, Simulation).

With the backdoor, a network test is mostly its run. ``top_ratio_1_1`` takes
4,064 mesh cycles and ``top_ratio_1_4`` 10,812, while ``top_ratio_2_3``, which
keeps the window, takes 454,497. The management test takes 94,149 with its map
check. These are the simulator's
runs of each test's own result target of ``make test``, on a machine loaded
to 30 to 40 jobs on eight cores, so their seconds are not comparable with
``dv/test_seconds.txt``, while the mesh cycles do not depend on the load. The
backdoor's work runs in one process of the testbench, because Verilator
inlines a task that waits with everything it calls at each call. With the
checks at every call site the top-level build's C++ would be 117 MB with a
largest file of 26.8 MB, and with the server it is 76 MB and 3.6 MB
(Verilator's output alone, without the C++ build).

Regression set
--------------

``make regress`` runs what ``make test`` leaves out: further seeds of the
soaks, the longest runs and the bounded proof searches. A test fragment
registers such a test in ``TESTS`` as usual and also names it in
``REGRESS_TESTS``, and ``make test`` runs ``TESTS`` less those. ``make
regress`` runs them as ``make test`` would (``TEST_SET=regress``), with the
proofs of ``REGRESS_PROOFS`` beside them under a time limit of an hour each.
A fragment can also name in ``REGRESS_PAIRS`` the simulator's run of a test
whose Verilator run stays in ``make test``, so that coverage still counts the
test. ``TESTS=name`` runs one test of either set. The seconds are those of the
last run that measured them.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Test or proof
     - Why it is in the regression set
     - Last run
   * - ``fifo_soak_*_seed_2`` and ``fifo_soak_*_seed_3``, 14 runs in each
       simulator
     - Further seeds of the FIFO reset soak. Seed 1 of each of the seven
       clock pairs stays in ``make test``.
     - 1 s or less each (``make test``, ``dv/test_seconds.txt``)
   * - The simulator's runs of ``top_learning_2_3``,
       ``top_learning_race_1_3`` and ``top_learning_race_1_1``
     - The longest learning runs in the simulator. Their Verilator runs stay
       in ``make test``, so the AXI path of the learning build and the race
       cases keep their coverage.
     - 400 s, 299 s and 169 s (``make test`` on a loaded machine,
       ``dv/test_seconds.txt``)
   * - ``top_learning_3x2``
     - The learning build on a 3x2 mesh, which runs in the simulator alone
       (Tests in one simulator). The inference build's ``top_mesh_3x2`` keeps
       a mesh that is not square in ``make test``.
     - 260 s (``make test`` on a loaded machine, ``dv/test_seconds.txt``)
   * - ``top_trees_soak``, ``top_trees_learning_3x2``
     - Sixteen steps of trees in every neuron, up to 128 compartments, at
       1:3 on 2x2, and the learning build with trees on 3x2, which runs in
       the simulator alone. The short tree tests stay in ``make test``.
     - 6 s and 14 s (Verilator and simulator), and 32 s, each run alone
       with its result target on a loaded machine
   * - ``async_fifo/bmc_any``
     - Bounded search of the FIFO properties with resets at any time, to
       depth 64 (Formal proofs)
     - 17 minutes of processor time, 18 elapsed, run alone by hand

Tests in one simulator
----------------------

Coverage counts Verilator's runs alone, so every top-level test runs in both
simulators, except the ones below, which would each need a top-level Verilator
build of their own, and a 2x2 top-level build alone takes about 500 s. The 3x2 and 4x4 meshes are built from the same
modules as the 2x2 one, and their runs in the simulator check the tiles on the
east and north edges away from the origin and the longer trees.

.. list-table::
   :header-rows: 1
   :widths: 45 15 40

   * - Tests
     - Simulator
     - Reason
   * - ``top_mesh_3x2``, ``top_learning_3x2``, ``top_trees_3x2``, ``top_trees_learning_3x2``
     - simulator
     - Verilator would need the 3x2 inference and learning builds.
   * - ``top_broadcast``
     - simulator
     - Verilator would need a 4x4 build.
   * - ``lif_float_bound``
     - native
     - A program of its own, not a testbench.

Verilator build time
--------------------

A build spends little of its time in Verilator itself (8 s for the learning
core testbench, 71 s for the top-level testbench) and the rest in gcc. Most of
gcc's time goes into the initial blocks of the testbenches: Verilator inlines
every task and function that an initial block calls, at each call, into one
C++ function, which reaches 57,000 lines in the learning core testbench and
47,000 in the top-level management tests. The builds compile at -O1 with
gcc's points-to analysis off (``-fno-tree-pta``), which took 206 of the 320 s
of the learning core testbench's file at -O1 and does not speed up its tests.
At -O0 that file compiles in about 20 s, but ``learn_decays`` runs about 10%
slower. Turning line and branch coverage off for the sources under ``dv/``
also shortens the testbench code that gcc compiles.

With these settings, on one compile job of a loaded machine (load average 35
to 43 on eight cores), the learning core testbench of ``learn_decays`` builds
in 207 s of processor time and the 4x4 router mesh testbench of
``router_mesh`` in 400 s. The router mesh testbench's time goes into the
design's own evaluation, written once for each of its 16 routers, and into the
sampling of their checkers' assertions (a function of 12,000 lines), not into
its initial block. Its files spread over the compile jobs.

The inference build of the top-level testbench takes 71 s to verilate and
1,058 s to compile on two jobs under the same load. Of the 2,093 s that its
files take one by one, the testbench module's take 1,036 s, the longest being
the initial blocks of ``tb_top.sv`` (33,000 lines, 355 s) and of the
management tests (47,000 lines, 226 s). The four tiles, whose code Verilator
writes once for each tile, take 612 s, and the rest 444 s.

Time budget
-----------

CI must finish in half an hour on eight cores and within two hours on two.
The measured time of ``.ci/run`` and its miss are in Known issues, Missed
targets. Three things keep the time down. Verilator leaves out its own ``-j``
when it finds make's jobserver, so the build command clears ``MAKEFLAGS``
and each build compiles its files in parallel. The mutants' rows run their
tests shortest first and stop at the first kill, and the host and top rows
run ``top_ratio_1_1``. The simulator compiles on one thread beside each run.
