Termination protocol model
==========================

The termination protocol of the timestep barrier is model-checked in Murphi
(``dv/protocol/chw_termination.m``) with rumur, on a 2x2 mesh with the host.
The model works at the level of messages. Every record, release, token, sum
and flit is a variable, and every hop, crossing or handshake is a rule that
can fire at any time. Any latency and any interleaving of the mesh, core and
host clocks is therefore explored. A state that meets a message it does not
expect stops the run with an error.

``make model`` runs it. It is not part of CI.

What the model contains
-----------------------

There are five participants: the four cores, at tiles (0,0), (1,0), (0,1) and
(1,1), and the host, whose leaf joins at the root tile (0,0). The tree follows
the specification: (1,0) and (0,1) report to the root and (1,1) reports to
(0,1).

Each leaf publishes its record {step, done, sent}. The copy held at the
barrier node can lag the leaf by any time. On the mesh side of each network
interface the model keeps expected, drained, received and delivered, and
clears them when a release reaches the tile.

A flit carries its step. Its parity is what the hardware sees, and the full
step is kept only to check the result. When the mesh side drains a flit from
the outbound FIFO, drained goes up by one, expected by the destination count,
and one copy per destination enters the network. The mesh side of a
destination takes a copy only when the flit's parity equals its tile's
parity, so an early flit waits in the network. A copy that is taken counts as
received. It is written into the inbound FIFO and counted as delivered unless
the core is disabled or in reset, in which case it is dropped.

The root runs rounds. The token goes down one hop at a time and behind any
release on the same link, and each node latches {done, expected, received} of
its tile as the token passes. The root closes step s when two consecutive
rounds show every participant done, the sum of expected equal to the sum of
received, and the same sums in both. It then sends release s+1, or stop after
the last step. Each node switches its tile to the new step, applies a pending
core enable, latches delivered for the leaf, clears its counts, passes the
release on and hands {kind, step, delivered, enabled} to its leaf through a
handshake that holds one release.

A core that takes release s+1 waits until its inbox holds exactly the
delivered flits of step s, then integrates, emits and reports done. The host
leaf holds TREADY high from the release until the end-of-step marker. The
host output stream writes the end-of-step word of step s after the number of
flits that release s+1 reported.

The run has three steps (0, 1 and 2) and then a stop. Core (1,1) can be reset
once at any time during the run, and the host can write its core enable once
at any time, which turns it off, or on again after a reset.

What the model checks
---------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - check
     - failing condition
   * - invariant
     - A node has moved past step s while a step-s flit is still in an
       outbound FIFO or in the network.
   * - assertion at close
     - The root closes step s while a step-s flit is unaccepted.
   * - assertion at integrate
     - A core starts integrate of step s+1 while a step-s flit to it is in the
       network or in its inbound FIFO.
   * - error rules
     - A flit is taken from the router, drained or accepted by the inbox in
       the wrong step. The inbox holds more flits than the release reported.
       A flit reaches the host output after its end-of-step word. A release or
       token reaches a node in the middle of a round or after stop. A release
       reaches an enabled leaf that is not done, or a node whose handshake to
       the leaf still holds the previous release.
   * - deadlock
     - No rule can fire and the run has not finished. A livelock in which only
       rounds keep running is turned into such a deadlock, as described below.
   * - covers
     - Each of nine cases must be reached, among them the finished run, an
       early flit waiting in the network, a release that finds a delivered
       flit still in the crossing, a done record at the node while the flit is
       still outbound, a flit travelling to a disabled core and the reset core
       being enabled again. A cover that is not reached fails the run.

What we had to decide
---------------------

These choices are not spelled out in the specification's rules. The RTL and
the specification must follow them, or the model must change with them.

- A disabled core counts as done only when its handshake holds no release
  that the leaf has not taken, and, if the node gave it the release of the
  step, once its record at the node shows that step done. A reset of the core
  lifts the second condition. The first condition is explained below.
- A disabled core still takes every release, accepts the delivered flits of
  the previous step from its FIFO and reports done, but emits nothing.
- A core may accept a flit of step s before it has taken release s, because
  its tile's mesh side has already switched. The inbox writes the flit into
  the buffer of its parity, which integrate of step s-1 has already read.
- After a reset the core's leaf restarts with step 0, done clear and sent 0.
  The node's copy of its old record is not cleared, and the step comparison
  keeps it from being taken as done.
- The host leaf takes release s+1 only after the host output has written the
  end-of-step word of step s-1, so the output path holds one delivered count
  at a time.
- The run starts with release 0, which carries delivered 0.
- On each downward link a token never overtakes a release.

Why a disabled core waits for its handshake
-------------------------------------------

With the simpler rule "a tile counts as done at step s when its participant is
in reset or disabled", a disabled core that is slow to take its release lets
the next release overrun the handshake. The shortest case has no traffic at
all.

1. The run starts and the root sends release 0 down the tree.
2. Core (1,1) is reset (or the host writes its enable to 0, which takes effect
   when release 0 reaches node (1,1)).
