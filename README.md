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

`doc/known_issues.rst` lists every open item: the core and the 2x2 array,
which do not yet pass layout, the proof of the asynchronous FIFO with resets
at any time, which does not finish, and the limitations and gaps in the tests
that are left, each with its reason.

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
by the equivalence checker, with the array's four cores compared at their
pins. `make pnr PNR_BUILD=learning` takes the learning build's core the same
way. The report prints one line a block and fails on a missing GDS or
abstract, an unplaced instance, an unrouted net, a router violation, a
negative slack or an equivalence check that does not pass.

The hard block is the core, not the tile. The core runs on one clock and
holds 86 SRAM macros and most of the array's cells, while the
router, NI and barrier node of a tile run mostly on the mesh clock and are
joined to their neighbours by the mesh links. With the core as the block,
every mesh path, every crossing between the mesh and a core and every link
between tiles is placed, repaired and timed in the array's own run, and only
the core's ports are timed through its abstract.

The core's die is 612.5 um square at 30% utilization, since its SRAM macros
(86,887 um2) take most of the area. It routes on M2 to M6 and leaves M7 to
the array, whose M7 stripes cross the cores and meet their M6 power pins. The
array places the cores on a 2.16 um grid, which the rows and the M4 and M5
tracks all divide, with a 64.8 um channel between them and a 32.4 um margin
around them for the routers, NIs, barrier, tile agents and host interface
(`pnr/top/macros.tcl`, `pnr/top/pdn.tcl`).

Neither block passes yet (see `doc/known_issues.rst`). The core does not
reach GDS: the detailed router ends with 5,206 violations, almost all on M4
at the pin edges of the 42 register-file macros, gives up and leaves nets
unrouted, and the flow stops there. The figures below are those the flow
reached, from runs of `make pnr`'s settings and scripts stage by stage, not
from one `make pnr` run, and from before `pnr/macro_pins.tcl` moved the
register files onto the pin-access grid. With that move, a shortened run of
the core (no timing-driven placement and no timing or hold repair) routed
with no violation left, but no full run has used it yet.

| Block | Cells | Macros | WC setup / hold (ps) | BC setup / hold (ps) | Router violations | Equivalence |
| --- | --- | --- | --- | --- | --- | --- |
| core, after global route | 248,782 (166,455 synthesized) | 86 | +91.1 / +29.3 | +833.2 / +5.8 | 5,206 left, nets unrouted | equal to its RTL after global route (1,137 s) |

The slack is that of the global-route parasitics, since the flow stops before
extraction. As there is no routed netlist, the equivalence checker was run on
the netlist after global route, with every hold buffer and repair in it,
against the RTL with the 86 SRAM macros compared at their pins, and proved
them equal. Of the 82,327 cells added by layout, 55,635 are hold buffers,
most of them on the SRAM macros' inputs, whose Liberty files ask for 50 ps of
hold at both corners. The core took about 54 minutes up to the end of
detailed routing on four threads: global placement 10 minutes (five timing and five routability
passes over 181,000 instances, on one thread), the clock tree with hold repair
9 minutes, global route with repair 7 minutes and detailed routing 22 minutes.

The 2x2 array was taken with an abstract of the core written from the core's
layout after global route (the flow's `generate_abstract` with
`ABSTRACT_SOURCE=5_1_grt`), since the core has no final layout, on a
netlist synthesized against the core's timing abstract of `make synth`
rather than the routed one that `make pnr` gives it, and only as
far as detailed routing, which was stopped after five passes with 1,514
violations, 1,471 of them at the edges of the routers' 13 register files.
Its die is 1,356.5 um square, with 133,642 synthesized cells, the four cores
and the routers' 13 register files. After placement,
before the setup repair of the clock-tree step, it misses the clocks by far:
by 4,035 ps on the mesh reset, which runs from the array's one mesh reset
synchronizer to the reset pins of mesh registers in all four tiles, by
2,882 ps on the crossing limit inside an NI's spike FIFO, by 2,131 ps on the
mesh clock from a barrier node to the next tile's NI, and by 1,374 ps on a
core clock from the NI into its core's pins. After the flow's repairs at the
clock tree and at global route the worst setup slack is still -1,651.9 ps
(-2,565,238 ps summed over the failing ends). The worst path runs from an
NI's spike FIFO through the core's spike input and, inside the core,
combinationally to its ready output and back to the FIFO's read pointer.
The array's equivalence check gives no answer: the reference keeps the
register files of all five inputs of each router as boxes (20), synthesis
removed the 7 whose reads the mesh edge leaves unused, and the checker
stops at a box without a partner.

`make pnr PNR_BUILD=learning` took the learning build's core (294,351
synthesized cells, 87 SRAM macros, die 667.0 um square) on one thread as far
as the clock tree, where setup is met with +6.2 ps after 31,876 hold buffers.
It was stopped during global route, so routing, GDS and its equivalence
check were not reached.

`make netlist-smoke` runs the routed 2x2 array of `make pnr` (the array's
netlist with the routed core in its four core cells) from X in the simulator
through the directed `top_multicast` case, compares it with the model, and
checks that every control output of the top is known after reset. It stops
while `make pnr` has left no routed netlist, which is the case today.
`NETLIST_SMOKE_FROM=synth` runs the unit netlists of `make synth` instead
(839,817 cells), which passed in 691 s.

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
