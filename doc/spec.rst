=========================
Cahow-SNN specification
=========================

Cahow-SNN is a spiking neural network array built as a mesh of tiles. Each tile
holds one neuromorphic core with 1,024 leaky integrate-and-fire neurons, and a
router that moves single-flit packets between the tiles. The product is an 8x8
mesh, so 64 cores and 65,536 neurons. The mesh dimensions are the top-level
parameters ``MESH_X`` and ``MESH_Y`` (2 to 16 each), and ``LEARNING`` selects
the learning build, which adds trace state and the learning engine and changes
nothing else.

Time advances in global timesteps. In every step each core integrates the
spikes delivered to it, updates its neurons and emits new spikes, and the next
step starts only when every spike of the step has landed. Results are
bit-exact and do not depend on clock ratios, network timing or backpressure.
What is seen at the ports and registers is specified in the
`Interface <interface.rst>`_ document, and the asynchronous crossings in
`Clock-domain crossings <crossings.rst>`_.

All formats come from the shared package ``chw_pkg``. Bit ranges below are
given for the packed structs as declared there, with the first declared field
at the most significant end.

Architecture
============

Block diagram
-------------

::

   host clock           mesh clock (~600 MHz)                    core clock i (~400 MHz)
  +------------+      +----------------------------------+      +---------------------------+
  | AXI4 slave |      | tile (x, y)                      |      | core                      |
  | AXI-S in   |==NI==| router (0,0) W    router <--L--> NI=====| inbox -> synapse engine   |
  | AXI-S out  |      |   N E S W links to neighbours    |      |  -> dendritic accumulators|
  | registers  |      |   barrier node -- tree wires     |-hs---|  -> 8 LIF lanes -> emitter|
  | run, irq   |-hs---|   barrier root at (0,0)          |      | sequencer, mgmt engine    |
  +------------+      +----------------------------------+      +---------------------------+
   == asynchronous FIFO (Gray pointers)        -hs- four-phase bundled-data handshake

Each tile has a router, the mesh side of its network interface (NI) with the
tile management agent, and a barrier node, all in the mesh clock. The core and
the core side of its NI run in the core's own clock. The host interface has its
own clock and is attached to the west port of router (0,0), which would
otherwise face the edge of the mesh.

Units
-----

================================  ==============================================  ========================
Unit                              Modules                                         Clock domain
================================  ==============================================  ========================
Router                            ``chw_router``                                  mesh
Network interface                 ``chw_ni`` (core and host roles)                mesh and core, or host
Tile management agent             ``chw_tile_mgmt``                               mesh
Timestep barrier                  ``chw_barrier_node``, ``_root``, ``_leaf``      mesh, leaf on both sides
Inbox                             ``chw_inbox``                                   core
Synapse engine                    ``chw_synapse_engine`` and its submodules       core
Dendritic accumulators            ``chw_dendrite_acc``                            core
Neuron lanes                      ``chw_neuron_lanes``, ``chw_lif_lane``,         core
                                  ``chw_post_traces`` (learning build)
Spike emitter                     ``chw_spike_emitter``                           core
Core sequencer                    ``chw_core_seq``                                core
Management engine                 ``chw_mgmt_engine``                             core
Host interface                    ``chw_host_if``                                 host
Learning engine                   ``chw_learning_engine`` (learning build)        core
Integration                       ``chw_core``, ``chw_tile``, ``chw_mesh``,       all
                                  ``chw_top``
================================  ==============================================  ========================

Coordinates and numbering
-------------------------

Tile (x, y) has x growing east and y growing north, so tile (0,0) is the
south-west corner and the host sits on its west port. Port E of a router leads
to x+1 and port N to y+1. Core index ``i = y * MESH_X + x`` selects
``clk_core[i]`` and ``rst_core_n[i]`` at the top. Inside a core, neuron n is
updated by lane ``n mod 8`` at row ``n div 8`` of its state bank, and its
accumulator slots sit in bank ``(n + n div 8) mod 8`` at the same row.

Router ports are numbered L=0, N=1, E=2, S=3, W=4 (``chw_port_e``), and bit i
of every port mask is port i.


Timestep semantics
==================

Steps and runs
--------------

After an array reset the step counter is 0 and no step has run. The host
starts a run of N steps, and the barrier root releases steps s0+1 to s0+N in
turn, where s0 is the last step completed (0 at first). The run ends when the
last of them closes: the root then sends a stop instead of a release. A run
can also be stopped early by the host, and it is aborted by a reset of the mesh.

Phases
------

Step s at a core has three phases, always in this order:

1. Integrate. The spikes delivered during step s-1 are taken from the inbox
   in ascending axon order and pushed through the synapse engine into the
   dendritic accumulators, at slot ``(s + delay) mod 16``.
2. Update. The eight lanes sweep all 1,024 neurons. Each lane reads and clears
   slot ``s mod 16`` of its neuron and records a spike if the neuron fires.
3. Emit. This runs alongside update. The emitter turns each fired neuron into
   up to four flits.

In the learning build an end-of-epoch sweep follows emit in the last step of
each epoch (see `Learning engine`_).

A core reports done for step s when update and emit have finished and every
flit it emitted has been taken by its NI. Step s closes when every participant
is done and every spike flit of step s has been accepted by its destination.
The root then releases step s+1. Spikes injected by the host during step s
behave exactly like spikes emitted by a core in step s.

Parity
------

Every spike flit carries the parity of the step in which it was emitted (or
injected), ``s[0]``. The mesh side of each destination NI takes from the router
only spike flits of the step its tile's barrier node is in. A flit of step s+1
can exist only after the root released s+1, which happens only after every
step-s flit was taken, so a flit of the other parity is always early. It waits
at the head of the NI's spike buffer on the mesh side, keeping its credit,
until the release reaches that tile. Early flits hold spike channel 0 on that
one link only until then.

The inbox has two buffers, selected by the flit's parity. Integrate of step s
reads the buffer of parity ``(s-1)[0]``, which holds the spikes emitted in step
s-1, and clears it behind the walk. It starts only after the inbox has accepted
as many flits of that parity as the mesh side delivered, a number that arrives
with the release, so a flit still inside the crossing when the release arrives
is never missed.

Delay slots
-----------

Each neuron has a ring of 16 accumulator slots of 16 bits. A synapse event of a
spike integrated at step s with delay d (0 to 15) is added into slot
``(s + d) mod 16``, and update of step t reads and clears slot ``t mod 16``.
Because integrate of step s finishes before update of step s starts, a delay of
0 takes effect in the same step it is integrated, and a delay-15 spike
integrated at step s and a delay-0 spike integrated at step s+15 land in the
same slot and are both summed before update reads it at step s+15.

For example, a spike emitted by a core in step 7 is delivered during step 7,
integrated at step 8, and with delay 2 it reaches the target's membrane in the
update of step 10.

Inbox order and the collision rule
----------------------------------

The accumulators saturate, and saturating addition is not associative, so the
order of adds into one slot must never depend on timing. It is fixed by
construction:

* The inbox is walked in ascending axon order.
* Each axon's synapse list is produced in list order.
* Each accumulator bank applies its events in the order the synapse engine
  produced them.

No timing-dependent arbitration sits on this path, and management accesses can
delay it but never reorder it.

An axon receives at most one spike per step. A second flit to the same axon
and parity buffer before that buffer is walked is a collision. It is counted in
the core's collision counter (``CCNT_COLLISIONS``), and the inbox keeps the
larger of the two payloads. A binary spike (payload 256) therefore beats any
graded one, and the result does not depend on the arrival order. Note that the
larger payload wins even for signed weights, where it may give the smaller
contribution.


Formats
=======

Flit
----

Every packet is one flit of 106 bits (``chw_flit_t``). The message class is the
virtual channel the flit travels on, never a field.

=========  ==========  =============================================================
Bits       Field       Meaning
=========  ==========  =============================================================
105:95     ``route``   ``chw_route_t``
94:0       ``body``    class body, zero-extended to 95 bits
=========  ==========  =============================================================

====  ==============================  =================================================
VC    Class                           Body
====  ==============================  =================================================
0     spike                           ``chw_spike_t`` in bits 21:0
1     management request              ``chw_mgmt_req_t`` in bits 94:0
2     management response             ``chw_mgmt_rsp_t`` in bits 77:0
====  ==============================  =================================================

Route (``chw_route_t``, 11 bits):

=====  =========  ==================================================================
Bits   Field      Meaning
=====  =========  ==================================================================
10     ``mcast``  1: ``id`` is a multicast group. 0: ``id`` is a ``chw_dest_t``
9:0    ``id``     group (0 to 1,023) or unicast destination
=====  =========  ==================================================================

Unicast destination (``chw_dest_t``, 10 bits):

=====  =========  ==================================================================
Bits   Field      Meaning
=====  =========  ==================================================================
9      ``spare``  written 0, ignored by the routers
8      ``host``   1: the host port, which exists only at (0,0) west
7:4    ``y``      tile row
3:0    ``x``      tile column
=====  =========  ==================================================================

Spike body (``chw_spike_t``, 22 bits):

======  ===========  ===============================================================
Bits    Field        Meaning
======  ===========  ===============================================================
21      ``parity``   ``s[0]`` of the step the spike was emitted in
20:9    ``axon``     input axon at the destination core (0 to 4,095)
8:0     ``payload``  0 to 255 graded, 256 binary, 257 to 511 not produced
======  ===========  ===============================================================

A payload above 256 is never produced by the array. One injected by the host
is integrated as given (the contribution rule below covers it).

Management request (``chw_mgmt_req_t``, 95 bits):

======  ==============  ============================================================
Bits    Field           Meaning
======  ==============  ============================================================
94      ``generation``  host generation, toggles at each host reset
93:91   ``tag``         transaction tag (eight in flight)
90:89   ``op``          0 read, 1 write, 2 and 3 reserved (answered as an address error)
88:72   ``addr``        64-bit word address inside the tile's 1 MiB window
71:64   ``strobe``      byte enables of a write, bit k for data bits 8k+7:8k
63:0    ``data``        write data
======  ==============  ============================================================

Management response (``chw_mgmt_rsp_t``, 78 bits):

======  ==============  ============================================================
Bits    Field           Meaning
======  ==============  ============================================================
77      ``generation``  copied from the request
76:74   ``tag``         copied from the request
73:72   ``status``      ``chw_mgmt_status_e``, see below
71:68   ``src_y``       tile that answered, filled in by the NI mesh side
67:64   ``src_x``
63:0    ``data``        read data, 0 for a write or an error
======  ==============  ============================================================

=====  ==================  ==========================================================
Code   Status              Meaning
=====  ==================  ==========================================================
0      ``MGMT_OK``         done
1      ``MGMT_ERR_ADDR``   the word address names nothing in this build, or op is reserved
2      ``MGMT_ERR_CORE``   the core is in reset or disabled, or reset while holding the request
3      ``MGMT_ERR_ABORT``  reserved, never sent
=====  ==================  ==========================================================

A request cut off by a mesh reset gets no response from the array. The host
interface answers its AXI beat with SLVERR itself.

Management requests go only from the host to tiles, with route
``{mcast 0, dest {host 0, x, y}}``. Responses go only to the host, with route
``{mcast 0, dest {host 1, x 0, y 0}}``.

Router link
-----------

A link between two routers, or between a router and an NI mesh side, carries
``valid``, ``vc`` (2 bits) and a flit each cycle, and a credit return per VC as
one pulse per freed buffer slot. A sender holds one credit counter per VC,
initialized to the depth of the receiver's buffer for that VC, and sends only
with a credit. Router input buffers are 4 deep for spikes and 2 deep for each
management class. NI buffers toward the core are 16 deep for spikes and 4 deep
for management.

Outbound spike at the core side of an NI
----------------------------------------

The emitter hands the NI a ``chw_out_spike_t`` (42 bits). The destination count
travels with the flit through the outbound crossing but not into the network.

======  ==========  ================================================================
Bits    Field       Meaning
======  ==========  ================================================================
41:33   ``dcount``  destinations this flit will reach (1 for a unicast)
32:22   ``route``   ``chw_route_t``
21:0    ``spike``   ``chw_spike_t``
======  ==========  ================================================================

Barrier leaf record and release
-------------------------------

Leaf record (``chw_leaf_rec_t``, 65 bits), published by a participant:

======  ========  ==================================================================
Bits    Field     Meaning
======  ========  ==================================================================
64:33   ``step``  the step the participant is in
32      ``done``  the participant has finished that step
31:0    ``sent``  spike flits the participant handed to its NI in that step
======  ========  ==================================================================

Release (``chw_release_t``, 79 bits), handed by a barrier node to its leaf:

======  ================  ==========================================================
Bits    Field             Meaning
======  ================  ==========================================================
78:75   ``learn_epoch``   epoch length E held by the root when it sent this release or stop, 0 in the inference build
74:67   ``learn_reward``  reward factor held by the root at the same moment, 0 in the inference build
66:65   ``kind``          0 release, 1 stop, 2 and 3 reserved (never sent)
64:33   ``step``          release: the new step s+1. Stop: the step s just completed
32:1    ``delivered``     spike flits of step s written into this participant's FIFO
0       ``enabled``       the core enable in force from this boundary on
======  ================  ==========================================================

