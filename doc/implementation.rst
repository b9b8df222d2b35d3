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

``make pnr`` lays out four hard blocks in order, each under the stock
OpenROAD flow on the ASAP7 platform with ``syn/chw_top.sdc``, at the slow
(WC) and fast (BC) corners, through to GDS and the block's abstract (LEF and
a Liberty model at each corner). Every block is at full size. The core of
each build is laid out whole, and the tile and the 2x2 array each take the
block before them as a hard macro, so every unit of the design is placed and
routed in one of the four runs:

=================  ==========================================================
Block              Contents
=================  ==========================================================
``core``           ``chw_core`` with its 86 SRAM macros
``core_learning``  ``chw_core`` of the learning build, with its 87 SRAM
                   macros
``tile``           ``chw_tile``: the router with its five register files,
                   the NI with the tile agent, the barrier node and leaf,
                   and the hardened core as a macro
``top_2x2``        ``chw_top`` at 2x2: four hardened tiles, and the host
                   interface, the host's NI, node and leaf and the barrier
                   root in gates around them
=================  ==========================================================

The settings are the flow's own variables and hooks: ``pnr/config.mk`` for
all blocks, and ``pnr/<block>/config.mk`` with the block's floorplan hooks.
Each routed netlist is checked against its RTL by the equivalence checker,
with the SRAM macros and the hardened block inside compared at their pins.
The tile is compared from ``rst_core_n`` and ``rst_mesh_n`` held low
(``pnr_tile_RESETS`` in ``pnr/pnr.mk``), because synthesis joins some of its
registers that are equal only from the reset on.
The report prints one line a block and fails on a missing GDS or abstract, an
unplaced instance, an unrouted net, a router violation, a negative slack, a
pin past its maximum transition, capacitance or fanout in the flow's final
report, or an equivalence check that does not pass. ``make pnr
PNR_BUILD=inference`` lays out the core, the tile and the array alone, and
``PNR_BUILD=learning`` the learning build's core alone.

Hierarchy
---------

The tile is hardened with the core inside it as a macro, rather than flat.
The core runs on one clock and holds 86 SRAM macros and some 229,000 of the
tile's 266,000 synthesized cells (``make synth``), so as a macro it closes
once in its own run, and the tile's run places only some 37,000 synthesized
cells around it. Its
pins all face the tile's router and NI, which a flat tile would have to find
again on every run. The array is then built from four copies of one tile
netlist, since each tile takes its coordinates and tree position from
straps.

Core
----

The core's die is 615.1 um square at 30% utilization, since its SRAM macros
(86,887 um\ :sup:`2`) take most of the area. Every pin is on its south edge
(``PLACE_PINS_ARGS``), which faces the tile's strip. It routes on M2 to M6
and leaves M7 to the tile, whose M7 stripes cross the core and meet its M6
power pins. An output port has no transition limit of its own, so the core's
outputs take the cells' 320 ps limit in its own run
(``pnr/core/output_limits.tcl``).

The core's own run takes its inputs to change no earlier than 400 ps after
the clock edge (``syn/chw_top.sdc``), a little less than the latency of its
clock tree (about 480 to 520 ps). With a minimum input delay of zero, its
hold repair would pad every input path by about that latency. In the tile every
input of the core comes from a register of the NI or the leaf, and the
tile's run checks hold at the core's pins through its abstract with both
clock trees in place.

Tile
----

The tile is 693.4 by 702.0 um. The core sits in its north-east corner, with
a strip of 64.8 um below it and a column of 56.2 um to its west, each on the
2.16 um grid of the rows, the sites and the M4 and M5 tracks, so the core's
pins land on the tile's tracks and the tile's pins on the array's
(``pnr/tile/config.mk``, ``pnr/tile/macros.tcl``). The five register files
of the router stand in one row at the foot of the strip, starting 21.6 um
east of the column, and the router, NI, tile agent and barrier node are
placed in the strip and the column, with the router in the south-west corner
where they meet. The column reaches the rest of the tile only through that
corner, between the core and the first register file, so the gap keeps room
for its wires.

The pins are placed by ``pnr/tile/pins.tcl``. The first 10.8 um of the
south and west edges from the south-west corner hold the barrier tree's
wires from a parent to its children. Each link's pins then share one
stretch of the edge that faces its neighbour:

==================  ================  ====================================
Pins                Edge              Stretch
==================  ================  ====================================
``node_child_*``    bottom            2.2 to 13.0 um
``parent_node_*``   left              2.2 to 13.0 um
North link          top               over the column, 15.1 to 58.3 um
East link           right             along the strip, 15.1 to 67.0 um
South link          bottom            under the column, 15.1 to 58.3 um
West link           left              along the strip, 15.1 to 67.0 um
==================  ================  ====================================

