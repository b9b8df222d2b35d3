=============
Design review
=============

Before design work started, the architecture plan was reviewed by reviewers
who had no part in it and saw only the requirements and the plan. They worked
concrete cases through it (ordinary operation, limits, errors, resets in
mid-operation and the budgets) and reported only faults they could show with a
failing case. A second review later worked four more cases. Every case of
these two reviews was a fault of the plan, and the plan was fixed before the
affected units were written. The model check of the termination protocol later
found one more fault, listed in its own section. A third review worked two later
changes to the architecture, the FIFO's three-step flush handshake and the
registered unit boundaries, and its table also keeps the cases that held. The
`Specification <spec.rst>`_ carries each fix of the first two reviews and of
the model check. The fault that the third review found was a gap in the
documents, which now state what the design does, and no test covers it yet.

The last column names the tests and runs that cover the case, with what each
one exercises. Tests are run by ``make test`` unless another target is named,
and ``make model`` (the termination model) and ``make synth`` run outside CI.
"Planned" or "No test yet" marks a case that no test exercises yet, and the
entry is updated as tests land. The top-level tests (``top_*``) run the whole
array on a 2x2 or 3x2 mesh against the reference model.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - With input gating off, or with a beat right after the end-of-step
       marker, the host injects a flit of step s after two rounds saw it done.
       Step s+1 is released, the flit's count is lost, and it is taken two
       steps late or the barrier hangs.
     - critical
     - No participant injects after it reports done. The host holds
       ``s_axis_tready`` low from done until the next release, and with gating
       off the input stream is not read.
     - ``host_if`` and ``host_if_slow_mesh``: ``s_axis_tready`` low from the
       end-of-step beat until the next release, and the stream not read with
       gating off. Host injection in the termination model (``make model``).
       ``top_gating_eos_1_4`` to ``top_gating_eos_1_1`` at every clock
       ratio: the next run's beats wait behind a run's last marker and are
       not taken between runs, and with gating off nothing is taken and
       ``s_axis_tready`` stays low.
   * - 2
     - A core resets in mid-step. A flit counted as received sits in its
       inbound FIFO and is flushed, or a flit counted as sent is flushed
       outbound, so the sums never match and the barrier hangs. Separately,
       done and the last flit cross through different synchronizers, so done
       can be seen before the flit is counted.
     - critical
     - The counts are kept on the mesh side of the NI. The leaf publishes
       {step, done, sent}, and a tile is done only when its mesh side has
       drained ``sent`` flits. A core in reset counts as done, flits to it are
       dropped and counted, the release carries the delivered count and
       integrate waits for it.
     - ``ni_ratio_1_4``, ``ni_ratio_1_3``, ``ni_ratio_2_3`` and
       ``ni_ratio_1_1``: core reset in mid-traffic, drops counted, delivered
       count restarting. ``barrier_4x4_r2_3`` and ``barrier_4x4_r1_3``:
       participant reset in mid-step, done published while the last flit waits
       to leave the NI. Participant reset and the done/flit race in the
       termination model. ``top_core_reset_integrate`` and
       ``top_core_reset_emit`` on 2x2 at 1:3: a core reset in integrate or in
       update and emit with its step held open, the run completing with the
       rest of the array.
       ``fifo_double_wr_reset_ratio_1_4`` and ``_1_1``, and
       ``fifo_double_rd_reset_ratio_1_4`` and ``_1_1``: two resets of one side
       of a crossing a few cycles apart. ``fifo_soak_*``: 1,500 random resets
       of either side or both in each run, at seven clock pairs. The FIFO
       proof with resets of either side at any time
       (``formal_async_fifo_prove_any``) does not finish within its limit and
       is listed as a known failure. ``formal_async_fifo_prove_restart`` proves
       with resets at any time that a side runs again only once the other side
       has seen a flush word of its present attempt.
   * - 3
     - A core resets with management reads queued in it. Their responses never
       come, responses are in order, and after eight the AXI slave blocks
       everything. After a host reset, an old tag-0 response matches a new
       tag-0 read and returns wrong data as OKAY.
     - critical
     - The tile management agent tracks requests outstanding at the core and
       answers each with an error when the core resets, and likewise for
       requests to a core in reset or disabled. Requests and responses carry a
       generation bit that toggles at each host reset (see also case 4 of the
       second review).
     - ``ni_ratio_*``: core reset with requests held in the core, each
       answered once with ``MGMT_ERR_CORE``. ``host_if``: host reset with reads
       outstanding, an old response told apart only by its generation, and a
       read in the first cycle after the reset. ``top_core_reset_emit`` and
       ``top_core_reset_integrate``: eight reads issued to a core as it is
       reset, each answered once, and the refusals counted.
       ``top_host_reset_reads``: a host reset with eight reads in flight,
       none of their answers seen afterwards, and a read in the first host
       cycle after it.
   * - 4
     - A multicast table in flops read in the allocation cycle takes about
       1.8 ns plus 1.2 ns of allocation against a 1.67 ns mesh cycle, and
       about 31,000 cells per router.
     - critical
     - One copy of the table per input in a 1R1W register-file macro, read in
       its own stage as the flit arrives, with the mask stored beside the flit.
       Unicast keeps two cycles per hop and multicast takes three.
     - ``router_mesh`` measures both zero-load latencies. ``make synth`` times
       the router of an 8x8 mesh at 1,666 ps on the slow corner, from the
       netlist before placement. In the last full ``make synth`` the router met
       the clock by 89.8 ps, and the 8x8 tile, whose worst path ends in its
       router, met it by 165.0 ps. Allocation starts from flops, and the late
       pops and grants reach only a few flops (the switch after the output
       registers, a FIFO read pointer and head tags that take a pop from a
       registered popped flag, credit counts that take a send from the
       registered grant), because the path through both arbiters to the pop had
       missed the clock by up to 214 ps.
   * - 5
     - A graded spike with payload 0 and a binary spike cannot be told apart,
       because neither the flit nor the inbox nor the axon entry carries a
       mode. One of them contributes wrongly, and a collision between them is
       undefined.
     - major
     - The payload is 9 bits with 256 meaning binary. A spike contributes the
       weight value times the payload shifted right by 8, and a collision
       keeps the larger payload.
     - ``syn_inbox``: collisions with payloads 0, 255 and 256, and a walk with
       the binary payload. ``core``: graded and binary sources against the
       core model. ``top_payload_mix``: binary and graded cores and the host
       send payloads 0, 255 and 256 into one axon in every step, into a
       negative weight. ``top_formats``: collisions with the larger payload
       first, last and equal.
   * - 6
     - An 8-bit destination count wraps on a 16x16 mesh (257 destinations with
       the host), so expected is wrong and the step closes early or never.
     - major
     - The count is 9 bits, with 0 meaning no target, so a target still fits
       32 bits. An elaboration assertion checks the width against the mesh
       size.
     - ``make lint`` (slang) and ``make elab`` elaborate the inference build
       at 16x16 (build ``inference_16x16``), where the elaboration assertion
       runs and passes.
       ``router_unit_16x16`` runs one router at full-width coordinates.
       ``top_broadcast``: trees to every core and the host on a 4x4 mesh,
       with counts 17 and 16.
   * - 7
     - The host reuses the core's NI, whose management classes point the
       wrong way, so the first AXI read has no request path and its response
       no credit.
     - major
     - The NI has a role parameter. The host's instance sends requests toward
       the mesh, takes responses, and has no tile management agent.
     - ``ni_ratio_*``: a host-role and a core-role NI joined link to link,
       with requests and responses both ways and an access in the first cycle
       after each reset. An AXI read and write on 2x2 in the first host cycle
       after a core, host or mesh reset ends, in ``top_core_reset_emit``,
       ``top_host_reset_reads``, ``top_host_reset_mid_step`` and
       ``top_mesh_reset_mgmt``. After a mesh reset the host holds a tile
       access while the mesh restarts and then serves it.
   * - 8
     - A management write to neuron state or an accumulator word lands between
       a pipeline's read and its write-back, is overwritten and is still
       answered as done.
     - major
     - Memories that a running phase reads and writes back are accessed only
       between phases. The others are served on free cycles with a bounded
       wait that stalls the datapath but never reorders it.
     - ``core``, ``core_backpressure`` and ``core_full_rate``: management to
       every core window against running phases. ``syn_unpack``,
       ``syn_unpack_seed2`` and ``syn_row_write``: management traffic during
       integrate within the bound, leaving the event stream as the memory
       says. ``top_barrier_mgmt``: neuron state read during a run returns a
       value the model held at a step boundary, and synapse, axon table and
       multicast table traffic leaves the run as the model has it.
       ``top_mgmt_all_memories``: every block read and written with the array
       stopped. Outcomes in the Interface document under Where requests meet.
   * - 9
     - Measured from release to release, the synapse rate is capped near 2.84
       per cycle, because integrate cannot overlap delivery and the fixed
       order needs the whole step's input first.
     - major
     - None. The target is measured over the step as written and is
       missed. ``syn_bench`` gives 2.859 synapse events per core cycle, in
       the simulator and in Verilator, over a step of delivery and
       integrate, which leaves out update, emit and the barrier. The
       integrate phase alone reaches 3.793, a figure of its own.
     - ``syn_bench`` reports both.
   * - 10
     - The credit loop at the local port crosses the clock boundary twice and
       takes 8 to 11 mesh cycles, so a 4-deep buffer starves the port.
     - major
     - NI spike FIFOs are 16 deep. The router target is measured on a 4x4
       mesh of routers with sources and sinks in the mesh clock.
     - ``router_mesh`` measures the throughput. ``ni_rate_1_1`` measures the
       NI's rate of one flit per core cycle at 1:1 in both directions.
   * - 11
     - The learning state does not fit the planned memories, and keeping it in
       the state word would shrink the refractory counter in one build only.
     - major
     - Pre traces and their history take a 4,096 x 16 memory of their own, and
       post traces a 128 x 16 bank per lane. The state word is the same in
       both builds.
     - Lint and elaboration of both builds (``make lint``, ``make elab``).
       ``top_learning_off`` compares the learning build with learning off
       against the model. Its Verilator run failed at power-on in the last
       CI run, on a fault of the four-phase crossing that Known issues lists
       as fixed under Defects, and it has passed in Verilator since. ``learn_random`` and
       ``learn_epoch_8`` read both trace windows back against the model
       after every epoch.
   * - 12
     - Lists share synapse rows. The learning sweep rewrites a row from a stale
       copy and loses the previous list's update.
     - major
     - The sweep forwards a row it has changed but not yet written to any
       later read of that row.
     - ``learn_sweep_shared_rows``: lists packed several to a row,
       duplicated and overlapping, against the reference model after every
       epoch. ``learn_sweep`` and ``learn_overlap`` against the rule computed
       in the testbench, with lists packed back to back and lists sharing
       bits, and the sweep checkers' assertions that a row held by both the
       cache and the row buffer reads the same in both.
   * - 13
     - After a watchdog timeout or an abort, flits of the old step stay in the
       network and are taken as spikes of a later run. After a mesh reset,
       cores inject flits of the old step.
     - major
     - An array reset clears the mesh and every core. Cores drop their
       outbound flits on a mesh reset and wait for a release.
     - ``core``: a mesh reset in update, then a run that starts again at step
       1. ``ni_ratio_*``: a mesh reset in mid-traffic, then a clean step.
       ``top_mesh_reset_mgmt``: a mesh reset in integrate, then an array reset and
       a clean run matching the model. ``top_watchdog_array_reset``: an
       illegal mask, the watchdog, an array reset, then a clean run matching
       the model.
   * - 14
     - The order of spikes within one step on the output stream depends on
       the clock ratio and stalls.
     - minor
     - No change. The order within a step is declared free, while the set and
       the end-of-step boundary are exact. A fixed order would need a
       4,096-axon sort buffer at the host and would limit the host to 4,096
       sources per step.
     - ``top_ratio_1_4``, ``top_ratio_1_3``, ``top_ratio_1_2``,
       ``top_ratio_2_3`` and ``top_ratio_1_1`` check the output stream of each
       step as a multiset against the model. ``top_ratio_sweep`` runs one
       network at three ratios and stall patterns and compares the fired
       state read in each pass with the first.

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 15
     - The end-of-epoch rule had the wrong sign. With fired-in-epoch flags and
       final traces, the later spike always has the larger trace at the sweep,
       so a pre spike at step 2 and a post spike at step 4 (bump 128, decay
       one half) potentiate by 2 and depress by 8, and every causal pair
       weakens its synapse. A model written from the same rule would agree.
     - critical
     - Each axon and neuron keeps an 8-step spike history and its trace at the
       start of the epoch. The sweep rebuilds the traces step by step and
       applies the pre trace as it stood at each post spike and the post trace
       as it stood at each pre spike.
     - ``learn_stdp_pairs`` with the example both ways round, against a model
       written from the specification and against the weights worked by
       hand (132 and 68 from 100 with reward 1). ``refmodel_selftest``
       checks the model on the same example.
   * - 16
     - A core is reset while the array is stopped after a step in which its
       mesh side delivered five spikes. The next release carries 5, the reset
       cleared the core's count, and those flits never come again, so
       integrate never starts and no done and no timeout follow. A host reset
       in mid-step stalls the output stream in the same way.
     - critical
     - The delivered count restarts at 0 when a participant's crossing
       reopens, and counts only flits written after that. A core reset also
       clears its needed count. The received count used for termination is
       unchanged. The watchdog counts from the release, not from all done.
     - ``ni_reset_delivered``: a run stops with five flits delivered, the core
       is reset and enabled, and the next release carries 0; a host reset in
       mid-step gives the host's next release 0 as well.
       ``ni_ratio_*``: delivered counts restart at 0 when a crossing reopens.
       ``core_init_during_run``: an init keeps the needed and accepted counts.
       ``host_if``: host reset while stopped, then a word of count 0.
       Participant reset in the termination model. ``top_core_reset_held``: a
       core reset while stopped after a step in which the host's spikes were
       delivered to it, held over a step, then enabled and initialized, and
       the next steps against the model. ``top_host_reset_mid_step``: a host
       reset in step 3 of a run, the next end-of-step word of count 0 and
       every later step against the model. ``top_reset_stopped_core``: a core
       reset while stopped with spikes in its inbox, then enable, init,
       reload and a run matching the model.
   * - 17
     - The host disables a core while it integrates. The barrier counts it
       done at once and releases the next step, and the core then emits flits
       of the old parity that count toward the new step, are held as early and
       hang the array.
     - critical
     - A core-enable change during a run takes effect only at a release or
       stop, at the same boundary in the barrier node, the NI mesh side and
       the sequencer. A core reset still disables at once.
     - ``barrier_4x4_r2_3`` and ``barrier_4x4_r1_3``: an enable cleared while
       the core is busy lands at the boundary, and one written while stopped is
       in force at once. ``ni_ratio_*``: an enable written in mid-step waits for
       the release. ``core``: a disabled step and a stop that finds the core
       disabled. ``top_disabled``.
       ``barrier_disable_mid_step_r1_4`` and ``ni_disable_mid_step``: an
       enable cleared after the core has sent part of its flits stays out of
       force until the next release, and the later flits are still counted.
       ``top_disable_mid_step``: an enable cleared while the core integrates
       a step held open at the host, in force from the next release as the
       model has it.
   * - 18
     - A read waits in a busy core for over 12,000 cycles while the host is
       reset twice, so the generation bit returns to its old value. A new read
       with the same tag to the same core then takes the old response as
       OKAY. A mesh reset does not toggle the bit at all.
     - critical
     - The mesh side of the host's NI counts requests outstanding in the
       array, and after a host reset no new request is issued until that
       count is zero. On a mesh reset the cores drop the requests they hold.
     - ``ni_host_reset_twice``: a request held in the core across two host
       resets, a new request with the same tag and generation held until the
       old response is dropped, and a mesh reset flushing the requests held
       for the core. ``ni_ratio_*``: host reset with requests held in the
       core, whose old answers never reach the host. ``host_if``: an old response with the new
       read's tag and tile, told apart by its generation. ``core``: mesh reset
       with a request held in the core. ``top_mesh_reset_mgmt``: a mesh reset
       with eight reads issued to a core, each answered once.
       ``top_host_double_reset``: a read held in a busy core over two host
       resets, then eight reads in the first cycle, each with its own data.

