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
       corner by 29.7 ps, and its equivalence check gives no answer. These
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
       The equivalence check stops with exit code 2 at a register file
       without a partner. The reference keeps the register files of all 20
       router inputs as boxes, while synthesis removed the 7 whose inputs
       face the mesh edge and carry no traffic, since nothing they return is
       used. The array's synthesis stages name the core without its
       definition, so the checker also leaves them out as hints. A check run
       by hand on the same routed netlist, outside ``make pnr``, took the
       read data of those 7 register files as free inputs of both designs,
       so that the netlist must match the RTL whatever they return, and gave
       the stages the core as a black box. It proved the two equal in 85 s,
       with the other 13 register files and the four cores compared at their
       pins and with the glitch and crossing rule off. Without the stages as
       hints the same check gave no answer after 1,096 s. ``make pnr`` does
       not take either step yet.
       An earlier run of the same day, with the register files left to the
       macro placer, put them in far corners of the die and missed setup by
       1,091.2 ps after routing, on a path inside one router input that
       crossed the die. The array's own run of ``make netlist-smoke`` has not
       been made.
   * - Gate-level test of a random network
     - ``make netlist-smoke`` runs the directed ``top_multicast`` case on the
       2x2 array in gates, because the netlist runs 60 to 140 mesh cycles a
       second and a two-step random network needs about 770,000.

Defects
=======

None is known to be open. The last ones found are fixed:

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
the arrays from the units' timing abstracts (see the README). The figures
below come from runs of ``make synth`` on single units and arrays
(``SYNTH_UNITS``) after the last changes to each, not from one full run of
the landed design. Edits that leave a path's logic alone move its slack by 50
to 100 ps from run to run, and by up to 250 ps on the router's allocator,
because synthesis picks ripple adders where its own estimate of the layout
shows slack. Six rounds of fixes in the RTL have been made. In the last one
every handshake between the core and its tile, the AXI write data and the
output stream's spikes from the host NI were registered at the unit boundary
(see the specification, Unit boundaries), which took the core-to-NI path of
the tiles and the array's write ready path off the tool's estimate of the
layout, and ``make synth`` now fails on a combinational arc through a unit.
In the same round the sweep's read hazard was taken off the unpacker's plan
decision (it is now worked out a cycle ahead and registered), a group
descriptor is cut from the row pair by one shift, the buffer's residency test
no longer waits for the origin's select, and each sweep lane has its own copy
of the reward. Then each accumulator bank took the lane's slot before its
forward select, and the router's allocator formed its requests for both
values of the popped flag. Two runs of the same RTL and options give the same
netlist and slack, so the spread comes from edits elsewhere in the design.
The runs of the core, the learning build's core, the router and the 2x2 tile
that give the first figure of their rows were made on the merged design
before its last change, a one-line hold of the sequencer's lane start on a
mesh reset. The other rows come from runs before the accumulator and router
changes. One full ``make synth`` of the landed design has not been run: a run
was started beside the last CI run and stopped, because on a shared machine
it would not have finished in time.
The columns give the worst slack of the netlist and the tool's estimate of
the layout, which gives one slack for a design.

