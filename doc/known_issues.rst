============
Known issues
============

Each line is a feature not yet built, a defect, a limitation, a gap in the
tests, a failing test or a missed target, with its reason. A release has none
of the first two kinds and no data corruption or hang among the others.

Features not yet built
======================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Layout of the 2x2 array
     - ``make pnr`` takes the array to GDS and its abstract with every net
       routed and no router violation left, but it misses setup at the slow
       corner by 29.7 ps. These
       are the figures of the run of 2026-12-21 on commit f839168, with the
       cores of the run on commit d8ab135. Four ends fail (-48.8 ps summed),
       the two worst in tile (0,1). The worst runs on core clock 1 from the NI's spike
       output FIFO (``u_spike_out.wr_rd_gray_q``) to the core's
       ``ni_core_spike_ready`` pin, where the core's abstract asks for
       1,341.8 ps of setup, and the next misses the 1,666 ps crossing limit
       by 11.5 ps from the NI's spike input FIFO storage to the core's
       ``ni_core_spike`` pins (393.6 ps of setup in the abstract). Hold and
       the fast corner meet (+52.9 ps and +13.5 ps hold, +803.9 ps setup at
       BC). Synthesis of the array against the routed core's abstract had
       already missed the core clocks by 135.6 ps at each core's
       ``ni_core_req`` pins, which the layout's repair closed.
       The equivalence check passes only with a changed rule. The reference
       keeps the register files of all 20 router inputs as boxes, while
       synthesis removed the 7 whose inputs face the mesh edge and carry no
       traffic, since nothing they return is used. The checker stops with no
       answer at a box without a partner, so the check of ``make pnr`` now
       takes the read data of every box of the reference that the routed
       netlist lacks as a free input of both designs. The netlist must then
       match the RTL whatever those 7 register files return, but their
       write pins are not compared. The array's synthesis stages name the
       core without its definition, so the check's copy of them as hints
       gets the core as a black box. That check, run alone on the routed
       netlist of the layout run above, proved the array equal to its RTL
       in 71 s on 3 threads, with the other 13 register files and the four
       cores compared at their pins and with the glitch and crossing rule
       off. The whole of ``make pnr`` has not been run again since. Without
       the stages as hints, a check run by hand gave no answer after
       1,096 s.
       An earlier run of the same day, with the register files left to the
       macro placer, put them in far corners of the die and missed setup by
       1,091.2 ps after routing, on a path inside one router input that
       crossed the die.
   * - Gate-level test of a random network
     - ``make netlist-smoke`` runs the directed ``top_multicast`` case on the
       2x2 array in gates, because the netlist runs 60 to 140 mesh cycles a
       second and a two-step random network needs about 770,000.

Defects
=======

Two are open.

The tile management agent answers a request with a reserved
operation code (2 or 3) at its own words, the multicast table, the router
counters and the tile control words, with ``MGMT_OK``, where the specification
(Formats, Management request) gives ``MGMT_ERR_ADDR``. The request changes
nothing, and the host interface sends only reads and writes, so the case
cannot arise from the array's ports. ``ni_agent_reserved_op`` shows it and is
listed as failing. The fix is in ``chw_tile_mgmt``: keep a reserved code out of
the table read (line 260) and answer it with ``MGMT_ERR_ADDR`` in the serve
step (lines 328 to 345).

When a mesh reset cuts an integrate short, the step's
``CCNT_SYN_EVENTS`` and its total count every event of the walk, also those
that were dropped and never reached the accumulators
(``core_mesh_reset_integrate`` and ``core_mesh_reset_integrate_learning``).
The specification defines the counter as the events taken by the accumulators,
so it must count only the events applied before the abort, and none when the
reset is seen at the start of integrate. The discard path in the core takes
every offered event off the synapse engine's queue, and the engine counts that
take. A fix would give the engine's event count the accumulators' own take,
which is zero while the discard runs, and keep the discard's take for the
queue alone. With that change made on a copy outside the repository, both
tests and ``core`` passed in the simulator. The other counters of the aborted
step, the neuron state, the fired state, the accumulators and the inbox match
the specification in both tests.

The last defects found before these are fixed:

* The four-phase crossing (``chw_hs_cross``) could deliver a record twice or
  lose it when a request or an acknowledgement from before a reset of one side
  arrived after it. Its new proof found both, and a reset of either side now
  clears both of the crossing's synchronizers (Clock-domain crossings and RAM
  wrappers, Four-phase handshake crossing).
* The same crossing showed ``src_ready`` high for a moment at power-on in a
  Verilator run started from random values (``top_learning_off``, last CI
  run), before the cleared synchronizer had been seen. ``src_ready`` now
  also takes the source's reset directly.
* A core access in the first cycles after a core's reset ended (the power-on
  reset, a core reset or an array reset) answered SLVERR while the core's
  crossing reopened. The tile agent now holds such a request until the core
  is up (``ni_reopen_hold``, ``top_power_on``, ``top_array_reset_first_access``).

The two Verilator failures listed before were faults of the testbench: a
check that read a synapse word never written whole, a race of two
back-to-back write-response handshakes, and input beats that the port had not
taken before a mesh reset and that the model dropped. The network generator
also drew its random values in an order that C leaves open, so the two
simulators built different networks from one seed. All are fixed. A host
interface test had a fault of the same kind: ``host_errors_across_reset``
drove its first drops from the first mesh edge after the power-on reset, before
the fourth, from which the count is defined, and lost one of them in the
simulator once its random draws moved. It now waits for the fourth edge.

Timing
======

``make synth`` times each unit at the slow corner on its synthesized netlist
with ideal clocks and no repair (mesh 1,666 ps, core and host 2,500 ps), and
the arrays from the units' timing abstracts (see the README). Every figure
below comes from one full run of ``make synth`` on the landed design (commit
d8ab135), with three synthesis threads on a shared machine. The run took 504
s of wall-clock time, of which about 220 s went to OpenSTA writing the
abstracts, and it ends in FAIL because the 2x2 array misses the mesh clock.
Every other unit and the 8x8 array meet at every clock, every estimate of the
layout meets, and the boundary check passes.