Termination model
=================

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 19
     - A disabled core is slow to take a release. Its tile counts as done at
       once, the step closes, and the next release reaches the node while the
       handshake to the leaf still holds the previous one (release overrun).
       Dropping or merging the release would lose a delivered count and leave
       stale flits in an inbox buffer that a later integrate reads.
     - critical
     - A tile counts as done only while no release waits at its node for the
       leaf. A participant in reset gets no release, so it still counts as
       done at once. Details in `Termination model <termination_model.rst>`_.
     - ``make model``. ``barrier_4x4_r2_3`` and ``barrier_4x4_r1_3``: a
       disabled participant with three releases on their way holds the step.
       ``barrier_disable_boundary_r1_4``: a core disabled by reset and by an
       enable write at a step boundary at 1:4, with stalls on its release
       handshake, over a ten-step run.

Third review
============

The third review read the requirements, the Clock-domain crossings document
(Asynchronous FIFO), the Specification (Unit boundaries, Resets) and the
Interface document (AXI4 slave, Spike output stream, Ports during and after
reset). It worked each case below on paper. Rows marked "holds" record a
reset or first-cycle case that the changed plan gets right.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 20
     - The host holds ``m_axis_tready`` low. The output stream register offers
       a spike beat of step 3, and the two-entry buffer behind it holds two
       more, when ``rst_mesh_n`` falls. Neither the Specification (Reset of the
       mesh, Unit boundaries) nor the Interface document (Spike output stream,
       Ports during and after reset) says what becomes of the three. If the
       buffer keeps its two, they wait for the first release, as output spikes
       do after any reset, and leave in step 1 of the next run, so the host
       sees up to N+3 spike beats ahead of the end-of-step word of step 1 that
       carries count N. If the register is cleared as well, ``m_axis_tvalid``
       falls without a transfer, which AXI4-Stream forbids.
     - major
     - Empty the buffer while the mesh is in reset and keep the offered beat
       until it is taken. The design already did both (the buffer is flushed
       while the host sees the mesh down, and the output register is cleared
       only by the host reset), but the documents did not say so. The
       Interface document now states it: after a mesh or array reset, at
       most one spike beat of the aborted run still leaves, and a host that
       counts the next run's first step takes it before it writes
       ``REG_RUN``.
     - ``top_out_stream_mesh_reset``.
   * - 21
     - A core side has dropped its flush request after the mesh side answered
       step 2, and waits for that acknowledgement to drop. The mesh side is
       reset at that moment, so its word goes from acknowledgement up to
       request up in one change. A late bit shows the core side one sample with
       neither, and a side that ran on that one sample would raise
       ``wr_ready`` for a cycle in mid-flush.
     - holds
     - None needed, provided the ``*_in_reset`` outputs follow the rule that a
       side runs again only on two equal samples, and not the view register
       alone. The next sample shows the request, so the side stays stopped,
       and the last hop still takes 3 cycles.
     - No test yet. Simulation produces no late bit, and
       ``formal_async_fifo_prove_any``, which would see it, is undecided.
   * - 22
     - A fast side X (mesh, 1:4) is reset for 2 of its cycles during its own
       restart, twice in a row. The slow side Y's acknowledgement flop still
       holds its answer to X's step 0 when X leaves reset, and X takes it.
       Y's view and synchronizer hold X's step 1 twice, so Y's first edge
       answers step 1, and X takes that too.
     - holds
     - None needed. Without a late bit at Y's first edge, Y's flop and one
       sample give the only two stale answers. With one, the flop is replaced
       at that edge, while X's reset still holds its synchronizer. X then
       matches step 2 only on an answer to a word it sent after its reset, as
       the Clock-domain crossings document derives.
     - ``fifo_double_wr_reset_ratio_1_4`` and ``_1_1``,
       ``fifo_double_rd_reset_ratio_1_4`` and ``_1_1``, ``fifo_soak_*`` (back to
       back resets of one side), ``formal_async_fifo_prove_restart``.
   * - 23
     - Restart bounds, recomputed hop by hop (4 cycles of the receiver each,
       3 for the last). One side held in reset: 4+4+4+3 = 15 own and 12 other
       cycles, and 12 and 12 for the other side. Any length: one more hop of
       the other side, 15 and 16, and 16 and 12. Both sides: the nine-hop
       chain gives 19 and 16. When one side is reset during the other's
       restart, with the other side at step 0, the reset side runs again
       within 16 own and 12 other cycles and the other side within 15 own and
       16 other. With it at step 1 they are 15 and 12, and 12 and 12.
     - holds
     - None needed. At 1:1 the known issues give 23 to 25 cycles for a reset
       side, within the 27 of a held reset.
       The Clock-domain crossings document gives the late-bit allowance for
       the reset side of a held reset but not for the other side (3 own and 3
       other cycles by the same count), which it should state. The both-sides
       row remains the longest chain found, not a proved bound, as that
       document says.
     - ``fifo_soak_*`` checks every row. ``fifo_out_ratio_*`` and
       ``fifo_in_ratio_*`` print the measured restarts.
   * - 24
     - The write side of a FIFO alone is reset in mid-traffic, and the writer
       offers an entry in its first cycle after the release.
     - holds
     - None needed. The read side stops by its third edge, no entry from
       before the reset follows, and the first write waits with ``wr_ready``
       low until the handshake ends, 15 own and 16 other cycles at most.
     - ``fifo_out_ratio_*``, ``fifo_in_ratio_*``, ``fifo_soak_*``.
   * - 25
     - The core's two-entry input buffer holds two spike flits when
       ``rst_mesh_n`` falls. The core learns of the reset up to 3 core edges
       later through the crossing and one more through its flop. The two
       flits enter the inbox after the reset, as the Known issues list says.
     - holds
     - None needed beyond that entry. The init that a bit-exact restart needs
       clears them, and the mesh must be up before the init can come, so they
       land ahead of it.
     - No test yet (the known issue says so).
   * - 26
     - The core sees the mesh reset one core cycle late, at its start and in
       the first core cycle after the crossing reopens.
     - holds
     - None needed. At the start the crossing's own ready and valid are
       already low. At the end a flit or request written after the restart
       needs 2 or 3 core edges to show, so none is offered in the cycle the
       flop still holds the reset, and the emitter waits one cycle more.
     - ``ni_ratio_*`` (mesh reset in mid-traffic, first-cycle access),
       ``core`` (mesh reset in update), ``top_mesh_reset_mgmt``,
       ``top_reset_mesh_phases``.
   * - 27
     - A core is reset alone while its input buffer holds two flits.
     - holds
     - None needed. The buffer is in the core's domain and is lost with the
       inbox, which is undefined until an init, and the delivered count
       restarts at 0.
     - ``ni_ratio_*`` (core reset in mid-traffic),
       ``top_core_reset_integrate``, ``top_reset_stopped_core``.
   * - 28
     - An AXI write burst whose data arrives before its address, and one whose
       first beat arrives in the address's cycle.
     - holds
     - None needed. ``s_axi_wready`` stays low until the address is taken,
       which AXI allows because ``s_axi_awready`` does not wait for
       ``s_axi_wvalid``. The beat is taken in the next cycle and passes the
       empty buffer in that cycle.
     - ``top_axi_data_before_address``.
   * - 29
     - The write data buffer holds two beats of a tile burst, waiting for a
       tag, when the mesh resets, and again when the host resets.
     - holds
     - None needed. In a mesh reset each beat is held or refused on its own,
       and the burst answers SLVERR if any beat was refused. In a host reset
       every ready and valid is low and the beats are lost, which needs the
       master reset with the slave, as for any AXI slave.
     - ``top_write_buffer_mesh_reset``, ``top_write_buffer_host_reset``.
   * - 30
     - The tile agent makes a multicast table write, and a flit looks up the
       same row in the next mesh cycle, while the write is still in the NI's
       table write register. A mesh reset lands in that cycle.
     - holds
     - None needed. The flit uses the old entry, which the Interface document
       allows, and a read that must see the write waits for its response, as
       that document asks. In the reset the write lands or is lost, the host
       gets SLVERR as for any tile access cut off by a mesh reset, and the
       tables keep their contents.
     - ``router_unit`` (table reads and writes under traffic),
       ``ni_ratio_*`` (router window through the tile agent).
   * - 31
     - The host is reset alone while the output stream buffer holds two
       spikes, and the mesh runs on.
     - holds
     - None needed. The buffer is in the host's domain, spikes to the host are
       dropped and counted until the next release, and the next end-of-step
       word has count 0.
     - ``host_if`` (host resets), ``top_host_reset_mid_step``.

