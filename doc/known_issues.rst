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
   * - Layout of the core
     - ``make pnr`` takes the core unit by unit and fails on three units. The
       inbox synthesizes to 51,270 cells, past the 40,000-cell limit, and has
       no unit of its own to split by. The dendritic accumulators (2,629
       router DRC violations) and the neuron lanes' shell (734) leave M4
       spacing, short and end-of-line faults at the pin edges of their
       register-file macros, which a 15 um halo and 20% utilization did not
       clear. The shells are not assembled with their children into one
       floorplan, so there is no layout of the whole core.
   * - Layout of the learning build's core
     - Only the learning engine's units are placed. The sequencer, the
       synapse engine, the neuron lanes, the management engine and the core
       shell are not placed in their learning form.
   * - Layout of the tile and the array
     - Not taken. Besides the core units above, the router and the host
       interface at 2x2 size, the host-role NI and the tile's and array's own
       logic are not placed.
   * - Paths between the core's units on a layout
     - Each unit placed alone assumes a fifth of the period outside each
       port, and the budgets of two units that meet do not add up, so paths
       between units are timed only by ``make synth``'s run of the whole core,
       with ideal clocks.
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
simulators built different networks from one seed. All are fixed.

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
shows slack. Five rounds of fixes in the RTL have been made. In the last one
the router's allocation path, the host's drop count, the barrier root's
watchdog and the unpacker's group decode were taken off the critical paths.
Every unit's netlist now meets its clocks except the learning build's core.
``make synth`` also fails on the tool's estimate of the layout, which gives
one slack for a design, for the two tiles and the 8x8 array (see the last
column).

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Unit
     - Worst slack
     - Failing path or note
   * - ``chw_core`` (inference)
     - +133.9 ps
     - Met (166,455 cells, area 109,716). The worst path is the sequencer's
       ``update_cycles_q`` from ``lanes_done_seen_q``, and the unpacker's
       worst is its registered group decode ``group_q`` at +170.4 ps.
   * - ``chw_core`` (learning build)
     - -129.6 ps
     - The unpacker's registered group decode ``group_q`` from
       ``list_active_q``, and ``format_q`` and ``groups_left_q`` by less.
       The same unpacker gave -2.1 ps and -135.5 ps on this path in the two
       runs before, with only the row cache changed. The unpacker's
       ``cursor_q`` path (-107.0 ps before this round) and the row cache's
       pick (-78.2 ps in between) now meet. Not met (294,351 cells, area
       130,470).
   * - ``chw_router`` (8x8)
     - +88.1 ps
     - Met. The worst path is an input FIFO's ``head_valid_q``, from the
       registered popped flag through both arbiters to the pop. Runs of the
       router before this round gave -214 to +50 ps on its allocator path.
   * - ``chw_barrier_node``
     - +420.8 ps
     - Met.
   * - ``chw_ni`` (core role)
     - +27.5 ps (mesh)
     - Met.
   * - ``chw_barrier_root``
     - +291.7 ps
     - Met. The watchdog is now counted in two 16-bit halves, and its
       paths are all above +528 ps.
   * - ``chw_host_if`` (8x8)
     - +177.0 ps (mesh), +335.6 ps (host)
     - Met. The router drops are registered before they are added into
       ``mesh_errors_q``.
   * - ``chw_host_if`` (2x2)
     - +45.1 ps (mesh), +256.1 ps (host)
     - Met.
   * - ``chw_tile`` (8x8, core as an abstract)
     - +88.2 ps (mesh), +74.4 ps (core)
     - Met on the netlist, at the tile agent's ``drop_requests_q``, and the
       router's paths from +124.1 ps. The estimate of the layout misses by
       67 ps on the core clock, from the core's ``core_ni_spike_ready``
       output to the NI's spike input FIFO pointers (65 ps before this
       round). Not met on the estimate.
   * - ``chw_tile`` (2x2)
     - +101.8 ps (mesh), +71.3 ps (core)
     - Met on the netlist, at a router FIFO's ``head_valid_q``. The estimate
       misses by 73 ps on the same core to NI path. Not met on the
       estimate.
   * - ``chw_top`` 8x8, paths outside the units
     - +145.7 ps (mesh), +732.4 ps (host)
     - Met on the netlist. The worst path is the barrier root's
       ``round_repeated_q`` (``make synth SYNTH_UNITS="core host_if tile
       top"``). The estimate of the layout misses by 5.7 ps on the path
       from ``s_axi_wvalid`` to ``s_axi_wready`` through the host interface
       (-1.1 ps on the design before this round). Not met on the
       estimate.
   * - ``chw_top`` 2x2, paths outside the units
     - +144.3 ps (mesh), +573.3 ps (host)
     - Met.

Taking the units inside each array into account, the netlists of the 8x8
and the 2x2 array meet the mesh, core and host clocks. The tool's estimate
of the layout misses the core clock in the tile by 67 to 73 ps, and the
array's host path by 5.7 ps. The rows of the barrier node, the NI, the
2x2 host interface and the 2x2 array's own paths come from runs before this
round. This round changed none of the first two, but the 2x2 host interface
and array were not run again after the host changes.
The learning build's core misses the core clock by 129.6 ps, the last of
five rounds on its paths.

Limitations
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Limitation
     - Reason
   * - Drops just before a mesh reset are lost
     - The array's drop total restarts with a mesh reset. Drops in the
       last few cycles before the reset that have not yet reached the host
       are missing from ``REG_ERROR_COUNT``. Drops across a host reset are
       counted (``host_errors_across_reset``).
   * - Run and timeout interrupts after a host reset
     - By reasoning, not tested: the run-done and timeout interrupts take
       their base from the first status report after a host reset, so a
       run that ends or a watchdog that fires between a host reset and
       that report raises no interrupt.
   * - A crossing restarts in up to 11 own and 12 other cycles
     - The flush handshake of ``chw_async_fifo`` carries a request identifier
       and waits for two equal samples of the other side's flush word, so a
       side reset once runs again within 11 of its own and 12 of the other
       side's cycles of the release, and up to 15 and 12 after several
       resets (Clock-domain crossings and RAM wrappers, Reset of one side).
   * - A multicast table read costs the local link up to 20 cycles
     - After a read has waited 8 cycles behind local traffic, the local input
       holds back its credits until the read is taken, so the link is idle for
       that time.
   * - CI takes more than thirty minutes
     - The last ``.ci/run`` took 64 minutes on eight cores (``make test``
       3,812 s, with the 46 new FIFO runs), against the half hour aimed at
       (82 and 60 minutes in the two runs before). The two
       top-level Verilator builds take about 20 minutes on a loaded machine
       and the top-level Verilator runs wait for them. The testbench now
       issues its accesses to all tiles at once, and the host interface's
       eight requests in flight then set the pace, so the read-back of every
       memory at the end is still two thirds of a network test. This was the
       second attempt at the target (verification plan, Regression run time).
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
   * - Router drop counters lag by two cycles
     - A router counter takes an event two cycles after it, because the
       events are registered before they are summed for timing. A read in
       those two cycles does not yet show the event. The tile agent's
       ``TCTL_DROP_SPIKES`` adds a pending drop to a read, so it is exact.
   * - Crossings and glitches of the two-clock units are not checked for
       equivalence
     - The equivalence check of the routed NI and host interface runs with
       its clock-crossing and glitch rules off, because each has two clocks.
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
   * - Some top-level tests run in one simulator
     - To keep CI's time down, 30 top-level tests run in the simulator alone,
       so Verilator's coverage does not count them and they miss
       Verilator's random initial values, and six run in Verilator alone.
       The verification plan lists them with their reasons (Regression run
       time, Tests in one simulator). 26 top-level tests run in both.
   * - Coverage excludes the simulator's runs
     - ``make coverage`` merges the data that the Verilator runs of
       ``make test`` write. In the last CI run it gave 95.0% of the lines
       and 97.7% of the branches, with every cover point of the plan hit.
       Tests that run in the simulator alone add nothing to it.
   * - Proof undecided
     - ``async_fifo/prove_any`` (resets of either side at any time) does not
       finish within the 600 s limit (``abc pdr`` proves 7 of its 14
       properties) and is listed under Failing tests. A side that is reset
       again during its own flush handshake can receive up to three answers
       to words of its earlier attempt, while its one-bit identifier
       separates two, so it can drop its request on a stale acknowledgement.
       The cover task reaches this for either side at step 37. It has not
       been shown whether a later stale answer can then let the side run
       while the other side is about to acknowledge again, which would clear
       a pointer under accepted entries. What is proved with resets at any
       time is weaker (``async_fifo/prove_restart``): a side runs again only
       once the other side has settled on a flush word sent since its reset,
       or holds no older one. The harness's invariants are stated per reset
       episode, and invariants that follow each attempt are not written.
       The case needs a late synchronizer bit, which simulation cannot
       produce. A bounded search (``async_fifo/bmc_any``, outside
       ``make formal``) found no failure to depth 64, and the random-reset
       soak (``fifo_soak_*``, 1,500 resets a run) and the double-reset tests
       of either side found none. Three handshake changes were tried and are
       not in the design (Formal proofs, Resets at any time): resetting the
       receivers' flush synchronizers to the sender's reset word (proved in
       686 s, over the limit, but the side not reset then stops out of step
       with its clock), presetting only their first flop (3 of 14 properties
       open after 1,200 s), and a second identifier match before the drop
       (7 of 14 open after 15 minutes, one round trip more). Every other
       proof passes.
   * - The FIFO's restart bound after several resets is argued, not proved
     - The restart bound after a reset of both sides or a second reset
       during a restart (15 own and 12 other cycles, Clock-domain crossings
       and RAM wrappers) rests on the longest handshake chain found, seven
       hops, not on a proof, and it does not cover a side that runs and is
       stopped again by a stale answer. The bound first written in that
       document was short at unequal clocks and for resets shorter than the
       other side's answer. The soak (``fifo_soak_*``) found that, and the
       bound was then derived again from the handshake. The bound for a
       reset held until the other side has answered is checked by no test,
       because the soak does not track that.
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
   * - ``chw_clock_gate`` has no test
     - The wrapper is instantiated nowhere yet, and coverage excludes it for
       that reason.

Mutants
=======

Rows m18, m20, m21, m25, m29, m30, m32, m36, m37 and m39 left the table
because their lines were rewritten after the draw (m18's subtraction in the
tile agent went with the full-address match of the router counters). Row m09
(four-phase crossing) survives and is waived as equivalent, with its reason
in ``dv/mutants/waivers.tsv``. Every other row of the units in CI is caught.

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
