============
Known issues
============

Each line is a defect, a missed target, a limitation, a gap in the tests or
a failing test, with its reason. Every feature of the requirements is built,
and no defect, data corruption or hang is known.

Defects
=======

None is open.

Timing
======

``make synth`` times each unit at the slow corner on its synthesized netlist
with ideal clocks and no repair (mesh 1,666 ps, core and host 2,500 ps, each
with a setup uncertainty of 30 ps), and the arrays from the units' timing
abstracts. Every figure below comes from the version's run of ``make synth``
on a clean clone of commit 79fe893, whose RTL is the version's (489 s of
wall-clock time on eight cores, beside a test run). Every unit and both
arrays meet every clock, synthesis's estimate of every unit's layout has a
positive slack, the boundary check passes, and the run passes.

The slack columns give the worst slack of the netlist for each kind of clock
that the unit captures on (``mesh_neighbour`` is the tile's ports toward its
neighbours, which synthesis times against a virtual copy of the mesh clock).
The estimate is synthesis's own estimate of the layout, which gives one
slack for a design. Cells are the unit's own. Synthesis does not buffer a
net, so a small driver that it picks for a wide net sets the slack, and it
builds a path no faster than the clock asks, so a slack near zero is what
synthesis left, not the path's limit. With a copy of the constraints at a
2,200 ps core clock, the lanes of both builds' cores miss by at most 39.1 ps,
so they close at 2,500 ps with about 260 ps to spare.

.. list-table::
   :header-rows: 1
   :widths: 20 24 9 10 37

   * - Unit
     - Worst slack
     - Estimate
     - Cells
     - Worst path and note
   * - ``chw_router`` (8x8)
     - +166.7 ps (mesh)
     - +134 ps
     - 25,835
     - Met, at an input FIFO's storage.
   * - ``chw_ni`` (core role)
     - +169.9 ps (mesh), +863.4 ps (core)
     - +215 ps
     - 10,329
     - Met, at the tile agent's response register.
   * - ``chw_ni`` (host role)
     - +210.9 ps (mesh), +862.9 ps (host side)
     - +308 ps
     - 9,403
     - Met, at an input buffer's registered head.
   * - ``chw_barrier_node``
     - +394.5 ps (mesh)
     - +363 ps
     - 2,157
     - Met, with the flag of a disabled core's open release.
   * - ``chw_barrier_root``
     - +476.1 ps (mesh)
     - +458 ps
     - 4,121
     - Met, at a partial sum of the round totals.
   * - ``chw_barrier_leaf``
     - +717.0 ps (mesh), +1,275.2 ps (core)
     - +805 ps
     - 1,151
     - Met.
   * - ``chw_core`` (inference)
     - +54.6 ps (core)
     - +30 ps
     - 229,183
     - Met, at a lane's stack through the join loop's adder.
   * - ``chw_core`` (learning build)
     - +9.1 ps (core)
     - +13 ps
     - 356,600
     - Met, at the inbox's bitmap from the learning engine's state, and
       the lanes' paths by 15.3 ps and more.
   * - ``chw_host_if`` (8x8)
     - +103.1 ps (mesh), +311.4 ps (host)
     - +143 ps
     - 10,670
     - Met, at the register of the mesh's drops.
   * - ``chw_host_if`` (2x2)
     - +231.5 ps (mesh), +321.5 ps (host)
     - +274 ps
     - 10,453
     - Met.
   * - ``chw_tile`` (8x8, core as an abstract)
     - +31.2 ps (mesh), +127.5 ps (mesh_neighbour), +725.9 ps (core)
     - +15 ps
     - 37,219
     - Met, from a VC arbiter's priority to a router input's registered
       eligibility. The estimate's worst path runs from a link input to
       the same eligibility flags.
   * - ``chw_tile`` (2x2)
     - +12.2 ps (mesh), +116.5 ps (mesh_neighbour), +730.3 ps (core)
     - +11 ps
     - 37,002
     - Met, on the same kind of path, and the estimate's worst path is of
       the same kind.
   * - ``chw_top`` 8x8, paths outside the units
     - +391.3 ps (mesh), +728.6 ps (host)
     - +528 ps
     - 15,588
     - Met, at the host NI's input buffer.
   * - ``chw_top`` 2x2, paths outside the units
     - +356.9 ps (mesh), +755.3 ps (host)
     - +425 ps
     - 14,570
     - Met, at the barrier root's timeout count.

