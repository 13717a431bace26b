Butterfly NoC verification plan
===============================

The Butterfly NoC is verified in cocotb on Verilator through the testbench
wrapper ``bfy_noc_tb``, which gives every requestor port and master port of
``bfy_noc_top`` flat AXI names. Eight cocotbext-axi masters drive the
requestor ports, a memory model answers on the 32 master ports, and an APB4
requester of the environment reaches the registers. Expected values come from
the *Butterfly NoC interface specification* through the checkers below, never
from the RTL. The testbench watches only the ports and the observation points
that the specification lists (router output registers, router inputs and slot
counters).

Checkers
--------

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Checker
     - What it judges
     - Where it runs
   * - Reference model (``dv/noc/model/noc_model.py``)
     - From the AXI handshakes, the ready signals and the tables it predicts,
       cycle by cycle, the flit at every router's local input (send slot,
       kind, destination, credits and payload bits), the flit at every
       destination router's local output (arrival), ``mem_*valid`` and the
       presented AR, AW and W fields, ``mem_rready`` and ``mem_bready``,
       ``req_arready``, ``req_awready`` and ``req_wready`` for every request
       presented, and the R beat and B that every requestor sees. It keeps
       the latency of every sent flit and the monitor registers.
     - Every top-level test
   * - Link checker (``dv/noc/env/link_checker.py``)
     - Follows every flit one router per cycle. Reports two flits that want
       one output in one cycle (a collision), a flit off its XY path, a flit
       lost, held or changed in flight, an arrival that differs from the
       path delay, a send in a slot whose table entry is not its flow's, and
       slot counters that differ or skip. It shares no code with the model
       beyond the flit layout and the node map.
     - Every top-level test
   * - Idle register bits
     - A router output register with bits set while ``valid`` is clear. The
       link checker notes every such register and judges the flow as if the
       register were empty.
     - Logged in every test, fails ``test_idle_flit_bits_zero`` only (see
       Known issues)
   * - Start timing
     - The slot counters restart inside the window that ``T0 = W + 12 P + 6``
       allows for the ``CTRL`` write, and follow a new ``PERIOD`` from the
       write on. The walk takes one cycle per slot and node, so the 2 by 2
       mesh restarts at ``T0 = W + 4 P + 6``
     - Every start of the NoC
   * - Bound calculator (``dv/noc/model/bound_calc.py``)
     - Checks a schedule in the checker's walk order and predicts
       ``CHECK_INFO``, computes every flow bound and the composed read and
       write bounds. The tests compare every flit's latency with its flow
       bound.
     - Every top-level test, and the schedule and review tests
   * - Memory model (``dv/noc/env/memory.py``) with the shadow memory in
       ``noc_common.py``
     - Stores what the master ports write, with strobes and every burst
       type, and returns it. Every read the masters make is compared with
       the bytes that requestor wrote, or with the model's background.
     - Every top-level test
   * - SVA checker modules (``rtl/noc/sva``, ``rtl/sva``)
     - Invariants inside the units. The testbench holds them off until the
       environment has run both clocks with the resets asserted, and a
       failing assertion stops the simulation
     - Every build (``--assert``) and every test

At the end of a test, ``final_checks`` waits until the model is idle and
fails on any model or link checker report, any flit over its flow bound,
an ``ERR`` value other than the expected one, and any difference between
``MAXLAT``, ``VIOL_CNT`` and ``VIOL_BITS`` and the model.

The environment starts every simulation variable at all ones
(``+verilator+rand+reset+1``) and gives both resets a falling edge before the
first clock edge. Verilator clears a flop with an asynchronous reset on the
edge of its reset only, so with random start values a reset synchronizer
that starts low never falls, and the checkers of the flops behind it fail at
their first clock edge. Random start values are therefore not used.

Schedules
---------

Three schedules are used at the 4 by 3 mesh. The two that are not the reset
schedule are written by ``dv/noc/env/schedules.py`` into
``dv/noc/tests/cases`` (generated files, committed with the script). The
tests at the 2 by 2 mesh use its reset schedule and ``even_2x2``, which
``dv/noc/env/schedules.py`` finds at run time.

