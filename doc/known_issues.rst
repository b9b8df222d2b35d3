============
Known issues
============

Each line is a feature not yet built, a defect, a limitation, a gap in the
tests, a failing test or a missed target, with its reason. A release has none
of the first two kinds and no data corruption or hang among the others.

Features not yet built
======================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Item
     - Reason
   * - Learning engine and the learning windows
     - Built after the inference path. The rule it must follow is settled in
       the specification. Until then the core has no learning parameter, and
       the trace windows and ``CREG_LEARN_CONFIG`` answer DECERR in both builds.
   * - Path of ``REG_LEARN_EPOCH`` and ``REG_LEARN_REWARD`` to the cores
     - The registers exist in the learning build, but the release record has
       no field for them and no other path is settled yet. Needed before the
       learning engine.
   * - ``make pnr``
     - Place and route of the 2x2 array, the equivalence check of the routed
       netlist and the gate-level simulation from X are not written yet.
   * - Coverage, formal and mutants in CI
     - ``make coverage`` (Verilator line and branch) is not part of the
       build yet. ``make formal`` runs the router and asynchronous FIFO proofs
       outside CI. The proof of the four-phase crossing is not written.
       ``make mutants`` runs the committed table; CI runs the units whose
       mutants are all caught (see below).

Defects
=======

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Defect
     - Reason
   * - A second reset of the write side of ``chw_async_fifo`` during the
       flush handshake of the first can pass a flushed entry and then read
       entries never written
     - Found by the proof ``formal_async_fifo_prove_any`` (``make formal``).
       If the write side is reset again while the read side still
       acknowledges the previous flush, it takes the old acknowledgement as
       the answer to its new request, restarts and accepts entries, and the
       read side's second acknowledgement then clears the write pointer under
       them. The flush handshake cannot tell one request from the next. Every
       crossing of the design uses this FIFO, so two resets of one domain a
       few cycles apart can corrupt the first flits after the second. The
       proof with resets only while both sides run (``prove_running``)
       passes.

Timing
======

``make synth`` times each unit at the slow corner on its synthesized netlist
with ideal clocks and no repair (mesh 1,666 ps, core and host 2,500 ps).
The figures below are worst setup slack per clock. Failing paths are to be
fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Unit
     - Worst slack
     - Failing path or note
   * - ``chw_router`` (8x8)
     - +31.7 ps
     - Met.
   * - ``chw_ni`` (core role)
     - +10.1 ps (mesh)
     - Met.
   * - ``chw_barrier_root``
     - +6.2 ps
     - Met.
   * - ``chw_host_if`` (8x8)
     - +250.7 ps (host)
     - Met.
   * - ``chw_barrier_node``
     - -43.0 ps
     - Input ``north_node_valid`` to ``node_parent_received[40]``, a
       three-operand 41-bit sum behind an assumed input delay of a fifth of
       the period. Registering the child answers meets timing but makes three
       registers per hop, against the one register per hop of the plan, so
       it is not taken. Inside the array the path is register to register and
       is not timed yet.
   * - ``chw_core``
     - -192.5 ps
     - ``u_synapse.g_weight[3].u_weight.product_q`` (weight times payload in
       ``chw_syn_weight``). Also ``u_synapse.u_unpack.cursor_q`` at -91.4 ps
       and the output axon table address at -27.2 ps. Core results move from
       run to run by tens of picoseconds on unchanged paths.
   * - ``chw_top`` 8x8 and 2x2
     - not measured
     - Synthesis of the array had not finished after about ten minutes at
       5.8 GB (8x8, one shared core and router) and 4.8 GB (2x2 flat), so the
       full-size figure required by the requirements is missing.

Limitations
===========

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Limitation
     - Reason
   * - A multicast table read can wait without bound
     - A management read of the table, and the read half of a write with a
       partial strobe, use the local input's copy and give way to a flit
       arriving on the local link. Under a flit on that link in every cycle the
       read waits for as long as the traffic lasts. Program and read tables
       with the array stopped.
   * - Drops lost from ``REG_ERROR_COUNT`` across a host reset
     - The host adds changes of the array's drop total into its count, and the
       first status report after a host reset only sets the base for later
       ones. Drops counted between the host reset and that report are missing
       from ``REG_ERROR_COUNT`` and raise no error interrupt. The router
       counters still hold them.
   * - WRAP bursts of an illegal length are not rejected
     - AXI allows WRAP bursts of 2, 4, 8 and 16 beats only. Other lengths are
       accepted and wrap on the byte mask ``((len + 1) << size) - 1`` instead
       of answering SLVERR.

The second round of the barrier never changes the result: the termination
model shows that one matching round already proves every flit landed. It is
kept because the requirements ask for two rounds, and it is not a defect.

Gaps in the tests
=================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Gap
     - Reason
   * - Round-robin fairness of the spike emitter
     - No test checks that every fired neuron is served within a bound. The
       flits and their counts are checked.
   * - An interrupt cause arriving in the same cycle as its write-one-to-clear
     - The interface requires the bit to stay set. No test makes the two meet
       in one cycle.
   * - Mutants m04, m14 and m18 (network interface and tile agent) and m09
       (four-phase crossing) survive their tests
     - ``make mutants`` with the committed table: m04 inverts the condition
       that retires a tile-agent response, m14 inverts the link-grant test of
       the NI's flit output, m18 swaps the operands of the router-counter
       offset, and m09 drops the check of a settled destination request in
       ``chw_hs_cross``. No test catches them yet, so the ``ni`` and
       ``hs_cross`` units are not in the mutant units of CI until one does.
       The ``top`` unit's row (m23, the external core reset ignored) is not
       judged yet and is not in CI either.
   * - Coverage figures not yet from one clean run
     - ``make coverage`` merged 94.4% of Verilator's line points and 96.2% of
       its branch points over all tests, but the RTL of eight files changed
       while those runs were going, and none of the cover points of the
       verification plan is collected by a covergroup yet. A clean run of the
       whole suite is still to be done.
   * - ``chw_clock_gate`` has no test
     - The wrapper is instantiated nowhere yet, and coverage excludes it for
       that reason.
   * - ``CCNT_STALLS``
     - The stall counters are read but never compared, because neither the
       reference model nor the unit models predict stalls.
   * - NI rate of one flit per core cycle at 1:1
     - ``ni_ratio_1_1`` runs that ratio but does not measure the rate.

Missed targets
==============

None. The synapse, neuron update, barrier and router figures meet their
targets in both simulators, and the specification gives each one with the test
that measured it.

Failing tests
=============

None. The known-failures list of the test suite is empty.
