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

Every unit of the inference build is in RTL and runs in the array top on a
2x2 mesh, checked against a C reference model:

- Router: five ports, three virtual channels, credit flow control, X-then-Y
  unicast, multicast through a 1,024-group table per input with illegal-mask
  detection and drop counters.
- Network interface in core and host roles, with per-class asynchronous
  FIFOs, step-parity acceptance and the mesh-side counts of the barrier.
- Tile management agent for the router window, core enable and drop counters.
- Timestep barrier: reduction tree, root with two-round counting termination
  detection, run count, stop and watchdog, and leaves in every domain.
- Core: double-buffered inbox, synapse engine (every weight and delay format,
  four entries per cycle), eight-bank dendritic accumulators, eight pipelined
  LIF lanes with 16 profiles, spike emitter, sequencer and management engine.
- Host interface: AXI4 slave with eight transactions in flight, global
  registers, run control, interrupt, and AXI4-Stream spike input and output.
- C register header in `sw/chw_regs.h`.

Not built yet: the learning engine (the learning build lints and elaborates
and behaves as the inference build). `doc/known_issues.rst` lists this and
every other open item, including the timing misses found by `make synth`.

## Measured results

| Target | Required | Measured | Make target and test |
| --- | --- | --- | --- |
| Synapse events per core cycle over integrate | >= 3.2 | 3.797 (Verilator), 3.763 (simulator) | `make test`, `syn_bench` |
| Neuron update, 1,024 neurons | <= 140 core cycles | 135 | `make test`, `neuron_lanes` |
| Barrier, last delivered spike to last release, 4x4, 2:3 | <= 128 mesh cycles | 61 to 62 | `make test`, `barrier_4x4_r2_3` |
| Barrier, same, 4x4, 1:3 | <= 128 mesh cycles | 65 to 70 | `make test`, `barrier_4x4_r1_3` |
| Router throughput, uniform random unicast, 4x4 | >= 0.4 flits/node/cycle | 0.587 (Verilator), 0.583 (simulator) | `make test`, `router_mesh` |
| Router zero-load latency per hop | 2 (unicast) | 2.00 unicast, 3.00 multicast | `make test`, `router_mesh` |

Each run of `make test` collects these lines into `build/test/figures.txt`.
Setup timing at the slow corner is not met yet; `make synth` reports the
slack per unit and `doc/known_issues.rst` gives the figures.

## Running

| Command | What it does |
| --- | --- |
| `make test` | Every unit and top-level test, in the simulator and in Verilator, with assertions on. This is the test command. |
| `make lint` | Verilator `-Wall` and slang on the inference and learning builds |
| `make elab` | Synthesis elaboration checks: no unintended latch, loop, undriven or multiply driven net |
| `make model` | The termination-protocol model in rumur (needs the Debian package `rumur`) |
| `make synth` | Synthesis and setup timing of each unit at the slow corner |
| `make mutants` | Deliberate one-line faults, each applied to a copy and run against its test |

`.ci/run` runs lint, test, elab and the mutants of the units listed in the
Makefile from a fresh clone. The tools behind each
step, their versions and their command lines are described in
`tools/README.rst`.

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
