# Cahow-SNN

Cahow-SNN is a spiking neural network array in SystemVerilog: a mesh of
neuromorphic cores, each with 1,024 current-based leaky integrate-and-fire
neurons, joined by a multicast address-event network. The product is an 8x8
mesh (64 cores, 65,536 neurons). The mesh size is set by the top-level
parameters `MESH_X` and `MESH_Y`, and `LEARNING` selects the learning build.

Time advances in global timesteps. In each step every core integrates the
spikes delivered to it, updates its neurons and emits new spikes, and the next
step starts only when every spike of the step has landed. Results are
bit-exact and do not depend on clock ratios, network timing or backpressure.

```
 host clock          mesh clock (~600 MHz)                  core clock i (~400 MHz)
+------------+     +------------------------------+      +---------------------------+
| AXI4 slave |     | tile (x,y)                   |      | core                      |
| AXI-S in   |=NI==| router (0,0) W ... router    |      | inbox -> synapse engine   |
| AXI-S out  |     |   <-L-> NI ==================|======|  -> dendritic accumulators|
| registers  |     |   N E S W links              |      |  -> 8 LIF lanes -> emitter|
| run, irq   |-hs--| barrier root, barrier nodes  |-hs---| sequencer, mgmt engine    |
+------------+     +------------------------------+      +---------------------------+
   == Gray-pointer asynchronous FIFOs      -hs- four-phase handshakes
```

## Release

This is version 1.1.4 of the inference and learning builds. The router's
switch sits ahead of its output registers, so every link leaves the tile
from a flop, and a unicast arrival's route mask no longer waits for the
off-mesh flag. The first flop of each tile's mesh reset stage sits beside
the tile in the array, so the array's reset synchronizer drives one flop a
tile. Plain `make synth` and then plain `make pnr` pass from a clean
checkout: every unit and both arrays meet every clock in synthesis, and
every block of the layout meets setup and hold at both corners, routes with
no violation and is equal to its RTL. The top's ports behave as in version
1.1.3, and every configuration gives the same results. Every feature below
is built and tested, and no defect is open. `doc/known_issues.rst` lists
the targets that this version's runs missed, the limitations and the gaps
in the tests, each with its reason.

The layout takes the design in four hard blocks, each at full size and each
under one configuration and `syn/chw_top.sdc`: the core of each build whole
with its SRAM macros, the tile (router, NI, tile agent, barrier node and
leaf) with the hardened core as a macro, and the 2x2 array with four
hardened tiles and the host interface, the host's NI, node and leaf and the
barrier root in gates around them. Every unit of the design is thus placed
and routed in one of the four, and none is shrunk. The 8x8 array is
synthesized and timed whole from the units' abstracts (`make synth`), and
not laid out (known issues, Limitations). `doc/implementation.rst` gives
the floorplans and the runs. No ECO script or metal patch exists, so none
is kept.

The version's RTL is that of commit 79fe893. The runs:

- `.ci/run` (lint, test, coverage, formal, elab and mutants) on a clean
  clone of commit 68b55fe, whose RTL is the version's, with nothing else
  running on the machine: passed in 2,987 s on eight cores (22,454 s of
  processor time). 639 test results pass, coverage is 96.8% of the lines
  and 93.7% of the branches of `rtl/` with every cover point hit, 13 of the
  14 proof tasks pass and `async_fifo/prove_any` ended with no result at
  its 1,500 s limit (listed, known issues), and of the 80 mutants 78 are
  caught, one is proved equivalent and one is waived. The later commits
  change only the README, the known issues and the table of test times.
  The time is over the half hour that CI should take on eight cores, and it
  was not run on two cores (known issues).
- `make model`: not run for this version, because its checker is not on
  this machine. The model is unchanged since version 1.1.3, where it passed
  (5,265,288 states, 34 s).
- `make synth` on a clean clone of commit 79fe893 (489 s on eight cores,
  beside a test run):
  passed. The tiles meet the mesh clock by +31.2 ps (8x8) and +12.2 ps
  (2x2) and their neighbour ports by +127.5 ps and +116.5 ps, both builds'
  cores meet the core clock (inference +54.6 ps, learning +9.1 ps), the
  router +166.7 ps, the arrays' own paths +391.3 ps and +356.9 ps, and
  synthesis's estimate of every unit's layout is positive (tiles +15 ps
  and +11 ps). The boundary check passes.
- `make pnr` in the same clone after it (one call, 3,799 s, beside a test
  run): all four blocks pass at both corners with no DRC or limit
  violation, every net routed and each equal to its RTL: core WC setup
  +406.4 ps, learning build's core +477.6 ps, tile +19.0 ps (BC +208.7 ps),
  2x2 array +210.6 ps (BC +851.7 ps), every hold met. With the tiles flat,
  link hold is met on every link and barrier wire (+105.4 ps at WC,
  +58.3 ps at BC), and the raw mesh reset reaches every reset stage within
  its bound (+1,553.9 ps at WC).