.. list-table::
   :header-rows: 1

   * - Schedule
     - Period
     - Contents
   * - reset
     - 32
     - The ``TABLE`` reset values of the specification, three slots per
       flow
   * - ``schedule_uneven``
     - 32
     - Connection 22 (requestor 5, channel 2) with 8 slots in each
       direction, every other flow one, found by a backtracking search
   * - ``schedule_shortest``
     - 8
     - One slot per flow. Eight response flows share every memory node's
       table, so no shorter period exists, and the SMT solver
       ``yices-smt2`` found a contention-free assignment at 8
   * - reset, 2 by 2 mesh
     - 5
     - The ``TABLE`` reset values of the specification for that mesh, one
       slot per flow
   * - ``even_2x2``
     - 32
     - Three slots per flow at the 2 by 2 mesh, found by the backtracking
       search of ``dv/noc/model/schedule_search.py``

Running
-------

You run the suite with ``python3 dv/noc/run_tests.py``. It runs the pytest
suites of the environment and the model first, builds the wrapper into
``build/noc_tests/model`` once for every test module and runs each test in
its own simulator process with the fixed seed 20260101, two at a time. The
model sits in a folder below the build folder, because make links a
``verilator.o`` that it finds in the folder above its own, and the copies for
deliberate test bugs sit beside it. The system test and the smoke test have
runners of their own (``dv/noc/run_system_tests.py`` and
``dv/noc/run_noc_smoke.py``) and are left out here. A failing test
listed in the project's known-issues list ``dv/known_issues.txt`` under
the runner name ``noc_top`` is reported as a known issue and does not fail
the run. The closing line is ``N passed, N failed, N known issues``.

The modules named in ``MESH_MODULES`` of the runner run on a second build
of the same wrapper at another mesh, placed in a model folder of its own.
``test_mesh2x2`` runs on a build at ``NX_P = NY_P = 2`` in
``build/noc_tests/model_2x2``. The environment takes the mesh from the widths
of the wrapper's port arrays and the reset schedule of that mesh (period 5,
one slot per flow) from the specification. The model decodes the channel
from ``addr[pos]`` there, and the environment leaves out ``VIOL_BITS1``,
which addresses no register at that size.

``--reuse-build`` runs on the executable already in the build folder, and
``--testcase`` selects tests by a regular expression. The runner prints the
wall time of the Verilator and the C++ phase of every build, the CPU time of
the build, the wall time of the test jobs and the simulated cycles.

Build
~~~~~

The build keeps ``--assert`` and every checker module of
``rtl/bfy_noc_sva.f``. The following settings shorten it.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - VPI access
     - ``--no-public-flat-rw`` and a Verilator control file written into the
       build folder that makes public every signal of the wrapper and only
       the three observation points of the design
     - The runner of cocotb makes every signal public, which keeps every
       intermediate net in the C++ model
   * - C++ optimization
     - ``OPT_FAST=-O1``, ``OPT_GLOBAL=-O1``, ``OPT_SLOW=-O0`` through
       ``MAKEFLAGS``
     - A sample file of the model (3.4 MB of C++) took 20 CPU seconds at
       ``-O1``, 36 at Verilator's ``-Os`` and 12 at ``-O0``
   * - Output split
     - ``--output-split 20000``, ``--output-split-cfuncs 4000``
     - Smaller functions for the compiler
   * - Parallel jobs
     - ``--build-jobs`` and ``make -j`` with 2, or fewer when ``nproc`` is
       smaller
     - The machine is shared