Synapse memory
--------------

The synapse SRAM holds 128 KiB as 16,384 words of 64 bits, built as 4,096
rows of 256 bits. Row r holds words 4r to 4r+3, with word 4r at bits 63:0. The
memory is a bitstream: synapse bit address b (20 bits) is bit ``b mod 64`` of
word ``b div 64``. A field of width w at bit address b has its bit i at
address b+i, so fields are stored least significant bit first and may cross
word and row boundaries.

Input axon entry (``chw_axon_entry_t``, one 64-bit word per axon):

======  ==========  ================================================================
Bits    Field       Meaning
======  ==========  ================================================================
63:54   ``spare``   written 0, ignored
53      ``valid``   0: a spike to this axon has no effect
52:45   ``groups``  groups in the list, 0 to 255, 0 meaning an empty list
44:25   ``start``   bit address of the list in the synapse memory
24:0    ``desc``    descriptor of the first group (``chw_group_desc_t``)
======  ==========  ================================================================

Group descriptor (``chw_group_desc_t``, 25 bits):

======  ===============  ===========================================================
Bits    Field            Meaning
======  ===============  ===========================================================
24:14   ``count``        entries in the group, 0 to 2,047
13:11   ``weight_w_m1``  weight field width minus 1 (width 1 to 8)
10:8    ``delay_w``      delay field width, 0 to 4. Codes 5 to 7 are reserved and act as 4
7       ``is_signed``    1: the weight field is two's complement
6:4     ``exponent``     left shift of the weight, 0 to 7
3:0     ``base_delay``   delay added to every entry's delay field
======  ===============  ===========================================================

A list is its groups back to back, starting at ``start``. The first group's
descriptor is in the axon entry and is not in the stream. Every later group
starts with its 25-bit descriptor in the stream, followed by its entries. A
group may have a count of 0, in which case the next descriptor follows at once.
Lists need not start on any boundary, and a list may share words and rows with
its neighbours.

An entry is one number of ``10 + delay_w + weight_w`` bits (11 to 22), stored
LSB first:

=========================================  ==========  ============================
Bits of the entry                          Field       Meaning
=========================================  ==========  ============================
9:0                                        ``target``  neuron in this core
``9+dw`` : 10                              ``delay``   absent when ``delay_w`` is 0
``9+dw+ww`` : ``10+dw``                    ``weight``  weight field
=========================================  ==========  ============================

Here ``dw`` is the effective delay width and ``ww = weight_w_m1 + 1``.

As an example, take an axon entry with ``start`` = 100 and a first group of
two entries with 3-bit unsigned weights, 2-bit delays, exponent 1 and base
delay 4. Each entry takes 15 bits, so the entries sit at bit addresses 100 and
115, and the list ends at bit 130, inside word 2 of row 0. An entry holding
target 5, delay field 3 and weight field 6 has the value
``5 | 3 << 10 | 6 << 12`` = 0x6C05, its weight value is 12 and its delay 7.

Weight and delay decode
-----------------------

The weight value is the field, sign-extended when ``is_signed`` is set and
zero-extended otherwise, to 16 bits, then shifted left by ``exponent``. It
always fits 16 bits signed (the extremes are -128 x 128 = -16,384 and
255 x 128 = 32,640).

A spike with payload p (9 bits, 256 for binary) contributes

  ``contribution = sat16(trunc0(value * p / 256))``

where the product is kept at full width and divided by 256 truncating toward
zero (for a negative product, ``-((-product) >> 8)``). A binary spike therefore
contributes exactly the weight value.

The delay is ``min(base_delay + delay_field, 15)``, and the event goes to slot
``(s + delay) mod 16`` of the target neuron when the spike is integrated at step
s.

Synapse event
-------------

The synapse engine hands the accumulators up to four ``chw_syn_event_t`` per
cycle (30 bits each): ``neuron`` at 29:20, ``slot`` at 19:16, and the signed
16-bit contribution ``value`` at 15:0.

Output axon target
------------------

Each neuron has four targets (``chw_target_t``, 32 bits each):

======  ===========  ===============================================================
Bits    Field        Meaning
======  ===========  ===============================================================
31:23   ``dcount``   destinations of this target, 0 meaning no target
22      ``unicast``  1: ``dest`` is a ``chw_dest_t``. 0: ``dest`` is a multicast group
21:12   ``dest``     group or destination
11:0    ``axon``     axon at every destination core
======  ===========  ===============================================================

For a multicast target, ``dcount`` must equal the number of destinations the
group's tree reaches (cores and the host port). For a unicast target any
non-zero ``dcount`` means one destination and is counted as 1.

Neuron state
------------

One 64-bit word per neuron (``chw_neuron_state_t``), the same in both builds:

======  ==============  ============================================================
Bits    Field           Meaning
======  ==============  ============================================================
63      ``spare``       written 0, kept 0 by update
62:61   ``pop``         stack entries the neuron joins (0 to 3), never changed by update
60      ``push``        1: the neuron pushes its result, never changed by update
59:56   ``profile``     profile number, never changed by update
55:48   ``refractory``  steps of refractory period left
47:24   ``voltage``     membrane voltage v, signed 24 bits
23:0    ``current``     synaptic current u, signed 24 bits
======  ==============  ============================================================

Profile
-------

Sixteen profiles per core, two words each (``chw_profile_lo_t``, then
``chw_profile_hi_t``):

====  ======  =======================  ===============================================
Word  Bits    Field                    Meaning
====  ======  =======================  ===============================================
lo    63:52   ``decay_current``        du, 0 to 4,095
lo    51:40   ``decay_voltage``        dv, 0 to 4,095
lo    39:16   ``bias``                 signed 24 bits, added to v every active step
lo    15:8    ``refractory_period``    steps held after a spike, 0 to 255
lo    7:6     ``reset_mode``           0 zero, 1 subtract, 2 none, 3 zero (same as 0)
lo    5       ``graded``               1: graded payload. 0: binary (256)
lo    4:0     ``payload_shift``        right shift of the graded payload, 0 to 31
hi    63:31   ``spare``                written 0, ignored
hi    30      ``learn_from_root``      learning build: take the tree root's post word. Inference build: stored and read back with no effect
hi    29:28   ``fire_join``            0 none, 1 AND, 2 OR, 3 none (same as 0)
hi    27      ``voltage_join``         1: add the popped voltages into v
hi    26:24   ``join_shift``           arithmetic right shift of each popped voltage
hi    23:0    ``threshold``            signed 24 bits
====  ======  =======================  ===============================================

The tree fields (``pop`` and ``push`` in the state, the join fields and
``learn_from_root`` in the profile) are described under `Dendritic trees`_. With
``pop`` and ``push`` 0 a neuron is a point neuron, and the join fields change
nothing.

Multicast table
---------------

Each router has a 1,024-entry table of ``chw_mcast_entry_t`` (6 bits:
``valid`` at bit 5, ``mask`` at 4:0), kept as 128 rows of eight entries. Group g
is entry ``g mod 8`` of row ``g div 8``, at bits ``6k+5 : 6k`` of the row.

Host stream beats
-----------------

The host's AXI4-Stream beats are 64 bits, with the beat kind at 63:62 (0 spike,
1 end of step, 2 and 3 reserved). Their fields are listed in the
`Interface <interface.rst>`_ document.


Network
=======

Router
------

The router has five ports (L, N, E, S, W) and three virtual channels, one per
class, and a flit never changes channel. All packets are single flits, so VC
allocation is only a credit check on the same channel downstream. Each input
has one FIFO per VC.

A unicast hop takes two cycles at zero load. In the first cycle the head
flit's route is computed and switch allocation runs, and in the second the flit
crosses the switch and the link into the next input FIFO. A multicast flit
looks its group up in its input's own copy of the table in a stage of its own
as it arrives, and the mask is stored beside the flit, so a multicast hop takes
three cycles at zero load.

Switch allocation is separable and input-first, with a rotating-priority
arbiter at each stage. Each input picks one VC among its eligible ones, and
each output then picks one input among those requesting it. A VC is eligible
when its head flit is dropped, or had a credit for at least one of its
requested outputs without counting the sends granted in the previous cycle.
Such a send is counted one cycle late, so an input can pick a VC whose only
credited outputs have just lost their last credit. The output stage sees the
exact credits, so that input then wins no output, dequeues nothing and keeps
its VC priority for the next cycle. This can cost an input one cycle after
such a send, and only when another of its VCs was eligible. A multicast flit
keeps a residual mask. Each granted output is cleared from it, one input can
drive several outputs in the same cycle, and the flit leaves its FIFO when the
residual mask is empty. A credit returns one cycle after a dequeue, except
that the local input holds its credits back while a table read has waited too
long (see `Tile management agent`_).

Allocation has the first cycle of a hop to itself, so its path is kept short.
It starts only from flops: each VC's eligibility, residual mask and drop flag,
and a credit flag per output and VC. Each arbiter keeps its rotating priority
as a registered mask, from which the order of every pair of requesters is
decoded ahead of the requests, so a grant is about two gates deep and no adder
lies on the path. A head leaves its FIFO when none of its requested outputs
lacks a credit or went to another input, which is read from the output
arbiters' passed-over flags. The late pops and grants then reach only a few
flops and the switch:

* Each input registers its eligibility, residual mask and drop flag for the
  next cycle. Their next values are formed for the kept head, for the stored
  entry behind a popped head and for an arriving entry, and the pop picks one
  at the end of the cycle. An arriving unicast flit's eligibility comes from
  the same compares as its route and from its own VC's credit flags, so the
  link gains only a few gates.
* The switch sits ahead of the output registers, which drive the links. Each
  input first takes the head flit of the VC it was granted, whose grant comes
  early from the registered eligibility, and each output then picks one of the
  five inputs by its own grant. A link therefore leaves the tile straight from
  a flop and keeps the whole of its share of the period (Implementation,
  Tile).
* The FIFO's read pointer takes a pop one cycle late, from a registered popped
  flag, and while the flag is set the head is the entry after the pointer. The
  error flags of the entry at the pointer and of the one after it are kept in
  registers, and the flag picks one. The count is the difference of the
  pointers, so the pop itself only reaches the popped flag and the next head
  valid flag.
* An output's credit count takes a send one cycle late, from the registered
  grant, so a grant only picks the next credit flag.
* The FIFO writes the free slots at its write pointer in every cycle, pushed or
  not, so their wide load enables come from the pointers and not from the link
  or the lookup stage. The slot of the previous cycle's pop counts as free,
  because its flit is already in an output register and the read pointer
  passes it at the same edge. The error flag registers and the lookup stage's
  flit also load in every cycle.
* A flit on the link arrives late in the cycle, so it selects only the write
  pointer's step and the next head valid flag. Every other select of the FIFO
  comes from its count and the lookup stage's register.
* The count of credits that the local input holds back takes the last cycle's
  dequeue and return from flops.

Router targets
~~~~~~~~~~~~~~

Under uniform random unicast traffic on a 4x4 mesh the routers accept 0.4 or
more flits per node per cycle with nothing lost, and a unicast hop takes 2
cycles at zero load. These are measured on a mesh of routers with sources and
sinks in the mesh clock by ``make test``, test ``router_mesh``:

==========================================  =========  =======================================
Figure                                      Target     Measured
==========================================  =========  =======================================
accepted throughput, flits/node/cycle       >= 0.4     0.580 (Verilator), 0.583 (simulator)
zero-load unicast hop, cycles               2          2.00
zero-load multicast hop, cycles             3          3.00
==========================================  =========  =======================================

Accepted load equals offered load up to 0.5 flits per node per cycle and
saturates at about 0.58, and no flit is lost at any load.

Unicast routing
~~~~~~~~~~~~~~~

At router (cx, cy), a unicast flit to ``dest {host, y, x}`` leaves on:

* E if x > cx, W if x < cx,
* otherwise N if y > cy, S if y < cy,
* otherwise W when ``host`` is 1 (the host port, only at (0,0)), else L.

A unicast flit whose destination is outside the mesh (x >= ``MESH_X`` or
y >= ``MESH_Y``, or ``host`` = 1 with a tile other than (0,0)) is off-mesh. It is
dropped whole by the first router it enters and counted in ``RCNT_OFF_MESH``.
So is a unicast flit whose route would send it back out of the port it
entered by. Between tiles that route X then Y this cannot happen, so in a
running array it is only a flit that enters router (0,0) from the host port
addressed to the host port. A single router driven on its own links can see
it from any neighbour port.

Multicast routing
~~~~~~~~~~~~~~~~~

The table entry of the flit's group gives the output mask at this router. An
entry with ``valid`` = 0 is an unprogrammed group: the flit is dropped whole and
counted in ``RCNT_UNPROGRAMMED``. Trees follow X then Y, and a mask is legal at
router (cx, cy) for a flit that arrived on port p only when all of these hold:

