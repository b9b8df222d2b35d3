============
Known issues
============

Each line is a feature not yet built, a failing test or a missed target, with
its reason. A release has none of the first kind and no data corruption or
hang among the others.

Features not yet built
======================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Learning engine and the learning windows
     - Built after the inference path. The rule it must follow is settled in
       the specification.
   * - Path of ``REG_LEARN_EPOCH`` and ``REG_LEARN_REWARD`` to the cores
     - The release record has no field for them, and no other path is settled
       yet. Needed before the learning engine.
   * - Host interface (AXI4 slave, stream ports, registers, run control, interrupt)
     - Not started. ``chw_top`` has its ports only.
   * - Core sequencer, management engine and core integration
     - Not started.
   * - Tile, mesh and top integration
     - Not started.
   * - C register header for software
     - Written with the host interface.
   * - Reference model, random network generator and floating-point LIF model
     - Not started. The top-level tests depend on them.
   * - Top-level tests
     - None exist yet. Every top-level test in the verification plan is planned.
   * - Coverage, formal and mutant targets in CI
     - Join CI once every unit runs at the top level (mutants per unit as its
       tests pass).
   * - ``make synth`` and ``make pnr``
     - Not yet available.

Figures not yet measured
========================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Reason
   * - Synapse events per core cycle (target 3.2 or more)
     - Benchmark not yet run.
   * - Neuron update cycles (target 140 or fewer)
     - Lane test not yet run.
   * - Barrier latency on 4x4 at 2:3 and 1:3 (target 128 mesh cycles or fewer)
     - Barrier test not yet run.
   * - Router throughput on 4x4 (target 0.4 flits/node/cycle or more) and
       zero-load latency (target 2 cycles per hop)
     - Mesh-of-routers test not yet run.

Failing tests
=============

None recorded yet.