The slack columns give the worst slack of the netlist for each kind of clock
that the unit captures on. The estimate is synthesis's own estimate of the
layout (wires, clock tree and port buffers), which gives one slack for a
design, at 2,500 ps for the two cores and at 1,666 ps for every other unit.
The core-clock figures of the NI, the leaf, the tiles and the arrays, and the
host-clock figures of the arrays, are crossings from the mesh side, which the
constraints hold to a maximum delay. Cells are the unit's own, and the area
counts in the macros and the abstracts. Slack on paths whose logic did not
change has moved by 50 to 100 ps between revisions, and by up to 250 ps on the
router's allocator, because synthesis trades spare time for area.

.. list-table::
   :header-rows: 1
   :widths: 20 17 9 16 38

   * - Unit
     - Worst slack
     - Estimate
     - Cells, area (um\ :sup:`2`)
     - Worst path and note
   * - ``chw_router`` (8x8)
     - +89.8 ps (mesh)
     - +27 ps
     - 29,013, 5,636.0
     - Met. A VC FIFO's ``head_valid_q`` from another input's ``popped_q``,
       through both arbiters to the pop.
   * - ``chw_ni`` (core role)
     - +113.8 ps (mesh), +864.5 ps (core)
     - +169 ps
     - 10,020, 1,544.8
     - Met. The request FIFO's ``wr_pointer_q`` from an input buffer's
       ``read_index_q``. Earlier single-unit runs gave +52.9 ps, with an
       estimate of +26 ps.
   * - ``chw_ni`` (host role)
     - +242.7 ps (mesh), +864.5 ps (host side)
     - +261 ps
     - 9,072, 1,388.6
     - Met. The spike FIFO's ``storage_q`` from an input buffer's
       ``read_index_q``. Built for its abstract alone, because the array
       holds the host's NI in its own logic.
   * - ``chw_barrier_node``
     - +420.8 ps (mesh)
     - +391 ps
     - 2,148, 340.2
     - Met, at ``node_parent_received``.
   * - ``chw_barrier_root``
     - +291.7 ps (mesh)
     - +321 ps
     - 3,744, 571.3
     - Met. ``round_repeated_q`` from ``expected_pair_q``.
   * - ``chw_barrier_leaf``
     - +760.3 ps (mesh), +1,298.3 ps (core)
     - +849 ps
     - 1,131, 172.1
     - Met. Built for its abstract alone.
   * - ``chw_core`` (inference)
     - +130.2 ps (core)
     - +24 ps
     - 177,072, 110,470.4
     - Met. The emitter's ``pending_q`` from another bit of ``pending_q``.
       The estimate's latest path is the unpacker's ``group_q`` from the
       rows' ``copy_q``. Earlier single-unit runs gave +208.8 ps at the
       inbox's ``reached_q``.
   * - ``chw_core`` (learning build)
     - +98.9 ps (core)
     - +43 ps
     - 299,003, 130,707.5
     - Met. The synapse SRAM's address from the list fetch's ``head_q``.
       Earlier single-unit runs gave +38.5 ps on the same path.
   * - ``chw_host_if`` (8x8)
     - +176.2 ps (mesh), +334.9 ps (host)
     - +212 ps
     - 10,316, 1,539.8
     - Met. ``mesh_errors_q`` from ``errors_added_q``, and on the host side
       ``error_count_q``.
   * - ``chw_host_if`` (2x2)
     - +267.5 ps (mesh), +336.0 ps (host)
     - +319 ps
     - 10,156, 1,533.8
     - Met, on the same paths as the 8x8 build.
   * - ``chw_tile`` (8x8, core as an abstract)
     - +165.0 ps (mesh), +786.6 ps (core)
     - +9 ps
     - 39,518 (216,589 with the core), 117,843.0
     - Met. A router FIFO's ``storage_q`` from the ``tile_x`` strap. The
       estimate's latest path is a FIFO's ``head_valid_q`` from the router's
       ``credit_available_q``. Earlier single-unit runs gave +57.9 ps.
   * - ``chw_tile`` (2x2)
     - +32.2 ps (mesh), +786.6 ps (core)
     - +57 ps
     - 39,379 (216,450 with the core), 117,857.6
     - Met. A router input's ``sent_q`` from another input's ``popped_q``,
       on the allocator. Earlier single-unit runs gave +103.2 ps on the
       allocator's path to a FIFO's ``head_valid_q``.
   * - ``chw_top`` 8x8, paths outside the units
     - +4.7 ps (mesh), +713.4 ps (host), +1,179.3 ps (core)
     - +140 ps
     - 14,800 (13,886,747 with every unit), 7,544,582.5
     - Met. The host NI's spike FIFO ``storage_q`` from an input buffer's
       ``read_index_q``, which meets by 242.7 ps in the host NI's own run.
       Earlier runs gave +138.6 ps at the barrier root.
   * - ``chw_top`` 2x2, paths outside the units
     - **-32.6 ps (mesh)**, +755.0 ps (host), +1,240.4 ps (core)
     - +95 ps
     - 14,281 (890,232 with every unit), 475,093.7
     - Missed. Seventeen endpoints fail with a total negative slack of
       -531.3 ps, all in the barrier root: the 16 bits of ``steps_left_q`` by
       32.6 ps and ``timeouts_q[7]`` by 9.7 ps, each from ``round_paired_q``,
       which here drives two inverters with fan-outs of 115 and 76. The root's
       own run, of the same RTL and parameters, meets every endpoint by 291.7
       ps or more, and the array's estimate meets by 95 ps at the same
       registers, so the miss lies in how the array's run builds the root's
       logic. Earlier runs gave +63.9 ps at the root's ``round_repeated_q``.
       This run's figure is the best one of the landed design.