3. Release 0 reaches node (1,1). The node offers {release, step 0,
   delivered 0, enabled 0} to the leaf, whose clock is slow, and the leaf does
   not take it yet.
4. The other four participants finish step 0. Node (1,1) counts its tile as
   done because the core is disabled.
5. Two rounds match, so the root sends release 1.
6. Release 1 reaches node (1,1) while the handshake still holds release 0.
   The handshake's data must stay stable, so the node has nowhere to put
   release 1.

If the node dropped or merged a release instead, the core could miss the
delivered count of a step in which it was disabled at the boundary. The flits
of that step would then stay in the inbox buffer that a later integrate of
the same parity reads.

A disabled participant therefore counts as done only when its release
handshake is idle. A core in reset has an idle handshake, so it still counts
as done at once. A disabled core that keeps its clock holds the barrier for
the few cycles it needs to take each release.

The design's release crossing holds a release at each of its ends, so there an
idle handshake at the node does not show that the core has taken the release.
The design and the model therefore also wait for the disabled core's record
of the step with done set, which the core sends once its discard walk has
ended.

The test for this case disables a core (by reset and by a write of its
enable) at a step boundary at the slowest core clock ratio, with stalls on
the core's release handshake, and runs at least three steps with no traffic.

Other results
-------------

The model finds no case in which the second round changes the result. Once a
participant is counted done it stays done for the step, and its tile's
expected count is then final, because drained equals sent. Received counts
only flits of the step, so a single round that sees every participant done
and equal sums already proves that every flit has landed. The two-round rule
is kept because the requirements ask for it. It guards against faults that
the model does not contain, such as a done flag that falls back.

Deliberately broken copies of the model were run to show that the checks
catch them. The copies are not kept.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - change
     - caught
     - by
   * - one round instead of two
     - no
     - nothing, only the cover of a round waiting for a second one fails
   * - previous round not cleared at a release
     - no
     - nothing
   * - no drained equal to sent check
     - yes
     - assertion, step closed with a flit unaccepted
   * - host takes a beat after done
     - yes
     - invariant, step advanced with a flit unaccepted
   * - delivered not cleared on reset
     - yes
     - deadlock, the re-enabled core waits for a flit that was flushed
   * - dropped flits counted as delivered
     - yes
     - deadlock
   * - no parity check on taking a flit
     - yes
     - flit taken from the router in the wrong step
   * - no step check on the leaf record
     - yes
     - release overrun at a leaf that had not started the step
   * - integrate without waiting for delivered
     - yes
     - assertion, integrate started with a flit still on its way
   * - disabled counted as done at once
     - yes
     - release overrun, the case above

Size and run time
-----------------

``make model`` explores 5,265,288 states and fires 36,245,730 rules. The
verifier takes 65 seconds on eight threads of a shared eight-core machine,
and the whole target 77 seconds, of which about ten are spent generating and
compiling the verifier. The time depends on the machine's load. The target
fails if the verifier reports an error, a deadlock or a cover not reached,
if its summary is missing, or if it runs past five minutes.

What the model leaves out
-------------------------

The model is cut down as follows so that it finishes within five minutes.

- Only the host and core (1,1) send flits, one per step each, to a fixed set
  of two destinations. The other cores receive and report. No flit goes to
  its own core through the local port, which takes the same mesh-side path
  as any other flit.
- Only core (1,1) can be reset or have its enable written, each once, and
  only during a run. The design also puts an enable written while the array
  is stopped in force at once; with no release in flight there is no
  handshake for that write to race, and the NI and barrier tests cover it.
- The leaf record of a core that sends nothing reaches its node together
  with the change. Only the sending participants have a record that lags.
- A record transfer carries the leaf's value at the time it lands, and a
  transfer that would change nothing at the node is left out.
- A core whose inbox is complete when it takes a release runs its step in
  the same rule. Integrate, update and emit are one rule.
- The upward sums are added into the parent at once. A round that latches a
  tile that is not done is dropped where it stands, and the root does not
  start a round while its own tile is not done. Both only let a round start
  earlier than in the hardware.
- The root starts at most two rounds in a row while nothing else changes.
  Two such rounds sample the same values, so a further round cannot close
  the step. This is what turns a livelock of rounds into a deadlock that the
  checker reports.
- The network is a set of flit copies per destination and step, with no
  order. Head-of-line blocking by an early flit is not modelled. An early
  flit of step s+1 exists only after every flit of step s was taken, so
  nothing can wait behind it for longer than the release takes to arrive.
- The end-of-step word of the host output is written as soon as the last
  reported flit is written.
- A reset is one event that empties both crossings of the core, clears its
  delivered count and disables it. Flits that the mesh side takes between
  the reset and its notice of it behave the same as flits flushed at the
  reset.
- The release handshake holds one release, where the design's crossing holds
  one at each end.
- There is one run. The first release of a next run, which can reach a node
  while its core still walks after the stop, is covered by the barrier
  testbench (``barrier_disabled_lag_r1_4`` and the tests beside it).
- Mesh reset, host reset, the watchdog, management traffic and step numbers
  beyond three are not modelled. Counts are small enough that their 32-bit
  width and wrap-around play no part.
