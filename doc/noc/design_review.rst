NoC design review
=================

The NoC architecture was reviewed before design work began by reviewers who
had only the requirements, the architecture and the controller's interface
specification. They walked concrete cases through ordinary traffic, limits,
errors, mode changes and the budgets. Each fault below was shown with a
concrete case and fixed in the architecture, and every fix is in the NoC
interface specification. The last column names the test or run that covers
each case. The review found the link loads of the reset schedule (24 of 32
slots on the busiest links), the 75% ceiling against the 60% utilization
target, the bound with round robin to the m-th slot, and the router's timing
and area budgets sound.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - Requestor 0 reads 256 beats from channel 1, then 4 beats from
       channel 0. With whole bursts returned at the R port, the channel-0
       flit waited about 680 cycles and no monitor counted it. A requestor
       reading three channels at the reset rate receives 36 beats per 32
       cycles and returns 32, so its flits also waited for credits outside
       the flow bound, and the composed bound was wrong.
     - Medium
     - R returns one flit at a time in round robin over the channels, which
       AXI4 read interleaving between IDs allows because the same-ID rule
       keeps every ID on one channel. The end-to-end bound adds the wait at
       the R port behind other channels' flits and behind the requestor's
       own response flits ahead.
     - ``dv/noc/tests/test_review.py::test_n1_long_and_short_burst``, and
       the composed-bound check of the system test with a requestor reading
       from several channels
   * - N2
     - DMA master 5 had an AW accepted and feeds its W from a read not yet
       issued. Software cleared run, the NI refused every AR, the W never
       came, idle was never set and no schedule could be loaded again.
     - High
     - While stopped, a requestor NI that holds an accepted AW with
       incomplete W data keeps accepting AR, as the controller's drain does.
     - ``dv/noc/tests/test_review.py::test_n2_copy_engine_stop``
   * - N3
     - The last R beat of connection 9 (requestor 2, channel 1) freed its entry and idle was
       set with that credit still owed. Software rewrote the tables while
       the credit-only flit was about to leave, flits of the old and new
       tables met at a router output, the credit was lost, and a depth-one
       sub-channel could never send again.
     - Medium
     - Idle also requires every credit counter back at its buffer depth
       with no credit owed. A stopped and idle NI sends nothing.
     - ``dv/noc/tests/test_review.py::test_n3_idle_credits_restart``
   * - N4
     - Software cleared run and set it again before idle. The checker
       passed and every slot counter jumped to slot 0 while the flits of
       memory node 0 were still crossing row 1, so one met a flit of memory
       node 1's new phase at the east output of router 5 (column 1, row 1) and was lost.
     - High
     - Setting run is accepted only while stopped and idle, otherwise
       PSLVERR, as for the tables.
     - ``dv/noc/tests/test_review.py::test_n4_run_before_idle``
   * - N5
     - A schedule gave connection 19 (requestor 4, channel 3) no slots and passed the checker. A
       stray read by requestor 4 to channel 3 was accepted and never left
       its source queue, same-ID reads to other channels waited behind it,
       and the next stop never reached idle.
     - Medium
     - The checker refuses any connection without at least one slot in each
       direction.
     - ``dv/noc/tests/test_review.py::test_n5_connection_without_slots``

The tests named here are written by the verification team to these names.
Until they exist and pass, a case counts as fixed in the specification only.