With the units inside each array taken into account, the 8x8 array meets by
4.7 ps at the mesh clock (its own paths), 130.2 ps at the core clock (the
core) and 334.9 ps at the host clock (the host interface). The 2x2 array
misses the mesh clock by 32.6 ps and meets the core clock by 130.2 ps and the
host clock by 336.0 ps.

The boundary check of the same run reads the abstracts of the 12 units other
than the arrays and passes. No unit has a combinational arc from an input to an
output but the three kept by design (see Limitations), and the host
interface's arc is found in both of its builds.

Limitations
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Limitation
     - Reason
   * - Transition faults left after layout
     - The final report of ``make pnr`` lists 6 pins past the library's
       320 ps maximum transition in the learning build's core, all at
       buffers that the timing repair added (worst 361.9 ps), and 8 in the
       2x2 array, at each core's ``core_ni_spike_ready`` output pin and the
       wire buffer beside it (up to 497.0 ps). The inference core has none.
       ``make pnr`` passes a block with them, because it checks routing,
       router violations, setup, hold and equivalence only. These are the
       figures of the runs of 2026-12-21.
   * - Drops just before a mesh reset are lost
     - The array's drop total restarts with a mesh reset. Drops in the
       last few cycles before the reset that have not yet reached the host
       are missing from ``REG_ERROR_COUNT``. Drops across a host reset are
       counted (``host_errors_across_reset``).
   * - A crossing restarts in up to 15 own and 16 other cycles
     - The flush request of ``chw_async_fifo`` counts three steps, each
       answered by the other side, and every decision waits for two equal
       samples of the other side's flush word, so a side reset once runs
       again within 15 of its own and 16 of the other side's cycles of the
       release, and up to 19 and 16 after several resets (Clock-domain
       crossings and RAM wrappers, Reset of one side). At 1:1 a reset side
       runs again 23 to 25 cycles after the release, 7 more than with the
       one-bit identifier the handshake had before (``fifo_out_ratio_1_1``).
   * - Flits in the core's input buffer outlive a mesh reset
     - By reasoning, not tested: up to two spike flits that the core took from
       its NI before a mesh reset, and that the inbox had not yet taken, enter
       the inbox after the reset, as flits the inbox already held stay there.
       The init that a bit-exact restart needs clears them
       (specification, Reset of the mesh).
   * - Three arcs run through a unit
     - The barrier node passes the parent's release to its NI's count clear
       as a wire, and the barrier leaf and the host interface's status
       crossing hold a ready low in their own side's reset, from the reset
       pin (specification, Unit boundaries).
   * - A multicast table read costs the local link up to 20 cycles
     - After a read has waited 8 cycles behind local traffic, the local input
       holds back its credits until the read is taken, so the link is idle for
       that time.
   * - A request held for a core that is reopening delays the tile
     - A tile request that reaches a core whose crossing is reopening after
       a reset is held until the core is up, and later requests to that tile
       wait behind it for that time.
   * - A ``REG_RUN`` write held while the mesh restarts delays later writes
     - A ``REG_RUN`` write that finds the mesh restarting after its reset is
       held and served like a tile access (``host_run_restart``), and the
       writes behind it wait for at most 4 mesh cycles and 3 host cycles.
   * - The 16x16 array is linted by slang alone
     - Verilator's lint of the inference build at 16x16 had not finished after
       23 minutes at 6.9 GB. ``make lint`` runs slang on it, and ``make elab``
       elaborates it in synthesis.
   * - A core disabled in mid-epoch falls out of step
     - A disabled step runs no update, so the core's epoch position stops
       while the others go on. It is in step again after the next init
       command.
   * - A learning sweep takes at least about 4,400 core cycles
     - The sweep walks every one of the 4,096 axons, however few synapses
       there are.
   * - The sweep holds some plans that read no bit in flight
     - The read hazard is worked out a cycle ahead on the 226 bits from the
       unpacker's first bit, and a new list's first plan waits a cycle when
       the list ahead of it was popped in the cycle before, or when it does
       not start between the end of the last plan of the list ahead and one
       plan past that plan's start (specification, Sweep). Lists packed back
       to back never wait. ``learn_overlap`` took 31,239 cycles against 31,059 with
       the exact test, ``learn_sweep`` 26,518 against 26,497, and
       ``learn_sweep_bench`` one cycle more (13,582).
   * - Router drop counters lag by two cycles
     - A router counter takes an event two cycles after it, because the
       events are registered before they are summed for timing. A read in
       those two cycles does not yet show the event. The tile agent's
       ``TCTL_DROP_SPIKES`` adds a pending drop to a read, so it is exact.
   * - Crossings and glitches of the two-clock units are not checked for
       equivalence
     - The equivalence check of the 2x2 array (``make pnr``) runs with its
       clock-crossing and glitch rule off (``control_rule: off``), because
       the array has six clocks (mesh, host and four core clocks), which that
       rule cannot judge together.
   * - Crossing exceptions cover whole clock pairs
     - ``syn/chw_top.sdc`` declares each pair of clock domains asynchronous,
       so an unintended path between two domains would not show as a timing
       failure.

The second round of the barrier never changes the result: the termination
model shows that one matching round already proves every flit landed. It is
kept because the requirements ask for two rounds, and it is not a defect.