- `make netlist-smoke` on the routed 2x2 array, in the same clone: passed
  (302 s).

## Features

Every unit of both builds is in RTL and runs in the array top on 2x2 and 3x2
meshes, checked against a C reference model:

- Router: five ports, three virtual channels, credit flow control, X-then-Y
  unicast, multicast through a 1,024-group table per input with illegal-mask
  detection and drop counters, and a bounded wait for management reads of the
  table.
- Network interface in core and host roles, with per-class asynchronous
  FIFOs, step-parity acceptance and the mesh-side counts of the barrier.
- Tile management agent for the router window, core enable and drop counters.
- Timestep barrier: reduction tree with registered child inputs, root with
  two-round counting termination detection, run count, stop and watchdog, and
  leaves in every domain.
- Core: double-buffered inbox, synapse engine (every weight and delay format,
  four entries per cycle), eight-bank dendritic accumulators with the banks
  skewed across each lane's neurons, eight pipelined LIF lanes with 16
  profiles, spike emitter, sequencer with per-step counters (phase cycle
  counts and compartment errors included) and management engine.
- Dendritic trees: any neuron can be a compartment of a tree in its lane,
  listed in post-order with the largest subtree first. Each lane has a 9-entry
  stack, so a tree of up to 128 compartments (every tree a lane holds) joins
  in the update itself without a stall. A parent adds its children's voltages,
  each shifted right by 0 to 7, before its one saturation, and fires with an
  AND or OR of their spikes. Stack errors are defined and counted.
- Learning engine (learning build): pre traces and spike histories per axon,
  post traces per neuron in the lanes, an epoch of 1 to 8 steps, and an
  end-of-epoch sweep that parses every list with the synapse engine's unpacker
  and rewrites the weights in place by pair-based STDP with a reward factor.
  The epoch length and reward travel from the host registers to every core
  with the release. A compartment can take its tree root's post trace at
  each epoch's end (learn from root), through a reverse pass of the lanes
  before the sweep.
- Host interface: AXI4 slave with eight transactions in flight, global
  registers, run control, interrupt, and AXI4-Stream spike input and output.
  After a host reset it asks the barrier root for its present status, and
  `REG_STATUS.invalid` reads 1 until the answer lands.
- C register header in `sw/chw_regs.h`.


## Measured results