Test list
---------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - What it checks
     - Cover points
   * - ``test_connections.test_every_connection``
     - A write and a read on each of the 32 connections, data and every
       flit's timing
     - Every one of the 64 flows carries a flit
   * - ``test_connections.test_idle_flit_bits_zero``
     - Every router output register reads zero in every bit while its
       ``valid`` bit is clear, from the first core cycle on and after flits
       have passed
     - Idle output registers of all 12 routers
   * - ``test_connections.test_burst_types_and_sizes``
     - INCR, FIXED and WRAP bursts of sizes 1 to 16 bytes and 1 to 17
       beats, W packing, unpacking and R packing
     - Flits of 1 to 4 beats, WLAST and RLAST in every beat position
   * - ``test_connections.test_all_connections_random`` with
       ``schedule=reset``, ``uneven`` and ``shortest``
     - All 32 connections loaded at once by random reads and writes of 8
       requestors with 4 workers each, on each schedule. No flit of any
       flow may exceed its bound, and every flow must carry a payload flit.
       Figure: worst latency of every flow against its bound, printed per
       flow
     - Credit-only flits, sub-queue round robin, a restart with a new
       period
   * - ``test_tightness.test_worst_pattern_reaches_bound``
     - For every flow of the reset schedule a constructed pattern makes all
       heads of the connection's flow eligible together in the cycle that
       waits longest for the ``m``-th slot, so that the last one in round
       robin order leaves at that slot. Target: every flow reaches at least
       90% of its bound. Figure: worst latency of every flow against its
       bound
     - Three request heads and two response heads eligible in one cycle
   * - ``test_control.test_w_before_aw``
     - W presented before its AW waits with ``req_wready`` low
     - ``req_wready`` low for a beat without AW
   * - ``test_control.test_same_id_two_channels``
     - Same ARID and AWID to two channels, acceptance by the same-ID rule
     - ``req_arready`` low for the same-ID rule
   * - ``test_control.test_rready_held_low``
     - Requestor 0 holds RREADY and BREADY low for 3,000 cycles while the
       others run random traffic. Their flit latencies stay within the
       bound
     - R and B credits exhausted
   * - ``test_control.test_controller_ready_low``
     - One master port holds ARREADY, AWREADY and WREADY low, only its own
       connection waits
     - AR, AW and W credits exhausted
   * - ``test_control.test_stop_and_drain``
     - Stop under random traffic, drain to idle, restart
     - ``req_awready`` low while stopped
   * - ``test_control.test_refused_schedules``
     - A collision, a connection with response slots missing and one
       without slots are refused with the ``CHECK_INFO`` the bound
       calculator predicts, then the reset schedule passes
     - ``CHECK_INFO.KIND`` 1, 2 and 3
   * - ``test_control.test_monitor_counts_violation``
     - A ``BOUND`` below the schedule's bound. ``VIOL_CNT`` and
       ``VIOL_BITS`` against the model
     - A violation counted
   * - ``test_control.test_core_reset_mid_traffic``
     - Core reset with reads in flight, every ready and valid low in reset.
       An AR of requestor 6 and an AW of requestor 2, queued while the core
       is in reset, are presented from the first core cycle ``R0`` and must
       be accepted in ``R0``, then complete with their data checked
     - AR and AW handshakes in ``R0``
   * - ``test_control.test_run0_write_during_walk``
     - The NoC is stopped (``STATUS`` reads 0x2), started with ``RUN`` 1,
       requestor 0 presents an AR, and a ``CTRL`` write of 0x502 (``RUN``
       0, ``MON_EN``, ``IE_CHECK``, ``IE_VIOL``) lands inside the checker
       walk. ``CTRL`` and ``STATUS`` are read until the NoC runs. Reads
       inside the walk must return ``CTRL`` 0x502 with ``CHECK_BUSY`` set,
       and reads from ``E + 1`` on ``CTRL`` 0x503 with ``RUNNING`` set and
       ``CHECK_BUSY`` clear. The AR must wait with ``req_arready`` low and
       be accepted in ``T0 = E + 4``, with every slot counter at 0 and
       ``T0`` inside the window of the start write. It completes with its
       data checked. A ``RUN`` 0 write after the walk then stops the NoC,
       an AW waits while stopped, and a restart completes it
     - ``CTRL`` write with ``RUN`` 0 during the walk
   * - ``test_control.test_apb_reset_mid_traffic``
     - APB reset alone while traffic runs on. A read of ``ID`` whose setup
       phase is the first ``pclk`` cycle with ``presetn`` high must see
       ``apb_pready`` low for two ``pclk`` cycles and then complete with the
       ``ID`` value and without PSLVERR
     - APB transfer in the first ``pclk`` cycle
   * - ``test_review.test_n1_long_and_short_burst``
     - A 256-beat read on channel 1 and a 4-beat read on channel 0 of
       requestor 0. The short burst interleaves at a flit boundary and its
       latency stays within its composed bound
     - R round robin over channels
   * - ``test_review.test_n2_copy_engine_stop``
     - Stop between a copy engine's AW and its AR. The AR is still
       accepted, the W completes, idle is reached
     - AR accepted while stopped
   * - ``test_review.test_n3_idle_credits_restart``
     - At idle the model holds no state (credits back, nothing owed, mesh
       empty), then a restart on the shortest schedule runs every
       connection
     - Restart with a new period
   * - ``test_review.test_n4_run_before_idle``
     - With a read held at its master port, ``RUN`` written before idle
       ends PSLVERR and leaves ``RUN`` clear
     - PSLVERR on ``CTRL``
   * - ``test_review.test_n5_connection_without_slots``
     - A connection without slots is refused with ``CHECK_NO_REQUEST`` and
       its connection
     - ``CHECK_INFO.KIND`` 2

