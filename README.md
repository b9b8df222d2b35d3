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

## What works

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
  four entries per cycle), eight-bank dendritic accumulators, eight pipelined
  LIF lanes with 16 profiles, spike emitter, sequencer with per-step counters
  (phase cycle counts included) and management engine.
- Learning engine (learning build): pre traces and spike histories per axon,
  post traces per neuron in the lanes, an epoch of 1 to 8 steps, and an
  end-of-epoch sweep that parses every list with the synapse engine's unpacker
  and rewrites the weights in place by pair-based STDP with a reward factor.
  The epoch length and reward travel from the host registers to every core
  with the release.
- Host interface: AXI4 slave with eight transactions in flight, global
  registers, run control, interrupt, and AXI4-Stream spike input and output.
- C register header in `sw/chw_regs.h`.

`doc/known_issues.rst` lists every open item: the setup timing misses found by
`make synth` (the learning build's core, and the tool's layout estimate of the
tiles and the 8x8 array), three core units that fail layout and the tile and
array not yet placed and routed,
the proof of the asynchronous FIFO with resets at any time that does not
finish, and the tests that run in one simulator.

## Measured results

| Target | Required | Measured | Make target and test |
| --- | --- | --- | --- |
| Synapse events per core cycle over integrate | >= 3.2 | 3.776 | `make test`, `syn_bench` |
| Neuron update, 1,024 neurons | <= 140 core cycles | 135 (inference), 135 (learning build) | `make test`, `neuron_lanes`, `neuron_lanes_learning` |
| Barrier, last delivered spike to last release, 4x4, 2:3 | <= 128 mesh cycles | 80 | `make test`, `barrier_4x4_r2_3` |
| Barrier, same, 4x4, 1:3 | <= 128 mesh cycles | 88 | `make test`, `barrier_4x4_r1_3` |
| Barrier, same, 8x8, 2:3 and 1:3 | <= 176 mesh cycles | 153 and 164 | `make test`, `barrier_8x8_r2_3`, `barrier_8x8_r1_3` |
| Router throughput, uniform random unicast, 4x4 | >= 0.4 flits/node/cycle | 0.583 | `make test`, `router_mesh` |
| Router zero-load latency per hop | 2 (unicast) | 2.00 unicast, 3.00 multicast | `make test`, `router_mesh` |
| NI rate at 1:1, each direction | 1 flit per core cycle | 1.000 (both simulators) | `make test`, `ni_rate_1_1` |
| Learning sweep, synapse entries per core cycle, full memory | >= 1.0 | 3.505 (13,581 core cycles) | `make test`, `learn_sweep_bench` |
| Synapse events per core cycle at the top, core (1,1) of a 2x2 run, sparse spiking | >= 3.2 | 3.262 | `make test`, `top_core_figures` (Verilator) |
| Neuron update at the top, same run | <= 140 core cycles | 135 | `make test`, `top_core_figures` (Verilator) |

The figures are the simulator's, from one run of `make test` on the merged
design. Verilator measures the same tests; its figures differ by a few
hundredths where stalls are random (3.806 for `syn_bench` in its last run).

Each run of `make test` collects these lines into `build/test/figures.txt`.
Setup timing at the slow corner is not met everywhere; `make synth` reports
the slack per unit and per array, and `doc/known_issues.rst` gives the
figures.

## Layout results

`make pnr` places and routes each block from its netlist of `make synth`,
under the stock OpenROAD flow on the ASAP7 platform with `pnr/config.mk` and
`syn/chw_top.sdc`, at the slow (WC) and fast (BC) corners, and proves each
routed netlist equal to its RTL. Blocks under 40,000 cells are taken whole.
The core is taken unit by unit: each unit it instantiates is a block, the
synapse engine, the neuron lanes and the learning engine are split once more
by their own units, and the logic a parent holds between its children is
placed as a shell with the children as black boxes, which the equivalence
check compares at their pins. Of identical instances one is placed (one
weight stage, one LIF lane). `make pnr` fails on the three core units listed
below and on the tile and array, which are not taken yet (see
`doc/known_issues.rst`).

| Block | Cells after layout | WC setup / hold (ps) | BC setup / hold (ps) |
| --- | --- | --- | --- |
| `chw_ni` | 13,104 | +315.4 / +55.2 | +803.8 / +18.1 |
| `chw_barrier_node` | 5,302 | +504.3 / +33.4 | +943.3 / +10.4 |
| `chw_barrier_root` | 6,017 | +377.7 / +46.8 | +1010.8 / +14.1 |
| core shell | 1,836 | +1174.3 / +1.6 | +1335.1 / +1.6 |
| sequencer | 5,762 | +168.5 / +50.4 | +1103.4 / +12.0 |
| management engine | 3,625 | +1369.4 / +27.1 | +1438.1 / +9.5 |
| spike emitter, 8 macros | 12,588 | +316.3 / +76.0 | +973.2 / +15.7 |
| synapse engine shell | 6,162 | +1118.8 / +1.2 | +1462.4 / +1.2 |
| synapse fetch, 16 macros | 3,973 | +462.0 / +88.3 | +1069.7 / +36.1 |
| synapse rows, 16 macros | 57,878 (10,457 synthesized) | +93.8 / +84.6 | +1062.2 / +39.4 |
| unpacker | 9,408 | +605.5 / +60.8 | +1079.0 / +17.8 |
| weight stage | 658 | +687.8 / +27.8 | +1373.2 / +10.1 |
| LIF lane | 7,556 | +636.1 / +65.0 | +1537.2 / +20.5 |
| learning engine shell | 1,742 | +1360.4 / +1.3 | +1427.9 / +1.3 |
| pre-trace unit, 1 macro | 10,148 | +500.5 / +50.9 | +1214.0 / +22.2 |
| learning sweep | 33,100 | +168.3 / +66.6 | +847.0 / +19.3 |
| row cache | 20,877 | +652.1 / +70.3 | +1127.3 / +16.5 |
| inbox, 4 macros | 69,973 | +97.8 / +95.2 | +829.9 / +12.9 |
| `chw_router` | 43,600 and 5 register-file macros | +83.2 / +75.1 | +765.4 / +32.0 |
| `chw_host_if` | 13,764 | +458.3 / +45.8 | +926.6 / +10.3 |

