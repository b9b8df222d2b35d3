=======================
Cahow-SNN interface
=======================

Software sees the array through one 64-bit AXI4 slave with a 32-bit address.
Above a 4 KiB page of global registers, each tile has a 1 MiB window with its
core's memories and registers and its router's table and counters. Spikes go
in and come out on two 64-bit AXI4-Stream ports, one step at a time, and one
interrupt line reports the end of a run and errors. The behaviour behind the
ports is in the `Specification <spec.rst>`_.


Parameters
==========

============  =========  ===============================================================
Parameter     Default    Meaning
============  =========  ===============================================================
``MESH_X``    2          tiles east to west, 2 to 16 (8 in the product)
``MESH_Y``    2          tiles north to south, 2 to 16 (8 in the product)
``LEARNING``  0          1 builds the learning engine and its windows and registers
============  =========  ===============================================================

``CORES`` below is ``MESH_X * MESH_Y``.


Ports
=====

=====================  =====  ==============  =======  =====================================
Port                   Dir    Width           Domain   Meaning
=====================  =====  ==============  =======  =====================================
``clk_mesh``           in     1               mesh     mesh clock, about 600 MHz
``rst_mesh_n``         in     1               mesh     mesh reset, active low, asynchronous
``clk_core``           in     ``CORES``       core i   bit i clocks core ``i = y*MESH_X + x``
``rst_core_n``         in     ``CORES``       core i   bit i resets core i, active low
``clk_host``           in     1               host     host clock, about 400 MHz
``rst_host_n``         in     1               host     host reset, active low
``s_axi_awid``         in     4               host     write address ID
``s_axi_awaddr``       in     32              host     write address
``s_axi_awlen``        in     8               host     beats minus 1
``s_axi_awsize``       in     3               host     bytes per beat, log2
``s_axi_awburst``      in     2               host     burst type
``s_axi_awvalid``      in     1               host
``s_axi_awready``      out    1               host
``s_axi_wdata``        in     64              host     write data
``s_axi_wstrb``        in     8               host     byte strobes
``s_axi_wlast``        in     1               host     last beat of the burst
``s_axi_wvalid``       in     1               host
``s_axi_wready``       out    1               host
``s_axi_bid``          out    4               host     write response ID
``s_axi_bresp``        out    2               host     write response
``s_axi_bvalid``       out    1               host
``s_axi_bready``       in     1               host
``s_axi_arid``         in     4               host     read address ID
``s_axi_araddr``       in     32              host     read address
``s_axi_arlen``        in     8               host     beats minus 1
``s_axi_arsize``       in     3               host     bytes per beat, log2
``s_axi_arburst``      in     2               host     burst type
``s_axi_arvalid``      in     1               host
``s_axi_arready``      out    1               host
``s_axi_rid``          out    4               host     read data ID
``s_axi_rdata``        out    64              host     read data
``s_axi_rresp``        out    2               host     read response
``s_axi_rlast``        out    1               host     last beat of the burst
``s_axi_rvalid``       out    1               host
``s_axi_rready``       in     1               host
``s_axis_tdata``       in     64              host     spike input beat
``s_axis_tvalid``      in     1               host
``s_axis_tready``      out    1               host
``m_axis_tdata``       out    64              host     spike output beat
``m_axis_tvalid``      out    1               host
``m_axis_tlast``       out    1               host     set on the end-of-step word
``m_axis_tready``      in     1               host
``irq``                out    1               host     level-sensitive interrupt, active high
=====================  =====  ==============  =======  =====================================

The three clocks are asynchronous to each other and may run at any ratio. Each
reset is asserted asynchronously and released inside the array synchronously
to its own clock. The AXI ports have no lock, cache, protection, QoS, region or
user signals, so exclusive accesses are not supported.


Address map
===========

==========================  ==========================  ====================================
Byte address                Size                        Contents
==========================  ==========================  ====================================
0x0000_0000 - 0x0000_0FFF   4 KiB                       global registers
0x0000_1000 - 0x0FFF_FFFF                               not mapped, DECERR
0x1000_0000 - 0x1FFF_FFFF   256 windows of 1 MiB        tile windows
0x2000_0000 - 0xFFFF_FFFF                               not mapped, DECERR
==========================  ==========================  ====================================

The window of tile (x, y) starts at byte address
``0x1000_0000 + (16*y + x) * 0x10_0000``, and word w of the window (the
``addr`` of a management request) is at byte ``8*w`` inside it. For example,
neuron 5's state in tile (1, 2) is word ``0x06000 + 5`` of window 33, at byte
address ``0x1210_0000 + 0x3_0028 = 0x1213_0028``. A window of a tile outside
``MESH_X`` by ``MESH_Y`` answers DECERR without entering the array.

Every address that names no register or memory word in the build answers
DECERR. This covers the holes between registers and between windows, the
undefined words of the core register, router counter and tile control blocks,
and in the inference build the learning registers, the trace windows and
``CREG_LEARN_CONFIG``. Below ``WIN_ROUTER`` the tile refuses a request to a
core in reset or disabled before it is decoded, so there the holes answer
SLVERR like the blocks around them (see Tile window).