The following tests run at the 2 by 2 mesh.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - What it checks
     - Cover points
   * - ``test_mesh2x2.test_run0_write_during_walk``
     - The sequence of ``test_control.test_run0_write_during_walk`` with
       the walk of ``4 P + 2`` cycles of this mesh. The test first loads
       ``even_2x2``, because the reset walk of 22 cycles is shorter than the
       window of one APB write, so no write could be placed inside it with
       certainty
     - ``CTRL`` write with ``RUN`` 0 during the walk
   * - ``test_mesh2x2.test_same_id_decoded_channel`` with
       ``direction=write`` and ``read``
     - Requestor 0 issues two bursts of one ID, the second while the first
       is outstanding, with the channel fields (3, 1), (1, 3), (2, 0) and
       (3, 0) on the reset schedule at ``CHAN_POS`` 12, the first pair at
       0x3040 and 0x1080. The first three pairs share a decoded channel, so
       the second burst must be accepted in the cycle it is presented. In
       the last pair it must wait until the first burst's response has been
       handed over. Every response is OKAY and the data is checked
     - Same-ID rule on the decoded channel

``test_system`` (one Butterfly-DMC behind memory node 0) and the smoke test
``test_noc_smoke`` (run by ``dv/noc/run_noc_smoke.py``) have their own
owners and are not described here.

Unit suites
-----------

``dv/noc/model/tests`` checks the bound calculator against the connection
table of the specification, the package constants ``NOC_TABLE_RESET`` and
``NOC_BOUND_RESET``, the worked example of the end-to-end bound (322 and 299
cycles), refused schedules and the schedule search. It checks the model
against cases worked by hand from the specification: the timing of a single
read and the credit that returns on the next response slot, the round robin
of AR, AW and W and a flit that takes its whole bound, four credits stopping
a fifth read, a chosen head that still holds its source queue entry in its
decision cycle, R interleaving at flit boundaries, violations counted once,
W and R packing and the address decode. ``dv/noc/env/tests`` feeds the link
checker an ideal mesh, which must pass, and planted faults (a collision, a
lost flit, a flit off its path, a held flit, a send outside its slot, slot
counters that differ, bits set with valid clear), each of which must be
reported. It also checks that a register with bits set and valid clear is
noted once and judged as empty when it does not fail the test, and that the
counters may go on to a new period only after a ``PERIOD`` write.

Results
-------

The figures below were measured with ``python3 dv/noc/run_tests.py`` on a
shared machine of 8 CPUs with a load average of about 20, with two build jobs
and two simulation workers. The RTL was changing during the measurement.

.. list-table:: Run time
   :header-rows: 1

   * - Phase
     - Wall time
     - Other figures
   * - pytest suites of the environment and the model
     - about 10 s
     - 32 tests (34 since the run)
   * - Build of ``bfy_noc_tb``
     - 335 s (Verilator 54 s, C++ 281 s)
     - 599 CPU seconds, 95 C++ files, 39 source files
   * - Test jobs
     - 547 s
     - 21 jobs, 135,256 simulated cycles
   * - Whole run
     - 898 s
     - CI aims at half an hour for both blocks together, and the README
       gives the time of each target in a full ``.ci/run``