* The mask is not empty.
* It has no output back on the port the flit arrived on (no U-turn). This
  covers the host port, so a flit from the host may not request W. A flit
  from L may include L, so a tree may deliver to the source core itself.
* A flit that arrived on N or S requests neither E nor W, except W at (0,0),
  which is the host port and may be requested from any other input.
* It requests no port toward a missing neighbour. These are W at x = 0 except
  at (0,0), E at x = ``MESH_X`` - 1, S at y = 0 and N at y = ``MESH_Y`` - 1.

A flit with an illegal mask is dropped whole and counted in
``RCNT_ILLEGAL_MASK``. No copy of it leaves the router.

The destination count of a multicast target is the number of L outputs in its
tree plus 1 if the tree reaches the host port.

Drops and the barrier
~~~~~~~~~~~~~~~~~~~~~

A dropped flit's expected deliveries never arrive, so its step cannot close.
The barrier watchdog reports the hang, and the host recovers with an array
reset. Every drop also increments the array's error count and raises the error
interrupt (see the `Interface <interface.rst>`_ document).

Deadlock freedom
~~~~~~~~~~~~~~~~

The network is free of deadlock because packets are single flits, routes and
trees follow X then Y, each class has its own channel and every sink drains.
The host always accepts responses because it never has more requests
outstanding than response slots, and a management engine takes a request only
when it has room to queue the response. Early spikes block VC 0 at one input
only until the release reaches that tile.

Network interface
-----------------

Each core's NI has one asynchronous FIFO per class and direction: spikes and
requests toward the core, spikes and responses toward the mesh. The spike FIFOs
are 16 deep, because the credit loop through a crossing is 8 to 11 mesh cycles,
and the management FIFOs 4 deep. The host's NI is the same module with a role
parameter: requests go toward the mesh and responses toward the host, and it has
no tile management agent. The FIFOs and their reset rules are described in
`Clock-domain crossings <crossings.rst>`_.

The mesh side speaks credits to its router. It takes a spike flit into its
inbound path only when the flit's parity equals that of its tile's current
step, and holds an early flit at the head of its own spike buffer without
returning its credit. It
keeps the barrier counts of its participant (see `Counts`_). While its
participant is in reset or disabled, it still takes spike flits of the current
parity from the router, drops them and counts them as received and in the tile's
drop counter (``TCTL_DROP_SPIKES``).

The mesh side writes its own tile coordinates into ``src_x`` and ``src_y`` of
every response it sends.

The mesh side sends one flit a cycle toward the router, on a VC that holds a
credit, with rotating priority among the VCs, so a VC that keeps a flit ready is
passed over by at most two grants. At 1:1 the core's NI takes one spike per core
cycle from the core and delivers one per core cycle to it. ``make test``, test
``ni_rate_1_1``, measures 1.000 flits per core cycle both ways (target 1.0, both
simulators).

Tile management agent
---------------------

The tile management agent sits on the mesh side of each core's NI. A request
whose word address is ``WIN_ROUTER`` (0x1E000) or above is served by the agent
in the mesh clock: the multicast table, the router counters and the tile
control words. A write to a router counter or to a read-only tile control word
is answered with ``MGMT_OK`` and changes nothing, and an undefined word of the
router blocks is answered with ``MGMT_ERR_ADDR``. Any other request goes to the
core, unless the core is in reset or its written enable (bit 0 of
``TCTL_CORE_ENABLE``) is 0, in which case the agent answers it with
``MGMT_ERR_CORE`` and counts it in ``TCTL_DROP_REQUESTS``. We use the written
enable rather than the one in force, so whether a request is refused follows
the host's own last write and never depends on when a release reaches the tile.

After a core reset the crossing takes some core cycles to reopen. The NI brings
the core's own reset state into the mesh clock through a synchronizer, so the
agent can tell a core held in reset from one whose crossing is still reopening.
A request to an enabled core in the second case waits at the head of the
request buffer until the crossing has reopened, rather than being refused, so
an access right after the reset is served.

The agent tracks the requests outstanding at the core. When the core resets,
it answers each of them with ``MGMT_ERR_CORE``, and a response the core would
have sent for them can no longer arrive because the crossing is flushed.

The agent's table writes leave the NI through a register, one mesh cycle
after the agent makes them. A table write whose strobe covers bytes 5:0 (the
48 used bits of the row) replaces the row in all five input copies at once. A lookup in the same cycle
as a write to its row sees the new row. A table read (a management read, or
the read half of a write with a partial strobe) uses the local input's copy,
and its data comes one cycle after it is accepted.

The read is accepted at once unless a flit is held in the local input's skid
register, which happens after an earlier read took the copy in a cycle with a
flit on the link. The held flit keeps the input one cycle behind its link until
the link has an idle cycle. After a read has waited 8 cycles, the local input
holds back the credits it returns, so the NI runs out of credits within the
8 it can hold (4 spike and 2 for each management VC), the link goes idle for a
cycle and the read is accepted. A read is therefore accepted within 8 + 8 + 3 =
19 cycles of being asked for, and its data comes at most 20 cycles after the
request. The held credits are returned one a cycle per VC once the read is
taken. Test ``router_table_read_bound`` checks the bound under a flit on the
local link in every cycle that has a credit.

The agent merges its own responses with the core's into VC 2, taking them in
turn while both wait.


Timestep barrier and termination
================================

The barrier decides when a step has ended. It is a reduction tree on dedicated
wires in the mesh clock: node (x, y) with x > 0 reports to (x-1, y), node
(0, y) with y > 0 reports to (0, y-1), and the root is at (0,0), where the
host's leaf also joins. The tree is ``(MESH_X - 1) + (MESH_Y - 1)`` hops deep.

A sample or release going down passes one register per hop, the parent's
output register. An answer going up passes two, the child's running sum and
the parent's input register. The parent adds a child's answer into its own
running sum one cycle after it arrives, so the wires between two tiles end
in a flop. The input register holds an answer for that one cycle and 0 in
every other cycle, so the node adds both input registers to its running sum
in every cycle, with no choice of child ahead of the adder. A node answers in
the cycle after its last addition, or one cycle after the sample if it has no
children. Each tile learns from two
straps whether it has an east and a north child, so one tile netlist serves
every place in the array.

Each sum travels up the tree as four partial sums of 17 bits, one for each
byte of the counts, so an answer is 68 bits wide and no adder in a node is
wider than 17 bits. No partial sum can wrap, because it adds at most 257
values of 8 bits. Only the root combines them into the 41-bit total, the sum
of partial sum k times 2^(8k). For example, a tile whose expected count is
0x0000_01FF answers 0x01 in partial sum 1 and 0xFF in partial sum 0, and a
second such tile makes them 0x02 and 0x1FE, which the root combines into
0x2 * 2^8 + 0x1FE = 0x3FE.

The protocol is model-checked on a 2x2 mesh with the host. The model, what it
leaves out and what it found are described in
`Termination model <termination_model.rst>`_.

Counts
------

The counts live on the mesh side of each NI in 32-bit counters, cleared when a
release or stop reaches that tile:

=============  =====================================================================
Count          Increments by
=============  =====================================================================
expected       the destination count of each spike flit that leaves the outbound FIFO toward the router in this step
drained        1 for each spike flit that leaves the outbound FIFO toward the router in this step
received       1 for each spike flit of the tile's current parity taken from the router, whether written into the inbound FIFO or dropped because the participant is in reset or disabled
delivered      1 for each of those written into the inbound FIFO since the participant's crossing last reopened
=============  =====================================================================

Emitted flits carry their target's 9-bit destination count, a unicast counts 1,
and a host spike beat carries its own count.

Received and delivered count a flit one mesh cycle after it leaves the NI's
input buffer, because the decision to take it settles late in the cycle. The
lag can only make a sampled received sum smaller, so it never closes a step
early. Expected and drained likewise count a flit one mesh cycle after it
leaves the outbound FIFO. While such a flit is not yet counted, the NI tells
the node, which does not count its tile as done in that cycle. A sample that
latches done therefore latches the same expected count as an immediate
counter would give, also for a participant that went into reset just after
the flit left. Each 32-bit count is kept as two 16-bit halves, and the high
half takes the carry of the low half one cycle later, so for that cycle the
count reads 2^16 low. A pending carry of expected or drained also holds the
tile's done flag, a pending carry of received only makes a sampled sum
smaller, and no delivery comes close enough to a release for a carry of
delivered to be pending when the node latches it. For a participant that is not in reset or disabled, drained
equal to sent already implies it. No flit is taken or drained in the cycle of
a release or the cycle before it, so the lag never carries a count across the
clear.

Leaves
------

Each participant (each core, and the host) publishes its leaf record
``{step, done, sent}`` across a four-phase handshake continuously: as soon as
one transfer completes, the next starts with the current values. The barrier
node counts its tile as done at step s only while no release is waiting at the
node for its leaf (the release handshake is idle), and then when one of these
holds:

* the participant is in reset,
* the participant is disabled (core enable in force is 0), and it was given
  no release of step s or the latest record the node holds has ``step`` = s
  and ``done`` set,
* the latest record the node holds has ``step`` = s, ``done`` set and
  ``drained`` equal to ``sent``.

The drained check closes the race between the last flit and the done flag,
which cross through different synchronizers. A disabled core reports done
for step s only once it has taken the release of s and ended its discard
walk, and the record condition keeps each step open until then, at any clock
ratio. The release crossing holds a release at each of its ends, so without
that condition a disabled core slower than the mesh could fall two releases
behind the root, and a core enabled while behind would walk away the flits of
the new step. A participant in reset is given no release, so it still counts
as done at once, and so does a core that left reset during the step.

The first release of a run is sent without a round, so it can reach the node
while the core still walks after the stop of the previous run. The node then
hands it to the crossing, which holds it behind the stop, and the core takes
it once that walk has ended. Its flits carry the other parity from the buffer
that walk clears.

Rounds
------

The root runs rounds without pause: a new round starts as soon as the previous
one returns. A round sends a sample token down the tree. Each node latches
``{done, expected, received}`` of its tile as the token passes, waits for its
children's sums, adds its own and passes the result up. The root closes step s
when two consecutive rounds both show every participant done at step s, the sum
of expected equal to the sum of received, and the same sums in both rounds.

Once every participant is done, nobody injects again in step s, so the
expected sum is final. Received counts only step-s flits because of the parity
rule, so a sampled received sum never exceeds the true one, and equality means
every flit has landed. Note that a tile, once done, stays done for the rest of
the step, and done requires drained to equal sent, so a single round that sees
every participant done with equal sums already proves that every flit landed.
The termination model confirms that the second round never changes the
result. We keep two rounds because the requirements ask for them, and they
guard against faults the model does not contain, such as a done flag that
falls back.

The root adds the two answers' partial sums in the cycle after both have
arrived and combines them in pairs in the next cycle. In the cycle after that
it registers the 41-bit totals in pieces: the low 16 bits of the low pair, an
11-bit middle sum with its carry, and the top 14 bits both as they are and
plus one. In the next cycle the carry picks the top bits, and the root
compares the totals and registers the whole close decision. The step closes
in the cycle after that. The totals cannot wrap on the largest mesh.

Release and stop
----------------

When step s closes, the root broadcasts a release of step s+1, or a stop when
the run count is used up or the host asked for a stop. At each node the release
does the following, in this order:

1. The tile switches to step s+1, and with it the accepted parity.
2. A pending core-enable change takes effect.
3. The node latches the delivered count of step s for its leaf and clears the
   tile's counters.
4. The node hands the release record to its leaf by four-phase handshake. For
   a release, ``step`` is s+1. For a stop it is s. The epoch length and reward
   travel down the tree with the release, so every leaf gets the values the
   root sent with it.

The tile's mesh side accepts flits of the new parity from the first of these steps on.

A core on a release first has its inbox accept ``delivered`` flits of the
previous step's parity from its FIFO, then starts integrate. The core keeps a
"needed" count for the previous-parity buffer: it adds the delivered count of
every release and stop, and integrate waits until the buffer has accepted that
many since the count was last cleared. A core reset clears it. After a reset a
core waits for the next release and adopts its step number.

Run control
-----------

The host interface drives the root with commands across a four-phase
handshake, each a kind (2 bits) and a value (32 bits):

====  ============  ================================================================
Kind  Command       Effect at the root
====  ============  ================================================================
0     RUN N         When stopped and N > 0: releases the next step and runs N steps.
                    While running: the steps left after the current one become N.
1     STOP          The steps left become 0, so the current step ends with a stop.
2     WATCHDOG      The watchdog limit becomes the value (0 turns it off).
3     LEARN         Learning build: the epoch length becomes value bits 3:0 and the
                    reward bits 11:4. The inference build never sends it.
====  ============  ================================================================

The root takes a command no earlier than its second cycle of valid, and never
in the last three cycles of a round, the last of which is the one in which a
step can close. It applies the command in the cycle after it takes it, so a
command that arrives near a close waits and acts on the count left after that
release.