Global registers
================

The global registers are 64 bits wide at 8-byte offsets. Bits not listed read
0 and are ignored on write. Writes honour ``s_axi_wstrb`` byte by byte. A write
to a read-only register is answered OKAY and ignored.

========  ======================  ======  =========  ====================================
Offset    Register                Access  Reset      Contents
========  ======================  ======  =========  ====================================
0x000     ``REG_ID``              RO      see below  mesh size and build
0x008     ``REG_RUN``             RW      0          start a run of N steps
0x010     ``REG_STOP``            WO      0          stop the run at the next boundary
0x018     ``REG_STATUS``          RO      see below  run and reset state
0x020     ``REG_STEP``            RO      0          step counter
0x028     ``REG_INPUT_GATING``    RW      0          input stream gating
0x030     ``REG_WATCHDOG``        RW      0          barrier watchdog limit
0x038     ``REG_ARRAY_RESET``     RW      0          reset the mesh and every core
0x040     ``REG_IRQ_STATUS``      RW1C    0          interrupt causes
0x048     ``REG_IRQ_ENABLE``      RW      0          interrupt enables
0x050     ``REG_ERROR_COUNT``     RO      0          router drops across the array
0x058     ``REG_LEARN_EPOCH``     RW      0          epoch length (learning build)
0x060     ``REG_LEARN_REWARD``    RW      0          reward factor (learning build)
0x068     ``REG_STEPS_LEFT``      RO      0          steps of the run not yet released
========  ======================  ======  =========  ====================================

The reset column is the value after ``rst_host_n``. ``REG_STATUS``,
``REG_STEP`` and ``REG_STEPS_LEFT`` mirror the barrier root and follow the
mesh reset. After a host reset they read their reset values until the root
has answered the host's request for its status, as ``REG_STATUS.invalid``
shows (see REG_STATUS).

REG_ID
------

=====  ============  ================================================
Bits   Field         Value
=====  ============  ================================================
7:0    ``mesh_x``    ``MESH_X``
15:8   ``mesh_y``    ``MESH_Y``
16     ``learning``  ``LEARNING``
=====  ============  ================================================

REG_RUN
-------

Bits 31:0 hold N. Writing N > 0 while no run is active starts a run that
releases steps s0+1 to s0+N, where s0 is ``REG_STEP``. Writing 0 does nothing.
N is taken from the bytes the write strobes, and a byte it does not strobe
counts as 0, so a narrow write never combines with the N of an earlier run.
A write while a run is active changes nothing and answers SLVERR. The run
counts as active from the write that starts it until the root reports it
running or ended. A write that finds no run active is held while the mesh
restarts and until the crossings of the host and of every core whose
``rst_core_n`` is high are open, and then starts the run, so each of them takes
the release of its first step. The crossings close at every reset of either of
their sides and reopen after it (see Ports during and after reset). The write
answers SLVERR only if, after it has waited 3 host cycles, the mesh is still
held in reset by ``rst_mesh_n`` or by an array reset that has not yet reached
every domain (see Ports during and after reset). After a host reset, a write
is held while ``REG_STATUS.invalid`` reads 1, unless the mesh is held in reset,
in which case it is refused as above. A read returns the N of the last run
started since the host reset.

REG_STOP
--------

Writing 1 to bit 0 while a run is active ends the run at the next step
boundary: the root sends a stop instead of the next release and
``REG_STEPS_LEFT`` becomes 0. The step in progress completes. Writing while no
run is active does nothing. The bit reads 0.

REG_STATUS
----------

=====  =================  ================================================================
Bits   Field              Meaning
=====  =================  ================================================================
0      ``running``        a run is active
1      ``stop_pending``   a stop was written and the run has not ended yet
2      ``aborted``        the last run was aborted by a mesh or array reset
3      ``timeout``        the watchdog expired in the current step (cleared at the next release or stop)
4      ``mesh_reset``     the mesh domain is in reset or restarting
5      ``array_reset``    an array reset is in progress
6      ``draining``       the host's management crossings are reopening after a reset, or old responses are still outstanding after a host reset. Tile accesses are held until it clears
7      ``gating``         input gating in force for the active run
8      ``invalid``        the root's status has not yet arrived after a host reset
=====  =================  ================================================================

``aborted`` is cleared when the next run starts.

``running`` and ``timeout`` come from the barrier root in one status record,
so they always show the same moment of the root. While ``running`` is set,
``gating`` shows the value of ``REG_INPUT_GATING`` taken when the run started,
also after that register is written during the run. ``stop_pending``,
``aborted``, ``mesh_reset``, ``array_reset`` and ``draining`` are the host
interface's own state and read their values at all times, also while
``invalid`` is set.

When it leaves a host reset, the host interface asks the root for its present
status. The rule is exact:

