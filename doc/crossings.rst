Clock-domain crossings and RAM wrappers
=======================================

Every signal that leaves one of the mesh, core and host clock domains goes through one of two crossings.
Flits use ``chw_async_fifo``, a dual-clock FIFO with Gray-coded pointers. Barrier records, releases and
run control use ``chw_hs_cross``, a four-phase handshake with bundled data. Both sit on ``chw_sync2``, a
two-flop synchronizer, and each domain makes its own reset with ``chw_reset_sync`` (asserted
asynchronously, released on the second clock edge). Clocks are never compared, so any ratio works.

Asynchronous FIFO
-----------------

Normal operation
~~~~~~~~~~~~~~~~

The write side stores an entry in a flop array and advances its pointer. The pointer is one bit wider
than the address and goes to the read side as a Gray code through ``chw_sync2``, and the read pointer
comes back the same way. The read side shows the entry at the head of the array whenever its own pointer
differs from the synchronized write pointer. The write side is full when the synchronized read pointer
differs from its own in exactly the two top bits.

An entry written at a write-clock edge is valid on the read side two or three read-clock edges later,
and a slot freed by a read is seen by the write side two or three write-clock edges later. A slot thus
comes round in about six cycles of the slower clock, so by this count a depth of 8 keeps up one entry
per cycle and smaller depths throttle the stream. The tests do not measure this rate.
``DEPTH`` must be a power of two of at least 2, and elaboration stops otherwise. The network interface uses 16 for spikes and 4 for management.

The Gray code protects a sample of the pointer against one change in flight. The pointer changes at
most once an edge of its own clock, and the constraints hold every pointer bit's path to the shorter of
the two periods, so no two changes can reach the first synchronizer flop within one aperture of its
edge. A flop that resolves late does so only for the change nearest the edge, and every earlier change
has been taken cleanly, so a sample is always a value that the pointer had. For example, a write
pointer that goes from 1 to 3 (Gray 001, 011, 010) between two read edges can be seen as 011 for one
more cycle, never as 000.

.. list-table:: chw_async_fifo ports
   :header-rows: 1

   * - Port
     - Direction
     - Clock
     - Meaning
   * - ``wr_clk``, ``wr_rst_n``
     - in
     - write
     - write clock and its reset (asynchronous assertion, synchronous release)
   * - ``wr_valid``, ``wr_data[WIDTH-1:0]``
     - in
     - write
     - entry offered
   * - ``wr_ready``
     - out
     - write
     - the entry is taken at this edge when ``wr_valid`` is high
   * - ``wr_in_reset``
     - out
     - write
     - the FIFO is stopped or flushing because one of the two sides was reset
   * - ``rd_clk``, ``rd_rst_n``
     - in
     - read
     - read clock and its reset
   * - ``rd_valid``, ``rd_data[WIDTH-1:0]``
     - out
     - read
     - head entry
   * - ``rd_ready``
     - in
     - read
     - the head is taken at this edge when ``rd_valid`` is high
   * - ``rd_in_reset``
     - out
     - read
     - the FIFO is stopped or flushing because one of the two sides was reset

The read side holds ``rd_valid`` and ``rd_data`` until the entry is taken, unless a reset of either side
stops it first.

Reset of one side
~~~~~~~~~~~~~~~~~

A reset of either side empties the FIFO, and afterwards both sides start again from empty. Each side
sends the other a flush request with a two-bit step and a flush acknowledgement with the step of the
request it answers, all flops that cross through the pointer synchronizer. A side raises its request at
step 0 when it is reset. Each time it sees an acknowledgement that carries its present step, it moves
to the next step, and on the acknowledgement of step 2 it drops its request. A side acknowledges while
it sees the other side's request, with that request's step, and drops the acknowledgement when the
request drops. A side is stopped (``wr_ready`` or ``rd_valid`` low, ``*_in_reset`` high) while its own
request or acknowledgement is up, or while it sees either of the other side's. The steps are Gray-coded
(binary 00, 01 and 11), so each step changes one bit of the request and, once answered, one bit of the
acknowledgement.