An earlier build of the same settings on 32 source files took 233 s (Verilator
35 s, C++ 198 s, 393 CPU seconds). A build with cocotb's default settings
(every signal public, C++ at ``-Os``) was not run to its end here, so no
figure is given for it. On the RTL that opens the ready outputs one cycle
after ``R0``, with the model following that rule, a run that reused the
build (``python3 dv/noc/run_tests.py --reuse-build --no-unit -j 4``) passed
all 20 top-level tests, with test jobs of 338 s for 129,774 simulated cycles
on the same shared machine.

.. list-table:: Bound figures
   :header-rows: 1

   * - Test
     - Schedule
     - Payload flits
     - Closest flit to its bound
     - Flits over the bound
   * - ``test_worst_pattern_reaches_bound``
     - reset
     - 256
     - Every one of the 64 flows at 100% (target 90%)
     - 0
   * - ``test_all_connections_random/schedule=reset``
     - reset
     - 592
     - 100% (flow 4, 36 of 36 cycles)
     - 0
   * - ``test_all_connections_random/schedule=uneven``
     - ``schedule_uneven``
     - 592
     - 100% (flow 4, 100 of 100 cycles)
     - 0
   * - ``test_all_connections_random/schedule=shortest``
     - ``schedule_shortest``
     - 592
     - 100% (flow 11, 28 of 28 cycles)
     - 0

Every test prints the worst latency and the bound of every flow in its log
(``build/noc_tests/run_<test>/sim.log``).

Deliberate test bugs
--------------------