Crossing order
==============

The release's own runs left three behaviours that rested on the order in
which two synchronizers happen to change, rather than on the design. One was
found when ``top_irq_host_reset`` failed in a Verilator run of the release's
CI, and the other two by reading the release's fixes. Each case was worked on
the RTL of the release, and each fix is in the Specification and the
Clock-domain crossings document. The synchronizer model of row 32 then found
the fault of row 35 in the four-phase crossing.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 32
     - Every ``chw_sync2`` in simulation changes exactly two destination
       edges after its input, where a flop in silicon can resolve an edge
       later. A case that depends on which of two synchronizers changes first
       is therefore seen in one order only, and a design that counts on the
       usual two edges passes every test.
     - major
     - A simulation model of the synchronizer takes ``chw_sync2``'s place in
       the jitter builds' file lists and delays each change of each bit by two
       or three edges, drawn from a seed, with delays that a test can force by
       instance. A named set of crossing, NI, barrier, host and top-level
       tests runs under it at two seeds in ``make test``, in both simulators
       (Verification plan, Synchronizer jitter).
     - ``sync_jitter_model``, ``sync_jitter_model_words`` and the
       ``jitter_*`` set. It found the fault of row 35.
   * - 33
     - A core that is busy (walking its buffer after a stop that found it
       disabled), or that still sees its reset flag after a core reset, holds
       a release in its leaf when the mesh is reset. The core dropped a
       release only if it was still offered in the first cycle in which the
       core saw the mesh-reset flag. With the flag already up there is no such
       cycle, so after the flag falls the core runs a step of the aborted run,
       and the next run hangs until an array reset.
     - critical
     - The leaf's release crossing drops a held release at the first core
       edge of a mesh reset, decided by its own synchronizer, which the reset
       clears at once, so no synchronizer stands in front of the drop. The
       core takes no release while it sees the flag and never drops one
       itself.
     - ``leaf_release_reset_r1_4``, ``_r2_3`` and ``_r1_1`` (both orders, 280
       cases each), ``hs_cross_flush_ratio_1_4`` and ``_1_1``,
       ``hs_cross/prove_flush``, ``core_mesh_reset_integrate``,
       ``top_release_held_mesh_reset`` and, under the synchronizer model,
       ``jitter_top_release_held_slow_release`` and ``_slow_flag``.
   * - 34
     - A host reset falls while the root's status record waits at the root or
       in the status crossing. After the reset the record lands, so
       ``REG_STATUS.running``, ``REG_STEP`` and ``REG_STEPS_LEFT`` show the
       state from before the reset for up to about 26 host cycles.
     - major
     - The status crossing's source is reset by either domain, and the root
       loads its record in every mesh cycle. A host reset sets
       ``REG_STATUS.invalid``, which crosses to the root as a request for its
       present status. Until a marked answer lands the three registers read
       their reset values, and the answer carries the root's event counts as
       they were at the reset, so no interrupt cause is lost.
     - ``host_status_after_reset`` and ``_slow_mesh``,
       ``host_irq_across_reset``, the barrier tests, and
       ``top_irq_host_reset`` with its second-reset and mesh-in-reset
       cases, which poll the registers back to back from the first cycle.
   * - 35
     - A four-phase crossing's destination is reset while the source holds a
       request for a record it has already delivered. The destination ends
       its discard as soon as its reset synchronizer releases. If the request
       synchronizer, which the reset also cleared, takes a third edge, the
       destination sees the request low for one edge, ends the discard, and
       then captures the old record a second time. On the source side, after
       a short source reset, the live bit can arrive before an
       acknowledgement from before the reset, so the source takes a record
       and drops its request on that old acknowledgement.
     - critical
     - Each side trusts the other side's bits only after a settle count one
       edge longer than the synchronizer's longest delay, cleared by every
       reset that clears its synchronizer.
     - ``hs_cross/prove`` and ``hs_cross/prove_flush`` with synchronizer bits
       of 2 or 3 edges (``not_after_dst_reset``, ``not_after_src_reset``),
       ``capture_after_reset_is_new`` in the crossing's checker, and the
       ``jitter_hs_cross_*``, ``jitter_barrier_*`` and ``jitter_host_*``
       tests.