The steps keep a side from taking an answer to an earlier attempt for the answer to its present one.
When a side (X) is reset, the other side (Y) may still answer words that X sent before the reset. Its
acknowledgement flop holds the answer to one of them, and its view and two synchronizer flops hold
three more samples. Y answers a sample only when it equals the sample before it, so these three give at
most two answers, and a second one only if the newest sample differs from the two before it and the
sample that Y's first edge after the reset takes repeats it. That sample can repeat the old word only
through a late bit, when the reset came within the settling time of that edge, and the answer to the
view's word then replaces the one in Y's flop at that same edge. X cannot see the replaced answer,
because its own reset holds its synchronizer for at least two of its edges. At most two stale answers
can thus reach X, and they come ahead of every answer to a later word, because Y's flops pass X's words
in order. Each step of X needs an answer that carries its present step, and the step changes after each
match, so no answer serves two steps. The match of step 2 is therefore made on the third answer X acts
on or a later one, which Y computed from a word that X sent after its reset. X drops its request only
once Y has seen its present request, stopped and cleared its pointer, and this holds however many
resets come in a row, since each reset starts the count again. Three steps need two bits. With two
steps, a side reset again during its own handshake can match both on stale answers and drop its
request while the other side has its reset still to answer. The proof ``async_fifo/prove_restart``
shows that with three steps a side drops its request only on an answer to a word of its present
attempt (Formal proofs, Resets at any time).

The request, step and acknowledgement bits can change together, and the synchronizer may then show a
mix of old and new bits for one sample, for example neither a request nor an acknowledgement. Each bit
of a sample is that bit of one of the last two words that the first synchronizer flop held, and the
older word can be the flop's reset value. At the power-on flush a side can thus see the other side's
acknowledgement one cycle before that side's own request. Every decision of the handshake is therefore
taken on two equal samples in a row: a side answers, moves to its next step, drops its request and runs
again only when the other side's flush bits are the same as one cycle earlier.

Each side clears its own pointer only while it is stopped and sees the other side's request or
acknowledgement, which means the other side has stopped too and ignores the pointer. We never clear the
pointers with the local reset, because an asynchronous clear changes several Gray bits at once under the
other side's synchronizer while that side may still be running. For the same reason a side that restarts
uses the other side's pointer only after its own acknowledgement flop has dropped, one clock after the
change is first seen, so a Gray bit that settles late is already stable.

The rules below are what a user of either side can rely on. The test benches check each of them.

.. list-table:: Reset behaviour of chw_async_fifo
   :header-rows: 1

   * - Event
     - Write side
     - Read side
   * - write side in reset
     - ``wr_ready`` low and ``wr_in_reset`` high from the assertion on
     - keeps delivering entries written before the reset for at most 3 read-clock edges, then stops
   * - read side in reset
     - keeps accepting for at most 3 write-clock edges, then stops. Entries taken in that window are
       discarded
     - ``rd_valid`` low and ``rd_in_reset`` high from the assertion on
   * - after the flush
     - every entry in the FIFO at the reset is gone, and no entry written before the reset is ever
       delivered after those 3 read-clock edges
     - nothing is delivered twice, and entries come out in write order
   * - restart
     - runs again within the bound of the table below, counted from the last release
     - runs again within the bound of the table below, counted from the last release

The restart bound is derived from the handshake rather than measured. We count in hops. A hop is the
time from a change of one side's flush word to the edge at which the other side acts on it. The change
reaches the first synchronizer flop at the receiver's next edge, less than one cycle later, the second
flop one edge after that, and the view register a third. The decision register is loaded at the fourth
edge, because the decision waits for two equal samples. A hop therefore takes at most 4 cycles of the
receiving side. The last hop, in which a side sees the other go quiet, needs no register because
``*_in_reset`` is combinational, and it takes at most 3. The two equal samples are compared over the
whole word (request, step, acknowledgement and its step), so a change that does not concern a decision
still starts the count again, and the sender's changes that come close together are paid for as
separate hops.