The environment is probed with deliberate test bugs, listed in
``dv/noc/tests/cases/mutants.tsv``. None of them is ever part of the product.
``python3 dv/noc/run_tests.py --mutant <id>`` copies ``rtl/`` into
``build/noc_tests/mutant_<id>``, plants the fault in the copy, builds it and
runs every test module except the system test, with every test stopped by
its cycle watchdog at 15,000 cycles at the latest (the longest test needs
11,848 on the product). A failing test catches the mutant, and its cycle
watchdog counts as a catch. A build error or a wall-clock time-out catches
nothing. ``test_idle_flit_bits_zero`` fails on the product and is not
counted. The faults of the router, the inject unit and the R return are
drawn, because the RTL bodies are not read by the verification team, and
the table names the line and the operator without quoting it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - Id
     - Deliberate test bug
     - Result
   * - 1
     - YX instead of XY routing in ``route_port`` of the package
     - Caught by ``test_every_connection`` (link checker: a flit lost at
       router 0's east output and found at its south output),
       ``test_burst_types_and_sizes`` and
       ``test_all_connections_random/schedule=reset`` (cycle watchdog at
       30,000 cycles). The other 17 tests were stopped before their end to
       save time and give no verdict.
   * - 2
     - Destination buffers and credit counters of 5 flits instead of 4
     - Caught by ``test_rready_held_low`` (a fifth R flit sent without a
       credit, ``mem_rready`` high with the R queue full).
       ``test_core_reset_mid_traffic`` failed too (the AR presented in
       ``R0`` not accepted there), but the copy may already have held the
       RTL change of Known issues, so that failure is not counted. Not
       caught by the other 18 tests, among them
       ``test_controller_ready_low``, whose three held reads never use up
       the four AR credits.
   * - 3
     - The start reaches the slot counters one cycle late
       (``NOC_START_STAGES`` 3)
     - No verdict. The copy was taken from RTL whose ready outputs stay low
       in ``R0`` (see Known issues), and all 20 top-level tests failed on the
       product in the same way, so the failures of this run do not show the
       fault.
   * - 4
     - Operator fault on a drawn line of the router
     - Not run for lack of time
   * - 5
     - Operator fault on a drawn line of the inject unit
     - Not run for lack of time
   * - 6
     - Operator fault on a drawn line of the requestor NI's R return
       (``bfy_noc_req_rret.sv`` line 73, ``==`` to ``!=``)
     - Not run to its end. A first run copied an RTL file in the middle of
       an edit and did not build, and a second run on the RTL of Known
       issues was stopped, because every test fails there anyway.

Three further faults (a router in which the highest input wins, an inject
unit that counts a violation one cycle late, and a requestor NI that returns
R in whole bursts) need edits inside the RTL bodies, which the verification
team does not read, so they are not in the table.

Known issues
------------

No test of this suite fails today, so ``dv/known_issues.txt`` lists no
``noc_top`` test. The specification (Flits) leaves the other bits of a
flit whose ``valid`` bit is clear without meaning, so the link checker
judges such a router output as empty and only notes it.

Two readings of the specification are built into the model and agree with
the RTL. A head chosen in cycle ``t`` still holds its source queue entry in
cycle ``t``, so a request or a closing W beat presented in that cycle finds
the queue full. The specification does not state this rule. A ``PERIOD``
write takes effect in the slot counters at once, before the next start, which
follows from the counter rule in Slot tables and slot counters.

Not covered
-----------

The following items are not in the suite, and no result is claimed for
them.

* The start time ``T0 = E + 4`` is checked only against the window that the
  APB crossing leaves for ``W``, about 10 to 40 cycles wide, so a start that
  is a few cycles early or late inside that window is not detected.
* FIXED bursts narrower than the bus are driven by cocotbext-axi with the
  byte lanes of an INCR burst, so the NoC passes the strobes it is given,
  but a master that keeps one byte lane for every beat is not exercised.
* Random start values of the simulation variables are not used (see
  Checkers), so a flop without reset whose start value matters is only
  exercised with all ones.
* AR, AW and W credits never run out at the top level.
  ``test_controller_ready_low`` holds three reads at one master port, fewer
  than its four AR credits, and sends no write there, so a requestor NI
  that sent a fifth AR, AW or W flit without a credit would pass it
  (deliberate test bug 2 shows this).
* ``CTRL.MON_EN`` cleared and ``CTRL.MON_CLEAR`` are not exercised at the
  top level.
* ``COLL_INFO``, ``ERR.COLL`` and the interrupt are not exercised at the top
  level, because a checked schedule never causes a collision and the tables
  cannot be written while the NoC runs.
* ``CHAN_POS`` values other than 12 are not exercised at the top level.
* At the 2 by 2 mesh only the tests of ``test_mesh2x2`` run. The reset
  values of its ``TABLE`` and ``BOUND`` registers are not read back, and
  its unused register words are not checked for PSLVERR.
* The system test checks the composed bound of reads only. Its write bound
  is not exercised, and the reference model and the link checker are not
  attached to the system testbench, which has one controller in place of
  eight memory models.

System test
-----------

``dv/noc/run_system_tests.py`` (runner ``noc_system``, build folder
``build/noc_system``) builds ``dv/noc/tb/bfy_noc_system_tb.sv``:
``bfy_noc_top`` with one ``bfy_dmc_top`` and the controller environment's
PHY model behind memory node 0, master ports 0 to 7 on controller ports 0
to 7, and memory models on the other 24 master ports. Both blocks share the
core clock and reset, as the specification requires, and each has its own
APB port. The controller is brought up with its shortened parameter set.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - ``test_system_row_hit_read_utilization``
     - Eight requestors stream row-hit reads through the NoC to channel 0.
       The controller's data bus is at least 60% busy over 3,000 cycles
       after 400 cycles of warm-up (measured 74.9%, the reset schedule
       allows 75%), every read stays within its composed end-to-end bound
       computed by ``dv/noc/model/bound_calc.py`` from the NoC tables and the
       controller's ``BOUND`` registers (worst 79 of 229 cycles), the
       controller's ``VIOL_CNT`` registers and the NoC's ``ERR`` and
       violation registers read zero, and every NoC ``MAXLAT`` is within its
       flow bound.
   * - ``test_system_rready_held_low``
     - Requestor 2 holds RREADY low for 4,000 cycles with 8 reads
       outstanding while the others stream to channel 0 and read from the
       memory models. The back-pressure reaches the controller's port, the
       other requestors stay within their composed bounds and their NoC
       flows within their flow bounds, and requestor 2's data arrives
       intact after the release.

Both tests passed (``python3 dv/noc/run_system_tests.py``, 2 passed) with a
build of 276 s and runs of 16,610 and 18,203 simulated cycles. Modified
copies of the test with tightened bounds, a higher utilization target,
lowered flow bounds, wrong expected data, a short hold and controller bounds
of 20 cycles each failed, so the checks can fail.