The root sends back its status as a record ``{running, step, steps_left, runs,
timeouts, answer}``, in which ``runs`` counts the runs that ended and
``timeouts`` the watchdog expiries. The record is loaded from the root's state
in every mesh cycle, and the status crossing takes one whenever it is free, so
a record is never older than one mesh cycle when it is taken. The host asks
for the status with a level, ``host_root_status_request``. From a cycle in
which the root sees it, every record is marked as an answer until a marked one
has been taken. The host interface raises its run-done and timeout causes when
the counts change, and the root's timeout output is a level that holds for the
current step.

The host interface refuses a ``REG_RUN`` write while a run is active, counting
the run as active from the write until a record shows it running or ended,
so RUN while running is never sent. It holds a write that would start a run
until every participant can take the release of step 1. A node gives a
participant in reset no release and counts it done, and after a mesh or array
reset the crossings of the host's NI and of every core reopen some cycles after
the mesh is up. Each tile therefore passes its node's view of the core's
crossings out through a flop, the mesh reduces the tiles by rows into registers
together with the host's NI, and the host interface synchronizes the result
and holds the write while it shows a crossing still closed. A core held in
reset by its own ``rst_core_n`` is left out, because it counts as done at once
and must not block a run. The mesh synchronizes the pin's level only to tell
such a core from one whose crossings reopen, and starts from "not held" after
a mesh reset, which can only lengthen the hold.

The host interface sends the watchdog limit, the epoch
length and the reward again after every host or mesh reset, and LEARN after
every write of ``REG_LEARN_EPOCH`` or ``REG_LEARN_REWARD``. LEARN goes ahead of
the other commands, so a run written after a learning register starts with
the new values. A mesh reset clears the root's copies to 0 until they are sent
again.

Host leaf
---------

With input gating on, the host is done for the step after it takes the
end-of-step marker from its input stream. With gating off the input stream is
not read and the host is done at each release. ``s_axis_tready`` is low from
the moment the host is done until the next release reaches the host, so no
participant injects after it reported done. The host clears its done flag while it
sees the mesh down, as a core does on a mesh reset, because the root starts
again from step 0 and a record left done could match a step of the next run.

Core enable
-----------

The core enable of each tile is set by the host in the tile control words.
While a run is active at the tile's node, a change takes effect only at the
next release or stop, at the same boundary in the barrier node, the NI mesh
side and the core sequencer, which learns it from the ``enabled`` bit of the
release. While the node is idle (after a mesh reset or a stop, before the next
release), a change takes effect at once, because no step is running.

A core reset disables its core at once and clears the enable, and a core
leaving reset stays disabled until the host enables it. A mesh reset clears
every enable. Management requests to the core are refused while the written
enable is 0 (see `Tile management agent`_).

A disabled core takes part in no phase. At each release or stop that finds it
disabled, its inbox still accepts the delivered count, and the core then runs a
discard walk of the previous-parity buffer: the walk reads the axon table and
the synapse memory as integrate would and clears the buffer, but passes nothing
to the accumulators. The sequencer then reports done with zero counts, runs no
update and emits nothing. Its mesh side drops the spike flits sent to it while
it is disabled, so nothing reaches the inbox afterwards. The node counts the
disabled tile as done only once that done has reached it (see `Leaves`_), so a
core slower than the mesh holds every step for its walk and never falls behind
the root. Note that its
accumulators keep whatever they held: a core disabled and enabled again within a
run will see events scheduled before it was disabled land up to 15 steps late.
For a clean restart, stop the array, enable the core (which takes effect at
once), write the init command and start a new run.

Watchdog
--------

The root counts mesh cycles since the release of the current step. When a
non-zero limit set by the host (``REG_WATCHDOG``) is exceeded before the step
closes, the barrier-timeout interrupt is raised, once per step. The count
restarts at each release. This catches a participant that never reports done
as well as sums that never match. The run is not stopped: the host decides, and
an array reset is the way out of a step that cannot close.

Latency target
--------------

From the last delivered spike to every core starting the next step, the barrier
takes at most ``6 (MESH_X + MESH_Y) + 80`` mesh cycles. This is measured from
the last delivered flit to the last release handshake at a core, at core:mesh
clock ratios 2:3 and 1:3, on a 4x4 mesh (128 cycles allowed) and on the 8x8
mesh (176 cycles allowed), by ``make test``, tests ``barrier_4x4_r2_3``,
``barrier_4x4_r1_3``, ``barrier_8x8_r2_3`` and ``barrier_8x8_r1_3``:

=====  =====  =========  ========================================
Mesh   Ratio  Target     Measured in the simulator, mesh cycles
=====  =====  =========  ========================================
4x4    2:3    <= 128     81
4x4    1:3    <= 128     92
8x8    2:3    <= 176     162
8x8    1:3    <= 176     165
=====  =====  =========  ========================================

Verilator measures 82, 90, 143 and 158 on the same tests. Each of the root's
pipeline stages lengthens every round by a mesh cycle, and a close needs two
rounds after the last flit has landed. Where that flit falls in a round moves
a figure by several cycles more.


Core
====

Inbox
-----

The inbox has two buffers selected by parity, each a 4,096-bit valid bitmap
and 4,096 payloads of 9 bits. An arriving flit sets its axon's bit in the
buffer of its parity and writes its payload. If the bit is already set, the
flit is a collision: it is counted, and the stored payload becomes the larger
of the two.

Integrate walks the buffer of the previous step 64 bits at a time, issues the
set axons in ascending order to the synapse engine and clears each word behind
it. The walk starts only when the buffer has accepted the needed count. Flits of
the other parity keep arriving into the other buffer during the walk. A cleared
entry has both its valid bit and its payload at 0. Each buffer counts the flits
it has accepted since its last walk, which is the count compared with the needed
count, and the flits (collisions included) and collisions it holds. The walk
latches the last two when it starts, so ``CCNT_SPIKES_IN`` and
``CCNT_COLLISIONS`` of step s count the flits integrated in step s, which were
delivered during step s-1.

Flits reach the inbox through a two-entry buffer at the core's input, whose
ready toward the NI is a flop, so a flit the inbox cannot take (a collision
being written, a management access, or a flit for the buffer being walked)
waits there and holds the two behind it. The buffer passes one flit a cycle.

Synapse engine
--------------

For each spike the synapse engine reads the axon's input table entry. An entry
with ``valid`` = 0, or with ``groups`` = 0, consumes the spike with no other
effect. Otherwise the engine parses the list from ``start``: the first group
with the descriptor from the entry, then each later group with its in-stream
descriptor, until ``groups`` groups have been parsed. Every entry becomes one
synapse event ``{neuron, slot, value}`` as given in `Weight and delay decode`_,
in list order.

Fetch runs ahead of unpack: it reads the next spike's axon entry while the
current list is unpacked, and streams 256-bit rows into a buffer of four rows.
The unpacker extracts up to four entries a cycle. The end of one list and the
start of the next can share a cycle, because the next list's first format comes
from the axon table.

A list that starts outside the buffered rows restarts the buffer at its first
row. Two lead slots hold the first two rows of the next list in the queue. They
are read in cycles the buffer leaves the SRAM port free, so a restart onto them
costs no cycle, and the list's first entries are planned in the restart cycle.
A list that follows a short one (about two plans or fewer) can find its lead
rows not yet read, and then waits for them. The lead slots are emptied by every
management write to the synapse memory, and the learning sweep does not use
them.

An in-stream group descriptor ends the cycle. When the rows that hold it are
already in the buffer, the unpacker cuts it out in that cycle, and the next
group starts in the following one. Otherwise it is decoded one cycle later,
which leaves one empty cycle. This happens for a group that ends in the first
plan of its list, or whose rows are still being read.

A list that runs past the end of the synapse memory (bit address 2^20) wraps
to bit 0. The engine does not check a list for sense: a list that overlaps
another one is parsed as written.

Handoff to the accumulators
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine offers up to four events a cycle, always a contiguous prefix with
entry 0 oldest. The accumulators take a prefix of 0 to 4 of them, and the
untaken ones are offered again first in the next cycle, so the stream order is
never changed.

Throughput target
~~~~~~~~~~~~~~~~~

The target is 3.2 or more synapse events per core cycle, averaged over a step,
with random targets, 8-bit weights and 4-bit delays, and the design misses it.
It is measured by ``make test``, test ``syn_bench``, with a full synapse memory
of single-group lists of such entries and every axon spiking. The benchmark
places 47,600 entries in 1,047,200 of the 1,048,576 bits. Its step is the
delivery of the step's flits at one per cycle and the integrate phase up to
the accumulators' drain, because integrate cannot overlap delivery. Update,
emit and the barrier are not in the benchmark, and in the array they make the
step longer, so the rate over a whole step is lower still. The rate over the
integrate phase alone is reported beside it.

=================================================  =========  ===============================================
Figure                                             Target     Measured, events per core cycle
=================================================  =========  ===============================================
synapse events over a step                         >= 3.2     2.859 (Verilator), 2.859 (simulator), missed
synapse events over the integrate phase            none       3.793 (Verilator), 3.793 (simulator)
=================================================  =========  ===============================================

Sparse spiking makes most lists start away from the one before, and there the
lead slots and the descriptor look-ahead carry the rate. ``syn_bench_sparse``
runs the benchmark with every eighth axon spiking. ``top_core_figures``
(Verilator only) reads the step counters of core (1,1) of a 2x2 array through
the AXI slave over four steps of a network in which 21 to 117 of the 1,024
axons spike in a step, with lists of one or two groups of up to 40 entries
each. Both are run by ``make test``. The top-level figure is a cycle count, so
it is the same in either simulator.

=================================================  =========  ======================================
Figure                                             Target     Measured, events per core cycle
=================================================  =========  ======================================
integrate phase, every eighth axon spiking         none       2.791 (Verilator), 2.958 (simulator)
integrate phase at the top, core (1,1)             >= 3.2     3.209 (Verilator), 3.209 (simulator)
=================================================  =========  ======================================

Dendritic accumulators
----------------------

The accumulators hold 1,024 neurons by 16 slots by 16 bits in eight banks.
Neuron n sits in bank ``(n + n div 8) mod 8``, at row ``n div 8``, so the
neurons of one lane are spread over every bank (a tree, which sits in one lane,
would otherwise put all of its synapse events into one bank). The events from the synapse engine are steered
into per-bank FIFOs in stream order. A bank FIFO takes up to two events a
cycle, and the synapse engine stalls when a bank would get more or its FIFO is
full. Each bank runs a read-modify-write pipeline at one event per cycle,
forwards results in flight to a read of the same word, and adds with 16-bit
saturation: ``slot' = sat16(slot + value)``, in the order the events were
produced.

In update cycle j every bank reads and clears slot ``s mod 16`` of row j, and
a rotator hands bank ``(i + j) mod 8`` to lane i, which is updating neuron
8j + i. The management window addresses the accumulators by neuron and slot,
whatever the bank. Update never overlaps integrate.

Neuron lanes
------------

Eight lanes update the 1,024 neurons, lane i taking the neurons with
``n mod 8 = i`` one per cycle from its own 128 x 64-bit state bank. The sixteen
profiles are shared by the lanes. Update of all 1,024 neurons takes at most 140
core cycles from the start of the phase to its end, whatever trees the lanes
hold. It takes 137 in both simulators and in both builds, with point neurons
and with every neuron in a tree, measured by ``make test``, tests
``neuron_lanes``, ``neuron_lanes_learning``, ``lane_trees`` and
``lane_trees_learning``.

LIF update
~~~~~~~~~~

Neuron n at step s, with profile p = ``state.profile`` and x the value of slot
``s mod 16`` sign-extended (the slot is cleared), is updated as follows. Every
intermediate is exact unless a step says otherwise.

1. ``refractory = (state.refractory != 0)``, and
   ``r_next = refractory ? state.refractory - 1 : 0``.
2. ``u_decayed = trunc0(u * (4096 - p.decay_current) / 4096)``. The 24-bit
   signed u times the 13-bit unsigned factor is kept at 37 bits and divided by
   4,096 truncating toward zero, which for a negative product is
   ``-((-product) >> 12)``.
3. ``u' = sat24(u_decayed + x)``.
4. If refractory, ``v' = v`` (held: no decay and no input), the neuron does not
   fire, and ``r' = r_next``. A neuron of a tree still pops and pushes (see
   `Dendritic trees`_).
