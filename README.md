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

`doc/known_issues.rst` lists every open item: the 2x2 array, which misses
setup by 29.7 ps in layout and has no answer from the equivalence check, the
proof of the asynchronous FIFO with resets at any time, which does not finish,
and the limitations and gaps in the tests that are left, each with its reason.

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
| Learning sweep, synapse entries per core cycle, full memory | >= 1.0 | 3.505 (13,582 core cycles) | `make test`, `learn_sweep_bench` |
| Synapse events per core cycle at the top, core (1,1) of a 2x2 run, sparse spiking | >= 3.2 | 3.262 (both simulators) | `make test`, `top_core_figures` |
| Neuron update at the top, same run | <= 140 core cycles | 135 (both simulators) | `make test`, `top_core_figures` |

The figures are the simulator's, from the `make test` of the last CI run,
on the design before its last two changes (a checker and the sequencer's
lane start). Verilator measures the same tests; its figures differ by a few
hundredths where stalls are random (3.806 for `syn_bench`, 0.587 for
`router_mesh`, 161 and 165 for the 8x8 barrier).

Each run of `make test` collects these lines into `build/test/figures.txt`.
In the last full run of `make synth`, every unit and the 8x8 array met setup
timing at the slow corner, and the 2x2 array missed the mesh clock by 32.6 ps
in its barrier root, so the run fails. The known issues give the figures
(Timing).

## Layout results

`make pnr` takes the core as one hard block, and then the 2x2 array as one
layout with that core placed four times, each under the stock OpenROAD flow
on the ASAP7 platform (`pnr/config.mk`, and `pnr/core/config.mk` and
`pnr/top/config.mk` for the two blocks) with `syn/chw_top.sdc`, at the slow
(WC) and fast (BC) corners, through to GDS and the block's abstract (LEF and a
Liberty model at each corner). Each routed netlist is checked against its RTL
by the equivalence checker, with the SRAM macros and the array's four cores
compared at their pins. `make pnr PNR_BUILD=learning` takes the learning
build's core the same way. The report prints one line a block and fails on a
missing GDS or abstract, an unplaced instance, an unrouted net, a router
violation, a negative slack or an equivalence check that does not pass.

The hard block is the core, not the tile. The core runs on one clock and
holds 86 SRAM macros and most of the array's cells, while the router, NI and
barrier node of a tile run mostly on the mesh clock and are joined to their
neighbours by the mesh links. With the core as the block, every mesh path,
every crossing between the mesh and a core and every link between tiles is
placed, repaired and timed in the array's own run, and only the core's ports
are timed through its abstract.

The core's die is 614.6 um square at 30% utilization, since its SRAM macros
(86,887 um2) take most of the area. It routes on M2 to M6 and leaves M7 to the
array, whose M7 stripes cross the cores and meet their M6 power pins. The
array places the cores on a 2.16 um grid with a 64.8 um channel between them
and a 43.2 um margin around them, and sets each router's register files in a
row just below its core, where most of the core's pins lie
(`pnr/top/macros.tcl`).

| Block | Cells (synthesized) | Area (um2) | Macros | WC setup / hold (ps) | BC setup / hold (ps) | Router violations | Equivalence | Run time |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| core (`make pnr`) | 209,974 (177,072) | 114,606 | 86 | +300.7 / +41.5 | +1,266.5 / +6.1 | 0 | equal (300 s) | 30 min, 3 threads |
| learning build's core (`make pnr PNR_BUILD=learning`) | 342,585 (299,003) | 136,008 | 87 | +344.8 / +48.6 | +1,266.0 / +21.6 | 0 | equal (278 s) | 38 min, 2 threads |
| 2x2 array (`make pnr`) | 193,286 (137,791) | 1,540,751 | 4 cores, 13 register files | -29.7 / +52.9 | +803.9 / +13.5 | 0 | no answer | 12 min, 3 threads |

Both cores pass and the array does not. The learning build's core keeps six
pins past the library's maximum transition, which `make pnr` does not count,
and the array has eight. Every figure comes from one run of each block on
2026-12-21 on a shared, loaded machine. The cores ran on the RTL, constraints
and layout settings of commit d8ab135, and the array on commit f839168, which
adds the placement of its register files. Area is that of the cells and
macros, with each core counted at its full die in the array. Every net is
routed in all three. The run time is the block's whole share of `make pnr`:
synthesis, the flow and the equivalence check. The core's flow took 1,470 s,
of which the first pass reached GDS in about 11 minutes. Its second call for
the abstract then ran every stage again, which the flow scripts no longer do.
Hold repair added 6,014 buffers to the core, against 55,635 in the older runs
of its earlier RTL, which did not reach GDS. `doc/known_issues.rst` gives the
array's misses, which are four failing ends, the worst in tile (0,1), and an
equivalence check that stops at seven register files that synthesis removed.
A check run by hand, with the outputs of those seven as free inputs, proved
the routed array equal to its RTL.