* From the moment ``rst_host_n`` falls until the root's answer has landed,
  ``invalid`` reads 1, ``running``, ``timeout`` and ``gating`` read 0, and
  ``REG_STEP`` and ``REG_STEPS_LEFT`` read 0. This holds from the first cycle
  after the reset, with no wait.
* Once the answer has landed, ``invalid`` reads 0 until the next host reset,
  and the three registers show the root's state, never one from before the
  reset.
* The root can only answer while the mesh is up, so ``invalid`` stays 1 while
  the mesh is in reset or restarting, and a second host reset before the
  answer starts the wait again.
* A mesh or array reset does not set ``invalid``. While the mesh is down the
  root is in reset, and the three registers read its reset values (0).

Since ``invalid`` never returns to 1 without a host reset, ``REG_STEP`` and
``REG_STEPS_LEFT`` read after a ``REG_STATUS`` read that shows ``invalid`` at 0
hold the root's values.

REG_STEP
--------

Bits 31:0 hold the step number of the root: the step in progress while a run is
active, and the last step completed otherwise. It is 0 after an array or mesh
reset. It crosses from the mesh clock, so it is exact once ``running`` is 0.

REG_INPUT_GATING
----------------

Bit 0 turns input gating on. The value is taken when a run starts and is used
for the whole run (``REG_STATUS.gating``). With gating on, the host's step ends
after the end-of-step marker on the input stream. With gating off, the input
stream is not read and the host is done at every release.

REG_WATCHDOG
------------

Bits 31:0 hold a limit in mesh cycles. When a step has not closed after more
than this many mesh cycles from its release, ``IRQ_TIMEOUT`` is set, once per
step. 0 turns the watchdog off. A new value reaches the root within a few
cycles and applies from then on, and the value is sent to the root again after
every host or mesh reset.

REG_ARRAY_RESET
---------------

Writing 1 to bit 0 resets the mesh and every core together. The bit reads 1
until every domain has left the reset. Writing 0, or 1 while it is already set,
does nothing. The effect is given in the specification under Array reset.

REG_IRQ_STATUS and REG_IRQ_ENABLE
---------------------------------

=====  ===============  ===============================================================
Bit    Cause            Set when
=====  ===============  ===============================================================
0      ``run_done``     a run ends after its last step or after a stop
1      ``error``        ``REG_ERROR_COUNT`` increases
2      ``timeout``      the barrier watchdog expires
3      ``abort``        a mesh or array reset aborts an active run
=====  ===============  ===============================================================

Writing 1 to a status bit clears it. A cause that occurs in the same cycle as
the clear leaves the bit set. ``irq`` is high while
``REG_IRQ_STATUS & REG_IRQ_ENABLE`` is not zero.

A host reset clears every cause, but the array runs on through it and its
events are not lost. A run that ends, or a watchdog that expires, after the
last fall of ``rst_host_n`` sets its cause when the root's answer lands (see
REG_STATUS), also when it came during the reset or before the answer. One
from earlier is cleared with the reset, except that one at the last rising
edge of ``clk_mesh`` before ``rst_host_n`` fell may set its cause after the
reset instead. For example, a run that ends between two host resets, with no
answer in between, is cleared by the second.

REG_ERROR_COUNT
---------------

Bits 31:0 count the flits dropped by the routers of the array for an illegal
mask, an unprogrammed group or an off-mesh unicast, saturating at 2^32 - 1.
It is cleared by a host reset and by an array reset. After a host reset every
drop from the fourth rising edge of ``clk_mesh`` after ``rst_host_n`` rises is
counted, including those that occur before the first report from the mesh, and
the count raises the error cause for them. A mesh reset keeps the count, and
drops from the last few cycles before it that have not yet reached the host
are lost. The counters of each router are in its window.

REG_LEARN_EPOCH and REG_LEARN_REWARD
------------------------------------

Learning build only. ``REG_LEARN_EPOCH`` bits 3:0 hold the epoch length E in
steps, 1 to 8, and 0 turns learning off. A value above 8 is stored as 8.
``REG_LEARN_REWARD`` bits 7:0 hold the signed reward factor. A write takes
effect only through byte 0, and both registers are cleared by a host reset.

The barrier root keeps a copy of both values and puts it into every release,
and each core latches E and the reward from the release that starts its
epoch. Every core therefore uses the same E and reward for the same epoch, at
any clock ratio. A write while the array is stopped is in force for the first
step of the next run. A write during a run reaches the root a few cycles later
and takes effect from the first epoch that starts after that, so the epoch that
is running keeps its values. Which epoch that is depends on timing, so write
them with the array stopped for an exact result. After a host reset the root is
given the cleared values, and after a mesh or array reset it is given the
register values again before any run can start.