.. list-table::
   :header-rows: 1
   :widths: 24 22 54

   * - Unit
     - Worst slack, estimate
     - Failing path or note
   * - ``chw_core`` (inference)
     - +208.8 ps, +19 ps (accumulator slot select); +21.4 ps, +3 ps (boundary
       registers); +140.6 ps (unpacker and sweep)
     - Met in every run. With the accumulator banks' slot select (173,776
       cells, area 110,341) the worst path is the inbox's ``reached_q``
       (``make synth SYNTH_UNITS="core_learning core"``). With the boundary
       registers (173,790 cells, area 110,378) the worst path is the
       unpacker's registered group decode ``group_q``, from the rows'
       ``copy_q``, whose logic did not change (``make synth SYNTH_UNITS="core
       tile tile_2x2 top top_2x2"``). With the unpacker and sweep changes
       (170,659 cells, area 110,033) it is the sequencer's ``total_count_q``
       from ``lanes_done_seen_q``, with the unpacker's ``group_q`` at +224.4
       ps (``make synth SYNTH_UNITS=core``).
   * - ``chw_core`` (learning build)
     - +38.5 ps, +37 ps
     - Met (300,452 cells, area 130,853). The worst path is the synapse
       SRAM's address from the list queue's ``head_q``, whose logic did not
       change. Each accumulator bank now takes the lane's 16-bit slot out of
       the forwarded words and out of the RAM data before the forward select,
       saturates from the operands' signs, and inserts the slot into the
       word apart from the add. The RAM data's slot select has a registered
       flag of its own. The banks' ``write_data_s2`` is at +249.1 ps, from the
       RAM's bank select. Before, it missed by 1.36 ps from ``forward_s2_s1``
       (fan-out 67, then 64), and other runs gave +45.4 ps and +13.5 ps. A
       run with the slot taken first but without the flag of its own gave
       +160.3 ps at ``write_data_s2`` from ``forward_s3_s1`` (fan-out 70),
       and missed by 3.7 ps at the synapse SRAM's address from ``head_q``
       (310,845 cells) (``make synth SYNTH_UNITS=core_learning``).
   * - ``chw_router`` (8x8)
     - +89.8 ps, +27 ps
     - Met. The worst path is an input FIFO's ``head_valid_q``, from the
       registered popped flag through both arbiters to the pop. The
       allocator now forms each VC's request, credit test and eligibility
       for both values of the popped flag, which picks one just ahead of the
       VC arbiter. The unchanged router gave +88.1 ps on the same path, and
       runs of the router before gave -214 to +50 ps on its allocator path
       (``make synth SYNTH_UNITS="router tile_2x2"``).
   * - ``chw_barrier_node``
     - +420.8 ps, +391 ps
     - Met.
   * - ``chw_ni`` (core role)
     - +52.9 ps (mesh), +26 ps
     - Met. A run after the table write register and before the dropped
       requests were counted from a registered event gave -3.4 ps at the
       tile agent's ``drop_requests_q`` (+27.5 ps before this round).
   * - ``chw_ni`` (host role)
     - +252.5 ps (mesh), +864.7 ps (host side), +273 ps
     - Met. Synthesized for its abstract alone.
   * - ``chw_barrier_root``
     - +291.7 ps, +321 ps
     - Met.
   * - ``chw_barrier_leaf``
     - +760.3 ps (mesh), +1,298.3 ps (core), +849 ps
     - Met. Synthesized for its abstract alone.
   * - ``chw_host_if`` (8x8)
     - +176.2 ps (mesh), +334.9 ps (host), +212 ps
     - Met.
   * - ``chw_host_if`` (2x2)
     - +267.5 ps (mesh), +336.0 ps (host), +319 ps
     - Met.
   * - ``chw_tile`` (8x8, core as an abstract)
     - +57.9 ps (mesh), +729.5 ps (core), +23 ps
     - Met on the netlist, at a router input's ``sent_q``, and on the
       estimate, whose latest path is the router's skid register. The
       estimate missed by 67 ps before this round and by 109 ps in a run of
       the unchanged design on this branch, from ``core_ni_spike_ready`` to
       the NI's spike FIFO read pointer.
   * - ``chw_tile`` (2x2)
     - +103.2 ps (mesh), +887.7 ps (core), +15 ps
     - Met on the netlist, at a router FIFO's ``head_valid_q`` from another
       input's ``popped_q``, with the allocator's late pick by the popped
       flag. Before, it missed by 10.4 ps on the same allocator path, to
       another input's ``sent_q``. No width on that path depends on the
       mesh size (it runs over ports, VCs and the FIFOs' tags), and the
       netlists of the tile and of the router alone place the same start
       register: synthesis merges ``popped_q`` with the input's
       ``in_credit`` register, which has the same input, so the link's
       credit output loads it too. The spread between the 2x2 and 8x8 tiles
       is therefore the run-to-run spread of the same logic.
   * - ``chw_top`` 8x8, paths outside the units
     - +138.6 ps (mesh), +715.1 ps (host), +147 ps
     - Met, at the barrier root's ``round_repeated_q``, and the estimate
       meets (-5.7 ps before, from ``s_axi_wvalid`` to ``s_axi_wready``)
       (``make synth SYNTH_UNITS="host_if host_if_2x2 top top_2x2"``, 144 s
       for the array). A run with the write data buffer not yet passing a
       beat through gave +40.3 ps at the root's ``steps_left_q``.
   * - ``chw_top`` 2x2, paths outside the units
     - +63.9 ps (mesh), +751.1 ps (host), +83 ps
     - Met, at the barrier root's ``round_repeated_q``.

Taking the units inside each array into account, the netlist of the 8x8 array
meets the mesh, core and host clocks, and so does the 2x2 array's tile (+103.2
ps at the mesh clock). Every estimate of the layout now meets. The learning
build's core meets by 38.5 ps, and its accumulators by 249.1 ps. The arrays
(``top`` and ``top_2x2``) were not synthesized again with the new router and
accumulators. The abstracts that the boundary check needs add about 9 minutes
of OpenSTA to a full ``make synth`` on a loaded machine (316 s for the
learning build's core and 132 s for the router).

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
   * - CI takes more than thirty minutes
     - The last ``.ci/run``, on a fresh clone with eight cores, took 2,312 s
       (39 minutes): lint 28 s, test 2,154 s, coverage 7 s, and beside the
       tests the proofs 851 s, elab 117 s and the mutants 2,284 s (82, 60 and
       64 minutes in the three runs before). It was the third attempt at the
       half hour, and it was run on a machine that other jobs shared for its
       first minutes. The longest chains are the learning build's top-level
       Verilator build (1,321 s) with its longest run, and the mutants, whose
       host and top rows run ``top_ratio_2_3`` through the AXI port. Each
       simulator run of a top-level test compiles the design again, about a
       minute of its time. From the seconds of that run, ``.ci/run`` needs
       about 18,000 core-seconds, so on a machine of two cores it would take
       about two and a half hours, past CI's limit of two.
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
   * - Interrupts across a host reset are tested at the host unit only
     - ``host_irq_across_reset`` drives a root model that holds the snapshot
       it offers until it is taken, as ``chw_barrier_root`` does, and this is
       what lets a run end inside the host reset set its cause. No top-level
       test resets the host around the end of a run.
   * - Coverage counts branches per instance
     - ``make coverage`` takes its totals from ``lcov`` on the files that
       ``verilator_coverage`` writes, which counts a line once when any
       instance reached it but a branch once per instance, so a branch that
       the mesh-edge routers never take counts as missed. The tests of the
       regression set (``make regress``) add nothing to the totals.
   * - A mesh reset first seen in the integrate start cycle
     - The sequencer holds back the lanes' start when it first sees a mesh
       reset in the update start cycle (``core``, case
       ``mesh_reset_at_update_start``). In the integrate start cycle the
       synapse walk still starts and its events are dropped only from the
       next cycle, when the abort is registered. Whether an event can be
       applied in that cycle has not been analysed or tested, and
       ``top_reset_mesh_phases`` no longer reaches either cycle at the
       backdoor's timing.
   * - Cases of the third design review with no test
     - No test holds ``m_axis_tready`` low across a mesh reset to see the one
       beat of the aborted run leave (case 20), sends AXI write data ahead of
       its address, or resets the mesh or the host while the write data
       buffer is full (cases 28 and 29). The FIFO's in-reset outputs follow
       the two-equal-samples rule (case 21), which only the undecided
       ``async_fifo/prove_any`` would check, because simulation produces no
       late synchronizer bit.
   * - ``chw_clock_gate`` has no test
     - The wrapper is instantiated nowhere yet, and coverage excludes it for
       that reason.
   * - No test measures the AXI write rates
     - That a burst's write data still passes one beat a host cycle, and that
       the next write address is taken as early as before the write data
       buffer, rests on reasoning and on the buffer checker's cover point of
       four transfers in a row (hit in ``host_if`` and
       ``host_wrap_lengths``). No test gives a figure for either.

Review findings not yet fixed
=============================

A read of the router, barrier, neuron, accumulator, emitter, sequencer,
management, learning-trace and top files, with their checkers, found the
items below and left them. None changes what the block does.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Finding
     - Reason it is left
   * - Logic kept in the RTL only for a checker
     - ``chw_router`` works out the FIFO occupancy, and ``chw_router_input``
       ``pop_valid`` and ``alloc_input_valid``, only for the bound checker.
       Moving them into the checker needs more than additions to it.
   * - Literals copied into checkers
     - The router checker repeats the table-read wait limit of 8 and its
       4-bit counter, the sequencer checker the sequencer's state codes,
       and the management engine and its checker the unit count of 11.
   * - Repeated logic that a shared module could hold
     - The spike emitter's lane priority re-implements ``chw_rr_arbiter``.
       The init and close sweep counters are written out in the dendritic
       accumulators, the neuron lanes, the post traces and the pre traces,
       and the epoch trace-step chain in the pre and post traces. The four
       single-port SRAM models have the same body, and ``chw_mesh`` writes
       the link wiring out once per direction.
   * - Constants repeated outside the package
     - ``chw_host_if`` and ``chw_host_regs`` keep their own root command
       width, event count width and command codes, ``chw_tile`` the barrier
       sum width and its error increment width, ``chw_core`` a 2-bit phase
       port, and the synapse side a 3-bit taken count.
   * - Request registers of the management engine are not reset
     - ``unit_q``, ``offset_q``, ``error_q``, ``rmw_q`` and ``req_q`` steer
       its state machine. Each is loaded before it is used, so no behaviour
       depends on its start value, but control state should be reset.
   * - Checks that restate their RTL line
     - ``a_refractory_no_fire`` and ``a_refractory_count`` (LIF lane),
       ``a_flit_quiet_in_reset`` (spike emitter), the drain check of the
       barrier checker, ``a_port_used`` (pre traces) and the top checker's
       received-at-most-expected check (implied by the equality before it)
       fail only if the line they restate is edited. The four-phase
       crossing's ``dst_quiet_in_reset`` repeats its port checker's
       ``dst_closed_in_own_reset``.
   * - Names and line lengths
     - The ``skid_*_q`` signals of a non-local router input are constants,
       not flops, and some lines of ``chw_router``, ``chw_router_input`` and
       ``chw_mgmt_engine`` are over 100 columns.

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