.. list-table:: Restart bound of chw_async_fifo, counted from the last release
   :header-rows: 1

   * - Reset
     - Side that was reset
     - Other side
   * - one side, held longer than 4 cycles of the other side
     - 15 own + 12 other cycles
     - 12 own + 12 other cycles
   * - one side, any length
     - 15 own + 16 other cycles
     - 16 own + 12 other cycles
   * - both sides, or a second reset of either side before the restart completed
     - 19 own + 16 other cycles
     - 19 own + 16 other cycles

The other side (Y) answers a reset of one side (X) within 4 of its own cycles of the assertion, one hop
for X's reset word. A reset held longer than that has been answered by its release, and the restart
then takes seven hops: X sees the answer and moves to step 1 (4 X cycles), Y answers step 1 (4 Y), X
moves to step 2 (4 X), Y answers (4 Y), X drops its request (4 X), Y drops its acknowledgement (4 Y),
and X sees Y quiet (3 X). Y runs again at the edge that drops its acknowledgement. A shorter reset
moves the whole chain by up to the 4 Y cycles of the first answer after the release, which gives the
second row. The second row holds for every length of reset.

When both sides are reset, both handshakes run at once. Each side's word then changes in up to five
rounds: the answer to step 0, three rounds that each answer the other side's next step and take its own
next step or drop its request, and the drop of the acknowledgement. Every change restarts the other
side's count. The longest chain we found alternates nine hops, but we have not proved that none is
longer. For example, with a write side much faster than the read side and both released together, the
write side answers step 0 (4 write cycles), the read side answers and moves to step 1 (4 read), the
write side answers step 1 and moves to step 1 (4 write), the read side answers step 1 and moves to step
2 (4 read), the write side answers step 2 and moves to step 2 (4 write), the read side answers step 2
and drops its request (4 read), the write side drops its request and its acknowledgement (4 write), the
read side drops its acknowledgement (4 read), and the write side sees it quiet (3 write). That is 19
write plus 16 read cycles. The same chain with the roles swapped bounds the read side.

A second reset of X before the restart completed leaves words of the earlier attempt in Y's synchronizer
and view, and Y can answer them as described above. X's reset word is steady from the assertion, so
every such stale answer is sent within 4 Y cycles of the last assertion and reaches X in the first hop
after the release. It can move X forward by up to two steps, ahead of the answers that the chain above
waits for, but it never lets X drop its request, so it adds no hop and the bound of the both-sides row
holds from the last release.

Each bound assumes that every synchronizer output settles within its cycle. A late bit shows a mix of
old and new bits for one sample and delays the two equal samples by one cycle, so it adds at most one
cycle of the receiving side per hop: 4 own and 3 other cycles for the reset side of a held reset, 4
own and 4 other for one of any length, and 5 own and 4 other for the both-sides row. At equal clocks
the waits for the first edge of successive hops cannot all be a full cycle, so measured restarts are
a few cycles shorter than the bound. The tests print the measured restart times in their ``INFO
restart`` lines (``make test``, tests ``fifo_out_ratio_*``, ``fifo_in_ratio_*`` and ``fifo_soak_*``),
and the soak checks every row of the table.

Note that the 3-edge window is the synchronizer latency. A side cannot learn of the other side's reset
faster without sampling an asynchronous event directly, which would let a consumer's flops see a ready
or valid that falls in the middle of a cycle.

Four-phase handshake crossing
-----------------------------