Gaps in the tests
=================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Gap
     - Reason
   * - Three top-level tests run in one simulator
     - ``top_mesh_3x2``, ``top_learning_3x2`` (3x2) and ``top_broadcast``
       (4x4) run in the simulator alone, because Verilator would need a
       top-level build of its own for each mesh size, so its coverage does not
       count them and they miss Verilator's random initial values. Every other
       top-level test runs in both (Regression run time, Tests in one
       simulator).
   * - The longest learning runs are in the simulator only in ``make regress``
     - To bring ``.ci/run`` nearer two hours on two cores, the simulator's
       runs of ``top_learning_2_3``, ``top_learning_race_1_3`` and
       ``top_learning_race_1_1``, and the whole of ``top_learning_3x2``, moved
       to ``make regress``. The Verilator runs of the first three stay in
       ``make test``, so CI runs the learning build's front door and race
       cases in Verilator alone, and no learning test on a mesh that is not
       square.
   * - Most top-level tests load and read back their memories through the
       backdoor
     - The window's path for the memories is taken by the management tests,
       ``top_ratio_2_3``, ``top_learning_2_3`` and the netlist test alone.
       The backdoor's map is checked against the window by
       ``top_mgmt_all_memories`` and ``top_mgmt_all_memories_learning`` on a
       sample of each block's words (every combination of the low five bits
       in one tile, and random words), not on every word.
   * - The backdoor writes storage that the RTL writes in ``always_ff``
     - The simulator warns that the macro models' and wrappers' ``mem`` and
       the core's ``profile_q``, ``fired_q`` and ``valid_q`` get a second
       writer. A window write also updates copies that the backdoor leaves
       alone (a buffered synapse row, the router's forwarded table row), which
       hold only while a unit is busy, so the testbench uses the backdoor only
       with the array stopped.
   * - The gate-level test has no backdoor
     - Synthesis flattens the RAM wrappers and turns the small arrays into
       gates, so ``make netlist-smoke`` configures and reads back through the
       window (``+backdoor=0``).
   * - Coverage excludes the simulator's runs
     - ``make coverage`` merges the data that the Verilator runs of
       ``make test`` write. In the last CI run it gave 96.4% of the lines
       (2,075 of 2,152) and 93.2% of the branches (12,723 of 13,642) of
       ``rtl/``, with every cover point of the plan hit. Tests that run in
       the simulator alone add nothing to it.
   * - Proof undecided
     - ``async_fifo/prove_any`` (resets of either side at any time) does not
       finish within the 600 s limit (``abc pdr`` proves 7 of its 14
       properties) and is listed under Failing tests. The two flush checks,
       the settling property, the order, no underflow, no overflow and the
       mark helper stay open. The handshake itself is proved with resets at
       any time (``async_fifo/prove_restart``): a side drops its flush
       request only on an answer to a word of its present attempt, and runs
       again only once the other side has settled on such a word. The
       episode invariants that close the other FIFO proofs fail with resets
       at any time, and invariants that follow each attempt are not
       written. Assuming the proved handshake properties, and even the
       settling property and flush checks, did not let pdr close the order,
       underflow, overflow and mark properties (Formal proofs, Resets at any
       time).
   * - The FIFO's wait for a settled quiet word is checked only by a bounded search
     - A side of ``chw_async_fifo`` runs again only when two samples in a
       row of the other side's flush word are quiet. With that wait taken
       out of the write side, on a copy outside the repository, the FIFO
       tests in the simulator and ``async_fifo/prove_restart`` still pass,
       because simulation never shows a mixed sample. The bounded search
       ``async_fifo/bmc_any``, which ``make formal`` does not run, fails
       ``running_words_settled`` at step 60.
   * - The FIFO's restart bound after several resets is argued, not proved
     - The restart bound after a reset of both sides or a second reset
       during a restart (19 own and 16 other cycles, Clock-domain crossings
       and RAM wrappers) rests on the longest handshake chain found, nine
       hops, not on a proof. The soak (``fifo_soak_*``) checks it and every
       other row of that table, and found no restart past them.
   * - Enable after an array reset
     - Once, in an early debug run, 38 neuron state words moved when a core was
       enabled after an array reset. ``top_array_reset_enable`` now enables
       every core first, reloads the state and then writes one core's enable
       alone, at 0, 2, 5 and 9 host cycles after the run's end. It passes,
       and the change has not been seen again.
   * - ``CCNT_STALLS``, ``CCNT_INTEGRATE_CYCLES`` and ``CCNT_UPDATE_CYCLES``
     - The reference model does not predict them. ``top_power_on``,
       ``top_learning_midrun_*`` and ``top_learning_traces`` hold them to the
       rules the specification gives: the update between 128 and 140
       cycles, at most four events and one stall a cycle of integrate, none
       for a disabled core, and totals equal to the sums of the steps. The
       specification gives no other bound.
   * - The router delivery check is off on the gate-level array
     - ``make netlist-smoke`` compares rasters, state and every answer with
       the model, but the per-router delivery monitor needs the RTL's
       router.
   * - Coverage counts branches per instance
     - ``make coverage`` takes its totals from ``lcov`` on the files that
       ``verilator_coverage`` writes, which counts a line once when any
       instance reached it but a branch once per instance, so a branch that
       the mesh-edge routers never take counts as missed. The tests of the
       regression set (``make regress``) add nothing to the totals.
   * - A mesh reset at a phase start is tested at the core only
     - ``core_mesh_reset_integrate`` puts the reset on the integrate start
       cycle and the cycles beside it, and ``core`` (case
       ``mesh_reset_at_update_start``) on the update start cycle. No event
       reaches the accumulators in the integrate start cycle. The first is
       offered 12 cycles after the start in both simulators, and the discard
       holds from the cycle after the core first sees the reset.
       ``top_reset_mesh_phases`` no longer reaches either cycle at the
       backdoor's timing.
   * - A release held across a mesh reset
     - By reasoning, not tested in the array. The leaf's release crossing
       keeps an offer that reached the core side before the mesh reset, and
       the core takes it once it no longer sees the reset
       (``core_mesh_reset_integrate`` shows the core's side). A core that is
       idle takes a release in the cycle it arrives, before it can see the
       reset. It is busy only while it walks its buffer after a stop that
       found it disabled, so a new run's release arriving in that walk,
       followed by a mesh reset, would run a step of the aborted run after
       the reset. Whether the host's write of a new run can reach the core
       within that walk has not been worked out.
   * - A case of the third design review with no test
     - The FIFO's in-reset outputs follow the two-equal-samples rule (case
       21), which only the undecided ``async_fifo/prove_any`` would check,
       because simulation produces no late synchronizer bit.
   * - ``chw_clock_gate`` has no test
     - The wrapper is instantiated nowhere yet, and coverage excludes it for
       that reason.
   * - The first counted drop after a host reset, at the ports
     - The rule that every drop from the fourth rising edge of ``clk_mesh``
       after ``rst_host_n`` rises is counted (interface document,
       REG_ERROR_COUNT) is tested on ``chw_host_if`` alone
       (``host_errors_across_reset``), where ``rst_host_n`` is the host
       interface's own reset. At the array's port the reset first passes the
       host reset synchronizer (two host edges), and a router's drop passes
       the tile's, the row's and the array's drop registers, which the host
       reset does not clear, before it reaches the host interface. Which
       router drop is the first one counted, as seen from the ports, is
       therefore not the one the rule gives, and no top-level test measures
       it.
   * - The register header is not used by the top-level tests
     - The top-level tests build their addresses and words from ``chw_pkg``.
       The header is compared with the package field by field in
       ``host_reg_map``, but no test makes a tile access through its macros.
   * - The next write address has no bound to test
     - The Interface document gives no cycle count for taking the next write
       address, so ``top_axi_write_rate`` prints it and holds it to no
       bound. With the next address offered as soon as the last one was
       taken, the second of two 16-beat register bursts had its address taken
       1 host cycle after the first burst's last beat and its first beat 2
       cycles after it, so such bursts pass 16 beats in 18 host cycles.
       Between two synapse bursts it was 12 and 13 cycles, because the last
       beats wait for tags. The rate of one beat a cycle within a burst is
       held only on the global registers, which take no tag. Sixteen synapse
       beats took 56 host cycles at 2:3. All figures are the same in both
       simulators (``top_axi_write_rate`` in ``make test``).
   * - A run's end in the last cycles before a host reset
     - A cause from the last 16 mesh cycles plus 16 host cycles before
       ``rst_host_n`` falls may either be cleared with the reset or set after
       it. ``top_irq_host_reset`` ends runs and watchdogs inside the reset,
       after it and 300 host cycles before it, but not in that window, where
       the only check would be that the cause is not raised twice.
   * - The model after a host reset and then an array reset
     - ``model_host_reset`` makes the model expect the next end-of-step word
       to count 0, and ``model_array_reset`` keeps that expectation. After an
       array reset the step is 0, for which no word is sent, so the first
       word of the next run counts its spikes, and the model would report a
       mismatch if that step sends any to the host. No test runs a step in
       that order (``top_irq_host_reset`` ends with it and runs no step after
       it), so the model has not been changed.

Review findings not yet fixed
=============================

A read of the router, barrier, neuron, accumulator, emitter, sequencer,
management, learning-trace and top files, with their checkers, found some of
the items below. A second read covered the core top, the synapse engine with
its inbox, fetch, row buffer, unpacker, extract and contribution stages, the
network interface with its input buffer and tile agent, the common units and
the learning engine with its sweep and row cache, with their checkers (of the
FIFO's checker, its first half). The pre traces were not read again. The RTL
was held unchanged during the second read for a full synthesis and layout run,
so its rows give the fix still to be made. The rows stand heaviest first. None
changes what the block does, because every pair of widths that should agree
does agree at the package's values.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Finding
     - Reason it is left, or the fix
   * - The inbox's word index is sized by its bit select
     - ``chw_inbox`` (10-11, 49, 73-74, 119, 224, 331-332) sizes the word
       number with ``WORD_SEL_W``, the bit select in a word, which agrees only
       because ``AXONS`` / 64 is 64. ``chw_core`` (134), ``chw_synapse_engine``
       (69) and ``chw_learning_engine`` (28) write it as ``[AXON_W-7:0]``.
       ``chw_learn_pre`` (15) derives it as ``AXON_W - $clog2(64)``, which
       should be one package constant for all of them.
   * - The sweep's new weight field is typed as a trace
     - ``sweep_cache_field`` is ``[TRACE_W-1:0]`` in ``chw_learn_sweep`` (67),
       ``chw_learn_cache`` (29) and ``chw_learning_engine`` (150), but it
       carries a weight field and should be ``WEIGHT_MAX_W`` wide. Both are 8
       today.
   * - Request registers of the management engine are not reset
     - ``unit_q``, ``offset_q``, ``error_q``, ``rmw_q`` and ``req_q`` steer its
       state machine. Each is loaded before it is used, so no behaviour depends
       on its start value, but control state should be reset.
   * - The row buffer's slot count is set in each file
     - ``ROW_SLOTS = 4`` is a local of ``chw_syn_rows`` (11),
       ``chw_syn_unpack`` (16), ``chw_syn_extract`` (10),
       ``chw_synapse_engine`` (109), ``chw_learning_engine`` (12) and, as
       ``CACHE_SLOTS``, ``chw_learn_cache`` (10), and the slot ports of
       ``chw_core`` (168-171) are ``[3:0]``. The fix is a package constant and
       widths derived from it.
   * - Window, offset, position and look-ahead widths are set twice
     - ``WINDOW_W = 128`` and ``OFFSET_W = 7`` stand in ``chw_syn_unpack``
       (76-77) and ``chw_syn_extract`` (13, 63), and ``POS_W = 9`` and
       ``AHEAD = 6`` in ``chw_learn_sweep`` (13, 15) and ``chw_learn_cache``
       (11-12), with ``[8:0]`` and ``[5:0]`` in ``chw_learning_engine``
       (148-153).
   * - Width codes, counts and lengths are literals
     - Width codes are ``[2:0]`` and their masks ``3'd7 - width_m1`` in the
       unpacker, extract stage, sweep and row cache (``chw_syn_extract`` 149,
       ``chw_learn_sweep`` 558 and 571, ``chw_learn_cache`` 275), where
       ``chw_syn_weight`` uses ``WIDTH_CODE_W``. ``COUNT_FIELD_W = 11``
       (``chw_syn_unpack`` 79) repeats ``GROUP_ENTRIES_W``, and the row
       buffer's counts (``chw_syn_rows`` 28-32) and the 8-bit range lengths
       have no named width.
   * - Constants repeated outside the package
     - ``chw_host_if`` and ``chw_host_regs`` keep their own root command width,
       event count width and command codes, ``chw_tile`` the barrier sum width
       and its error increment width, ``chw_core`` a 2-bit phase port, and the
       synapse side a 3-bit taken count.
   * - The management units are numbered twice
     - ``chw_core`` (47-57) numbers the eleven units again beside
       ``mgmt_unit_e`` of ``chw_mgmt_engine`` (59-72), and the two lists must
       agree. The fix is one enumeration in the package.
   * - Literal paddings and depths in the interface and tile agent
     - ``chw_tile_mgmt`` pads control reads with ``62'd0`` and ``30'd0`` (290,
       294), right only for a 64-bit word and a 32-bit step. The input buffer
       depths (``chw_ni`` 13-14) and the router counter count of 5 (``chw_ni``
       15, ``chw_tile_mgmt`` 11) are literal defaults.
   * - The sweep takes the bit in the row by a literal
     - ``chw_learn_sweep`` (147-165) forms each entry's position from
       ``unpack_learn_origin[7:0]`` rather than ``ROW_BIT_W`` bits, in an
       expression laid out one token a line.
   * - The sweep counts its stage lists by hand
     - ``PENDING = CHAIN + 9`` and ``AHEAD = 6`` (``chw_learn_sweep`` 105, 15)
       are the lengths of the lists at 625 and 663, counted by hand. The fix
       is to derive them from named stage counts.
   * - Repeated logic that a shared module could hold
     - The spike emitter's lane priority and the interface's output link
       (``chw_ni`` 587-638) re-implement ``chw_rr_arbiter``. The init and close
       sweep counters are written out in the dendritic accumulators, the neuron
       lanes, the post traces and the pre traces, and the epoch trace-step
       chain in the pre and post traces.
   * - Repeated logic in the interface and the sweep
     - ``chw_ni`` (235-317) writes its split-carry barrier counter out four
       times. The sweep and the row cache find a batch's rows with the same
       loop (``chw_learn_sweep`` 340-348, ``chw_learn_cache`` 71-78), and the
       sweep's stages from 428 on carry a batch as loose flops, though
       ``batch_t`` exists.
   * - Repeated management wait and settle logic
     - The fetch and the row buffer each write management's free-cycle wait
       counter, and the emitter the same rule with a bound of
       ``MGMT_WAIT_MAX - 1``. ``chw_hs_cross`` (94-101) builds a settled flag
       from ``chw_sync2`` with a constant input, which is what
       ``chw_reset_sync`` does.
   * - Repeated models and wiring
     - The four single-port SRAM models have the same body, and ``chw_mesh``
       writes the link wiring out once per direction.
   * - Port defaults that the unit benches rely on
     - The learning ports of ``chw_syn_rows``, ``chw_syn_unpack``,
       ``chw_inbox`` and ``chw_synapse_engine`` default to 0 in the port list,
       and the synapse benches leave them open. The fix is to tie them in the
       benches and drop the defaults, which not every tool honours.
   * - Logic kept in the RTL only for a checker
     - ``chw_router`` works out the FIFO occupancy, and ``chw_router_input``
       ``pop_valid`` and ``alloc_input_valid``, only for the bound checker, and
       ``chw_core`` (642-643) keeps ``acc_lanes_read_valid``, which only the
       accumulator checker reads. Moving them into the checkers needs more than
       additions to them.
   * - A comment and a sink that say more than the logic
     - ``chw_tile_mgmt`` (301-302) says an offset past the last router counter
       reads 0, but ``agent_in_count`` (249) answers it ``MGMT_ERR_ADDR``
       first. ``unused_learning`` in ``chw_core`` (631-632) lists the pre trace
       port's ready, valid and data, which are used at 637-639.
   * - An inline lint waiver
     - ``chw_synapse_engine`` (22-25) waives its unused step bits with a
       pragma, where every other unit collects such bits into an ``unused_*``
       signal.
   * - Checks that restate their RTL line
     - ``a_refractory_no_fire`` and ``a_refractory_count`` (LIF lane),
       ``a_flit_quiet_in_reset`` (spike emitter), the drain check of the
       barrier checker, ``a_port_used`` (pre traces) and the top checker's
       received-at-most-expected check (implied by the equality before it) fail
       only if the line they restate is edited. The four-phase crossing's
       ``dst_quiet_in_reset`` repeats its port checker's
       ``dst_closed_in_own_reset``.
   * - More checks that restate their RTL
     - The row buffer's ``a_prefetch_room``, ``a_rmw_owns_port``,
       ``a_rmw_single``, ``a_lead_read_alone``, ``a_lead_not_in_sweep``,
       ``a_lead_take_on_restart`` and ``a_lead_take_no_landing``, the sweep
       rows' ``a_grant_requested``, ``a_grant_owns_port`` and
       ``a_no_management_in_sweep``, the fetch's ``a_take_has_room``, and the
       unpacker's ``a_pop_valid``, ``a_pop_on_advance`` and
       ``a_desc_ahead_in_list`` each follow from the lines that drive them.
   * - Checks of the agent, arbiter and interface that restate their RTL
     - The tile agent checker's counter read check (its antecedent
       ``agent_in_count`` is the range it checks) and its full-queue, table
       access and response wait checks, the arbiter's ``grant_within_request``
       and ``passed_when_not_granted``, and the interface checker's
       ``link_first_q`` bound, to which only constants are written.
       ``ready_after_room`` (two-entry buffer) repeats its disable condition in
       its antecedent.
   * - Checks that no probed run reaches
     - With every antecedent made a cover point on a copy outside the
       repository, 33 unit tests and 18 top-level tests in Verilator (listed in
       the text below) reached 239 of 244 antecedents. Never reached: the
       neuron lanes' three request hold checks (every window request found its
       port free), the sequencer's ``a_release_held`` and the management
       engine's ``a_config_between_phases``.
   * - Literals copied into checkers
     - The router checker repeats the table-read wait limit of 8 and its 4-bit
       counter, the sequencer checker the sequencer's state codes, and the
       management engine and its checker the unit count of 11.
   * - More literals copied into checkers
     - The sweep hazard checker repeats ``EPOCH_MAX + 9`` pending batches, the
       row cache checker 4 slots and 14 candidates, the row buffer checker 4
       slots and 2 lead slots, the tile agent checker the code of
       ``AGENT_SERVE``, and the synapse checker spells out the lane prefixes of
       four lanes.
   * - Unlabelled assertions
     - The interface, tile agent, barrier and barrier root checkers hold 18, 9,
       9 and 12 assertions without a label, so a failure is named only by its
       file and line.
   * - Names and line lengths
     - The ``skid_*_q`` signals of a non-local router input are constants, not
       flops. Lines over 100 columns stand in 22 files of ``rtl/core``,
       ``rtl/mesh`` and ``rtl/common``, most in ``chw_hs_cross``,
       ``chw_async_fifo`` and ``chw_router``.