With input gating on, the input stream bounds the uncertain window at both
ends. A write answered before the host takes the end-of-step beat of step s
reaches the root before the release of s+1. A write issued after that release
has reached the host (``s_axis_tready`` high again) reaches it after the
release. Between these two points the release may fall either side of the
write. Writes reach the root in the order they were answered, so when the
release falls between a write of ``REG_LEARN_REWARD`` and a write of
``REG_LEARN_EPOCH``, the epoch it opens has the new value of the first and the
old value of the second.

For example, take E = 2 in force and a write of E = 1 and then of a new reward,
both answered after the end-of-step beat of step 4 was taken and issued before
``s_axis_tready`` rose again for step 5. If the epoch ends at step 4, the epoch
starting at step 5 has E = 2 and the old reward, E = 1 and the old reward, or
E = 1 and the new reward. It never has E = 2 and the new reward.

REG_STEPS_LEFT
--------------

Bits 31:0 hold the steps of the active run not yet released. After the release
of step s0+k in a run of N it is N-k, and it is 0 when no run is active.


Tile window
===========

Each window holds the blocks below, at the word offsets of ``chw_pkg``. Words
at ``WIN_ROUTER`` and above are served by the tile management agent in the
mesh clock, and the rest by the core.

==================  ==========  ======  =========  ======  ============================
Block               Word        Words   Byte       Access  Served
==================  ==========  ======  =========  ======  ============================
synapse memory      0x00000     16,384  0x00000    RW      waits at most 8 core cycles
input axon table    0x04000     4,096   0x20000    RW      waits at most 8 core cycles
output axon table   0x05000     2,048   0x28000    RW      waits at most 15 core cycles
neuron state        0x06000     1,024   0x30000    RW      between phases
profiles            0x06400     32      0x32000    RW      between phases
core registers      0x06600     32      0x33000    mixed   at once, init and learning configuration writes between phases
fired bitmap        0x06800     16      0x34000    RW      between phases
fired payloads      0x06880     1,024   0x34400    RW      between phases
accumulators        0x08000     4,096   0x40000    RW      between phases
inbox               0x0C000     8,192   0x60000    RW      between phases
pre traces          0x0E000     4,096   0x70000    RW      between phases, learning build
post traces         0x0F000     1,024   0x78000    RW      between phases, learning build
multicast table     0x1E000     128     0xF0000    RW      tile agent
router counters     0x1E200     16      0xF1000    RO      tile agent
tile control        0x1E400     8       0xF2000    mixed   tile agent
==================  ==========  ======  =========  ======  ============================

"Between phases" means the request waits until the core is not running a phase
(integrate, update with emit, or a learning sweep), and is served at once when
the core is idle. It may be served between integrate and update of one step.
"Waits at most n core cycles" means the request is served on a free port
cycle, taking a cycle from the datapath once it has waited n. A learning sweep
makes the synapse memory a between-phases block while it runs.

Spare bits must be written 0. The synapse memory, the axon tables and the
neuron state keep whole 64-bit words and read back what was written (update
writes the state's spare bit 63 as 0 and keeps ``pop``, ``push`` and
``profile``). Elsewhere, bits outside the listed fields
read 0.

A core that is in reset, or whose written enable (``TCTL_CORE_ENABLE`` bit 0)
is 0, answers every request to a block below ``WIN_ROUTER`` with SLVERR. The
router blocks are always served.

Core memories
-------------

================  =============================================================================
Block             Word layout
================  =============================================================================
synapse memory    word w is synapse word w, bits ``64w+63 : 64w`` of the bitstream
input axon table  word a is the ``chw_axon_entry_t`` of axon a
output axon       word 2n holds targets 0 (bits 31:0) and 1 (63:32) of neuron n, word 2n+1 targets 2 and 3
neuron state      word n is the ``chw_neuron_state_t`` of neuron n
profiles          word 2p is ``chw_profile_lo_t`` and word 2p+1 ``chw_profile_hi_t`` of profile p
fired bitmap      word w, bit i: neuron 64w+i fired in the last update
fired payloads    word n, bits 8:0: payload of neuron n in the last update (256 binary, 0 not fired or graded below threshold)
accumulators      word 4n+k holds slots 4k to 4k+3 of neuron n, slot 4k+j at bits ``16j+15 : 16j``
inbox             word 4096b+a: bit 9 valid, bits 8:0 payload, of axon a in buffer b (b is the parity). An entry whose ``valid`` is 0 reads 0
pre traces        word a: bits 7:0 trace at the start of the epoch, bits 15:8 spike history, of axon a
post traces       word n: the same for neuron n. In both trace windows bits 63:16 read 0 and are ignored on write
================  =============================================================================

The field layouts of ``chw_axon_entry_t``, ``chw_target_t``,
``chw_neuron_state_t`` and the profile words are in the specification under
Formats.

Core registers
--------------