The source takes a record when ``src_valid`` and ``src_ready`` are both high, stores it in a holding
register and raises a request. The destination sees the request through ``chw_sync2``, copies the held
record into its output register, raises ``dst_valid`` and acknowledges. The source drops the request when
it sees the acknowledgement, the destination drops the acknowledgement when it sees the request fall,
and the source takes the next record once the acknowledgement has fallen. The held record does not change
while the request is up, which is the bundled-data timing constraint for synthesis: the holding register
to the destination's output register must be faster than two destination cycles.

A record appears at the destination three or four destination cycles after it is taken, and the source
can take the next record about six source cycles and six destination cycles after the previous one. The
destination keeps ``dst_valid`` and ``dst_data`` until ``dst_ready``, and it can hold one record while the
next one crosses.

.. list-table:: chw_hs_cross ports
   :header-rows: 1

   * - Port
     - Direction
     - Clock
     - Meaning
   * - ``src_clk``, ``src_rst_n``
     - in
     - source
     - source clock and its reset
   * - ``src_valid``, ``src_data[WIDTH-1:0]``
     - in
     - source
     - record offered
   * - ``src_ready``
     - out
     - source
     - the record is taken at this edge when ``src_valid`` is high
   * - ``dst_clk``, ``dst_rst_n``
     - in
     - destination
     - destination clock and its reset
   * - ``dst_valid``, ``dst_data[WIDTH-1:0]``
     - out
     - destination
     - record delivered
   * - ``dst_ready``
     - in
     - destination
     - the record is taken at this edge when ``dst_valid`` is high

A reset of either side returns both to idle. A record is never delivered twice and never in part,
and a record that the source took before a reset of the destination is never delivered after it.
The reset of either side also clears, at once, both synchronizers of the crossing: the destination's
copy of the request and the source's copies of the acknowledgement and the live flag. A request or an
acknowledgement from before a reset can then never arrive after it and be taken for one of a later
record. The release of the other side's reset is not synchronized to these flops, which is safe because
their inputs are low from that reset onward, so they hold zero whichever edge the release meets.

* Source reset. The request falls at once and the destination forgets it. A record that the
  destination had already copied into its output register is delivered once, and any other is lost.
  ``src_ready`` stays low until the source has settled (see below), 3 source cycles after the
  release, and the destination's live flag and a low acknowledgement have come through the
  restarted synchronizer. The holding register is not reset. With ``FLUSH_ON_SOURCE_RESET`` set,
  the copied record is dropped too (see below).
* Destination reset. ``dst_valid`` falls at once and a held record is lost. The source's view of the
  live flag falls at once, so the source takes no record from that moment. When the destination has
  settled it acknowledges, without delivering, a request that is already up, because that record
  may have been delivered before the reset. The live flag rises when the destination has settled,
  3 destination cycles after its release, and the source takes records again 2 or 3 source cycles
  later, but never before its own settle count, which the destination's reset also restarts, has
  run out 3 source cycles after that release.

With the parameter ``FLUSH_ON_SOURCE_RESET`` set, a source reset also empties the destination's
output register. The barrier leaf sets it on its release crossing, so that no release of a run
aborted by a mesh reset reaches the participant (specification, Reset of the mesh). The source's
live flag, low in the source's reset and for 2 source cycles after it, rides beside the request in
the same synchronizer, and the source's reset clears that synchronizer at once. At the first
destination edge after the assertion the output register drops its record, unless ``dst_ready``
takes it at that edge, and the destination takes no request until the live flag has come through
again, 2 or 3 destination cycles after the source's flag rises. No synchronizer delay lies before
the drop, so it comes ahead of anything the destination can learn of the reset by other crossings.
The drop samples a flag that falls asynchronously, as the capture samples the request, so a reset
inside the setup window of that edge can leave the output register undecided for part of the
cycle, as it can leave the first flop of a synchronizer.