The probe of the antecedents ran these benches: synapse, synapse rate, sweep,
core, accumulator, neuron lanes, interface, barrier, router and router mesh
(33 tests), and 18 top-level tests, ``top_power_on`` in the learning build and
the others in the inference build. It ran before the sweep's checkers were
bound in the core benches and at the top, so their antecedents were counted
in the sweep bench alone. The learning configuration is tied to 0 in the
inference build and ``top_power_on`` does not write it. The barrier bench ties
the flag of the barrier checker's drain check to 0, so that check runs only
at the top.

Repeated code in ``rtl/``, searched for as runs of six or more lines of the
same shape, gave 479 pairs (125 at ten lines). The 60 largest pairs and the
ten-line pairs not marked as boilerplate were sorted by where they stand, and a
few of each group were opened. They fall into these groups:

* Shared module or function (the repeated-logic findings above): the
  management wait counter of the fetch and the row buffer, the rows a sweep
  batch needs in the sweep and the row cache, the sweep's stage registers of
  a batch, and the four SRAM models.
* Stays, because they are the two ends of one bus: the port lists of units on
  the same interface and the connection lists of ``chw_core`` and
  ``chw_synapse_engine``, whose instances share signal names, and the
  package's lists of constants and struct fields.
* Stays, because only the shape is shared: valid flags set and cleared under
  different conditions, RAM port priority selects, and the per-macro
  instance arms of ``chw_ram_sp``, each of which names another macro.