| Target | Required | Measured | Make target and test |
| --- | --- | --- | --- |
| Synapse events per core cycle averaged over a step, random targets, 8-bit weights, 4-bit delays | >= 3.2 | missed: 2.859 over the step (3.793 over the integrate phase alone, a figure of its own) | `make test`, `syn_bench` |
| Synapse events per core cycle over the integrate phase at the top, core (1,1) of a 2x2 run, sparse spiking (the test's own bound, not the requirement) | >= 3.2 | 3.232 | `make test`, `top_core_figures` |
| Neuron update, 1,024 neurons | <= 140 core cycles | 137 in both builds, and 137 at the top | `make test`, `neuron_lanes`, `neuron_lanes_learning`, `top_core_figures` |
| Neuron update, every neuron in a tree (121-compartment ternary trees among them) | <= 140 core cycles | 137 in both builds, and 137 at the top | `make test`, `lane_trees`, `lane_trees_learning`, `top_tree_figure` |
| Synapse events per core cycle averaged over a step, every list aimed at consecutive compartments of one tree | >= 3.2 | missed: 2.972 over the step (3.995 over the integrate phase alone) | `make test`, `syn_bench_trees` |
| Barrier, last delivered spike to last release, 4x4, 2:3 and 1:3 | <= 128 mesh cycles | 81 and 92 | `make test`, `barrier_4x4_r2_3`, `barrier_4x4_r1_3` |
| Barrier, same, 8x8, 2:3 and 1:3 | <= 176 mesh cycles | 162 and 165 | `make test`, `barrier_8x8_r2_3`, `barrier_8x8_r1_3` |
| Router throughput, uniform random unicast, 4x4 | >= 0.4 flits/node/cycle | 0.583 | `make test`, `router_mesh` |
| Router zero-load latency per hop | 2 (unicast) | 2.00 unicast, 3.00 multicast | `make test`, `router_mesh` |
| NI rate at 1:1, each direction | 1 flit per core cycle | 1.000 | `make test`, `ni_rate_1_1` |
| Learning sweep, synapse entries per core cycle, full memory | >= 1.0 | 3.263 (14,587 core cycles) | `make test`, `learn_sweep_bench` |
| AXI write data in a burst to the registers | 1 beat per host cycle | 1.000 | `make test`, `top_axi_write_rate` |
| Setup at the slow corner, mesh 1,666 ps, core and host 2,500 ps, 30 ps uncertainty | >= 0 ps | met by every unit and both arrays (tiles +31.2 ps and +12.2 ps on the mesh clock, inference core +54.6 ps, learning core +9.1 ps, router +166.7 ps, arrays' own paths +391.3 ps and +356.9 ps), and by synthesis's layout estimate of every unit (tiles +15 ps and +11 ps) | `make synth` |
| Layout at WC and BC, setup and hold, no DRC, no slew, load or fanout violation, equal to RTL | met | met by all four blocks: WC setup core +406.4 ps, learning build's core +477.6 ps, tile +19.0 ps, 2x2 array +210.6 ps; BC setup +1,268.9, +1,317.5, +208.7 and +851.7 ps; hold +4.1 ps or more; no violation; each equal to its RTL | `make pnr` |
| Link hold and the raw mesh reset bound in the 2x2 array, tiles flat | >= 0 ps | link hold +105.4 ps (WC) and +58.3 ps (BC) over 11,978 ends; reset bound +1,553.9 ps and +2,239.4 ps into all four tiles | `make pnr` |
| 2x2 array in gates, directed multicast case against the model | passes | passes on the routed array (302 s) | `make netlist-smoke` |
| Line and branch coverage of `rtl/` | >= 90% | 96.8% lines, 93.7% branches | `make coverage` |
| Cover points of the verification plan | all hit | all hit | `make coverage` |
| Mutants, one-line faults drawn across the units and chosen for the tree logic | every one caught, at most two waived | 78 of 80 caught, 1 proved equivalent, 1 waived | `make mutants` |
| Proofs | every one decided | missed: 13 of 14 pass, and `async_fifo/prove_any` ended with no result at its 1,500 s limit (excused as a known failure, known issues) | `make formal` |

The test figures are the simulator's, from the `make test` of the version's
CI run. Verilator measures the same tests, and its figures differ where stalls
are random (0.580 for `router_mesh`, 82, 90, 143 and 158 for the barrier, and
3.258 for `learn_sweep_bench`). Each run of `make test` collects these lines into
`build/test/figures.txt`. `doc/known_issues.rst` gives every slack of the
synthesis run (Timing), and `doc/implementation.rst` the layout runs.

## Running

| Command | What it does |
| --- | --- |
| `make test` | Every unit and top-level test, with assertions on, less the regression set. This is the test command. |
| `make regress` | The regression set beside `make test`: the FIFO reset soak's further seeds, the simulator's runs of the longest learning tests, the learning build on a 3x2 mesh with and without trees, a longer run of random trees, and the FIFO's bounded search (verification plan, Regression run time) |
| `make lint` | Verilator `-Wall` and slang on the inference and learning builds, and slang on the inference build at 16x16 |
| `make elab` | Synthesis elaboration checks of the same builds: no unintended latch, loop, undriven or multiply driven net |
| `make mutants` | Deliberate one-line faults, each applied to a copy and run against its tests |
| `make coverage` | Merges the line, branch and cover-point data that the Verilator runs of `make test` wrote: 90% of the lines and branches of `rtl/` and every cover point of the verification plan |
| `make formal` | SymbiYosys proofs of the router, the asynchronous FIFO, the four-phase crossing and the sweep's row cache |
| `make model` | The termination-protocol model in rumur (needs the Debian package `rumur`, outside CI) |
| `make synth` | Synthesis and setup timing of each unit and of the 8x8 and 2x2 arrays at the slow corner (outside CI) |
| `make pnr` | Place and route of the core of each build, of the tile with the core as a hard block, and of the 2x2 array of four tiles, at both corners, to GDS and abstract, with the equivalence check of each routed netlist and the call's wall-clock time (outside CI; `PNR_BUILD=inference` for the inference build's blocks alone, `PNR_BUILD=learning` for the learning build's core alone) |
| `make netlist-smoke` | The routed 2x2 array in gates from X, running the directed multicast test against the model (outside CI, after `make pnr`; `NETLIST_SMOKE_FROM=synth` for the synthesized one) |

`.ci/run` installs the distribution's tools it uses when they are missing,
then runs lint, test on every core and coverage from a fresh clone, with two
chains beside the tests on a quarter of the cores each: the proofs then elab,
and the mutants. Every job count comes from `nproc`. Every unit and top-level
test runs in both the simulator and Verilator, except the floating-point bound
check (a program of its own) and the top-level tests on 3x2 and 4x4 meshes,
which run in the simulator alone. The verification plan
(`doc/verification_plan.rst`) gives the tests, the regression set and the run
times, and `tools/README.rst` the tools behind each step.

## Folders

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL with its file lists (`rtl/chw_inference.f` is the whole design) |
| `dv/` | Testbenches, bound checkers, the C reference model, the protocol model and the mutant flow |
| `formal/` | SymbiYosys proofs |
| `doc/` | Specification, interface, crossings, implementation, design review, verification plan, known issues |
| `syn/` | Timing constraints |
| `pnr/` | Layout settings for the stock flow |
| `sw/` | C register header |
| `tools/` | Tool command lines and scripts |