The proof ``formal/hs_cross`` shows these rules between two free clocks with resets of either side at
any time (see the Formal proofs document). Its tasks ``prove_flush`` and ``cover_flush`` take a
crossing with ``FLUSH_ON_SOURCE_RESET`` set and show that a record held when the source's reset is
asserted is never delivered after the next destination edge.

Settling after a reset
~~~~~~~~~~~~~~~~~~~~~~

A synchronizer that restarts from its reset value shows the other side's level only after some edges,
and its bits need not all arrive on the same edge. A bit sampled at one edge shows 2 or 3 edges later
in silicon, because the first flop can resolve late. A side that reads the restarted synchronizer too
early therefore sees a low bit where the other side holds a high one, and the result depends on which
of two synchronizers, or which two bits of one, change first. We avoid the race by letting each side
act on the other side's bits only once its synchronizer provably shows a sample taken after the clear.

Each side has a settle count, a ``chw_reset_sync`` followed by one flop, cleared by every reset that
clears its synchronizer. The destination's (``dst_settled``) is cleared by its own reset, and the
source's (``src_settled_q``) by either reset, because both clear the acknowledgement's synchronizer.
The reset synchronizer releases on the second edge after the clear is released, or on the third if
that release is asynchronous to the clock and resolves late, so the count runs out after the third or
fourth edge. The synchronizer's first sample after the clear is taken at the first edge and shows by
the third at the latest, so from the edge after the count runs out every decision reads a sample
taken after the clear. The count is therefore always at least one edge longer than the
synchronizer's longest delay. A shorter count, for example the reset synchronizer alone, releases on
the second edge and can meet a request that shows on the third.

At the destination, the discard flag that a reset sets ends at the first settled edge that sees no
request, and the live flag toward the source is the settled flag. Every order is safe:

* A request that is up when the destination is reset stays up until the destination answers it. The
  source's copy of the acknowledgement was cleared by the same reset, and the destination raises
  the acknowledgement only when it answers, so the source has nothing to drop its request on. The
  destination therefore sees the request at its first settled edge and answers it with the discard
  flag still set, so the record is not delivered.
* A request that is low when the destination is reset stays low until the source sees the live flag,
  which is the settled flag itself and needs 2 or 3 more source edges and then 2 or 3 destination
  edges to come back as a request. The discard has ended before then, and every request the
  destination sees after it is for a new record.
* A source reset during the destination's settle count drops the request and clears the request's
  synchronizer, whose cleared value is then the true level. The destination ends its discard on it.

At the source, ``src_ready`` also needs the settled flag. Every order is safe:

* After a source reset the destination may still hold its acknowledgement for a request from before
  the reset. It drops it at its first edge after the assertion, because the same reset cleared its
  request synchronizer, and it raises it again only to answer a request that the source sends after
  the reset. A settled source that reads a high acknowledgement waits for it to fall, and one that
  reads a low one knows that the old acknowledgement has fallen for good. Without the count, the live
  bit could come through a cycle before the acknowledgement, and the source would take a record and
  then drop its request on the old acknowledgement, which loses the record.
* After a destination reset the source waits for the live flag, which rises after the destination
  has settled, and the acknowledgement stays low until the destination answers a request.
* A request that the source still holds across a destination reset needs no settle count, because
  only an acknowledgement raised after that reset can drop it.

The proof ``hs_cross`` shows these rules with a synchronizer model in which each change of each bit
takes 2 or 3 edges, and with reset synchronizers that release on the second or third edge (Formal
proofs, Four-phase crossing).

Status of the barrier root
--------------------------

The root's status reaches the host on a four-phase crossing inside ``chw_host_if``. Its source side,
in the mesh clock, is reset by a reset of either domain, through a ``chw_reset_sync`` of
``rst_mesh_n`` and ``rst_host_n`` together. The root loads its status record from its own state in
every mesh cycle and never holds one back. The host asks for the status with
``REG_STATUS.invalid``, which a host reset sets and which reaches the root through ``chw_sync2`` as
a level. Every record the root loads while it sees the request is marked as an answer, until a
marked one has been taken. While the bit is set, the host takes only answers, and only while it sees
the mesh up.

