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
   * - Layout of the core, the tile and the array
     - ``make pnr`` places and routes the router, the NI, the barrier node
       and root and the host interface whole (README, Layout results). The
       core (166,404 cells and 86 macros) is over the 40,000-cell limit for a
       whole block and has not been split into units with their own
       constraints yet, so the tile and the array are not taken either, and
       ``make pnr`` fails with one line for each of the three.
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
below come from one full run on the design before its last change to the
learning sweep, and from a run of the learning core alone after it. Edits
that leave a path's logic alone move its slack by 50 to 100 ps from run to
run, because synthesis picks ripple adders where its own estimate of the
layout shows slack and merges adders that the RTL keeps apart. Three rounds
of fixes in the RTL have been made. The misses below remain.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Unit
     - Worst slack
     - Failing path or note
   * - ``chw_core`` (inference)
     - +79.2 ps
     - Met (166,409 cells, area 109,442).
   * - ``chw_core`` (learning build)
     - -11.9 ps
     - ``groups_left_q`` of the unpacker, from the fetch's ``head_q``, in a
       run of this unit alone after the sweep's step was clamped before its
       add. The full run before that change gave -166.6 ps at the sweep's
       ``m2_field_q``. The sweep, row cache and inbox paths now meet the
       clock. Not met (290,730 cells, area 129,856).
   * - ``chw_router`` (8x8)
     - +9.4 ps
     - Met. Three edits that left its logic alone gave -35 to -63 ps at
       ``tag_q`` in other runs.
   * - ``chw_barrier_node``
     - +11.6 ps
     - Met alone. See the tile.
   * - ``chw_ni`` (core role)
     - +26.0 ps (mesh)
     - Met.
   * - ``chw_barrier_root``
     - +6.1 ps
     - Met.
   * - ``chw_host_if`` (8x8 and 2x2)
     - +9.8 ps and +249.3 ps (host)
     - Met.
   * - ``chw_tile`` (8x8, core as an abstract)
     - -124.5 ps (mesh), +66.1 ps (core)
     - ``node_parent_expected`` of the barrier node, from ``east_fresh_q``:
       synthesis merged the two adders that the node keeps apart back into
       one. Then the router's ``tag_q`` at -24.1 ps. Not met.
   * - ``chw_tile`` (2x2)
     - -85.0 ps (mesh), +106.8 ps (core)
     - The NI's ``expected_q`` counter from the output FIFO's read pointer,
       and the tile agent's ``drop_spikes_q`` at -63.0 ps. Both 32-bit
       counters still hang off the late take and drain decisions. Not met.
   * - ``chw_top`` 8x8, paths outside the units
     - -52.7 ps (mesh), +562.2 ps (host)
     - ``root_node_step`` of the barrier root, from ``round_received_q``. The
       host NI's ``received_q``, -132.1 ps before, now meets. Not met.
   * - ``chw_top`` 2x2, paths outside the units
     - +50.1 ps (mesh), +678.7 ps (host)
     - Met.

Taking the units inside each array into account, the 8x8 array misses the
mesh clock by 124.5 ps and the 2x2 array by 85.0 ps, and both meet the core
and host clocks.