Every block above has every net routed, no router DRC violation and its
routed netlist proved equal to its RTL. The inbox still fails `make pnr`,
because it synthesizes to 51,270 cells, past the limit, and has no unit of its
own to split by. The dendritic accumulators (32 register-file macros) and the
neuron lanes' shell (10) end with 2,629 and 734 router DRC violations on M4 at
the pin edges of their macros and fail. The figures come from runs of the
same script and settings as `make pnr`, one block at a time, on the design
before this round's router, host and learning changes, not from one full
`make pnr` run, which now takes about an hour and a half. The router and host
interface rows are older still, from before the two rounds before that, and
were not run again.
`make netlist-smoke` runs the 2x2 array in gates (839,817 cells from the unit
netlists of `make synth`) from X in the simulator through the directed
`top_multicast` case, compares it with the model, and checks that every
control output of the top is known after reset. It passed in 691 s.

## Running

| Command | What it does |
| --- | --- |
| `make test` | Every unit and top-level test, with assertions on. This is the test command. |
| `make lint` | Verilator `-Wall` and slang on the inference and learning builds, and slang on the inference build at 16x16 |
| `make elab` | Synthesis elaboration checks of the same builds: no unintended latch, loop, undriven or multiply driven net |
| `make mutants` | Deliberate one-line faults, each applied to a copy and run against its tests |
| `make coverage` | Merges the line, branch and cover-point data that the Verilator runs of `make test` wrote: 90% of the lines and branches of `rtl/` and every cover point of the verification plan |
| `make formal` | SymbiYosys proofs of the router, the asynchronous FIFO, the four-phase crossing and the sweep's row cache |
| `make model` | The termination-protocol model in rumur (needs the Debian package `rumur`, outside CI) |
| `make synth` | Synthesis and setup timing of each unit and of the 8x8 and 2x2 arrays at the slow corner (outside CI) |
| `make pnr` | Place and route of each block under 40,000 cells at both corners, with the equivalence check of each routed netlist (outside CI, after `make synth`) |
| `make netlist-smoke` | The 2x2 array in gates from X, running the directed multicast test against the model (outside CI, after `make synth`) |

`.ci/run` runs lint, then test with the proofs, elab and the mutants of the
units listed in the Makefile one after another beside it on two jobs, then
coverage, from a fresh clone, and prints each target's result and time. Its
last run took 64 minutes on eight cores (lint 48 s, test 3,812 s, coverage
7 s, and beside the tests the proofs 769 s, elab 97 s and mutants 1,274 s),
over the half hour aimed at. That run gave 95.0% of the lines and 97.7% of
the branches of `rtl/`, every cover point of the verification plan hit, every
proof but one passing, and 29 of 30 mutants killed with one waived. `make
test` starts its jobs longest first by the seconds in `dv/test_seconds.txt`,
which `make test-seconds` writes from the last run's results. The tools behind
each step, their versions and their command lines are described in
`tools/README.rst`.

Every unit test runs in both the simulator and Verilator, except the
floating-point bound check, which is a program of its own. At the top level 26
tests run in both, 30 in the simulator alone and six in Verilator alone. The
verification plan (Regression run time, Tests in one simulator) lists them
with their reasons: mostly the length of a top-level run in Verilator, and
for the Verilator-only tests the figures and cover points that only Verilator
collects.

`make synth` takes the 8x8 array hierarchically. The core, the tile and the
host interface are each synthesized once at the slow corner with their SRAM
macros, and OpenSTA writes a timing abstract of each netlist under
`syn/chw_top.sdc`: a Liberty cell with the unit's area and the timing arcs at
its pins. The tile is synthesized with the core as a cell of its abstract, and
the array with its 64 tiles and the host interface as cells of theirs. Each
tile takes its place in the mesh from straps, so one tile netlist serves every
position. The array's own run times every path between units, and each unit's
run times the paths inside it. The 2x2 array is built the same way from a tile
and host interface made for its size. `build/synth/summary.txt` lists, for
each unit and clock, the worst setup slack, the unit's own cell count, the
count with everything inside its abstracts, and the area with the macros.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL with its file lists (`rtl/chw_inference.f` is the whole design) |
| `dv/` | Testbenches, bound checkers, the C reference model, the protocol model and the mutant flow |
| `formal/` | SymbiYosys proofs |
| `doc/` | Specification, interface, design review, verification plan, known issues |
| `syn/` | Timing constraints |
| `sw/` | C register header |
| `tools/` | Tool command lines and scripts |
