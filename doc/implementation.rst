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

The core's own run takes its inputs to change no earlier than 400 ps after
the clock edge (``syn/chw_top.sdc``), a little less than the latency of its
clock tree (about 480 to 520 ps). With a minimum input delay of zero, its hold
repair padded every input path by about that latency, with 35 hold buffers on
one request bit, and the array then missed setup on the crossings into the
core, which must arrive within 1,666 ps. In the array every input of the core
comes from a register of its tile, and the array's run checks hold at the
core's pins through the abstract with both clock trees in place.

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

Release runs
------------

The release's layout ran on a clean clone of commit ea5b699, whose RTL,
constraints and layout settings are those of the release, on a machine that
other runs kept loaded. The core and the array ran under ``make pnr`` with
three threads. A full disk stopped the first call after the core had passed,
so the array ran in a second call (``make pnr PNR_BLOCKS=top_2x2``) on the
same core. The learning build's core ran under ``make pnr PNR_BUILD=learning``
with three threads. Area counts the cells and the macros, with each core at
its full die in the array. The run time is the block's whole share of its
call: synthesis, the flow and the equivalence check.

.. list-table::
   :header-rows: 1
   :widths: 16 12 10 8 12 12 10 10 10

   * - Block
     - Cells (synthesized)
     - Area (um\ :sup:`2`)
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Pins past a limit
     - Equivalence
     - Run time
   * - core
     - 209,831 (178,338)
     - 114,801
     - 86
     - +390.9 / +50.7
     - +1,138.3 / +17.8
     - 0
     - equal (145 s)
     - 26 min (flow 1,244 s)
   * - learning build's core
     - 357,733 (305,613)
     - 137,119
     - 87
     - +346.1 / +37.4
     - +1,072.7 / +17.2
     - 0
     - equal (149 s)
     - 24 min (flow 1,250 s)
   * - 2x2 array
     - 194,359
     - 1,544,668
     - 4 cores, 13 register files
     - **-694.9** / +54.3
     - +367.1 / +13.4
     - 8 (transition)
     - equal with the 7 removed register files cut (97 s)
     - 20 min (flow 1,091 s)

Every net is routed and the router reports no violation in all three, and
both cores pass with no pin past a limit. The
core's hold repair added 3,541 buffers, against 7,975 in the run before the
minimum input delay was set, and the core's WC setup slack rose from +233.1 ps
to +390.9 ps.

The array misses WC setup by 694.9 ps (total negative slack -115,742.8 ps).
The worst path lies inside one router input of tile (0,0), from its
``lookup_flit_q`` to a VC FIFO's ``next_tag_q``, and spends about 2,000 ps in
a chain of 58 buffers that the repair added along a wire across the die, so
the placement set the two ends of that router input far apart. Before the
release, with the layout settings of that time, the array had missed by
29.7 ps, and by 1,091.2 ps on a path of the same kind before the router's
register files were placed in a row by their core. Eight pins are past the
320 ps transition limit (worst 574.9 ps, at a buffer that the repair added).
Hold meets at both corners, and BC setup by 367.1 ps.

``make netlist-smoke`` runs the routed 2x2 array of ``make pnr`` (the array's
netlist with the routed core in its four core cells) from X in the simulator
through the directed ``top_multicast`` case, compares it with the model, and
checks that every control output of the top is known after reset. On the
release's routed array it passed in 133 s (3 steps, 9 neurons fired, 6
output spikes, 50,348 mesh cycles, with the memories loaded and read through
the window). ``NETLIST_SMOKE_FROM=synth`` runs the unit netlists of
``make synth`` instead, which was not run for the release.