With the units inside each array taken into account, both arrays meet the
core clock (+54.6 ps, the inference core), the host clock (+311.4 ps and
+321.5 ps) and the mesh clock through their tiles (8x8 +31.2 ps, 2x2
+12.2 ps).

The boundary check of the same run reads the abstracts of the 12 units other
than the arrays and passes. No unit has a combinational arc from an input to
an output but the two kept by design (see Limitations).

Limitations
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Limitation
     - Reason
   * - A graded spike fired by the OR join below threshold carries payload 0
     - The specification takes ``sat_u8`` of the negative difference, so the
       spike reaches its targets with no weight, and the fired payload window
       reads 0 for it as for a neuron that did not fire. The fired bitmap
       tells the two apart. A soma that must pass its child's spike on should
       be binary.
   * - The reverse pass may run on power-up profiles
     - Profiles have no reset, like the memories, so whether any profile
       learns from the root is unknown until software writes all 16. A
       learning run started before that may run the pass on those values and
       change post words. Software should write every profile before the
       first run, as every test does.
   * - The reverse pass counts no errors
     - A tree that breaks the stack rule is counted by every update in the
       compartment error counters. The pass then gives a compartment whose
       pop finds the stack empty its own post word, which is its own trace
       as if it were a root.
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
       runs again 23 to 25 cycles after the release (``fifo_out_ratio_1_1``).
   * - Two arcs run through a unit
     - The barrier node passes the parent's release to its NI's count clear
       as a wire, and the barrier leaf holds a ready low in its own side's
       reset, from the reset pin (specification, Unit boundaries).
   * - The mesh reset's release must reach every tile's first stage in a cycle
     - The first flop of each tile's mesh reset stage sits beside the tile
       and takes the array synchronizer's output as data in one mesh cycle.
       In the 2x2 layout the synchronizer reaches the farthest of these flops
       with time to spare, but across a laid-out 8x8 array the wire would
       span up to fourteen tiles, which no cycle covers. An 8x8 layout needs
       the release carried through the tiles in stages, with each tile's
       stage count set by its place so that all tiles still leave reset on
       one edge. Only synthesis takes the 8x8 array, and it times no wires
       between units.
   * - Each tile's first reset stage is placed by a hook
     - Global placement leaves the four flops beside the synchronizer, and
       the array's layout meets the mesh clock only because a hook moves
       each flop beside its tile (``pnr/top/stages.tcl``), and because
       synthesis keeps the flop as a module, or it would join the four into
       one.
   * - A router input overrun by its sender is neither caught nor contained
     - A link's sender sends only with a credit (specification, Router link),
       which the router proof shows for a router and the NI's checker
       asserts for an NI in simulation. A
       flit sent with no credit left wraps the input FIFO's pointers, and the
       router then forwards what the wrapped slots hold, with no count or
       flag. A random simulation that compared this version's router with
       version 1.1.3's, outside the repository, found their ports equal cycle
       for cycle over 84 million cycles of traffic that keeps to the credits
       (resets, table reads and writes, drops and multicasts among it), and
       different after such an overrun, where the last version re-sent the
       granted VC's last flit.
   * - A router input may pick a VC whose last credit was just taken
     - The VC stage of the allocator reads registered eligibility, which sees
       a send one cycle late, so an input can pick a VC that has just spent
       its last credit, win nothing in that cycle and keep its VC priority
       (specification, Router). With one VC in use nothing is lost, and the
       latency and throughput figures are unchanged.
   * - A collision holds the inbox's input for two cycles
     - The inbox's payload RAM takes its ports from registers, so a second
       spike to an axon in one step reads the kept payload a cycle later and
       holds the NI for two cycles instead of one.
   * - A release of a new run taken just before a short mesh reset is seen
     - A release of the next run that a core takes before it sees the flag of
       a mesh reset that ended just before would be abandoned at the flag and
       hang that run. It needs the root to release within about three core
       cycles of the reset's end, which the held ``REG_RUN`` write and the
       barrier's two rounds rule out by a wide margin of time, not by a rule.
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
   * - A run's first release can wait in a leaf behind a stop
     - The node learns that a disabled core has ended the walk of a release
       from the core's record, and a stop leaves the record as it was, so the
       node hands a run's first release to the leaf while the core may still
       walk after the stop. The release waits in the leaf's crossing and is
       taken after the walk. Nothing is lost, because the step cannot close
       before the core has taken that release, and the stop's walk clears the
       buffer of the other parity. Holding the release in the node would need
       a walk count in the record.
   * - A core whose clock is stopped holds ``REG_RUN``
     - A ``REG_RUN`` write waits for the crossings of every core whose
       ``rst_core_n`` is high. A core with its pin high and its clock stopped
       never reopens them after a reset, so the write is never answered. A
       core must have its clock running or be held in reset.
   * - A run written just after a core's reset can start without the core
     - The mesh tells a core held by its pin from a reopening one by a
       synchronized copy of the pin, so a ``REG_RUN`` that reaches the host
       interface within 5 mesh cycles and 3 host cycles of the pin's rise can
       start the run before the core is seen reopening. The core joins at a
       later release, disabled, as after any core reset. No test writes a run
       in that window, and the bound of the hold after a core reset in the
       Interface document is derived, not measured.
   * - Flits in a core's crossing at an init land after it
     - The init keeps the accepted and needed counts, so flits that were
       delivered but had not yet reached the inbox when the init cleared it
       are integrated at the next walk. For an init written to restart a
       stopped array, every flit has landed and nothing changes.
   * - A window write to the inbox is not counted
     - A management write that sets an inbox entry's ``valid`` bit adds no
       accepted count, so the entry is integrated at the buffer's next walk
       but ``CCNT_SPIKES_IN`` does not count it.
   * - The 16x16 array is linted by slang alone
     - Verilator's lint of the inference build at 16x16 runs past 23 minutes
       and 6.9 GB. ``make lint`` runs slang on it, and ``make elab``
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
       to back never wait. ``learn_overlap`` takes 31,239 cycles against
       31,059 with the exact test, ``learn_sweep`` 26,518 against 26,497, and
       ``learn_sweep_bench`` one cycle more (13,582).
   * - Router drop counters lag by two cycles
     - A router counter takes an event two cycles after it, because the
       events are registered before they are summed for timing. A read in
       those two cycles does not yet show the event. The tile agent's
       ``TCTL_DROP_SPIKES`` adds a pending drop to a read, so it is exact.
   * - Crossings and glitches of the multi-clock blocks are not checked for
       equivalence
     - The equivalence checks of the tile (mesh and core clocks) and of the
       2x2 array (six clocks) in ``make pnr`` run with their clock-crossing
       and glitch rule off, because that rule cannot judge several clocks
       together, and without the synthesis stages as hints.
   * - A tile's neighbour ports are timed from one register each
     - Each link and barrier port of the tile is timed from the clock's
       arrival at one register behind it (the first that an input feeds).
       Where an input feeds several registers, the others differ from it by
       the tree's skew, and the tile's timing gives no common-path credit
       between that register and the one that captures, which makes its hold
       check at inputs pessimistic by the tree's early and late spread
       there. The array's layout times each wire whole, with the tiles flat,
       and decides.
   * - Removal at the raw resets of the tile and the array is not checked
     - The tile's ``rst_mesh_n`` and ``rst_core_n`` and the array's
       ``rst_mesh_n`` clear only a reset synchronizer or a mesh reset stage,
       whose data input still holds the reset at the release, or enter a
       status synchronizer. Recovery is timed, and the array's bound on the
       raw mesh reset reaches each tile's stage through it.
   * - The flat timing of the array keeps the core as a model
     - ``make pnr`` times the routed array's link hold and reset bound with
       the tiles flat, because the tile's abstract gives the reset path inside
       a tile that tile's clock latency as extra time. The core inside each
       tile is still timed through its abstract, and both corners use the
       flow's one extraction.
   * - The array's layout runs no IR-drop analysis
     - The platform gives M8, which carries the array's supply stripes, no
       resistance, and the flow's analysis stops on it.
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
   * - Trees on a 3x2 mesh run in the simulator only
     - ``top_trees_3x2`` and the regression set's ``top_trees_learning_3x2``
       would each need a Verilator build of their own, as the other 3x2 tests
       would (Verification plan, Top-level tests). The 2x2 tree tests run in
       both.
   * - The range test of the join fields in the learning build runs no epoch
     - ``top_range_joins_learning`` writes ``learn_from_root`` in every
       profile with learning off, so the reverse pass does not run there. The
       pass runs in ``top_tree_learn_from_root``, ``top_trees_learning_2x2``,
       ``top_trees_leftover_learning`` and ``lane_trees_learning``.
   * - The floating-point bound of trees covers two shapes
     - ``lif_float_bound`` checks a chain of three compartments and a root
       with three leaves, sub-threshold, at shifts 0, 1 and 7, for 1,000
       steps, and the exact case (no decay, shift 0) for 60 steps, because
       the chain's root integrates its input four times and would leave the
       range. The bound is of the size of the error, so it cannot tell the
       floor of the join shift from truncation toward zero. The model's
       self-test checks that case directly.
   * - The spare-bit tests start from X in the simulator
     - ``core_profile_spare``, ``top_profile_spare_bits`` and the
       ``top_spare_bits`` tests take an unknown bit as set, and Verilator
       runs them from random values. The simulator's runs start from X,
       because the test flow gives it no random start state.
   * - The run-hold tests check counts for the cores
     - The core rounds of ``top_run_hold_fast_host`` and
       ``top_run_hold_slow_host`` check ``TCTL_DROP_SPIKES`` and
       ``CCNT_SPIKES_IN`` from the Interface document, not the neuron state
       against the model. ``top_enable_after_mesh_reset`` checks both.
   * - No test is known to reach a run started just after a mesh reset with
       gating off
     - The run hold (Interface, REG_RUN) keeps step 1 of such a run from
       ending without the host's end-of-step word. The sweeps of
       ``top_run_after_mesh_reset_1760`` and ``_3450`` pass, but they were
       never seen to fail on that case with the hold taken out, so they may
       not reach it.
   * - The synchronizer model varies ``chw_sync2`` alone
     - The jitter builds delay the changes of every two-flop synchronizer by
       two or three edges, but the reset synchronizers (``chw_reset_sync``)
       release on their second edge as in the RTL. Only the four-phase
       crossing's proofs release them on the second or third edge.
   * - The release tests under the model force the other request synchronizers
     - ``jitter_top_release_held_slow_release`` and ``_slow_flag`` force every
       request synchronizer of a four-phase crossing but the two they study
       to no extra edge, so the late bits of the others are not exercised
       there. They also see whether the release has passed its synchronizer,
       not whether the leaf had offered it to the core.
   * - The flush crossing has no jitter copy
     - ``hs_cross_flush_ratio_1_4`` and ``_1_1`` run with the RTL's
       synchronizer only. The flush is proved with synchronizer bits of two or
       three edges (``hs_cross/prove_flush``).
   * - No test tells whether the host reset clears the source side of the
       status crossing
     - With the two-flop synchronizer of the simulation models, the crossing's
       destination also drops a record found on its way after a host reset,
       so ``host_status_after_reset`` passes with the source side reset by the
       mesh alone. The source reset is there for a synchronizer bit that
       settles a cycle late (Clock-domain crossings and RAM wrappers, Status
       of the barrier root), which no test models yet.
   * - Three top-level tests run in one simulator
     - ``top_mesh_3x2``, ``top_learning_3x2`` (3x2) and ``top_broadcast``
       (4x4) run in the simulator alone, because Verilator would need a
       top-level build of its own for each mesh size, so its coverage does not
       count them and they miss Verilator's random initial values. Every other
       top-level test runs in both (Regression run time, Tests in one
       simulator).
   * - The longest learning runs are in the simulator only in ``make regress``
     - The simulator's runs of ``top_learning_2_3``, ``top_learning_race_1_3``
       and ``top_learning_race_1_1``, and the whole of ``top_learning_3x2``,
       are in ``make regress``, to bring ``.ci/run`` nearer two hours on two
       cores. The Verilator runs of the first three stay in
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
       ``make test`` write. In CI it gives 96.8% of the
       lines (2,280 of 2,355) and 93.8% of the branches (16,274 of 17,341) of
       ``rtl/``, with every cover point of the plan hit. Tests that run in
       the simulator alone add nothing to it.
   * - Proof undecided
     - ``async_fifo/prove_any`` (resets of either side at any time) has a
       time limit of its own, 1,500 s, and runs first in ``make formal`` on a
       job of its own, so that CI on eight cores keeps to half an hour. On
       one job it takes from about 1,300 s to over 2,000 s with the
       machine's load, so it can end undecided, which the known-failures
       list excuses. A counterexample or any other error fails the target. The
       handshake itself is proved with resets at any time
       (``async_fifo/prove_restart``), and ``make regress`` runs the bounded
       search ``async_fifo/bmc_any`` (Formal proofs, Resets at any time).
   * - An undecided proof can hide a fault
     - With ``push_has_room`` weakened to a reachable wrong value, on a copy
       outside the repository, ``async_fifo/prove_any`` ends undecided at
       1,500 s and ``make formal`` passes, because ``abc pdr`` does not find
       that shallow counterexample in time. The bounded search was not run on
       that copy.
   * - The FIFO's wait for a settled quiet word is checked by no proof
     - A side of ``chw_async_fifo`` runs again only when two samples in a
       row of the other side's flush word are quiet. With that wait taken
       out of the write side, on a copy outside the repository, the plain
       FIFO tests in the simulator and ``async_fifo/prove_restart`` still
       pass, because the RTL's synchronizer never shows a mixed sample. The
       jitter tests were not run on that copy with the present synchronizer
       model, so whether they catch it is not known. The bounded search
       ``async_fifo/bmc_any``, which ``make formal`` does not run, fails
       ``running_words_settled`` at step 60.
   * - The FIFO's restart bound after several resets is argued, not proved
     - The restart bound after a reset of both sides or a second reset
       during a restart (19 own and 16 other cycles, Clock-domain crossings
       and RAM wrappers) rests on the longest handshake chain found, nine
       hops, not on a proof. The soak (``fifo_soak_*``) checks it and every
       other row of that table, and sees no restart past them.
   * - Enable after an array reset
     - A change of 38 neuron state words, seen once in a debug run when a
       core was enabled after an array reset, has no known cause and has not
       been reproduced. ``top_array_reset_enable`` enables every core first,
       reloads the state and then writes one core's enable alone, at 0, 2, 5
       and 9 host cycles after the run's end, and passes.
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
       ``top_reset_mesh_phases`` does not reach either cycle at the
       backdoor's timing.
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
   * - The next write address has no bound to test
     - The Interface document gives no cycle count for taking the next write
       address, so ``top_axi_write_rate`` prints it and holds it to no
       bound. With the next address offered as soon as the last one was
       taken, the second of two 16-beat register bursts has its address taken
       1 host cycle after the first burst's last beat and its first beat 2
       cycles after it, so such bursts pass 16 beats in 18 host cycles.
       Between two synapse bursts it is 12 and 13 cycles, because the last
       beats wait for tags. The rate of one beat a cycle within a burst is
       held only on the global registers, which take no tag. Sixteen synapse
       beats take 56 host cycles at 2:3. All figures are the same in both
       simulators (``top_axi_write_rate`` in ``make test``).
   * - Gate-level test of a random network
     - ``make netlist-smoke`` runs the directed ``top_multicast`` case on the
       2x2 array in gates, because the netlist runs 60 to 140 mesh cycles a
       second and a two-step random network needs about 770,000.
   * - The release drop at a mesh reset is tested at the leaf, not the array
     - ``leaf_release_reset_*`` drives the core's reset flag itself, cycle by
       cycle, and the proof ``hs_cross/prove_flush`` covers the crossing
       alone. At the top level ``top_release_held_mesh_reset`` meets one order
       only, and relies on the core's buffer walk still running about 123 mesh
       cycles after the stop.
   * - A cause raised in the last host cycle before a host reset
     - ``top_host_reset_window`` ends runs and watchdogs at every cycle of the
       window before a host reset and checks that each cause is raised at most
       once. It judges "raised before the reset" from ``irq``, so a cause set
       in the last host cycle before the reset, which does not reach ``irq`` in
       time, would not show a second raise after it.
   * - The header test checks some fields against worked values
     - ``top_header_network`` builds every address and field from
       ``sw/chw_regs.h`` and compares 176 words with the model, which reads the
       same fields. Values worked out from the specification cover the
       profile, state, fired, payload and accumulator fields only. The header
       has no macro for a synapse entry, which the test packs as the
       specification gives it, and the memories are cleared through the
       backdoor first.
   * - A dropped flit at a mesh reset is seen only at the top
     - The neuron lane bench resets the mesh after every spike has left the
       core, so the emitter's drop of a flit in a mesh reset is checked by
       ``a_flit_quiet_in_reset`` only in the top-level tests
       (``top_reset_mesh_phases``).
   * - A cover point that only the reset tests reach
     - The sequencer's ``c_release_waits`` is reached only by
       ``core_mesh_reset_integrate`` and ``leaf_release_reset_*``, and is not
       among the plan's cover points.
   * - The synapse memory's management wait is checked against 16 cycles
     - The synapse testbench and its checker hold both table ports to 16
       cycles, twice the specification's bound of 8. The input axon table's
       wait is checked exactly (``syn_mgmt_wait``), the synapse memory's
       is not.
   * - A package row's fault also reaches the testbenches
     - The testbenches import ``chw_pkg``, and the NI, router and host
       testbenches call ``unicast_route`` themselves, so a fault in a package
       function that a testbench uses changes its expected values too and can
       be hidden from it.