`make netlist-smoke` runs the routed 2x2 array of `make pnr` (the array's
netlist with the routed core in its four core cells) from X in the simulator
through the directed `top_multicast` case, compares it with the model, and
checks that every control output of the top is known after reset. It has not
been run on the routed array yet. `NETLIST_SMOKE_FROM=synth` runs the unit
netlists of `make synth` instead (839,817 cells), which passed in 691 s.

## Running

| Command | What it does |
| --- | --- |
| `make test` | Every unit and top-level test, with assertions on, less the regression set. This is the test command. |
| `make regress` | The regression set beside `make test`: the FIFO reset soak's further seeds, the simulator's runs of the longest learning tests, the learning build on a 3x2 mesh, and the FIFO's bounded search (verification plan, Regression run time) |
| `make lint` | Verilator `-Wall` and slang on the inference and learning builds, and slang on the inference build at 16x16 |
| `make elab` | Synthesis elaboration checks of the same builds: no unintended latch, loop, undriven or multiply driven net |
| `make mutants` | Deliberate one-line faults, each applied to a copy and run against its tests |
| `make coverage` | Merges the line, branch and cover-point data that the Verilator runs of `make test` wrote: 90% of the lines and branches of `rtl/` and every cover point of the verification plan |
| `make formal` | SymbiYosys proofs of the router, the asynchronous FIFO, the four-phase crossing and the sweep's row cache |
| `make model` | The termination-protocol model in rumur (needs the Debian package `rumur`, outside CI) |
| `make synth` | Synthesis and setup timing of each unit and of the 8x8 and 2x2 arrays at the slow corner (outside CI) |
| `make pnr` | Place and route of the core and of the 2x2 array with the core as a hard block, at both corners, to GDS and abstract, with the equivalence check of each routed netlist (outside CI; `PNR_BUILD=learning` for the learning build's core) |
| `make netlist-smoke` | The routed 2x2 array in gates from X, running the directed multicast test against the model (outside CI, after `make pnr`; `NETLIST_SMOKE_FROM=synth` for the synthesized one) |

`.ci/run` installs the distribution's tools it uses when they are missing,
then runs lint, then test on every core, then coverage, from a fresh clone.
Beside the tests run two chains on a quarter of the cores each: the proofs
then elab, and the mutants of the units listed in the Makefile. Every job count
comes from `nproc`, and `.ci/run` prints each target's result and time. Its
last run on eight cores took 39 minutes (lint 28 s, test 2,154 s, coverage
7 s, and beside the tests the proofs 851 s, elab 117 s and mutants 2,284 s),
over the half hour aimed at, and it would take about two and a half hours on
two cores (`doc/known_issues.rst`). It failed on one Verilator run of
`top_mesh_reset_mgmt`, a checker that did not allow for the core's registered
view of the mesh reset, and on the mutants' unmutated run, which ran past its
900 s limit. Both were fixed after it: the test then passed in both
simulators, and the unmutated run now has an hour. Coverage gave 96.4% of the
lines and 93.2% of the branches of `rtl/`, counted by `lcov` from
`verilator_coverage`'s files, with every cover point of the verification plan
hit, and failed only on that test. Every proof passed but the FIFO's proof
with resets at any time, and 34 of 35 mutants were killed, with one waived.
`make test` starts its jobs longest first by the seconds in
`dv/test_seconds.txt`, which `make test-seconds` wrote from that run. The
tools behind each step, their versions and their command lines are described
in `tools/README.rst`.

Every unit test runs in both the simulator and Verilator, except the
floating-point bound check, which is a program of its own. Every top-level
test runs in both too, except the two on a 3x2 mesh and the one on a 4x4 mesh,
which would each need a Verilator build of their own (verification plan,
Regression run time). Most top-level tests load their networks and read the
memories back through a backdoor into the RAM models, and the management
tests, `top_axi_bursts`, `top_ratio_2_3` and `top_learning_2_3` go through the
AXI port, where the management tests also check the backdoor's map against
the window.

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
Every unit's handshakes leave it from its own flops, and `make synth` fails
on any combinational arc from an input to an output in a unit's abstract but
the three kept by design (`build/synth/boundaries.txt`, and the specification,
Unit boundaries).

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