=====  ===========================  ======  ================================================
Word   Register                     Access  Contents
=====  ===========================  ======  ================================================
0      ``CREG_COMMAND``             WO      bit 0: init. Reads 0
1      ``CREG_STATUS``              RO      see below
2      ``CREG_LEARN_CONFIG``        RW      learning build only, reset 0, written between phases, see below
8-15   ``CREG_STEP_COUNT``          RO      counters of the current or last step, bits 31:0
16-23  ``CREG_TOTAL_COUNT``         RO      counters since the core's reset, bits 31:0
24     ``CREG_STEP_COMP_ERRORS``    RO      compartment errors of the current or last step, bits 31:0
25     ``CREG_TOTAL_COMP_ERRORS``   RO      compartment errors since the core's reset, bits 31:0
=====  ===========================  ======  ================================================

The counters at ``CREG_STEP_COUNT + k`` and ``CREG_TOTAL_COUNT + k`` are
``CCNT_SPIKES_IN`` (k = 0), ``CCNT_SYN_EVENTS`` (1), ``CCNT_FIRED`` (2),
``CCNT_FLITS_OUT`` (3), ``CCNT_STALLS`` (4), ``CCNT_COLLISIONS`` (5),
``CCNT_INTEGRATE_CYCLES`` (6) and ``CCNT_UPDATE_CYCLES`` (7), as defined in the
specification under Core sequencer. The compartment error counters (words 24
and 25) count the stack errors of dendritic trees defined in the specification
under Dendritic trees. Step counters are cleared at each release
and at no other time. Totals wrap at 2^32 and are cleared by a core reset. A
write to a read-only register is answered OK and ignored.

The stall count and the two phase lengths (k = 4, 6 and 7) depend on timing,
and the reference model cannot predict them. They measure the engines in the
array: the synapse event rate of the integrate phase is ``CCNT_SYN_EVENTS`` over
``CCNT_INTEGRATE_CYCLES``, and ``CCNT_UPDATE_CYCLES`` is the update time.

Writing 1 to ``CREG_COMMAND`` bit 0 runs the init command, which is served
between phases and answered when the clearing is done.

``CREG_LEARN_CONFIG`` is cleared by a core reset. A read is answered at once,
and a write waits until no phase and no sweep runs, so one sweep never sees
two configurations. After a core reset the contents of both trace windows are
unspecified until an init command or a write with every strobe bit set.

``CREG_STATUS``:

======  ============  ====================================================================
Bits    Field         Meaning
======  ============  ====================================================================
31:0    ``step``      step number of the last release or stop the core took
32      ``enabled``   enable as the core last received it
34:33   ``phase``     0 waiting for a release, 1 integrate, 2 update and emit, 3 sweep
35      ``done``      the core has reported done for ``step``
======  ============  ====================================================================

A core that a release or stop finds disabled reads phase 1 while it walks its
buffer, because it takes no release and serves no between-phases request until
the walk ends. A stop leaves ``done`` as the last release left it, so after a
stop that finds the core disabled the status reads phase 1 with ``done`` set
until the walk ends, and phase 0 after it. The walk reads the synapse memory as
integrate would, so it lasts about as long as an integrate of the same flits.

``CREG_LEARN_CONFIG``:

======  ===============  ==============================================================
Bits    Field            Meaning
======  ===============  ==============================================================
7:0     ``decay_pre``    pre trace decay per step, trace times (256 - decay_pre) / 256
15:8    ``decay_post``   post trace decay per step
23:16   ``bump``         added to a trace on a spike, saturating at 255
27:24   ``shift``        ``reward * (LTP - LTD)`` is divided by 2^shift, truncated toward zero
======  ===============  ==============================================================

Router counters
---------------

=====  =======================  ====================================================
Word   Counter                  Counts
=====  =======================  ====================================================
0      ``RCNT_ILLEGAL_MASK``    multicast flits dropped for an illegal mask
1      ``RCNT_UNPROGRAMMED``    multicast flits dropped for an unprogrammed group
2      ``RCNT_OFF_MESH``        unicast flits dropped for an off-mesh destination
3      ``RCNT_FLITS_IN``        flits taken into the five input ports, all VCs
4      ``RCNT_FLITS_OUT``       flits sent on the five output ports, each copy counted
=====  =======================  ====================================================

Each counter is 32 bits in bits 31:0, wraps at 2^32 and is cleared by a mesh
reset. A write is answered OK and ignored.

Tile control
------------

=====  ========================  ======  ===========================================
Word   Register                  Access  Contents
=====  ========================  ======  ===========================================
0      ``TCTL_CORE_ENABLE``      RW      bit 0: enable written. Bit 1 (RO): enable in force
1      ``TCTL_DROP_SPIKES``      RO      spike flits dropped because the core was in reset or disabled
2      ``TCTL_DROP_REQUESTS``    RO      requests answered SLVERR because the core was in reset or its written enable was 0
3      ``TCTL_STATUS``           RO      bits 31:0 the node's step, bit 32 core in reset, bit 33 run active at the node
=====  ========================  ======  ===========================================