Limitations
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Limitation
     - Reason
   * - Drops lost from ``REG_ERROR_COUNT`` across a host reset
     - The host adds changes of the array's drop total into its count, and the
       first status report after a host reset only sets the base for later
       ones. Drops counted between the host reset and that report are missing
       from ``REG_ERROR_COUNT`` and raise no error interrupt. The router
       counters still hold them.
   * - A crossing restarts in 16 to 18 cycles after a reset of one side
     - The flush handshake of ``chw_async_fifo`` carries a request identifier
       and waits for two equal samples of each flag, so a second reset can
       never take an old acknowledgement. This doubles the restart time
       (Clock-domain crossings and RAM wrappers, Reset of one side).
   * - A multicast table read costs the local link up to 20 cycles
     - After a read has waited 8 cycles behind local traffic, the local input
       holds back its credits until the read is taken, so the link is idle for
       that time.
   * - CI takes more than thirty minutes
     - ``.ci/run`` now runs coverage and the proofs as well, and more
       top-level tests run in Verilator so that every cover point is hit
       there. Its last run on eight cores took 82 minutes, 76 of them in
       ``make test``, with the proofs beside it. Most of a short top-level
       test is the configuration and the final read-back of every memory,
       written and read one tile at a time by the testbench's AXI master, so
       fewer steps save little. Issuing them to all tiles at once would. The
       3x2 test also waits for a Verilator build of its own and ends last.
   * - A request held for a core that is reopening delays the tile
     - A tile request that reaches a core whose crossing is reopening after
       a reset is held until the core is up, and later requests to that tile
       wait behind it for that time.
   * - ``REG_RUN`` is refused while the mesh restarts
     - A tile access that finds the mesh restarting after its reset is held
       and served, but a write of ``REG_RUN`` in the same cycles answers
       SLVERR, as during the reset itself.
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
   * - Two index ranges wider than their arrays
     - The NI's rotating link choice (``link_request``) and the tile agent's
       router counter read (``router_mgmt_count``) take an index whose width
       allows values past the array's end. The logic never forms them, but
       synthesis and simulation give such a read an unknown value, so the
       equivalence check of the NI's layout treats X in the RTL as a free
       value.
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
     - To keep CI's time down, these run in the simulator alone, so
       Verilator's coverage does not count them: the list
       ``TOP_SIMULATOR_ONLY`` (``dv/top/top.tests.mk``), ``top_gating_eos_*``,
       ``top_ratio_sweep``, ``top_reset_stopped_core``,
       ``top_host_double_reset``, ``top_host_double_reset_1_4``,
       ``top_broadcast`` and ``top_reset_core_wait_1_4``. These run in
       Verilator alone, for cover points or a figure that only Verilator
       collects: ``top_core_figures``, ``top_reset_core_wait``,
       ``top_reset_mesh_phases``, ``top_reset_array_phases``,
       ``top_host_reset_update`` and ``top_axi_bursts``.
   * - Coverage excludes the simulator's runs
     - ``make coverage`` merges the data that the Verilator runs of
       ``make test`` write. In the last CI run it gave 94.9% of the lines
       and 97.7% of the branches, with every cover point of the plan hit,
       and failed only because one test had failed (``top_learning_off``,
       fixed since, see Defects). Tests that run in the simulator alone add
       nothing to it.
   * - Proofs undecided
     - ``async_fifo/prove_running`` and ``async_fifo/prove_any`` (resets of
       either side at any time) and the FIFO's cover task do not finish within
       the 600 s limit and are listed under Failing tests. The harness
       states the invariants of the first reset episode, which close
       ``prove_start``, but not those of an episode after a later reset.
       ``prove_running`` passed before the flush identifier went in. The
       router, ``prove_start``, the four-phase crossing and the sweep row
       cache proofs pass.
   * - Enable after an array reset
     - Once, in an early debug run, 38 neuron state words moved when a core was
       enabled after an array reset. ``top_array_reset_enable`` now enables
       every core first, reloads the state and then writes one core's enable
       alone, at 0, 2, 5 and 9 host cycles after the run's end. It passes,
       and the change has not been seen again.
   * - Learning writes as an epoch is released
     - ``top_learning_midrun_1_1`` and ``top_learning_midrun_1_3`` write
       ``REG_LEARN_REWARD`` during a sweep and both registers while a step is
       held open, but never in the cycles in which the root releases an
       epoch.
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

Rows m20, m21, m25, m29, m30, m32, m36, m37 and m39 left the table because
their lines were rewritten after the draw. Row m09 (four-phase crossing)
survives and is waived as equivalent, with its reason in
``dv/mutants/waivers.tsv``. Every other row of the units in CI is caught.

Missed targets
==============

The synapse, neuron update, barrier, router and sweep figures meet their
targets on their benches in both simulators (README, Measured results). The
setup timing misses are listed under Timing.

Measured at the top from the counters of core (1,1) on a 2x2 run
(``top_core_figures``, Verilator), the synapse rate is 2.846 events per core
cycle against 3.2, while the update takes 135 cycles against 140. In that
network only 21 to 117 of the 1,024 axons spike in a step, and a list of
about 32 entries takes about 11 cycles instead of 8: a list that starts away
from the one before waits for its first row, and a second group's descriptor
ends its cycle. ``syn_bench_sparse`` shows the same on the bench (2.407 with
every eighth axon spiking), and ``syn_bench``, with every axon spiking, gives
3.776. Fetching the next list's first row ahead would close it. This is the
first attempt at the figure at the top.

Failing tests
=============

The known-failures list of the test suite (``dv/known_failures.txt``) holds:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``formal_async_fifo_prove_any``, ``formal_async_fifo_prove_running``,
       ``formal_async_fifo_cover``
     - No result within the 600 s limit (see Gaps in the tests).
   * - ``top_core_figures``
     - The synapse rate at the top misses its target (see Missed targets).