Review findings left in the RTL
===============================

Two reads covered every file of ``rtl/`` with its checkers, except the pre
traces (read once) and the second half of the FIFO's checker. The items below
are left, each with its reason. None changes what the block does at its
ports.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Finding
     - Reason it is left
   * - The NI writes its split-carry barrier counter four times, and its
       output link does not use ``chw_rr_arbiter``
     - In synthesis the generate loop makes the 8x8 tile miss the mesh clock
       by 107.9 ps, and the shared arbiter leaves the NI 2.8 ps of slack
       against 180.7 ps, although each netlist does the same.
   * - The pre and post traces keep their own init and close sweep counters
       and epoch trace-step chains
     - With them on the shared ``chw_sweep_count`` and a shared chain, the
       learning core misses its clock in synthesis (-52.9 ps and -7.6 ps in
       two runs) on unpacker and sweep paths that the change does not touch. The
       accumulators and the neuron lanes use the shared counter.
   * - The emitter counts its management wait with its own counter
     - Its bound is ``MGMT_WAIT_MAX - 1``, one less than the fetch's and
       the row buffer's, which use ``chw_mgmt_wait``. The module would take
       the emitter's bound as a parameter, which is not yet done.
   * - Logic kept in the RTL for a checker
     - ``chw_core``'s ``acc_lanes_read_valid`` is also the accumulator
       bench's scoreboard strobe and the base of two accumulator checks, and
       ``chw_router`` still works out its FIFO occupancy, ``pop_valid`` and
       ``alloc_input_valid`` for its bound checker. Moving them needs those
       checks rewritten.
   * - The sweep's pending lists are written out entry by entry
     - ``PENDING`` and ``AHEAD`` are built from named stage counts, but
       the lists at the end of ``chw_learn_sweep`` are written out by hand,
       tied to ``PENDING`` only by lint's width check. Only the chain and
       field stages carry a batch as ``batch_t``; the read, decode and write
       stages hold no row need and keep loose flops. ``sweep_batch_need``
       writes out the two rows of a batch.
   * - Literals left
     - ``EOS_COUNT_W`` is 30 in ``chw_pkg`` rather than derived from the
       data width. The tile agent's checker keeps its 2-bit state and its
       idle code, the management checker its three free-cycle units and its
       16-cycle bound, the router's proof harness its table-read wait of 8
       and its 4-bit counter, and the checkers' parameter defaults the
       design's values, which every bind overrides. The synapse benches
       write the taken count as 3 bits. The synthesis settings still set
       the host units' ``ERROR_INC_W``, which defaults to the package's
       function and agrees with it.
   * - Port lists repeated between ``chw_top``, ``chw_host_if`` and
       ``chw_host_axi``
     - They are the two ends of one bus, as they are without interfaces.
   * - Checks removed rather than rewritten
     - Checks that only restated their RTL line were rewritten as end-to-end
       properties where one fitted, and removed otherwise, so the arbiter
       checker does not check ``passed``, the host checker does not check
       ``irq`` or the stability of the testbench's AXI and stream inputs,
       and the tile agent checker does not check its tracking queue, which
       cannot fill because its depth is the host's tag count. Each rewritten
       check was shown to fire on a one-line fault in a copy of the RTL.
   * - The lanes' state read address is written as four copies, one for
       each pair of lanes, and synthesis merges them into one register
     - The copies have the same input and enable. The merged register loads
       the eight state macros' read address pins, which still meet the core
       clock by more than 1.7 ns, so the copies are left as they are rather
       than kept apart with a synthesis attribute.
   * - The inbox's walk output queue has three entries behind a two-bit
       index
     - Synthesis warns that a read of the queue could pass its end, which
       the pointers, wrapping at 2, never do. A fourth entry would silence
       the warning and change nothing else.
   * - ``MGMT_ERR_ABORT`` is never sent
     - The specification reserves the code (Formats, Management response),
       and the package says so.