* Stays: the write and read sides of ``chw_async_fifo``, which mirror each
  other but differ in pointer direction, and whose proofs name their
  signals.
* Not judged here: pairs within ``rtl/host`` and ``rtl/top``, but for the
  link wiring of ``chw_mesh`` listed above.

A second read covered the register map and the host and top RTL. Read
whole: ``rtl/host/`` (``chw_host_axi``, ``chw_host_if``, ``chw_host_regs``,
``chw_host_stream_in``, ``chw_host_stream_out``), ``rtl/top/`` (``chw_top``,
``chw_mesh``, ``chw_tile``), ``chw_tile_mgmt``, ``chw_mgmt_engine``,
``sw/chw_regs.h``, the interface document, the checkers
``chw_host_if_checker``, ``chw_host_stream_out_checker``,
``chw_top_checker``, ``chw_top_known_checker`` and ``chw_top_port_checker``,
and ``dv/host/chw_regs_dpi.c``. Read in part: ``chw_pkg`` (its
types and the address map), the specification's sections on formats, the
network interface, the tile management agent, run control, the host leaf,
core enable, the watchdog, the core sequencer, the management engine, the
host interface and resets, and the lines of ``chw_barrier_root``,
``chw_router``, ``chw_inbox`` and ``chw_neuron_lanes`` that the registers
read. The rest of the RTL and the other documents were not read for it.