The enable is 0 after a mesh reset and after a reset of the core. A core
reset clears it when the reset begins, so a value written while the core is
still in reset, or while its crossing reopens after the reset, is kept and
comes into force with the core. A written value comes into force at once while no run is active at the tile, and at the
next release or stop otherwise. Whether requests to the core are refused follows
the written value, not the enable in force. A write to a read-only word is
answered OK and ignored. The drop counters are 32 bits, wrap, and are cleared
by a mesh reset.

Bit 32 of ``TCTL_STATUS`` is the core's own reset, which reaches the mesh
clock through a synchronizer two or three mesh cycles after ``rst_core_n``
falls or the core's first edge after it rises. It does not include the time
for which the core's crossings reopen after a reset of either side, during
which requests to the core are held. After a mesh reset it reads 1 until the
synchronizer has seen the core again, two or three mesh cycles.

Multicast table
---------------

Word r holds row r: the entry of group ``8r + k`` at bits ``6k+5 : 6k``, with
``valid`` at the top of each entry and the port mask (bit 0 L, 1 N, 2 E, 3 S,
4 W) below. Bits 63:48 read 0. A write with all of bytes 5:0 strobed replaces
the row, and any other strobe is a read-modify-write of it. A read, and the
read of a partial write, takes the table copy of the router's local input, and
a flit arriving on the local link has that copy first. The read is taken within
19 mesh cycles of the agent asking for it and its data comes one cycle later,
whatever the traffic on the local link (see the specification, Tile management
agent).


AXI4 slave
==========

Beats and bursts
----------------

Every beat of a burst is one access to the 64-bit word that contains the beat's
address, as AXI computes it for the burst type, size and length. FIXED and
INCR bursts of 1 to 256 beats, WRAP bursts of 2, 4, 8 and 16 beats, and every
size from 1 to 8 bytes are accepted. A WRAP burst of any other length, a burst
with the reserved burst type 3, and a size above 8 bytes answer SLVERR on every
beat and access nothing. A read burst of that kind still returns all its beats,
with data 0.

A read beat returns the whole word on all eight byte lanes, whatever its size
and address. A write beat changes exactly the bytes whose ``s_axi_wstrb`` bit is
set, so narrow and unaligned writes need the usual strobes. A write beat with no
strobe bit set changes nothing and is answered like any write to that address.
The slave holds ``s_axi_wready`` low until it has taken the write's address,
and again from the burst's last beat until it takes the next address. In
between, a two-entry buffer takes one beat a cycle and hands a beat that finds
it empty on in the same cycle. ``s_axi_wready`` never depends on
``s_axi_wvalid`` in the same cycle, and no other ready of the slave or of the
stream ports depends on a valid.

Each beat to a tile window is one management request, and at most eight are in
the array at a time, reads and writes together. A longer burst, or more
bursts, are accepted as tags free up. Global register beats take no tag.

Responses and order
-------------------

Read data beats return in the order the read addresses were accepted, and
write responses in the order the write addresses were accepted, whatever their
IDs. There is no order between the read and the write channel. A write
response is sent only when every beat of the burst has been done at its target.

=====================================================  ===========
Outcome of a beat                                      Response
=====================================================  ===========
done                                                   OKAY
address not mapped, or ``MGMT_ERR_ADDR`` from a tile   DECERR
``MGMT_ERR_CORE``, or ended by a mesh reset            SLVERR
write to ``REG_RUN`` refused                           SLVERR
reserved burst type, oversize beat, bad WRAP length    SLVERR
=====================================================  ===========

A read beat that fails returns data 0. The write response of a burst is DECERR
if any beat got DECERR, else SLVERR if any beat got SLVERR, else OKAY. Beats
that succeed in a burst with a failing beat are still done.


Spike input stream
==================

Each beat on ``s_axis_tdata`` is a ``chw_in_beat_t``. ``TLAST`` is not used.

======  ===========  ===============================================================
Bits    Field        Meaning
======  ===========  ===============================================================
63:62   ``kind``     0 spike, 1 end of step, 2 and 3 reserved
61:41   ``spare``    written 0, ignored
40:32   ``dcount``   destinations this spike reaches (spike beats)
31:21   ``route``    ``chw_route_t`` (spike beats)
20:9    ``axon``     axon at the destination cores (spike beats)
8:0     ``payload``  0 to 255 graded, 256 binary (spike beats)
======  ===========  ===============================================================

A spike beat is injected as a flit of the host's current step, and its
``dcount`` is added to the step's expected count. ``dcount`` must be exact: the
number of destinations the multicast tree reaches, or 1 for a unicast. A wrong
count keeps the step from closing, which the watchdog reports. The host port
is at (0,0) west, so a multicast tree from the host starts at router (0,0) with
a flit that arrived on W. An end-of-step beat ends the host's part in the step,
and its other fields are ignored. A reserved beat is taken and discarded.

``s_axis_tready`` is high only while a run is active, input gating is on, the
host has not yet taken the step's end-of-step beat, and the host side and the
mesh are out of reset. It is low from the end-of-step beat until the next
release reaches the host, so beats queued behind the marker wait for the next
step. With gating off it is always low.