Dendritic trees
===============

The plan for multi-compartment neurons was reviewed before any of it was
written, by a reviewer who had no part in it and read the requirements, the
plan and the lane's pipeline of the release. Each case below was worked
through the plan, and the plan was fixed before the lanes, the accumulators and
the model were changed. Row 41 was found later, while the rule of row 38 was
written into the Specification: the rule as the plan gave it does not give its
bound.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 36
     - In the learning build a dendrite that feeds its soma through the
       voltage join may never fire. Its post trace and spike history stay
       zero, so its synapses never learn, however often the soma fires.
     - major
     - Profile bit ``learn_from_root``. Before each epoch's sweep a reverse
       pass per lane walks the trees root first with the same push and pop
       bits and writes the root's post word into every flagged compartment.
     - ``top_tree_learn_from_root`` (learning build at the top: the flagged
       dendrite's weight moves as the model says, an unflagged one stays, and
       a flagged compartment with no parent takes its own word),
       ``lane_trees_learning`` (four reverse passes read back through the post
       trace window against the model's pass), ``top_trees_learning_2x2``
   * - 37
     - A soma with the OR join, subtract reset and a high threshold is fired
       three steps in a row by a child while at rest. Each forced spike
       subtracts the threshold, the third underflows past the negative rail,
       wraps to half scale and fires on its own.
     - major
     - A spike fired below threshold never raises the voltage. Subtract and
       none leave it, zero mode gives ``min(v', 0)``, and the subtract reset
       saturates at both rails.
     - ``top_tree_or_rails`` (a soma fired by OR while at rest, step after step,
       in subtract, none and zero mode at both rails, against the model and
       hand-worked voltages), ``lane_trees``, ``lif_lane_trees``
   * - 38
     - A 13-compartment dendrite listed leaves first needs 9 stack entries.
       With 8 the ninth push is dropped and every later pop of the tree is
       shifted, so the soma's result is wrong.
     - major
     - 9 entries, and children listed in an order under which 9 entries hold
       every tree a lane can hold (see row 41). The generator and the model
       check the rule, and an overflow stays defined and counted.
     - ``top_tree_figure`` and ``lane_trees`` (the complete ternary tree of
       121 compartments in one lane, which needs all 9 entries),
       ``top_trees_ternary_2x2``, ``top_trees_overflow`` (a tree that breaks the
       rule, with the error counts of every step against the model), and the
       model's self-test (``refmodel_selftest``)
   * - 39
     - A tree sits in one lane, so with neuron n in bank ``n mod 8`` every
       compartment's synapses land in one bank. An axon with 12 synapses onto
       one tree drains at one per cycle, and integrate falls to about one
       synapse per cycle.
     - major
     - Neuron n sits in bank ``(n + n div 8) mod 8``, and a rotator brings bank
       ``(i + j) mod 8`` to lane i in update cycle j.
     - ``syn_bench_trees`` (every list aimed at consecutive compartments of one
       lane: 3.995 synapse events per core cycle, 1.79 with the old map),
       ``acc_skew`` and ``acc_skew_stalls`` (every neuron and slot through the
       rotator, and bank-conflict stalls)
   * - 40
     - A threshold compare beside the final, unsaturated add misfires at the
       negative rail. A point neuron with threshold -2^23, v at -2^23 and
       u' = -10 fires in the release and would not fire with trees.
     - major
     - The fire decision is always that of the saturated v'.
     - ``top_tree_or_rails``, ``lane_trees`` and ``lif_lane_trees``
       (threshold -2^23 at the negative rail for a point neuron, bit-exact with
       the model)
   * - 41
     - Children listed deepest subtree first, as the plan had it, do not
       bound the stack. A root whose first two children are chains of six
       compartments and whose third is a tree of 81 needs 10 entries in 94
       compartments.
     - major
     - Children are listed largest subtree first (by compartments). Then the
       k-th child holds at most 1/k of its parent's compartments, and 9
       entries hold every tree of up to 242 compartments (Specification,
       Dendritic trees).
     - ``refmodel_selftest`` (the 94-compartment tree overflows when listed
       deepest first and not when listed largest first), ``lane_trees`` (the
       same tree in one lane), ``top_trees_overflow``

Disabled cores, run start and init
==================================

Top-level tests written from the Interface document found three cases in
which the documented rules did not hold at the array's ports. The rules and
their mends were then reviewed by a reviewer who had no part in them, who
worked each case through the changed Specification and RTL and found the
three document faults of row 46. Row 45 was found by the node checker that
came with the mend of row 42.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 32 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 42
     - A disabled core at 1:4 walks its buffer after each release. The node
       counted it done once the release crossing had taken the release, and
       the crossing holds one release at each end, so the root closed two
       more steps during the walk. A first release of a run then overwrote a
       stop still waiting at the node, and an enable that came into force
       while the core lagged let the new step's flits into the buffer the
       walk was about to clear, so integrate waited for ever.
     - critical
     - A disabled tile counts as done only once the record of the step shows
       its release taken and the walk ended (Specification, Leaves). A
       run's first release can still enter the leaf's crossing behind a stop
       whose walk has not ended. It waits there, and the stop's walk clears
       the other parity's buffer.
     - ``barrier_disabled_lag_r1_4``, ``_r1_3`` and ``_r1_1`` (fail on the
       old node), ``top_enable_while_behind_s4`` and ``_s5``,
       ``top_disabled_runs_1_3_1_4``, ``top_disabled_runs_1_2``, the node
       checker's ``a_done_after_walk`` and ``a_release_after_walk``, and
       ``make model`` with the new rule
   * - 43
     - ``REG_RUN`` written in the first host cycles after a mesh reset. The
       host saw the mesh up while its crossings and the cores' crossings
       still reopened, the nodes gave those participants no release of
       step 1 and counted them done, and step 1 ended without the host's
       end-of-step beat, or a core enabled just before took step 1 disabled.
     - critical
     - A ``REG_RUN`` write that finds no run active is held until the
       crossings of the host and of every core whose ``rst_core_n`` is high
       are open (Interface, REG_RUN).
     - ``top_run_hold_fast_host``, ``top_run_hold_slow_host``,
       ``top_run_after_mesh_reset_1760`` and ``_3450``,
       ``top_enable_after_mesh_reset``
   * - 44
     - An init command during a run cleared the inbox's accepted counts and
       the needed count. Flits of the step already accepted were also in the
       delivered count that the next release added, so integrate waited for
       ever.
     - critical
     - The init clears the buffers and keeps the accepted and needed counts
       (Specification, Management engine).
     - ``core_init_during_run`` and ``core_init_during_run_learning``,
       ``top_init_during_run``, ``top_init_during_run_1_4``,
       ``top_init_phases``
   * - 45
     - After a mesh reset the root starts again from step 0. The host's
       record kept the step and done flag of the run before, so after a
       run that ended at step 1 the host's node counted the host done at
       step 1 of the next run before it took the release.
     - major
     - The host clears its done flag while it sees the mesh down, as a core
       does (Specification, Host leaf).
     - ``top_run_after_mesh_reset_3450`` (the node checker's
       ``a_done_after_walk`` at the host's node)
   * - 46
     - The documents of the mends said that ``REG_STATUS.draining`` shows
       every host crossing, where it shows the management crossings, that
       the run hold follows a mesh or array reset, where it follows every
       reset that closes a participant's crossings, and gave a model run
       time over the model's own limit.
     - minor
     - The Interface document's REG_RUN, REG_STATUS and Ports during and
       after reset now say so, with the bound after a core reset, and the
       Termination model document gives the run of this version.
     - Document change. The bound after a core reset is derived, not
       measured.