The status path does not need the destination's rule of acknowledging a request that it finds up
after its reset. The orders below hold for any synchronizer delay, because each rests on the order
of events at one side:

* A record that the crossing took before a host reset. The reset clears the source side at once,
  and the destination too, so the record is gone from both sides. The source takes a record again
  only after it has seen the destination's live flag, which rises after the host's release. Every
  record that lands after a host reset was therefore taken from the root after the reset ended, and
  the root loaded it at most one mesh cycle before.
* A record waiting at the root. There is none older than one mesh cycle.
* An answer mark left from a request before the reset, when a second host reset comes before the
  answer. The mark stays at the root, but the record it marks is loaded when the crossing takes it,
  so its contents are from after the reset, as above.
* The mesh in reset or restarting when the host leaves its reset. The root is in reset, the request's
  synchronizer reads 0 and the crossing's source is held in reset, so nothing is marked or taken. The
  request is seen two or three mesh edges after the mesh is up, and the host takes no record before
  it sees the mesh up itself. ``REG_STATUS.invalid`` stays set until then.
* A mesh reset while an answer is on its way. The answer is lost with the crossing's source, but the
  request is a level that holds until an answer lands, so the root marks records again once it is up.
* A late synchronizer bit. It delays the request or the sight of the mesh by one cycle, which only
  delays the answer. The copy of the root's counts that the answer carries is frozen two or three
  mesh edges after the host reset fell and is taken through two more registers, which covers the
  third edge (Specification, Host interface).

The tests ``host_status_after_reset`` and ``host_status_after_reset_slow_mesh`` (``make test``) read
the registers from the first cycles after host resets in each of these cases, and the root's checker
asserts the answer marking in every test that builds the root.

RAM wrappers
------------

``chw_ram_sp`` (one port) and ``chw_ram_1r1w`` (one read and one write port on one clock) return read
data one cycle after the read and hold it until the next read. An array of at most 4,096 bits is built
from flops, which are not reset. Larger arrays are tiled from ASAP7 macros in width slices and depth
banks. Only the addressed bank is enabled, and a registered bank select steers the read data.
``chw_ram_sp`` picks the macro whose tiling takes the least area from the LEF outlines, and the fewest
macros on a tie. ``chw_ram_1r1w`` uses ``fakeregfile_128x64`` and packs narrow words several to a row,
written through the macro's bit mask, using the fewest words a row that reach the smallest macro count.
A read and a write of the same address in one cycle return the old word.

.. list-table:: Macro tilings of the core's memories
   :header-rows: 1

   * - Array
     - Wrapper
     - Macros
   * - synapse SRAM, 4,096 x 256
     - ``chw_ram_sp``
     - 16 x ``fakeram7_256x256``
   * - input axon table, 4,096 x 48
     - ``chw_ram_sp``
     - 16 x ``fakeram_256x64``
   * - output axon table, 1,024 x 128
     - ``chw_ram_sp``
     - 4 x ``fakeram_256x128``
   * - inbox payloads, 4,096 x 9
     - ``chw_ram_sp``
     - 2 x ``fakeram7_2048x39``
   * - accumulator bank, 2,048 x 16
     - ``chw_ram_1r1w``
     - 4 x ``fakeregfile_128x64``, four words a row
   * - neuron state bank, 128 x 64
     - ``chw_ram_1r1w``
     - 1 x ``fakeregfile_128x64``
   * - multicast table copy, 128 x 40
     - ``chw_ram_1r1w``
     - 1 x ``fakeregfile_128x64``, 24 bits unused

The macro models in ``rtl/macros`` are our own and serve simulation and lint only. Synthesis treats the
macros as black boxes. The models update read data only on a read, so the wrappers rely on each macro
holding its output through writes and idle cycles.