Spike output stream
===================

Every spike flit that reaches the host port leaves as a spike beat. After the
spikes of step s, an end-of-step word carrying s follows with ``m_axis_tlast``
set.

Spike beat (``chw_out_spike_beat_t``, ``m_axis_tlast`` = 0):

======  ===========  ===============================================================
Bits    Field        Meaning
======  ===========  ===============================================================
63:62   ``kind``     0
61:21   ``spare``    0
20:9    ``axon``     axon of the flit
8:0     ``payload``  payload of the flit
======  ===========  ===============================================================

End-of-step word (``chw_out_eos_beat_t``, ``m_axis_tlast`` = 1):

======  =========  =================================================================
Bits    Field      Meaning
======  =========  =================================================================
63:62   ``kind``   1
61:32   ``count``  spike beats of step s in the stream
31:0    ``step``   s
======  =========  =================================================================

The end-of-step word of step s is sent when the record that closes step s (the
release of s+1, or the stop after s) has reached the host and ``count`` spike
beats of step s have gone out, ``count`` being the delivered count of that
record. Each step of a run gets exactly one end-of-step word, sent in step
order. The first release of a run closes nothing new and sends none, and no
word is ever sent for step 0.

After a host reset the host side has seen no stop, so when the array was
stopped at the time, the first release of the next run sends an end-of-step
word for the last step of the previous run with count 0. When the reset fell
in a run, the spikes to the host are dropped until the next release reaches
it, so the next word has count 0 and the stream resumes with the step after
it. After any reset, output spikes wait until the first release or stop has
reached the host.

Backpressure on ``m_axis_tready`` holds spike flits in the host's NI and then
in the routers, and the step cannot close until they are taken, so a host that
stops reading stops the array.


Interrupt
=========

``irq`` is level-sensitive and active high. It is
``|(REG_IRQ_STATUS & REG_IRQ_ENABLE)``, registered in the host clock, and it is
low while ``rst_host_n`` is low.


Ports during and after reset
============================

===================  ======================================================================================
Reset                Seen at the ports
===================  ======================================================================================
``rst_host_n``       Every ready and valid output and ``irq`` are low. A run goes on without the host.
                     After the reset, the AXI slave may accept addresses in the first cycle. A tile
                     access is held for 3 host cycles and then until the old responses have drained
                     (``REG_STATUS.draining``). A ``REG_RUN`` write is held while
                     ``REG_STATUS.invalid`` reads 1.
``rst_mesh_n``       Tile accesses outstanding when the host sees the reset answer SLVERR, and so do
                     tile accesses that arrive while it is held (see below). ``s_axis_tready`` is low.
                     The run is aborted, and no end-of-step word is sent for its last step. Spikes
                     of the aborted run that wait behind the output stream are dropped once the
                     host interface sees the reset, at the second or third rising edge of
                     ``clk_host`` after the pin falls (at most 3 host cycles). A beat already
                     offered on ``m_axis`` then stays offered until it is taken, so at most one
                     spike beat of the aborted run leaves after that edge. Global registers are
                     served, and a ``REG_RUN`` write is refused or held as a tile access is (see
                     below).
``rst_core_n[i]``    Accesses to core i's blocks answer SLVERR. The array runs on without core i.
                     They still answer SLVERR until the tile sees the core out of its reset, two or
                     three mesh cycles after the core's first edge after the pin rises
                     (``TCTL_STATUS`` bit 32). After that, an access is held while the core's
                     crossing reopens.
array reset          As ``rst_mesh_n`` together with every core reset. The mesh counts as held in reset
                     until every domain has entered the reset, and the array reset ends when
                     ``REG_ARRAY_RESET`` reads 0.
===================  ======================================================================================

The host interface tells a mesh held in reset from one that is restarting. A
tile access or a ``REG_RUN`` write that finds the mesh down is held, not
refused, while the mesh restarts, and is then served. It answers SLVERR only
if, after it has waited 3 host cycles, the mesh is still held in reset by
``rst_mesh_n`` or by an array reset that has not yet reached every domain. The
3 cycles cover the synchronizer that brings ``rst_mesh_n`` into the host clock,
so an access that arrives after the pin has risen is never refused. The host
sees the mesh up within 6 mesh cycles and 3 host cycles after ``rst_mesh_n``
rises. A tile access then waits at the host's network interface while its
management crossings reopen, which ``REG_STATUS.draining`` shows, and leaves it at most 25
mesh cycles and 20 host cycles after the rise, which bounds the hold.
``draining`` reads 0 at most 3 host cycles later. A ``REG_RUN`` write that
finds no run active also waits for the crossings of every core whose ``rst_core_n`` is
high, and is taken at most 27 mesh cycles, 20 cycles of the slowest clock among
the host and those cores, and 3 host cycles after the rise. Each beat of a
burst is held or refused on its own. In an array reset a tile access or a ``REG_RUN`` write is held in the same
way once every domain has entered the reset, and an access to a core's blocks
answers SLVERR until that core has left its reset, which is before
``REG_ARRAY_RESET`` reads 0. A run written in that time starts once the mesh is
up and every core whose ``rst_core_n`` is high has left the reset and reopened
its crossings, disabled as every core is after an array reset. A core held in
reset by its own ``rst_core_n`` does not hold the run and joins it at the first
release after it leaves.

