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
   * - ``make pnr``
     - Place and route of the 2x2 array, the equivalence check of the routed
       netlist and the gate-level simulation from X are not written yet.
   * - Coverage and formal in CI
     - Every unit, the learning engine included, now runs at the top level,
       so CI should also run ``make coverage`` and ``make formal``. Neither is
       in ``.ci/run`` yet. The coverage run repeats every Verilator test with
       coverage on, which does not fit the thirty minutes of CI beside the
       current tests, and three proofs are undecided (see Failing tests and
       Gaps in the tests). Both targets run by hand.

Defects
=======

None is confirmed open. The last one found, a core enable written while the
core's crossing reopened after an array reset and then lost, is fixed: a core
reset now clears the enable when it begins. The Verilator failures of
``top_mgmt_all_memories`` and ``top_mesh_reset_mgmt`` (see Failing tests) are
not explained yet and may be defects: a read beside a partial write that
returns a mix of both words, a hang of the AXI slave, and a state word that
differs from the model after a mesh reset during integrate.

Timing
======

``make synth`` times each unit at the slow corner on its synthesized netlist
with ideal clocks and no repair (mesh 1,666 ps, core and host 2,500 ps), and
the arrays from the units' timing abstracts (see the README). The figures
below are the worst setup slack per clock from the last run on the merged
design. Results move by tens of picoseconds from run to run on unchanged
paths. Failing paths are to be fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Unit
     - Worst slack
     - Failing path or note
   * - ``chw_core`` (inference)
     - +151.0 ps
     - Met. The estimate of the layout has +128 ps.
   * - ``chw_core`` (learning build)
     - -75.3 ps
     - The sweep's clamp stage (``m2_change_q``), then the row cache's access
       choice and the inbox collision count. Two rounds of fixes took it from
       -257.6 ps (post trace read index). Not met. 292,134 cells, area
       129,879.
   * - ``chw_router`` (8x8)
     - -14.5 ps
     - ``held_q`` of an input VC, after the allocators were made to start
       from flops. An earlier run of the same RTL gave +3.2 ps. The estimate
       of the layout meets it by 4 ps.
   * - ``chw_barrier_node``
     - -5.7 ps
     - ``node_parent_expected``. The running sum of the child answers met
       the clock with +28.7 ps in an earlier run. The estimate of the layout
       meets it by 2 ps.
   * - ``chw_ni`` (core role)
     - +41.0 ps (mesh)
     - Met.
   * - ``chw_barrier_root``
     - +6.1 ps
     - Met.
   * - ``chw_host_if`` (8x8)
     - +9.8 ps (host)
     - Met.
   * - ``chw_tile`` (8x8, core as an abstract)
     - -28.8 ps (mesh), +22.0 ps (core)
     - ``count_q`` of a router input FIFO, from the router's credit flags.
       The tile's figures take their wire loads from the area of the whole
       tile with the core's macros, while the router alone misses by 14.5 ps.
   * - ``chw_top`` 8x8, paths outside the units
     - -132.1 ps (mesh)
     - The host NI's ``received_q`` counter, from its input buffer. An
       earlier run on the RTL before the learning merge gave -116.9 ps on
       the same path, with +755.0 ps on the host clock. Two attempts at the
       mesh paths of the array were made (the router allocators and the host
       stream). Not met.
   * - ``chw_top`` 2x2
     - -62.1 ps (mesh), -7.4 ps (host)
     - From the run on the RTL before the learning merge: the same host NI
       counters, and ``s_axi_wready`` of the host interface sized for 2x2.
       Not rerun on the merged design.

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
   * - A core access just after an array reset can answer SLVERR
     - ``REG_ARRAY_RESET`` reads 0 once every core has left its reset, but a
       core's crossing takes up to about 18 of its cycles more to reopen, and
       an access to the core's blocks in that time answers SLVERR. An enable
       written then is kept.
   * - CI takes more than thirty minutes
     - With the learning, range, reset and recovery tests at the top level,
       ``.ci/run`` took well over thirty minutes on eight loaded cores. The
       longer top-level tests already run in one simulator.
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
   * - Longer top-level tests run in one simulator
     - To keep CI near thirty minutes, the tests listed in
       ``TOP_SIMULATOR_ONLY`` (``dv/top/top.tests.mk``) and
       ``top_gating_eos_*`` and ``top_ratio_sweep`` run in the simulator
       alone, and ``top_core_figures`` in Verilator alone, so Verilator's
       coverage does not count them.
   * - Coverage figures not from a clean run of the whole suite
     - ``make coverage`` over the ten range and corner tests gave 91.3% of the
       lines and 93.0% of the branches. No clean run over every test of the
       merged design has been made. Covergroup bins still short: four
       profile bins, the 1:4 and 1:3 ratio bins in that run, and the
       reset-during-phase bins of the host reset in update and of every reset
       of the array outside a wait. The list-shape bins for lists sharing a row
       are not collected, because only the RTL sees them.
   * - Proofs undecided after the FIFO fix
     - ``async_fifo/prove_any`` (listed under Failing tests),
       ``async_fifo/prove_start`` and ``router/prove`` did not finish within
       their limits, nor in runs of 25 to 70 minutes. A bounded check finds no
       failure of ``prove_any`` within 67 steps. ``async_fifo/prove_running``
       and the sweep row cache proof pass.
   * - Enable after an array reset
     - Once, in an early debug run, 38 neuron state words moved when a core was
       enabled after an array reset. ``top_array_reset_enable`` repeats the
       sequence at several seeds and distances from the run's end and has not
       shown it again, but after an array reset the core refuses the reload
       of its state, so the test does not check that sequence as first seen.
   * - Learning at the top
     - A write of ``REG_LEARN_EPOCH`` or ``REG_LEARN_REWARD`` during a run is
       tested in the host and core testbenches but not at the top. At the top
       the pre traces are compared only for the axons that receive spikes and
       the last 64.
   * - First-cycle access after the power-on reset
     - The first-cycle tests and the port checkers cover the reset of each
       domain during operation, not the first reset after power-on.
   * - ``CCNT_STALLS``, ``CCNT_INTEGRATE_CYCLES`` and ``CCNT_UPDATE_CYCLES``
     - The reference model does not predict them. The core testbench holds
       the two cycle counts to the bounds of the specification, and the stall
       counter is not compared.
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
targets in both simulators (README, Measured results). The setup timing
misses are listed under Timing.

Failing tests
=============

The known-failures list of the test suite (``dv/known_failures.txt``) holds:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Reason
   * - ``formal_async_fifo_prove_any``
     - Undecided since the flush requests carry an identifier (see Gaps in
       the tests).
   * - ``top_mgmt_all_memories``
     - In Verilator a read beside a partial write of the same word returns a
       mix of the two words, and later the AXI slave stops answering during
       twenty reads in flight, so the idle watchdog ends the test. The
       testbench's AXI send race that hung ``top_core_reset_emit`` is fixed
       and this remains, so it may be a defect of the read-modify-write or
       the response path. Passes in the simulator.
   * - ``top_mesh_reset_mgmt``
     - In Verilator, after a mesh reset during integrate, the next run
       differs from the model in one neuron state word of core (1,1) (its
       current -3 against 0) and in five router delivery sets. Not explained
       yet, so it may be a defect of the mesh reset. Passes in the simulator.