5. Otherwise:

   a. ``v_decayed = trunc0(v * (4096 - p.decay_voltage) / 4096)``, computed like
      step 2.
   b. ``v' = sat24(v_decayed + u' + p.bias)``, one saturation of the three-term
      sum.
   c. ``fire = (v' >= p.threshold)``, a signed compare.
   d. If the neuron fires, its payload is
      ``p.graded ? sat_u8((v' - p.threshold) >> p.payload_shift) : 256``, with
      the difference computed at 25 bits (it is not negative) and shifted
      logically. Then v' is reset: to 0 for ``RESET_ZERO`` and
      ``RESET_ZERO_ALT``, to ``sat24(v' - p.threshold)`` for
      ``RESET_SUBTRACT``, and left as is for ``RESET_NONE``. Finally
      ``r' = p.refractory_period``.
   e. If it does not fire, ``r' = r_next``, which is 0.

6. The new state is ``{spare 0, profile unchanged, r', v', u'}``.

``sat24`` saturates to [-2^23, 2^23 - 1], ``sat16`` to [-2^15, 2^15 - 1] and
``sat_u8`` to [0, 255].

Note that the current still decays and integrates its input while the neuron
is refractory, so the input of a held step is not lost. It reaches v through u
from the first active step. A neuron with ``refractory`` = 1 at the start of
step s holds v in step s and is active again from step s+1. A neuron with
``refractory_period`` = 0 can fire in consecutive steps.

A worked example: with du = 1,024, u = -1,001 and x = 0, the product is
-1,001 x 3,072 = -3,075,072, and ``-(3,075,072 >> 12)`` = -750, not the floor
-751.

Fired state
~~~~~~~~~~~

Each update writes a 1,024-bit fired bitmap and a payload memory of 128 rows
by 72 bits, one row per update cycle (row r holds neurons 8r to 8r+7, 9 bits
each at bits ``9j+8 : 9j`` for neuron 8r+j). A neuron that does not fire has its
bit cleared and payload 0. Both hold the last update's result until the next
update or an init command.

Post traces
~~~~~~~~~~~

In the learning build each lane keeps the post traces of its 128 neurons in a
128 x 16 bank, one ``chw_trace_t`` per neuron. The sequencer gives the lanes the
epoch position k and whether learning is on in this epoch, and the lanes take
both at the start of update. When learning is on, every neuron that fires in
update gets bit k of its history set. The bank word is read one cycle before
the lane writes the neuron's state back and written beside it, so update keeps
its full rate and the 140-cycle bound holds.

During the sweep the learning engine reads the banks, at most one word per lane
a cycle, and gets the word in the next cycle. After the sweep it starts the
close pass, which turns every word into ``{history 0, start T(E-1)}`` with E the
epoch length latched for the epoch and ``decay_post`` and ``bump`` as they stand
in ``CREG_LEARN_CONFIG`` at the start of the pass. Each word passes eight trace
steps in a pipeline, step k applied only when k < E, so the pass handles one
word per lane a cycle and reports done 137 cycles after its start. The init
command clears every word in the same 128 cycles as the fired state.

Dendritic trees
---------------

A multi-compartment neuron is a tree of neurons of one core. Its dendritic
compartments pass their results, within the same update, into a parent
compartment and finally into a root (the soma). Every compartment is an
ordinary neuron, with its own state, accumulator slots, synapses, profile,
fired bit and output targets, and a compartment that fires sends spikes like
any other neuron.

Topology and the stack
~~~~~~~~~~~~~~~~~~~~~~

Every compartment of a tree sits in one lane, so its neuron numbers are equal
mod 8. The lane visits its neurons in the order i, i+8, i+16, and so on, and
the tree must be listed in post-order: every child before its parent. Each
lane has a stack of ``TREE_STACK_DEPTH`` = 9 entries, each a 24-bit voltage
and a fired flag, which is empty at the start of every update. A neuron with
``push`` set pushes its result after its own update, and a neuron with
``pop`` = k pops k entries before its own join. A child therefore pushes and
its parent pops, and a node has at most three children. A root has ``push``
0. A neuron with ``pop`` = 0 and ``push`` = 0 is a point neuron and updates
exactly as described under `LIF update`_.

The children of a node must be listed largest subtree first, where the size of
a subtree is the number of its compartments (ties in any order). Under this
rule the stack never needs more than 9 entries for any tree of up to 242
compartments, which covers every tree a lane can hold (128). To see why, note
that while the k-th child of a node is worked on, the k - 1 results of its
earlier siblings wait on the stack, and a k-th child holds at most 1/k of its
parent's compartments. The smallest trees that need n entries are:

==========  ==========================================
Entries     Smallest tree under the rule (compartments)
==========  ==========================================
1           1
2           3
3           4
4           9
5           13
6           27
7           40
8           81
9           121
10          243
==========  ==========================================

The complete ternary tree of 121 compartments (five levels) needs all 9.
Ordering children by depth instead of size does not give this bound: a root
whose first two children are chains of six compartments and whose third is an
81-compartment tree needs 10 entries in 94 compartments. The model's network
generator checks the rule when it builds a tree and can break it on request.

A pop from an empty stack gives voltage 0 and not fired. A push onto a full
stack is dropped. Entries left on a lane's stack after its last neuron are
discarded. Each such entry counts one compartment error (see
`Compartment errors`_). None of them stalls the lane or changes any other
neuron.

Update of a compartment
~~~~~~~~~~~~~~~~~~~~~~~

A neuron with profile p, ``pop`` = k and ``push`` = b is updated as under
`LIF update`_, with steps 4 and 5 taking the join:

1. Pop k entries, the top of the stack first. Let ``J`` be the sum of
   ``e.voltage >>> p.join_shift`` over the popped entries when
   ``p.voltage_join`` is 1, and 0 otherwise. The sum is exact.
2. If the neuron is refractory, ``v' = v``, it does not fire and
   ``r' = r_next``, as for a point neuron. The popped entries are discarded.
3. Otherwise ``v' = sat24(v_decayed + u' + p.bias + J)``, one saturation of the
   whole sum, and ``cross = (v' >= p.threshold)``. The neuron fires when

   * ``p.fire_join`` is none: ``cross``,
   * AND: ``cross`` and every popped entry had fired,
   * OR: ``cross`` or any popped entry had fired.

   With k = 0 both joins reduce to ``cross``.
4. A neuron that fires with ``cross`` set is reset, given its payload and its
   refractory period exactly as a point neuron. A neuron fired by OR below its
   threshold is reset without rising: ``RESET_SUBTRACT`` and ``RESET_NONE``
   leave v' as it is, and ``RESET_ZERO`` gives ``min(v', 0)``. Its payload is
   256 when binary and 0 when graded, which is ``sat_u8`` of the negative
   difference. It loads ``p.refractory_period`` like any spike.
5. If b is 1, push ``{v', fire}`` with v' taken after saturation and before
   the reset of step 4. A refractory neuron pushes its held voltage and not
   fired.

The fire decision always looks at the saturated v'. A point neuron with
threshold -2^23 whose sum falls below the negative rail therefore fires, as in
the point update. The subtract reset ``sat24(v' - p.threshold)`` saturates at
both rails, and a spike below threshold never raises v', so repeated forced
spikes cannot wrap the voltage.

For example, take lane 0 with neuron 0 (a dendrite, ``push`` = 1) and neuron
8 (its soma, ``pop`` = 1, voltage join on, shift 1, fire join none). If the
dendrite ends a step at v' = 600 without firing, the soma adds 300 to its own
sum before its saturation and threshold compare.

Compartment errors
~~~~~~~~~~~~~~~~~~

The core counts compartment errors in update: one for every entry popped from
an empty stack, one for every push dropped on a full stack, and one for every
entry left on a lane's stack after the lane's last neuron. The per-step count
is ``CREG_STEP_COMP_ERRORS`` and the total since the core's reset
``CREG_TOTAL_COMP_ERRORS``, kept like the other core counters (see
`Core sequencer`_). A configuration that keeps the rule of `Topology and the
stack`_, and in which every pop finds its children's entries, counts no
errors.

Learn from root
~~~~~~~~~~~~~~~

In the learning build every compartment keeps its own post trace, and STDP
acts on synapses onto any compartment. A dendrite that feeds its soma through
the voltage join may never fire itself, so it would never learn from the
soma's spikes. A compartment whose profile has ``learn_from_root`` set takes
its root's post word (trace at the start of the epoch and spike history) at
the end of every epoch, before the sweep reads it.

Before the sweep of an epoch, when any of the 16 profiles has
``learn_from_root`` set, each lane runs a reverse pass over its 128 neurons,
from the last to the first. This is the post-order read backwards, so every
root comes before its compartments. The pass uses a second 9-entry stack of
post words with the same ``push`` and ``pop`` bits:

1. A neuron with ``push`` = 1 pops one word W. A pop from an empty stack gives
   the neuron's own post word. A neuron with ``push`` = 0 takes its own post
   word as W.
2. If ``push`` = 1 and its profile has ``learn_from_root`` set, the neuron's
   post word becomes W.
3. The neuron pushes W ``pop`` times. A push onto a full stack is dropped.

Words left at the end are discarded, and the pass counts no errors (update
counts the errors of the same bits every step). A tree listed under the rule
needs no more than 9 entries in this pass either. The pass takes about 130
core cycles and belongs to the sweep phase. With no profile flagged it does not
run, and the sweep starts at once.

Spike emitter
-------------

The emitter runs alongside update. It takes fired neurons from the lanes with
rotating priority, reads each one's four targets from the output axon table,
and for every target with ``dcount`` != 0 makes one flit:

* route ``{mcast = !unicast, id = dest}``,
* spike ``{parity = s[0], axon = target.axon, payload}``,
* destination count ``dcount`` for a multicast target and 1 for a unicast one.

It hands one flit per cycle to the NI under backpressure from a two-entry output
buffer, whose ready is a flop, and counts the flits the NI accepts
(``CCNT_FLITS_OUT``, the leaf's ``sent``). The emitter is done only when that
buffer is empty. The order of the
flits is free: results never depend on it. The lanes never stall on the
emitter, because the fired bitmap holds every possible spike.

Within a lane the lowest pending neuron goes first, and the lanes take turns.
Fired rows come from the lanes in row order, so a neuron fired in row r of its
lane waits only for the pending neurons of lower rows in the same lane, at most
r of them, and its lane is served at least once in every 8 picks. A fired
neuron is therefore picked within (r + 1) x 8 picks of the emitter, 1,024 at
most. Backpressure and management accesses to the axon table take cycles
without a pick, so the bound counts picks rather than cycles.

When the NI's mesh side is in reset, the emitter drops the flits it still has
for the step (they are never counted as sent).

Memory ports
------------

Every SRAM and register-file macro of the core takes its address, enable and
write data from flops. A unit chooses an access in one cycle, holds it in a
port register in the next while the macro reads or writes, and has the read
data in the cycle after that, two cycles after the choice. The macros' pins
then see no logic but the wrapper's bank decode. We pay the cycle because
synthesis does not buffer nets, so a select that fans out to the sixteen
synapse macros through a small gate would set the core's slack.

Each unit allows for the port register as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Memory
     - Effect of the port register
   * - Synapse memory
     - A row lands two cycles after its read. The row buffer counts a row from
       its read, so the unpacker never asks for it again, but plans only on
       rows that have left the port register, so a restart outside the
       buffer, or onto a lead row still being read, plans two cycles after
       that row's read. A restart onto two lead rows reads the row after them
       in the same cycle. A management word write leaves the port idle for one cycle
       between its read and its write, so no later read can pass the write.
   * - Input axon table
     - The list queue counts both reads in flight.
   * - Output axon table
     - The emitter's row buffer counts both reads in flight.
   * - Accumulators
     - Each bank runs four stages: pick, read, add and write back. A read
       still forwards the two writes ahead of it, and a lane has its slot
       value three cycles after its read.
   * - Neuron state
     - A lane starts a neuron two cycles after the issue, when its state
       word arrives, takes the slot value a cycle later, and has the new
       state nine cycles after the issue. The join loop is the lane's sixth
       stage.
   * - Inbox payloads
     - A collision holds the NI for two cycles. The walk hands out its
       payloads from a queue of three entries that also counts the two reads
       in flight.
   * - Fired payloads
     - The emitter has a neuron's payload together with its targets, two
       cycles after the pick.
   * - Pre traces
     - The history walk reads a second row while the first is at the macro,
       so two rows still take four port cycles.
   * - Post traces
     - Not a macro. A bank of 128 x 16 bits is built from flops.

Core sequencer
--------------

The sequencer waits for a release, runs integrate, then update with emit, and
reports done. It then waits for the next release or stop. It publishes the
leaf record ``{step, done, sent}``, with ``sent`` the flits accepted by the NI in
the step.

In the learning build the sequencer also keeps the epoch position (see
`Epochs`_). A release taken at position 0 latches its ``learn_epoch``, a value
above 8 acting as 8, and its ``learn_reward``. Integrate ends only when the
learning engine has written the histories of the walked axons. After the
update at position E-1, the sequencer starts the sweep once no management
request holds it, like the other phases, and reports done only after the sweep
and the lanes' close pass. ``CREG_STATUS.phase`` reads 3 from the end of update
until then.

A sweep is never cut short:

* Management requests to a between-phases block, and to the synapse memory,
  wait for the end of the sweep and the close pass.
* A stop or a change of the core enable cannot reach the core before it
  reports done, so neither meets a sweep.
* A mesh reset during the update that ends an epoch, or during the sweep, lets
  the sweep and the close pass finish. The core then reports nothing for the
  step and waits for a release.
* A core reset abandons the sweep. Synapse rows already written keep their new
  weights and the others their old ones, the trace words are unspecified until
  an init command, and the epoch position restarts at 0.

The sequencer keeps two sets of eight counters, for the current step (cleared
at each release, and only then) and totals since the core's reset (wrapping at
2^32):

=====  ==========================  ===================================================
Index  Counter                     Counts
=====  ==========================  ===================================================
0      ``CCNT_SPIKES_IN``          spike flits in the buffer walked by integrate, collisions included
1      ``CCNT_SYN_EVENTS``         synapse events of integrate taken by the accumulators
2      ``CCNT_FIRED``              neurons fired in update
3      ``CCNT_FLITS_OUT``          flits accepted by the NI
4      ``CCNT_STALLS``             integrate cycles in which an offered synapse event was not taken
5      ``CCNT_COLLISIONS``         collisions in the buffer walked by integrate
6      ``CCNT_INTEGRATE_CYCLES``   core cycles of integrate, from its start to the synapse engine's done
7      ``CCNT_UPDATE_CYCLES``      core cycles of update, from its start to the lanes' done
=====  ==========================  ===================================================

Beside them the sequencer counts compartment errors of update (see
`Compartment errors`_) in ``CREG_STEP_COMP_ERRORS`` and
``CREG_TOTAL_COMP_ERRORS``, cleared and wrapping in the same way.

The two phase lengths are counted the way the ``syn_bench`` and
``neuron_lanes`` figures are measured. If a phase starts in cycle S and its
engine reports done in cycle D, the phase counts D - S cycles. The wait for
the accumulators to drain after the synapse engine's done, and for the emitter
after the lanes' done, is not counted. The synapse event rate of the integrate
phase is therefore ``CCNT_SYN_EVENTS / CCNT_INTEGRATE_CYCLES``, and
``CCNT_UPDATE_CYCLES`` is the update time that the lanes' bound applies to.
The stall count and the two phase lengths depend on timing, so the reference
model cannot predict them.

A disabled core runs no phase and counts nothing in the step (see
`Core enable`_). A release or stop of a reserved kind is taken and ignored.

On a mesh reset, the core clears its needed count, the inbox's accepted counts
and its done flag, drops its
queued outbound flits, the spike flits in its input buffer and the management
requests it holds, and abandons the current step at the next phase boundary.
An integrate waiting for flits stops waiting, and an integrate under way drops
the rest of its events. It then waits for a release, and takes none while it
sees the mesh side in reset. A release or stop of the aborted run that the
leaf still holds never reaches the core, because the leaf drops it (see `Reset
of the mesh`_). A release that the core took before it saw the reset starts a
step that is abandoned at its next phase boundary. A request that the
management engine is already serving when the reset arrives finishes its
memory access but gets no response, so a write may land although the host
sees an error.

Management engine
-----------------

The management engine is the core side of management. It takes a request only
when it has room to queue the response, and answers every request it takes with
exactly one response. It serves one request at a time, in arrival order.
Every unit behind the engine answers a read with the word and a write with
zero data, and the engine's own answer to a write also carries zero data.

Writes are whole 64-bit words inside the core: a write with a partial strobe is
a read-modify-write of the word, and a synapse word write is a read-modify-write
of its 256-bit row inside the synapse engine. A write with no strobe bit set is
answered ``MGMT_OK`` and makes no access. A write to a read-only core register
is answered ``MGMT_OK`` and ignored.

Memories that a running phase reads and writes back (accumulators, neuron
state, inbox, fired state, and in the learning build the traces and the
synapse memory during a sweep) are accessed only between phases, so a
management write is never lost under a pipeline's write-back. In the learning
build a sweep and its close pass count as one phase, and a synapse memory
request that arrives while a sweep runs waits for both to end. A synapse memory
request that arrives outside a sweep holds back the start of the next phase,
the sweep included, until it is served, because the sweep closes the synapse
port.
``CREG_LEARN_CONFIG`` is read at once and written only between phases, so a
sweep and its close pass always see one configuration. The profiles,
which every update cycle reads, are also accessed only between phases, so one
update never mixes two versions of a profile. A request to one
of them waits until the phase in progress ends, and may be served in the gap
between integrate and update of the same step. The accumulators are reached
only when no integrate or lane read is running and their bank FIFOs are empty.

The other memories are served while a phase runs. The access waits for a free
port cycle, up to a bound, and then takes a cycle from the datapath, which
stalls but never reorders it:

==========================================  ===================================
Memory                                      Wait for a free cycle, at most
==========================================  ===================================
synapse memory (outside a sweep)            8 core cycles
input axon table                            8 core cycles
output axon table                           15 core cycles
core registers                              none, served by the engine itself
==========================================  ===================================

The output axon table is kept as two single-port arrays of 1,024 x 64 bits, so
every management word is one whole write.

A write that lands while integrate runs is seen as follows. A synapse word
written during integrate is seen by every bit after the unpack cursor,
including bits of rows already in the row buffer. Entries the unpacker has
already planned use the old data. An input axon entry written during integrate
is not seen by a spike whose entry was already fetched, and fetch runs up to
five lists ahead of the unpacker. Configuration should therefore be written
with the array stopped.

Word layouts seen by management are given in the `Interface <interface.rst>`_
document. An address in a window the build does not have, or between windows,
is answered with ``MGMT_ERR_ADDR``.

The init command (bit 0 of ``CREG_COMMAND``) clears the accumulators, both
inbox buffers with the counts of the flits and collisions they hold, the fired
state and, in the learning build, the traces, histories and epoch position. It
leaves the needed count and the inbox's accepted counts as they are, because
the flits it clears are in the delivered counts all the same. Integrate
therefore still waits for exactly the flits on their way, wherever in a run the
init falls, and walks those that arrived after it. It is answered
when the clearing is complete, which takes a 512-cycle sweep of the
accumulators and 128 cycles in the lanes. Configuration (synapse memory, axon
tables, neuron state and profiles) is kept. The fired bitmap is also cleared
by a core reset.

Learning engine
---------------

The learning build adds pair-based STDP with a reward factor, applied by an
end-of-epoch sweep over the synapse memory. An epoch is E steps (1 to 8), and
the sweep runs after emit in the step that completes it. In the inference
build the trace windows and ``CREG_LEARN_CONFIG`` answer ``MGMT_ERR_ADDR``, and
none of the logic below is built.

The epoch length E and the reward factor are global. The host writes them in
``REG_LEARN_EPOCH`` and ``REG_LEARN_REWARD``, they cross to the barrier root
with the run commands, and the root puts the values it holds into every
release and stop it sends (see `Barrier leaf record and release`_). A core
takes E and the reward from a release that it takes while its epoch position is
0 and keeps them for the whole epoch. Every core therefore applies the same E
and reward to the same epoch, whatever the clock ratios, and a write in the
middle of a run takes effect from the first epoch that starts after the root
has the new value.

Rule
~~~~

Each axon and each neuron keeps 16 bits: an 8-bit trace value ``start`` (the
trace at the start of the epoch) and an 8-bit spike history ``h``, where bit k
is set when the axon's spike was integrated, or the neuron fired, in step k of
the epoch (k = 0 to E-1). Integrate sets the history bit of every axon whose
bit is set in the inbox buffer it walks, whatever the axon's entry says, and
update sets it for every neuron that fires.

From ``start`` and ``h`` the sweep rebuilds the trace at each step of the epoch:

  ``T(-1) = start``,
  ``T(k) = min(255, trunc0(T(k-1) * (256 - decay) / 256) + (h[k] ? bump : 0))``

with ``decay`` and ``bump`` from the core's learning configuration (separate
decays for pre and post traces). Only bits 0 to E-1 of a history take part,
so a bit at or above E set by management is ignored. Write P for the pre trace
of the axon and Q for the post trace of the neuron. For every synapse (axon a,
neuron n) the sweep forms

* the potentiation ``LTP = sum over k with h_n[k] of P_a(k)``, which is the pre
  trace as it stood when the neuron fired, including a pre spike in the same
  step (causal, because integrate precedes update),
* the depression
  ``LTD = sum over k with h_a[k] of trunc0(Q_n(k-1) * (256 - decay_post) / 256)``,
  which is the post trace decayed to the step of the pre spike, not counting a
  post spike in that same step,

and changes the weight field f of width w to
``clamp(f + trunc0(reward * (LTP - LTD) / 2^shift))``, clamped to
[-2^(w-1), 2^(w-1) - 1] when the group is signed and [0, 2^w - 1] otherwise.
Target, delay, exponent and descriptors are unchanged. After the sweep,
``start`` becomes ``T(E-1)`` and all eight history bits are cleared for every
axon and neuron.

The sweep takes the axons with ``valid`` = 1 and ``groups`` != 0 in ascending
order, and each list in list order. Every rewritten field is seen by every
later read, so lists that share bits (two axons with one list, or a list
starting inside another) give the same weights as rewriting one synapse at a
time in that order.

Worked example: bump 128, decay 128 (one half per step), an axon spiking at
epoch step 2 and its target firing at step 4. P(4) = 32, so LTP = 32, and the
post trace before step 2 is 0, so LTD = 0. The synapse is strengthened. With the order reversed, LTP = 0 and
LTD = 32, and it is weakened.

Epochs
~~~~~~

The sequencer keeps the epoch position, the index k of the current step in its
epoch. It counts updates and is cleared by the init command and by a core
reset, so cores initialized together stay in step. A release taken at position
0 latches E and the reward it carries (see `Core sequencer`_), and they hold
for the whole epoch. The update at position E-1 ends the epoch: the position
returns to 0 and the sweep follows emit. With E = 0 latched, learning is off:
no history is set, the position does not count and no sweep runs. A disabled
step runs no update, so the position does not move and the epoch goes on at
the next enabled step. A core disabled in mid-epoch therefore falls out of step
with the others until the next init command.

The trace words are unspecified after a core reset until an init command or a
whole write of the word. ``CREG_LEARN_CONFIG`` is reset to 0 by a core reset.

Pre trace memory
~~~~~~~~~~~~~~~~

The 4,096 pre trace words sit in one single-port RAM of 256 rows by 256 bits,
axon a in word ``a mod 16`` of row ``a div 16``, at bits ``16(a mod 16)+15 :
16(a mod 16)``. An inbox word of 64 axons covers four rows. The learning
engine takes each word as the integrate walk loads it, and for each of its rows
with a set axon reads the row and writes it back with ``history[k]`` set, two
cycles a row. It holds one word while it serves the one before, and the inbox
walk waits while both are taken. Integrate ends only after the last row is
written. The init command writes every row to 0 in 256 cycles, within the
accumulators' 512.

Sweep
~~~~~

The sweep reuses the synapse engine. In its sweep mode the axon fetch takes
axons from the learning engine instead of the inbox, and the unpacker's
entries go to the learning engine instead of the contribution stages, with
each entry's target, weight field, width, signedness and the bit address of
the field. The stages are:

1. The walker reads the pre trace memory a row at a time, one row ahead, and
   hands one axon a cycle to the fetch, all 4,096 in order, with the axon's
   low nine bits as the list's tag in place of the payload. The old trace
   words of the last 32 axons stay in a ring indexed by tag, and the walker
   waits rather than overwrite the word of an axon whose entries are still on
   their way.
2. The fetch and the unpacker parse the lists as in integrate, up to four
   entries a cycle.
3. The entry pipeline reads the post trace word of each entry's target from
   its lane bank (neuron n in bank ``n mod 8``), one read per bank per cycle.
   Two batches of up to four entries read at once: the one in the read stage
   first, then the one at the unpacker's output on the banks left over. A batch
   leaves the read stage when every entry has its read, and the unpacker holds
   while the read stage is full.
4. Eight chain stages rebuild P and Q step by step, one multiply per trace per
   stage, and add up LTP and LTD a stage behind. Three more stages take the
   difference, scale it and clamp the new field.
5. A row cache of four rows (row r in slot ``r mod 4``) merges the new fields
   of each cycle's entries, which span at most two rows. Changed rows go back
   to the synapse SRAM when their slot is needed or at the end of the sweep,
   and free port cycles are used to write back and fill the rows of the
   merging batch and of the six batches behind it, as they stood a cycle
   earlier. Each access is chosen a cycle before it goes to the SRAM.
   Rows are written in place, and a field unchanged by the rule leaves its
   row untouched.
6. In parallel, an eight-stage chain writes each row of the pre trace memory
   back as ``{history 0, start T(E-1)}`` once its sixteen words have passed.

The synapse SRAM has one port, shared by the row buffer's reads and the
cache's fills and write-backs, with the cache first. Lists share rows, so a row
the cache has changed and not yet written is forwarded to every later read:
the row buffer takes a row held by the cache from the cache instead of the
SRAM, and every change the cache makes is copied into the row buffer's copy
in the next cycle. An unpacker plan waits while the bits it may read meet those
of a batch still in the entry pipeline, so no entry is parsed from bits an
earlier entry may still rewrite. The test is made a cycle ahead and registered,
which keeps it off the unpacker's plan decision. In each cycle the unpacker
names the 226 bits from its current first bit, two of the longest plans, which
hold every plan of the list in progress that it can make in the next cycle, and
the sweep compares them with every batch in flight, so a batch that merges in
that cycle still holds the plan. The first plan of a new list is held one cycle
more by the unpacker when the list starts before the end of the last plan of
the list ahead of it or more than one plan past its start, when it reached the
head of the queue only in that cycle, or when the list ahead of it was popped
in that cycle. Lists packed back to back never wait, because each batch ends
where the next begins.

When the walker has handed out the last axon and the pipeline is empty, the
cache writes its changed rows back. The learning engine then starts the
lanes' close pass (each post word becomes ``{history 0, start T(E-1)}``), and
the core reports done when it ends.

Sweep time
~~~~~~~~~~

The sweep takes about ``B + C + W + 30`` cycles, where B is the number of
unpacker plans (at least entries / 4, plus one per in-stream descriptor and per
list that does not start where the one before it ends), C the extra cycles of
lane bank conflicts, W the cycles a batch waits for its rows in the cache, less
the cycles in which a conflict and a wait fall together, and 30 the pipeline's
length. With the read window, C stays small unless the targets crowd on a few
banks: for random targets it is about 0.12 B. Plans held for the bits of a
batch in flight add to this, none for lists packed back to back and under 1%
in the tests with overlapping and randomly placed lists. The walker hands out
about one axon a cycle, so a sweep takes at least about 4,400 cycles however
few synapses there are. The lanes' close pass adds 137 cycles.

The sweep must handle at least one synapse entry per core cycle. It is
measured with the synapse benchmark's memory (47,600 entries of 8-bit weights
and 4-bit delays in 1,047,200 bits, random targets) with E = 8 by ``make
test``, test ``learn_sweep_bench``, from the sweep's start to the close pass,
and with no synapse at all by test ``learn_sweep_empty``:

=============================================  ==========  ===========================================
Figure                                         Target      Measured
=============================================  ==========  ===========================================
entries per core cycle over a full sweep       >= 1.0      3.258 (Verilator), 3.263 (simulator)
sweep of a full synapse memory, core cycles    none        14,587 (simulator)
sweep with no synapse, core cycles             none        4,493 (both)
=============================================  ==========  ===========================================


Host interface
==============

The host interface is a 64-bit AXI4 slave with a 32-bit address for
registers and memories, a 64-bit AXI4-Stream spike input, a 64-bit AXI4-Stream
spike output, run control and a level-sensitive interrupt. Its ports, register
map, beat formats and ordering rules are in the `Interface <interface.rst>`_
document. This section gives its part in the step.

A tile access is one management request per AXI beat, with at most eight in
the array at a time, and the AXI responses return in request order. The host
side matches each response to its request by tag, generation and source tile.
The run-control crossings to the root sit inside ``chw_host_if``, while the
host's NI and leaf are separate instances at tile (0,0).

The host keeps a mirror of the root's status, which it fills from the records
of the status crossing. A host reset sets ``REG_STATUS.invalid``, and the bit
itself is the request: it reaches the root through a two-flop synchronizer,
and the host takes no record until one marked as an answer has landed. Two
more things keep a record from before the reset out of the mirror. The
crossing's source side is reset by a reset of either the mesh or the host, so
a record it took before the reset is dropped there, and the root holds no
record back, as it loads a new one in every cycle. The interface document
gives the rule that software sees (Interface, REG_STATUS).

The answer also tells the host which events it missed. The mesh side of the
host interface keeps a copy of the root's run and watchdog counts while the
host has its status, and freezes it when it sees a host reset. That is two or
three mesh edges after the reset fell, so the copy is taken through two more
registers. It then holds every change up to the second-last mesh edge before
the fall and none after the fall, and it stays frozen until the host has its
status again. Each record carries the copy, and the host compares the counts
of the answer with it, so a run that ends or a watchdog that expires after
the fall raises its cause when the answer lands. A second host reset before
the answer takes a new copy.

A spike beat taken from the input stream becomes a spike flit with the parity
of the host's current step and the beat's route, axon and payload, and the
beat's destination count is added to expected. Spike flits routed to the host
port leave on the output stream. When the record that closes their step (the
next release, or the stop) has reached the host and as many spikes as it
reports have gone out, an end-of-step word carrying the step number follows.
After any reset the host side does not know the parity of the step being
streamed, so spikes wait until the first release or stop arrives.

The array's error count is kept in two parts. The drops of all routers are
summed in the mesh clock into a wrapping total, which crosses to the host on a
four-phase handshake of its own beside the status records, and the host adds
each change of that total into the saturating ``REG_ERROR_COUNT``. The total restarts from zero with a reset of
either the mesh or the host, so after a host reset the host counts from zero
without waiting for a first report to set its base.


Unit boundaries
===============

Every signal that leaves a unit of the array starts at a flop of that unit or
at logic fed only by its flops. No combinational path runs through a unit from
one of its inputs to one of its outputs, so a path between two units holds the
wires between them and the receiving unit's own logic, and each unit closes
its timing alone. The units are those that synthesis builds on their own: the
router, the NI in each role, the barrier node, root and leaf, the core, the
host interface, and the tile, which holds a router, an NI, a node, a leaf and
a core.

.. list-table::
   :header-rows: 1
   :widths: 18 30 27 25

   * - Boundary
     - Signals
     - Driving side
     - Receiving side
   * - Core to NI
     - ``core_ni_spike_valid``, ``core_ni_spike``
     - emitter's two-entry output buffer, gated by the core's mesh-reset flop
     - NI outbound spike FIFO
   * -
     - ``core_ni_rsp_valid``, ``core_ni_rsp``
     - management engine response register
     - NI response FIFO
   * -
     - ``core_ni_spike_ready``
     - core's two-entry inbound spike buffer
     - NI inbound spike FIFO read pointer
   * -
     - ``core_ni_req_ready``
     - management engine state and the core's mesh-reset flop
     - NI request FIFO read pointer
   * - NI to core
     - ``ni_core_spike_valid``, ``ni_core_spike``, ``ni_core_req_valid``,
       ``ni_core_req``
     - FIFO read pointer, synchronized write pointer and storage
     - core's spike buffer, management engine request register
   * -
     - ``ni_core_spike_ready``, ``ni_core_rsp_ready``
     - FIFO write pointer and synchronized read pointer
     - emitter's output buffer, management engine
   * -
     - ``ni_core_mesh_in_reset``
     - crossing flush state of the four FIFOs
     - core's mesh-reset flop
   * - Core and leaf
     - ``core_leaf_record``, ``core_leaf_release_ready``
     - sequencer record registers, and its state with the mesh-reset flop
     - leaf offer register, release crossing
   * -
     - ``leaf_core_release_valid``, ``leaf_core_release``
     - release crossing's destination register
     - sequencer
   * - NI and router
     - local link, credits both ways
     - NI link and credit registers, router output and credit registers
     - router input FIFOs, NI input buffers and credit counts
   * - Tile agent and router
     - ``table_write_*``, ``table_read_en``, ``table_read_row``
     - NI table write register, agent state
     - router table copies
   * -
     - ``table_read_ready``, ``table_read_valid``, ``table_read_data``,
       router counters
     - router input and counter flops
     - agent response register, NI table write register
   * - Router and tile
     - ``router_drops``
     - the router's registered counter increments, summed
     - the tile's drop register
   * - Tile, mesh and host interface
     - ``tile_mesh_closed``, ``mesh_host_reopening``
     - the tile's closed flop, the mesh's reopening register
     - the mesh's row registers, the host interface's synchronizer
   * - Router and router
     - links, credits
     - output link registers, credit registers
     - input FIFOs, credit counts
   * - Barrier node, parent and children
     - sample, release, kind and step down, valid, done and sums up
     - node registers
     - child input registers of the parent, node registers of the child
   * - Barrier node and NI
     - ``node_ni_parity``, ``node_ni_step``, ``node_ni_enable``,
       ``node_ni_running``, ``ni_node_*``
     - node step and enable registers, NI count registers
     - NI counts and agent, node sums
   * -
     - ``node_ni_clear``
     - the parent's release register, passed through the node (see below)
     - NI count registers
   * - Barrier leaf and node, root and host interface
     - records, releases, run control, the status request
     - four-phase crossing registers, the root's status record, the request's
       synchronizer
     - four-phase crossing registers, the root's answer mark
   * - Host interface and host NI
     - ``host_ni_spike_valid``, ``host_ni_spike``
     - input stream head register
     - NI outbound spike FIFO
   * -
     - ``host_ni_spike_ready``
     - output stream's two-entry spike buffer
     - NI inbound spike FIFO read pointer
   * -
     - ``host_ni_req_valid``, ``host_ni_req``, ``host_ni_rsp_ready``
     - AXI slave request register, its live flop
     - NI request and response FIFOs
   * - Host ports
     - ``s_axi_awready``, ``s_axi_arready``
     - burst state of each channel
     - host
   * -
     - ``s_axi_wready``
     - write port open flag and the ready of the two-entry write data buffer
     - host
   * -
     - ``s_axi_bvalid``, ``s_axi_rvalid`` and their payloads
     - response queues and tag table
     - host
   * -
     - ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tdata``
     - input stream step state and beat registers, output stream register
     - host

Two arcs run through a unit by design. ``make synth`` reads the timing
abstract of each unit and fails on any combinational arc from an input to an
output that is not one of them (``syn/chw_boundaries.tsv``), and it writes
what it found into ``build/synth/boundaries.txt``.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Unit
     - Arc
     - Reason
   * - ``chw_barrier_node``
     - ``parent_node_release`` to ``node_ni_clear``
     - A wire through the node. The parent's release register clears the NI's
       counts in the cycle the node takes the release, as the count rules of
       the barrier need, and no gate lies on the way.
   * - ``chw_barrier_leaf``
     - ``rst_mesh_n`` to ``leaf_node_release_ready``
     - The release crossing holds its ready low while its own side is in
       reset. The reset is asynchronous and is not timed as data.

The registers at the boundaries add latency in four places. A spike flit
reaches the inbox one core cycle after the core takes it from its NI, and a
spike flit reaches the host's output stream one host cycle after the host
interface takes it. The core's view of the mesh-side reset is one core cycle
late, which changes no outcome, since the crossing's own ready and valid are
low while it is in reset. A table write reaches the router one mesh cycle
after the agent makes it. The AXI write data buffer passes a beat that finds
it empty on in the same cycle, so it adds no latency to a write burst or to
the taking of the next address. No buffer changes a rate: each passes one
transfer a cycle.


Clocks and resets
=================

Clock domains
-------------

============  =================  ======================================================
Domain        Clock              Contents
============  =================  ======================================================
mesh          ``clk_mesh``       routers, NI mesh sides and tile management agents, barrier nodes and root
core i        ``clk_core[i]``    the core and the core side of its NI and leaf
host          ``clk_host``       AXI4 slave, stream ports, registers, run control, interrupt, host side of the host NI and leaf
============  =================  ======================================================

The clocks are mutually asynchronous, with the mesh near 600 MHz and the cores
and host near 400 MHz in ASAP7. Results are identical for any ratio. The
crossings are Gray-pointer asynchronous FIFOs for flits and four-phase
bundled-data handshakes for leaf records, releases and run control, as
described in `Clock-domain crossings <crossings.rst>`_.

Resets
------

Each domain has its own active-low reset (``rst_mesh_n``, ``rst_core_n[i]``,
``rst_host_n``), asserted asynchronously and released synchronously to its
clock inside the array. A domain in reset looks to the others like an absent
participant: its crossings are held empty and not ready on both sides, and no
port accepts a transfer while the logic behind it is in reset. Memories and
profiles are not reset and keep their contents through every reset.

Reset of one core
~~~~~~~~~~~~~~~~~

While ``rst_core_n[i]`` is low:

* The core and the core side of its NI and leaf are in reset, and the NI's
  crossings are empty and closed on both sides. Flits inside them are lost.
* The core is disabled at once and its enable is cleared.
* The tile's barrier node counts the tile as done, so the rest of the array
  keeps running.
* Spike flits of the current parity addressed to the core are taken by its
  mesh side, dropped, and counted as received and in ``TCTL_DROP_SPIKES``.
  Flits that were in the outbound FIFO were never counted as drained, so no
  count is left unmatched.
* Management requests outstanding at the core, and requests to the core that
  arrive, are answered by the tile management agent with ``MGMT_ERR_CORE``.
  Requests to the router window are served as usual.

When the reset ends, the crossings reopen empty (a request that arrives while
they reopen waits for them), the delivered count restarts at 0, and the core's counters, needed count and sequencer are cleared. The
fired bitmap reads 0, and the contents of its inbox, accumulators and fired
payloads are undefined until an init command. The core waits for the next
release and adopts its step number.
It stays disabled until the host enables it, so it takes part in no step until
then.

Reset of the mesh
~~~~~~~~~~~~~~~~~

While ``rst_mesh_n`` is low, every router, NI mesh side, tile management agent
and barrier node is in reset. Every flit in the network and in every crossing
is lost. The multicast tables keep their contents. When the reset ends:

* A run that was active is aborted. The host sees it in ``REG_STATUS`` and the
  abort interrupt.
* The step counter is 0, so the next run releases step 1.
* Every core enable is cleared, and every router and tile counter is 0.
* Each core has dropped its outbound flits, the spike flits in its input
  buffer, its held management requests and any release or stop of the aborted
  run that its leaf still held, and waits for a release. A request the core
  was already serving has finished its access without a response, so a write
  may have landed. Its neuron state and accumulators are those of a partly
  run step, so a bit-exact restart needs an init and a reload of the state.
* Every management transaction outstanding at the host ends with an error
  response (SLVERR) made by the host interface.

The whole mesh domain leaves reset in one mesh cycle. The array's reset
synchronizer releases the reset on the second rising edge of ``clk_mesh``
after ``rst_mesh_n`` rises, and two more flops in the mesh clock pass the
release on to its consumers: a pair for each tile, whose first flop sits in
the array beside the tile and whose second is inside it, a pair beside the
barrier root for the root and the host's NI mesh side, node and leaf, and a
pair for the mesh side of the host interface. Every mesh register is therefore
released on the fourth rising edge of ``clk_mesh`` after ``rst_mesh_n``
rises, and the fifth edge is the first at which it can change. The stages are
there for timing. The synchronizer's output reaches only the first flop of
each pair, as data within one mesh cycle, a tile's first flop drives only that
tile, and each tile's reset tree starts at its own stage. The mesh reset before the synchronizer, which the array reset
joins, clears every stage asynchronously, so the assertion is not delayed and
no stage depends on the state it powers up in.

Every indication of the mesh reset that leaves the mesh domain is taken from
the staged reset, never from the synchronizer's output. These are the reset
state of each NI's crossings, which the core sees, the mesh's reset state in
the array-reset handshake, and the live flag and generation reset of the host
interface. None of them can show the mesh up while the logic behind a port
is still in reset, so no port accepts a transfer before it. The level of the
``rst_mesh_n`` pin is the one exception. The host interface synchronizes it
only to tell a mesh held in reset from one that is restarting, which decides
whether an access is held or refused and opens no port. Taking it from the
staged reset would refuse an access that arrives just after the pin has
risen.

The core learns of a mesh reset through its NI's crossings, which show the
mesh side in reset two or three core cycles after the assertion, and one core
cycle later at the core's boundary register. Two things cannot wait for that
flag, because they would then depend on which of two synchronizers changes
first: the release that the leaf holds for the core, and the spike flits
between the NI and the inbox.

A release or stop reaches the core side of the leaf through a four-phase
crossing, whose output register holds it until the core takes it. The mesh
reset clears the crossing's synchronizer toward the core at once, and with it
the copy of the mesh side's live flag that rides beside the request. At the
first core edge after the assertion the register drops what it holds, and the
crossing takes no new release until the live flag has come through again,
which needs the mesh side out of reset. The rule is therefore:

* A release or stop that the leaf holds when the mesh reset is asserted
  reaches the core only if the core takes it at the first core edge after the
  assertion or earlier. Otherwise it is dropped at that edge.
* The core takes no release in a cycle in which it sees the mesh side in
  reset, and never drops one itself.

Every order of the events is then safe, whatever the delay of each
synchronizer:

* The core takes the release at or before that first edge. No signal of the
  reset had reached it, so this is the same as a release taken just before the
  reset: the step starts, and the core abandons it at the next phase boundary
  once it sees the flag. The reset then finds a partly run step, as it would
  have a cycle later.
* The core does not take it by that edge, because it is busy or already sees
  its flag. The release is gone from that edge on. The flag can rise before,
  at or after the edge, and fall at any time later, and the core finds no
  release when it next looks.
* A release of the next run can reach the core only once the mesh side has
  left reset and its live flag has crossed again, and the crossing takes it on
  to the core after the drop. If the core still sees its flag then, which
  happens when a core reset came just before, because the leaf reopens before
  the NI's crossings, the release waits and is taken when the flag falls.

The drop is made by the crossing's own synchronizer, which the reset clears at
once, so no synchronizer delay comes before it. A later flag or a slower
reopening only moves events that follow it. For example, take a core at 1:4
that is still walking its buffer after a stop that found it disabled when the
release of step 3 arrives. The release waits in the leaf. A mesh reset in that
time drops it at the core's next edge. The core sees the flag a few edges
later, ends its walk and waits for the first release after the reset.

The spike flits that the core has taken from its NI pass a two-entry buffer
before the inbox. The buffer is emptied in every cycle in which the core sees
the mesh side in reset, so the flits it holds are lost like those still in the
crossing. No flit arrives in those cycles, because the crossing's read side is
stopped, so the flush costs no throughput. Without it, a flit held there, for
example behind a walk of its parity, would enter the inbox after the reset, and
a clean restart would rest on the init coming later. Flits that the inbox took
before the core saw the flag stay in the inbox until the init.

Reset of the host
~~~~~~~~~~~~~~~~~

While ``rst_host_n`` is low, the AXI4 slave, the stream ports, the registers
and the host side of the host NI and leaf are in reset. Every ready and valid
output of the host interface is low and ``irq`` is low. A run in progress goes
on: the host counts as done at every step, and spike flits to the host port are
dropped and counted as received.

When the reset ends:

* The registers hold their reset values, and ``REG_STATUS.invalid`` is set.
  The host asks the root for its status, and the run state, step counter and
  steps left read 0 until the root's answer has landed, which needs the mesh
  to be up (see Host interface). A ``REG_RUN`` write is held until then. A
  status record taken before the reset never reaches the registers. The
  watchdog limit (0 after the reset) is sent to the root again.
* The generation bit has toggled. It toggles in the first cycle after each host
  reset and is reset only by a mesh reset, so it differs from that of every
  request issued before the reset.
* The mesh side of the host's NI counts the management requests outstanding in
  the array. From the host reset until that count reaches zero it drops every
  response and sends no new request (``REG_STATUS.draining``). Because this is
  enforced in the mesh clock, it holds however long the host reset lasts.
* A tile access is held, not refused, for the first 3 host cycles after the
  reset and then while old requests drain, so an AXI access in the first cycle
  is served once they have.
* The host takes part again from the first release that reaches it after the
  reset. Until then its node counts it as done, and its NI's mesh side drops
  the spike flits to the host port and counts them as received. The delivered
  count restarts at 0, so the first end-of-step word after the reset has count
  0, and the output stream resumes with the spikes of the next step.

Array reset
~~~~~~~~~~~

The host can reset the mesh and every core together through ``REG_ARRAY_RESET``.
This is the way to recover after a run that cannot close or that was aborted
with flits in flight. Its effect is that of a mesh reset and a reset of every
core at once, held until every domain has seen it: the run is aborted, the step
counter is 0, every core is disabled, and every count, counter and crossing is
cleared. Configuration memories keep their contents. A clean run after an array
reset needs the cores enabled, an init command per core and the neuron state
reloaded, and then gives results equal to the reference model.


Rounding bound of the LIF update
================================

A floating-point model of the lane, in double precision, follows sub-threshold
trajectories for 1,000 steps and checks that the fixed-point voltage stays
within a bound of the real-valued one. This section derives the bound.

The real-valued model uses exact factors ``a_u = (4096 - du) / 4096`` and
``a_v = (4096 - dv) / 4096``:

  ``u_f(t+1) = a_u u_f(t) + x(t+1)``,
  ``v_f(t+1) = a_v v_f(t) + u_f(t+1) + bias``

with the same integer inputs x(t), the same bias and the same start values as
the fixed-point lane. The comparison holds while the neuron never fires, is
never refractory, and neither model saturates.

Each fixed-point decay is the exact product truncated toward zero, so it
differs from the exact value by less than 1. When the decay is 0 the factor is
exactly 1 and there is no truncation, so write ``c_u = 0`` if du = 0 and 1
otherwise, and ``c_v`` likewise for dv. The errors ``e_u = u - u_f`` and
``e_v = v - v_f`` start at 0 and obey

  ``|e_u(t+1)| <= a_u |e_u(t)| + c_u``,
  ``|e_v(t+1)| <= a_v |e_v(t)| + c_v + |e_u(t+1)|``.

Solving the first gives the current bound

  ``E_u(t) = c_u (1 - a_u^t) / (1 - a_u)``, or ``c_u t`` when ``a_u = 1``,

which never exceeds ``4096 / du``. Summing the second,

  ``E_v(t) = sum for j = 1..t of a_v^(t-j) (c_v + E_u(j))``
  ``= c_v G_v(t) + c_u (G_v(t) - S(t)) / (1 - a_u)``

with ``G_v(t) = (1 - a_v^t) / (1 - a_v)`` (or t when ``a_v = 1``) and

  ``S(t) = a_u (a_v^t - a_u^t) / (a_v - a_u)`` when ``a_u != a_v``,
  ``S(t) = t a_u^t`` when ``a_u = a_v``.

The last term is dropped when du = 0. For large t the bound tends to
``(c_v + c_u 4096 / du) 4096 / dv``.

The model computes the real-valued trajectory in double precision. Its own
rounding is below 2^-27 of the bound above, so the test checks, at every step
t from 1 to 1,000,

  ``|v(t) - v_f(t)| <= E_v(t) (1 + 2^-20) + 2^-20``

and likewise ``|u(t) - u_f(t)| <= E_u(t) (1 + 2^-20) + 2^-20``. The bounds at
t = 1,000 for the decays the test uses are:

==========  ==========  ================  ================
du          dv          E_u(1000)         E_v(1000)
==========  ==========  ================  ================
0           0           0                 0
0           256         0                 16.0
0           4,095       0                 1.0002
256         256         16.0              272.0
256         1,024       16.0              68.0
1,024       256         4.0               80.0
2,048       2,048       2.0               6.0
4,095       4,095       1.0002            2.0007
64          64          64.0              4,160.0
4,095       0           1.0002            1,000.24
1           1           887.38            426,983.75
==========  ==========  ================  ================

With du = dv = 0 both models are exact and must agree exactly. Note that
truncation toward zero always moves a value toward zero, so a trajectory that
keeps one sign drifts toward zero and the error is one-sided. The bound does
not use this.

Trees
-----

With the voltage join a parent adds the voltages its children pushed in the
same step, each shifted right by the parent's ``join_shift`` s, into its own
sum. The real-valued model takes the shift as an exact division and works the
tree in the same post-order as the lane:

  ``v_f(t+1) = a_v v_f(t) + u_f(t+1) + bias + 2^-s (sum over children k of v_f,k(t+1))``

The join never reaches the current, so ``E_u`` is that of a point neuron. The
comparison holds while no compartment fires, is refractory or saturates, with
the fire join none.

The shift ``>>>`` rounds toward minus infinity, not toward zero. For an integer
voltage w the difference ``(w >>> s) - w / 2^s`` lies in
``[-(1 - 2^-s), 0]``, so each popped entry adds at most ``d_s = 1 - 2^-s``
(below 1, and 0 when s = 0), and a child's own error reaches its parent divided
by 2^s. For a compartment with n children the error obeys

  ``|e_v(t+1)| <= a_v |e_v(t)| + c_v + |e_u(t+1)| + n d_s + 2^-s (sum over k of |e_v,k(t+1)|)``

and we build the bound from the leaves up, one level of depth at a time:

  ``E_v(t) = sum for j = 1..t of a_v^(t-j) (c_v + E_u(j) + n d_s + 2^-s (sum over k of E_v,k(j)))``

with ``a_v``, ``c_v`` and ``E_u`` of the compartment's own profile. A leaf has
n = 0 and keeps the bound of a point neuron. The test computes the sum as the
recurrence ``E_v(t) = a_v E_v(t-1) + c_v + E_u(t) + n d_s + 2^-s (sum over k of E_v,k(t))``
from ``E_v(0) = 0``. For large t a parent's bound tends to
``(c_v + c_u 4096 / du + n d_s + 2^-s (sum over k of E_v,k)) 4096 / dv``, so
each level passes its children's error on multiplied by ``4096 / (dv 2^s)``.
For example, in a chain of three compartments with du = dv = 256 and shift 1,
the leaf's bound is 272, the middle's ``(1 + 16 + 0.5 + 136) 16`` = 2,456 and
the root's ``(1 + 16 + 0.5 + 1,228) 16`` = 19,928.

The test checks every compartment at every step from 1 to 1,000 with the same
tolerance as above, for a chain of three compartments and for a root with three
leaves, at shifts 0, 1 and 7, once with du = dv = 256 everywhere and twice with
random decays. The root's bounds at t = 1,000 with du = dv = 256 are:

==================  ==========  ==========  ==========
Shape               s = 0       s = 1       s = 7
==================  ==========  ==========  ==========
chain of three      74,256      19,928      328.11
root with 3 leaves  13,328      6,824       421.62
==================  ==========  ==========  ==========

With du = dv = 0 and shift 0 a tree is exact, and the test checks that too.
It takes 60 steps of inputs -1, 0 and 1 there, because the root of the chain
integrates its input four times and 1,000 steps would leave the range.