Register map
============

A read of the register map compared every register and window of
``sw/chw_regs.h``, the interface document and the specification with the RTL
in address, field, width, reset value, access type and side effect, and the
header and the documents follow the RTL wherever it found them apart. The
timing figures of the interface document (the interrupt window across a host
reset, the hold after a mesh reset and the watchdog's count) were not worked
out from the RTL.

Mutants
=======

Row m09 (four-phase crossing) survives and is waived as equivalent, with its
reason in ``dv/mutants/waivers.tsv``. Row m100 survives every test, because
it is equivalent in every state the design can reach, and eqy proves it, so
``make mutants`` counts it as proved. Row m82 is caught by
``barrier_disable_boundary_r1_4`` and has an eqy proof as well. The two proofs add
about 170 s and 133 s of processor time to ``make mutants``. The waiver list allows
two and holds one (m09).

Twenty rows are marked removed in the table, m54 because it does not
elaborate and the others because their lines were rewritten after the draw.
No row was drawn to replace them. Some rows were not drawn: the router rows
m41 to m44, the FIFO checker's row m45 and the tree rows m86 to m97 were
chosen by hand, m98, m99 and m100 put the faults of m84, m66 and m67 on their rewritten lines, and m06 was moved
by hand onto the read queue's head pointer in the AXI channel module, which
serves both channels, so that row faults the write queue too. Row m35 follows
its line, which carries the whole batch down the sweep's chain.

Row m51 is caught only by ``pkg_functions``, which checks the package's
functions on their own, because the synapse engine's weight stage, the only
caller of ``sat_acc``, never goes below -32,704. Row m56 sets the output axon
table's answer data to all ones after a management write. The management
engine answers every write with data 0, so the fault does not reach the
core's ports. The emitter's checker holds its port to the specification's
rule that every unit answers a write with zero data (``a_mgmt_write_answer``),
which catches m56 in ``neuron_lanes``, and the rule is checked at the
emitter's port alone.

The draw takes one statement a line, so statements written over several lines
(the emitter's ``head_spike`` fields, for example) are never drawn. The
emitter's only datapath line with an operator is its management read data. The
offset and swap operators also apply to replication counts, where a fault can
fail to elaborate (m54).

Missed targets
==============

The neuron update, barrier, router, NI, sweep and AXI figures meet their
targets in both simulators (README, Measured results). The version's runs
missed these:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Miss and reason
   * - Synapse events averaged over a step
     - The requirement asks for 3.2 synapse events per core cycle averaged
       over a step. ``syn_bench`` measures 2.859 over the step from the
       delivery of its flits to the accumulators' drain, and
       ``syn_bench_trees`` 2.972, in both simulators. Over the integrate
       phase alone the same runs give 3.793 and 3.995. The bench has no
       update, emit or barrier, so a step of the array is longer still.
       The phases of a step run one after another (Specification, Phases),
       so meeting the target over the step needs a faster integrate or
       phases that overlap, and this version has neither.
   * - CI in half an hour on eight cores
     - ``.ci/run`` on a clean clone of commit 68b55fe, with nothing else
       running on the machine, passed in 2,987 s on eight cores, 1,187 s
       over the half hour, with 22,454 s of processor time. ``make test``
       took 2,792 s, and the side chains beside it 1,501 s (``make formal``,
       with ``async_fifo/prove_any`` ending undecided at its 1,500 s limit)
       and 2,955 s (``make mutants``). The processor time is 58% above the
       14,211 s of the last version's run on this kind of machine; the cause
       was not traced. Run beside each other on the same machine, the two
       versions took about the same time: two top-level tests in the
       simulator 110 s and 44 s on this version against 122 s and 46 s, and
       in Verilator ``top_ratio_2_3`` 249 s against 258 s, ``router_mesh``
       13 s on both, and the top-level build 536 s against 540 s. So the RTL
       change is not the cause in these runs. On two cores the same processor
       time would take at least 11,227 s, over CI's two hours. It was not
       run on two cores.
   * - Every proof decided
     - In the same CI run ``async_fifo/prove_any`` ended with no result at
       its 1,500 s limit, which the known-failures list excuses (Gaps in the
       tests, Proof undecided). The other 13 proof tasks pass.

Failing tests
=============

The known-failures list of the test suite (``dv/known_failures.txt``) holds:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``formal_async_fifo_prove_any``
     - Excused only when it ends with no result within its 1,500 s limit
       (see Gaps in the tests).