After a reset of core i alone, a ``REG_RUN`` write is held until the core's
crossings have reopened, at most 24 mesh cycles and 20 core cycles after the
core's first edge after the pin rises. The mesh tells a core held by its pin
from one whose crossings reopen by a synchronized copy of the pin, so a write
that reaches the host interface within 5 mesh cycles and 3 host cycles of the
pin's rise can start the run without the core, which then joins it at a later
release as the Specification describes under Reset of one core.

A core's crossing reopens some core cycles after the core has left its reset.
An access to the core's blocks that arrives in that time is held at the tile
until the crossing has reopened and is then served, so an access issued once
``REG_ARRAY_RESET`` reads 0 is never refused for the reset.

An access in the first cycle after a host or mesh reset ends is served
normally, once held as described above. After a core reset, an access to the
core's blocks is served normally once the tile sees the core out of its reset.


Where requests meet
===================

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Management access to a between-phases block while a phase runs
     - It waits for the phase in progress to end. During a run, the step whose value a read sees, or before which a write lands, is free. Stop the array for an exact result.
   * - Management access to the synapse memory or an axon table while a phase runs
     - It waits at most 8 core cycles (15 for the output axon table) and then takes a cycle from the datapath. Which spikes or neurons see the old or the new value is free, within the two cases below. Write configuration with the array stopped.
   * - Synapse word written during integrate
     - Seen by every bit after the unpack cursor, including rows already buffered. Entries already planned by the unpacker use the old data.
   * - Synapse word or trace word written while a learning sweep runs
     - It waits for the end of the sweep and the lanes' close pass, which the core finishes before it reports done.
   * - Lists that share bits in a learning sweep
     - Swept in ascending axon order, each list in list order, and every rewritten weight is seen by every later list, as if one synapse were rewritten at a time.
   * - Stop, core enable or mesh reset in the step that ends an epoch
     - The sweep and the close pass run to their end. After a mesh reset the core reports nothing for the step and waits for a release.
   * - Core reset during a learning sweep
     - The sweep is abandoned. Synapse rows already written keep their new weights and the others their old ones. Trace words are undefined until an init command, and the epoch position restarts at 0.
   * - Input axon entry written during integrate
     - Not seen by a spike whose entry was already fetched. Fetch runs up to five lists ahead of the unpacker.
   * - Two spikes on one axon in one step
     - Collision: counted, and the larger payload is kept (binary 256 beats any graded payload). The result does not depend on their order.
   * - Spikes of one step on the output stream
     - Their order is free. The set, the count and the end-of-step boundary are exact.
   * - Two AXI writes to one address
     - Done in the order their addresses were accepted. The later write's strobed bytes win.
   * - A read and a write to one address on the two AXI channels
     - Their order is free. A master that needs one waits for the write response before issuing the read, or for the read data before issuing the write.
   * - Stop during a run
     - The run ends at the first step boundary after the stop reaches the root, which is after the step in progress or the one after it. ``REG_STEP`` gives the last step once ``running`` is 0.
   * - Run written while a run is active
     - SLVERR, and the active run is unchanged.
   * - Core enable written during a run
     - It comes into force at the first release or stop that reaches the tile after the write, and which one that is is free. While the array is stopped it is in force at once. Wait for the write response before writing ``REG_RUN``.
   * - Multicast table written during traffic
     - A flit looked up before the write uses the old entry, and one looked up after it the new entry. Write tables with the array stopped.
   * - Core reset while a request to it is held
     - SLVERR. Whether a write was done is undefined, so read it back.
   * - Mesh reset while a core serves a request
     - SLVERR. The core finishes the access without a response, so a write may have landed.
   * - Init command during a run
     - Served between phases, so the step it falls in is free. Issue it with the array stopped.
   * - ``REG_LEARN_EPOCH`` or ``REG_LEARN_REWARD`` written during a run
     - In force from the first epoch that starts after the value reaches the barrier root, the same epoch at every core. Which epoch that is is free.
   * - ``CREG_LEARN_CONFIG`` written while a phase or a sweep runs
     - The write waits for the phase, or the sweep and its close pass, to end. A read is answered at once.
   * - Input beat after the end-of-step beat
     - Held (``s_axis_tready`` low) until the next release.
   * - Array reset during traffic
     - Every flit, crossing and count is cleared. Tile accesses in flight answer SLVERR. Spike beats already sent stay sent, and the aborted step gets no end-of-step word.
   * - Host reset during a run
     - The run goes on. Output spikes are dropped until the next release reaches the host, so the next end-of-step word has count 0.
