==============
Implementation
==============

The design is synthesized at the slow corner of the ASAP7 platform and laid
out with the stock OpenROAD flow. Both steps read the constraints in
``syn/chw_top.sdc``: the mesh clock at 1,666 ps, the core and host clocks at
2,500 ps, port delays with separate minimum and maximum, and the limits on the
crossings between the clocks. The tools that run each step are named in
``tools/README.rst``, and the figures of the last runs are in the README and
in the known issues (Timing).

Synthesis
=========

``make synth`` takes the 8x8 array hierarchically. The core, the tile and the
host interface are each synthesized once at the slow corner with their SRAM
macros, and OpenSTA writes a timing abstract of each netlist under
``syn/chw_top.sdc``: a Liberty cell with the unit's area and the timing arcs at
its pins. The tile is synthesized with the core as a cell of its abstract, and
the array with its 64 tiles and the host interface as cells of theirs. Each
tile takes its place in the mesh from straps, so one tile netlist serves every
position. The array's own run times every path between units, and each unit's
run times the paths inside it. The 2x2 array is built the same way from a tile
and host interface made for its size. ``build/synth/summary.txt`` lists, for
each unit and clock, the worst setup slack, the unit's own cell count, the
count with everything inside its abstracts, and the area with the macros.
Every unit's handshakes leave it from its own flops, and ``make synth`` fails
on any combinational arc from an input to an output in a unit's abstract but
the three kept by design (``build/synth/boundaries.txt``, and the specification,
Unit boundaries).

Layout
======

``make pnr`` takes the core as one hard block, and then the 2x2 array as one
layout with that core placed four times, each under the stock OpenROAD flow
on the ASAP7 platform (``pnr/config.mk``, and ``pnr/core/config.mk`` and
``pnr/top/config.mk`` for the two blocks) with ``syn/chw_top.sdc``, at the slow
(WC) and fast (BC) corners, through to GDS and the block's abstract (LEF and a
Liberty model at each corner). Each routed netlist is checked against its RTL
by the equivalence checker, with the SRAM macros and the array's four cores
compared at their pins. ``make pnr PNR_BUILD=learning`` takes the learning
build's core the same way. The report prints one line a block and fails on a
missing GDS or abstract, an unplaced instance, an unrouted net, a router
violation, a negative slack, a pin past its maximum transition, capacitance
or fanout in the flow's final report, or an equivalence check that does not
pass. For a limit it prints the count and the worst pin.

The flow's slew and load repair keeps 20% of each limit in hand
(``SLEW_MARGIN`` and ``CAP_MARGIN``), because the extracted wires after
routing load a net more than the estimates that the repair works on. The
flow's last slew repair runs before its timing repair after the global route,
and the buffers that the timing repair adds there were left unchecked, so
``pnr/post_grt.tcl`` repairs the limits once more after it. Where resizing
took enough delay from a hold buffer that an end misses the hold margin, it
repairs hold again and checks the limits of that pass's buffers. It does not
call the hold repair otherwise, because that repair also pads ends that
already meet the margin, which lengthens input paths. An output port has no transition limit of its own,
so nothing in the core's run would stop a small driver on a long wire to its
pin, which the array would find past the limit through the core's abstract.
The core's outputs therefore take the cells' 320 ps limit in its own run
(``pnr/core/output_limits.tcl``).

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
(``pnr/top/macros.tcl``).

In these runs both cores passed and the array did not. The learning build's
core kept six pins past the library's maximum transition and the array eight,
which ``make pnr`` did not count then. Every figure comes from one run of each block on
2026-12-21 on a shared, loaded machine. The cores ran on the RTL, constraints
and layout settings of commit d8ab135, and the array on commit f839168, which
adds the placement of its register files. Area is that of the cells and
macros, with each core counted at its full die in the array. Every net is
routed in all three. The run time is the block's whole share of ``make pnr``:
synthesis, the flow and the equivalence check. The core's flow took 1,470 s,
of which the first pass reached GDS in about 11 minutes. Its second call for
the abstract then ran every stage again, which the flow scripts no longer do.
Hold repair added 6,014 buffers to the core, against 55,635 in the older runs
of its earlier RTL, which did not reach GDS. ``doc/known_issues.rst`` gives the
array's misses, which are four failing ends, the worst in tile (0,1). The
array's equivalence check first stopped at the seven edge register files that
synthesis removed. The check of ``make pnr`` now cuts the outputs of such
boxes to free inputs of both designs and says so in its report line, and,
run alone on the routed netlist of the same run, it proved the array equal
to its RTL in 71 s. The array's run time counts the earlier check, which
stopped after 1 s.

The learning build's core was then run again on the RTL of commit e36589d,
with the limit repair and the output limit described above
(``make pnr PNR_BUILD=learning``, on two
threads, 39 minutes in all, of which the flow took 1,682 s). It passes with
no pin past a limit. The worst transition is 290.5 ps against 320 ps, the
worst load is 5.2 fF inside its limit, and there is no router violation. The
slacks are +83.8 ps setup and +46.5 ps hold at WC and +1,178.8 ps and
+16.0 ps at BC, and the routed netlist is equal to its RTL (522 s). In that
run the hook after the global route still called the hold repair when hold
was met. The repair padded 4,770 buffers onto ends that met it, and the WC
setup slack was +83.8 ps against +344.8 ps in the earlier run, with the
worst path an input path through 64 hold buffers. The hook now skips that repair when hold is met, and that version
has not been run on the learning core.

The core and the 2x2 array were run with the final settings on the same RTL
(``make pnr``, on two threads, 1,897 s in all). The core passes (flow 705 s)
with no pin past a limit, a worst transition of 274.4 ps, slacks of
+233.1 ps setup and +59.2 ps hold at WC and +1,214.1 ps and +10.0 ps at BC,
no router violation, and a routed netlist equal to its RTL (234 s). The array
has no pin past a limit either (the least transition slack is 154.8 ps), no
router violation, hold met at both corners (+54.0 ps at WC, +12.8 ps at BC),
BC setup of +793.3 ps, and it is equal to its RTL with the seven removed
register files cut (102 s). The core drives ``core_ni_spike_ready`` from a
small inverter, and in the array each of the four pins now drives only a
buffer beside it, about 3.3 fF, at 73 to 74 ps. The array fails WC setup by
352.4 ps at 68 ends, against 29.7 ps in the earlier run. The failing paths run from NI registers on the
mesh clock into the cores' input pins under the crossings' maximum delay of
1,666 ps, where the core's abstract asks for a setup time of 1,605.7 ps at
``ni_core_req[78]``. Inside the core that input passes 35 hold buffers before
its register. The core has 7,975 hold buffers against 6,014 in the earlier
run. Whether the difference comes from the settings of this section or from
the RTL changes since that run has not been separated.

``make netlist-smoke`` runs the routed 2x2 array of ``make pnr`` (the array's
netlist with the routed core in its four core cells) from X in the simulator
through the directed ``top_multicast`` case, compares it with the model, and
checks that every control output of the top is known after reset. On the
routed array of this run it passed in 145 s (3 steps, 9 neurons fired, 6
output spikes, 50,351 mesh cycles, with the memories loaded and read through
the window). ``NETLIST_SMOKE_FROM=synth`` runs the unit
netlists of ``make synth`` instead (839,817 cells), which passed in 691 s.