Every register and window of the header agrees with the RTL in address,
field and width. The register and window descriptions of the documents agree
with it in these and in reset value, access type and side effect, except for
five places that are now corrected: the error total's crossing and
``MGMT_ERR_ABORT`` in the specification, and in the interface document the
table read bound, the answer to a write to a read-only global register and
the stop that also clears ``REG_STATUS.timeout``. The timing figures of the
interface document (the interrupt window across a host reset, the hold after
a mesh reset and the watchdog's count) were not worked out from the RTL. The
header gained masks for the fields that had only a shift, and macros for the
fired bitmap, the accumulator slots and the inbox entries. ``host_reg_map``
now compares every field of the header with the packed types of ``chw_pkg``.
The items below were left in the RTL. Apart from the one under Defects, none
changes what the array does at its ports.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Finding
     - Where, and the fix
   * - A comment that no longer holds
     - ``chw_host_regs`` (lines 110 to 113, 136 to 144) registers the array's
       drops before adding them "because the input comes late in the cycle",
       but ``mesh_host_errors`` already leaves a flop in ``chw_mesh`` (lines
       519 to 525). If the register is kept as a stage of the route from the
       mesh, the comment should say so. If it goes, the counted edge of
       ``REG_ERROR_COUNT`` moves one mesh cycle earlier.
   * - Widths written as numbers
     - ``REG_INDEX_W = 9`` stands in ``chw_host_if`` (131), ``chw_host_axi``
       (13) and ``chw_host_regs`` (13) for ``$clog2(GLOBAL_SIZE /
       AXI_STRB_W)``, the byte offset 3 in ``chw_host_axi`` (412, 427, 513,
       514) for ``$clog2(AXI_STRB_W)``, and the 4-bit region field at
       ``chw_host_axi`` 163 for the bits above the window index. The
       ``REG_ID`` and learning reads at ``chw_host_regs`` 727, 728, 742 and
       746 use 8, 4 and 8 bits where ``EPOCH_W`` and ``REWARD_W`` exist, the
       end-of-step word takes ``count[29:0]`` at ``chw_host_stream_out`` 212,
       and ``chw_tile_mgmt`` pads with ``62'd0`` and ``30'd0`` (290, 294).
       The host's 3-cycle hold is set twice, with 2-bit counters, in
       ``chw_host_regs`` (81, 82, 336) and ``chw_host_axi`` (91), and the two
       must agree. Each belongs in ``chw_pkg`` or in ``$bits`` of its type.
   * - One width worked out in four places
     - The array's drop increment width is computed in ``chw_top`` (79) and
       again in ``chw_mesh`` (13), defaults to 9 (the 8x8 value) in
       ``chw_host_if`` and ``chw_host_regs`` (12), and is 3 in ``chw_tile``
       (19) where ``chw_pkg`` has ``TILE_ERROR_W``. A function in ``chw_pkg``
       would serve all of them.
   * - Buffer depths that must match another module's
     - ``chw_mesh`` (74, 75) writes ``HOST_SPIKE_DEPTH = 4`` and
       ``HOST_MGMT_DEPTH = 2`` and passes them as the west credits of every
       tile (214, 215), although only tile (0,0) faces the host NI there. The
       other tiles face a router whose buffers are ``SPIKE_FIFO_DEPTH`` and
       ``MGMT_FIFO_DEPTH`` deep, which is right only because the numbers are
       equal. ``chw_tile`` (88, 89) writes the NI's buffer depths as numbers
       too. Taking both from ``chw_pkg``, or checking them at elaboration,
       would tie them.
   * - Parameters whose range is not checked
     - ``QUEUE_DEPTH`` of ``chw_host_axi`` (12) and ``EOS_DEPTH`` of
       ``chw_host_stream_out`` (9) are never set from outside, and their
       pointers wrap at a power of two (``chw_host_axi`` 611 to 640,
       ``chw_host_stream_out`` 46 to 98), so another value breaks the queue
       without a message. They should be localparams or be checked.
   * - Dead ports and values
     - ``chw_router``'s ``count_clear`` is tied to 0 in ``chw_tile`` (181),
       and its ``router_error_pulse`` and ``router_error`` are unused (148,
       149, 310, 311), while ``chw_tile`` (187 to 208) rebuilds each cycle's
       drops by differencing the low bits of three counters, a number the
       router's own per-cycle increments already hold. Exporting that
       increment would replace both. ``MGMT_ERR_ABORT`` (``chw_pkg`` 160) is
       never produced.
   * - Comments that name too little or read wrongly
     - ``chw_host_if`` (91 to 94) says the host does not use the enable bit
       of a release, but it does not use the epoch length and the reward
       either. In ``chw_host_stream_out`` (174 to 177) the reason for the
       registered due flag says the spike send "ends" the buffer's pop,
       where it drives it.
   * - Repeated logic in the host interface
     - ``chw_host_axi`` writes the read and the write channel out separately:
       the burst registers (217 to 271), the wait counters (549 to 575) and
       the response queues (609 to 714), which one per-channel module could
       hold. The byte merge of a strobed write is written three times
       (``chw_host_regs`` 100 to 108, ``chw_tile_mgmt`` 264 to 271,
       ``chw_mgmt_engine`` 229 to 238 and 374), and the flop that marks a
       domain out of reset four times (``chw_top`` 114 to 122, ``chw_tile``
       101 to 107, ``chw_host_regs`` 122 to 128, ``chw_host_axi`` 172 to
       180). The port lists repeat between ``chw_top``, ``chw_host_if`` and
       ``chw_host_axi``, as they do without interfaces.
   * - Checks of the host and top checkers that cannot fail
     - In ``chw_host_if_checker`` the input stream check restated
       ``chw_host_stream_in``'s own ready (lines 102 to 104) and could not
       see a beat taken behind the end-of-step beat. The new
       ``stream_closed_after_marker`` checks the port against the marker's
       handshake and the release. On a copy of the RTL without the marker
       term it failed in ``host_if`` and ``top_gating_eos_1_1`` while the old
       check passed, and the unchanged RTL passes every ``host_*`` test,
       ``top_gating_eos_1_1`` and ``top_mesh_reset_mgmt`` in both
       simulators. The host testbench had the same check of its own, which
       the top-level tests lacked. Still
       restating their line: the read address check (``chw_host_axi`` 214),
       the host bit of a request (a constant at ``chw_host_axi`` 404 and 419)
       and the interrupt check (``chw_host_regs`` 701). The stability checks
       of AR, AW, W and the input stream check the testbench, not the design.
       The five checks of ``chw_top_known_checker`` cannot fail in Verilator,
       which has two states, and hold only in the four-state simulator.

Mutants
=======

Rows m18, m20, m21, m25, m29, m30, m32, m36, m37 and m39 left the table
because their lines were rewritten after the draw (m18's subtraction in the
tile agent went with the full-address match of the router counters). Row m09
(four-phase crossing) survives and is waived as equivalent, with its reason
in ``dv/mutants/waivers.tsv``. Every other row of the units in CI is caught,
the router rows m41 to m44 (chosen by hand) by ``router_table_read_bound``.
Row m44 survived until the router input checker took the specification's
credit timing.

Missed targets
==============

The synapse, neuron update, barrier, router and sweep figures meet their
targets on their benches in both simulators, and the synapse rate and update
also at the top (README, Measured results). The setup timing misses are
listed under Timing.

Failing tests
=============

The known-failures list of the test suite (``dv/known_failures.txt``) holds:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``formal_async_fifo_prove_any``
     - No result within the 600 s limit (see Gaps in the tests).
   * - ``ni_agent_reserved_op``
     - The tile agent answers reserved operation codes with ``MGMT_OK``
       (see Defects). It fails in both simulators.
   * - ``core_mesh_reset_integrate``, ``core_mesh_reset_integrate_learning``
     - ``CCNT_SYN_EVENTS`` counts the events that a mesh reset dropped (see
       Defects). Verilator stops at the first failed check, so its runs end
       in the first case.