The same stretch of the opposite edge holds the neighbour's end of a link,
so every link crosses only the channel between two tiles. The tree runs
along each row and down column 0, and a tile's parent is its west
neighbour, or its south neighbour in column 0. With the parent's bus at the
corner of the west edge and the children's bus at the corner of the south
edge, the wire to an east child runs straight along the channel below the
row and the wire to a north child straight up the channel west of the
column, each about one tile long. The tile's first mesh reset stage
(``rst_mesh_stage_n``) enters on the south edge just east of the south
link, and the rest of the tree's pins and the other pins (clocks, raw
resets, straps, error count) lie on the south edge between 148 and 408 um.
The north and east links cross the tile between the router and their edge,
and the south and west links leave it at once. Each link leaves the router
from its output register. The tile's power grid runs the cells' rails and
the M5 and M6 stripes beside the core and M7 stripes over the whole tile,
which meet the core's M6 pins (``pnr/tile/pdn.tcl``).

The tile must close wherever it is placed, so its ports toward the
neighbours have budgets that two tiles share (``syn/chw_top.sdc``, the
tile's case). Each such port is timed from the mesh clock's arrival at the
register behind it: the first register that an input feeds, and the
register that drives an output. The constraints find that register by
tracing the port's fan-in or fan-out and give its clock pin as the port
delay's reference pin. Every tile is the same hard block, so the register at
the far end of a link or barrier wire sits behind the same tree, and the
port's timing follows that tree at each corner on its own. The share of the
mesh period that logic outside the tile takes at each port is:

==================================  ==============
Ports                               Outside share
==================================  ==============
North and east links, both ways     30%
South and west links, both ways     70%
Barrier outputs                     80%
Barrier inputs                      50%
==================================  ==============

A link has a north or east end in one tile and a south or west end in the
other, so the two tiles' shares of a link add up to the period. A barrier
wire keeps 30% of the period for the wire that the array runs along a row or
down column 0. The minimum delays are zero: an input may change at its own
register's edge, and hold at an input asks only for that register's hold
time. Every such path is timed whole in the array's run, setup and hold,
through the abstracts of both tiles at the same corner, and hold again with
the tiles flat (Array, below). ``make pnr`` fails a block whose final
constraints hold fewer reference pins than its floorplan's, because a step
that removed such a register would leave its port timed from the clock's
edge.

A virtual clock with the tree's latency could not stand in for the far
register. It has one latency for both corners, and the tile's tree reaches
its registers up to about 450 ps later at WC than at BC once the global
route's wires are estimated, so a hold budget fixed in the constraints
would have to cover that spread at every port.

The recovery of the tile's raw resets (``rst_mesh_n``, ``rst_core_n``) is
timed as for inputs of their domains, so the abstract has a recovery arc at
each. The array's limit of two mesh periods on the raw mesh reset into
every reset stage, and its limit on the array reset into a core's reset
synchronizer, thereby reach the stage and the synchronizer inside each
tile. Removal at these pins is left out, with its reason in the
constraints. The
arc counts from the tile's clock pin, while the array's bound leaves clock
latency out, so through the abstract the path inside a tile gets that
tile's clock latency as extra time. The array's figures therefore take the
bound from a flat timing (Array, below).

Array
-----

The array places the four tiles in a 2x2 grid by their row and column in
the mesh, with a 21.6 um channel between them, a 64.8 um margin to the west
for the host interface, the host's NI, node and leaf and the barrier root,
a 43.2 um margin to the south where the barrier tree of row 0 runs, and
10.8 um at the north and east edges (``pnr/top/config.mk``,
``pnr/top/macros.tcl``). Every router sits in its own tile by its core, and
every link crosses only the channel between two neighbours. The tiles keep
M7 for their own stripes, so the array's M8 stripes run over the whole die
and meet the tiles' M7 pins, and its cells take M1, M2, M5, M6 and M7 in the
margins and channels (``pnr/top/pdn.tcl``).

The first flop of each tile's mesh reset stage is placed in the array, one
for each tile, and takes the synchronizer's release as data. Global
placement leaves these flops beside the synchronizer that feeds them all,
but each flop's release must reach its tile and pass the tile's input logic
in one cycle, while the synchronizer's output has a whole cycle to reach the
flop. A hook after global placement therefore moves each flop just below its
tile's ``rst_mesh_stage_n`` pin, and detailed placement gives it a legal
site there (``pnr/top/stages.tcl``). Synthesis keeps the flop as a module of
its own (``chw_reset_stage``), because it would otherwise join the equal
flops of the four tiles into one (``synth_top_2x2_hard_KEEP`` in
``pnr/pnr.mk``).

Besides the worst slack of each corner, the array's figures give link hold
and the reset bound from a timing of the routed array with the four tiles
flat, each from its routed netlist and parasitics, at both corners. The
flow extracts one set of parasitics for both corners, and the flat timing
takes it as the flow's own figures do. Link hold is the worst hold slack of
the paths through the tiles' link and barrier pins, which takes in every
tile-to-tile wire and those between tile (0,0) and the host's logic. The
reset bound is the worst slack of the paths from ``rst_mesh_n`` under its
limit of two mesh periods, into the reset stages of the array and of every
tile. ``pnr/top/config.mk`` names the pins and the reset (``PNR_LINK_PINS``,
``PNR_STAGED_RESETS``), and ``pnr_top_2x2_FLAT`` in ``pnr/pnr.mk`` asks for
the flat timing. ``make pnr`` fails the array on a negative slack in either
check, on a check with no timed end, on a reset bound that reaches the
stages of fewer than all four tiles, and on a tile laid out again after the
array. The same checks through the tiles' abstracts are printed beside them
and do not decide, because the abstract gives the reset path inside each
tile that tile's clock latency as extra time.

Removal is not checked at the array's raw mesh reset, as at the tile's raw
resets, because every end of ``rst_mesh_n`` is a reset synchronizer, a stage
whose data input still holds the reset at the release, or a status
synchronizer. With removal checked, the hold repair would pad the reset's
trunk by about the clock tree's latency, and the bound into the tiles'
stages would miss.

Repair
------

The flow's slew and load repair keeps 20% of each limit in hand
(``SLEW_MARGIN`` and ``CAP_MARGIN``), because the extracted wires after
routing load a net more than the estimates that the repair works on. The
flow's last slew repair runs before its timing repair after the global route,
and would leave the buffers that the timing repair adds there unchecked, so
``pnr/post_grt.tcl`` repairs the limits once more after it. Where resizing
takes enough delay from a hold buffer that an end misses the hold margin, it
repairs hold again and checks the limits of that pass's buffers. It does not
call the hold repair otherwise, because that repair also pads ends that
already meet the margin, which lengthens input paths. ``pnr/post_cts.tcl``
repairs hold after the clock tree without the flow's cap on hold buffers.

Runs
----

All four blocks were built by one plain ``make pnr`` call on a clean clone of
commit 79fe893, after a plain ``make synth`` in the same clone (3,799 s of
wall-clock time, beside a test run on four jobs). Area counts the cells and
the macros, with the core at its full die. The run time is that of the flow
alone, and the equivalence check's time is its own.

.. list-table::
   :header-rows: 1
   :widths: 12 12 11 8 14 14 9 12 10

   * - Block
     - Cells
     - Area (um\ :sup:`2`)
     - Macros
     - WC setup / hold (ps)
     - BC setup / hold (ps)
     - Pins past a limit
     - Equivalence
     - Flow
   * - core
     - 266,703
     - 121,277
     - 86
     - +406.4 / +51.2
     - +1,268.9 / +8.8
     - 0
     - equal (227 s)
     - 958 s
   * - learning build's core
     - 400,376
     - 142,956
     - 87
     - +477.6 / +50.6
     - +1,317.5 / +14.0
     - 0
     - equal (214 s)
     - 1,250 s
   * - tile
     - 54,572
     - 408,121
     - 1 core, 5 register files
     - +19.0 / +15.2
     - +208.7 / +4.1
     - 0
     - equal (24 s)
     - 421 s
   * - 2x2 array
     - 38,228
     - 1,952,053
     - 4 tiles
     - +210.6 / +52.7
     - +851.7 / +24.8
     - 0
     - equal (36 s)
     - 454 s

Every net of every block is routed with no router violation, and every block
meets setup and hold at both corners.

The array's flat timing, with the four tiles from their routed netlists and
parasitics, gives:

=====================================  ==============  ==============
Check                                  WC              BC
=====================================  ==============  ==============
Link hold, 11,978 ends                 +105.4 ps       +58.3 ps
Raw mesh reset into every reset stage  +1,553.9 ps     +2,239.4 ps
=====================================  ==============  ==============

Link hold covers every tile-to-tile link and barrier wire and the wires
between tile (0,0) and the host's logic (its west link and its barrier
wires). The reset bound's 14 ends include the first flop of each tile's
mesh reset stage in the array and the second inside each tile. Through the
tiles' abstracts the same checks give +106.7 and +59.2 ps for link hold and
+1,776.7 and +2,359.1 ps for the reset bound.

``make netlist-smoke`` ran the routed 2x2 array (the array's routed netlist
with the routed tile and core inside) from X in the simulator through the
directed ``top_multicast`` case, compared it with the model and checked that
every control output of the top is known after reset, in the same clone
after the layout. It passed in 302 s (3 steps, 9 neurons fired, 6 output
spikes, 52,589 mesh cycles).
