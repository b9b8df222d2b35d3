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
   * - Tile, mesh and top integration, and the top-level tests
     - In progress. The top-level tests marked "with integration" in the
       verification plan join the suite with it, and ``make lint`` and
       ``make elab`` cover only the common and neuron units until the top is
       complete.
   * - ``make synth`` and ``make pnr``
     - Not yet available, so timing at 600 MHz and 400 MHz and the area are
       not measured.
   * - Coverage, formal and mutants in CI
     - Coverage is not collected yet. The router proof passes but runs by hand
       with no make target, and the proofs of the asynchronous FIFO and the
       four-phase crossing are not written. The mutant flow exists, but its
       table has not been drawn. All three join CI once every unit runs at the
       top level.

Defects
=======

None known.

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
