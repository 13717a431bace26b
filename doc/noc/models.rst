Butterfly NoC Murphi models
===========================

One Murphi model checks the connection protocol of the NoC before the NI RTL
is written: the credits of every sub-channel, the same-ID rule, W steering,
the controller ports behind the memory NIs, and stop and drain. It holds one
requestor NI, two memory NIs with one controller port each, and an AXI
master with two IDs that reads and writes, which is the smallest size at
which requests of one ID meet on two channels. The model follows the
messages between these units, and a message that a unit does not expect in
its state is an error. It is written from the NoC architecture document and
the NoC interface specification (sections AXI behaviour, Credits and buffers,
and Start, stop and reconfiguration).

Running the model
-----------------

You run the model with ``bash dv/noc/murphi/run_models.sh``. The script
copies ``dv/noc/murphi/bfy_noc_connection.m`` into ``build/noc_murphi`` once
per run with that run's constants set, generates each verifier with rumur,
compiles it with ``gcc -O2 -mcx16``, runs it and prints its progress, its
state count and its run time. It fails when rumur, gcc, ``timeout``,
``stdbuf`` or python3 is missing, when a constant it sets is not declared
exactly once, when a run reports an error or a deadlock, and when a run does
not finish within ``MODEL_TIME_LIMIT`` seconds (300 by default).
``MODEL_THREADS`` sets the thread count (2 by default, never more than
``nproc``). The script takes the same options as the controller's
``dv/murphi/run_models.sh`` and is not part of CI.

.. list-table:: Runs of ``bash dv/noc/murphi/run_models.sh`` (2 threads, on a shared machine)
   :header-rows: 1

   * - Run
     - Reads, writes outstanding
     - Longest burst, flits
     - Copies
     - Buffer depth
     - States
     - Run time
     - Result
   * - ``reads2_writes1_depth1``
     - 2, 1
     - 1
     - yes
     - 1
     - 1,322,770
     - 97 s
     - no error, no deadlock
   * - ``reads1_writes2_depth1``
     - 1, 2
     - 1
     - no
     - 1
     - 2,292,101
     - 147 s
     - no error, no deadlock
   * - ``bursts2_depth2``
     - 1, 1
     - 2
     - yes
     - 2
     - 1,381,138
     - 71 s
     - no error, no deadlock

The run times leave out generation and compilation, which take about two
minutes per run on a loaded machine. They were taken while other jobs,
among them ``run_models.sh faults``, loaded the machine (a load average of
about 15 on 8 cores) and will be shorter on an idle one.

``bash dv/noc/murphi/run_models.sh faults`` applies every deliberate fault of
``dv/noc/murphi/model_faults.tsv`` to a copy of the model under
``build/noc_murphi/faults``, with the constants that the table gives, and
runs the copy. Fault names after ``faults`` run only those faults. Each
fault must end with the error that the table names. A
fault marked ``-`` is one that the model is known to miss, and the run fails
if such a fault is caught, because this document would then be out of date.

Connection model
----------------

The units and the messages between them are as follows.

* The master offers AR and AW with an ID, a channel and a length in flits.
  Every burst it has accepted is a tagged entry of its scoreboard, and every
  flit in the model carries the tag of its burst.
* The requestor NI accepts AR and AW under the acceptance rules of the
  specification (outstanding count, same-ID rule, source queue space, run
  state), takes W one flit at a time for the oldest accepted AW whose W data
  is incomplete, steers it by the AW order to the channel of that burst, and
  returns R and B flits to the master from its R and B buffers.
* Each connection has a request flow (AR, AW, W) and a response flow (R, B).
  A *turn* of a flow is one of its slots. In a turn the sending NI takes any
  eligible head, or sends a credit-only flit when it has no eligible head
  and owes credits on the connection. Every flit carries every credit owed
  on its connection. Turns of the four flows come in any order, which
  covers the slot order of every schedule in which a flow has one flit in
  the mesh at a time (see Limits).
* A flit in the mesh reaches its destination in a later step. Its payload is
  written into the destination buffer and its credits are added to the
  receiving NI's counters in that step.
* Each memory NI issues AR, AW and W from the heads of its buffers to its
  controller port and frees each entry at the handshake, which makes the
  credit owed.
* The controller port keeps up to 2 reads and 2 writes, takes W only for a
  write whose AW it has accepted, answers reads in AR order and writes in AW
  order, and sends B only after the last W flit. Its ready signals and the
  timing of its answers are free, so it may hold any of them back for any
  number of steps.
* Software may clear ``RUN`` in any state, and may set it again only while
  the NoC is stopped and idle.

The checks are these:

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - No destination buffer overflows, and no credit counter passes the
       buffer depth
     - Assertions at every buffer write and credit arrival
   * - Credits are conserved: for every connection and sub-channel, the
       counter, the flit in the mesh, the credits carried in the other
       flow's flit, the occupied entries and the owed count add up to the
       depth
     - Invariants ``request credits conserved`` and ``response credits
       conserved``
   * - AXI order per ID: no R flit or B passes an older burst of its ID, and
       the R flits of a burst arrive in order with RLAST on the last
     - Assertions where the master takes R and B
   * - Nothing is lost or duplicated: every flit must belong to a burst that
       is outstanding on its channel and expects it at that point, the
       controller checks that each W flit belongs to the burst it attaches
       it to, and the NI's own outstanding counts must match the
       scoreboard
     - Assertions at every write, invariant ``NI outstanding counts match
       the accepted bursts``
   * - Idle, judged from the NoC's own state, implies that every accepted
       burst has finished
     - Invariant ``nothing accepted is outstanding at idle``
   * - Nothing deadlocks and the drain ends
     - Murphi's deadlock check (below)

The deadlock check (rumur's default, which also counts a state whose every
step leaves it unchanged) reports a state in which no step changes the
state. While the NoC runs, the master can always offer new requests, so such a
state means that the NoC holds accepted work that it can never finish. After
``RUN`` is cleared the master offers only the AR that feeds a copy burst
(below), and every other step moves a flit, a request or a credit forward or
retires a burst, so the stopped states form no cycle. Every path after the
stop therefore ends either in the stopped and idle state, where only setting
``RUN`` again is left, or in a state with no step, which the deadlock check
reports. This is how the model checks that the drain reaches idle. That the
stopped states form no cycle follows from the rules as written and is not
checked by the tool, because rumur's ``liveness`` property, which would
check it, took too long (see Findings).

A write burst may be a *copy*. Its W data then depends on a read: the first
AR accepted after the copy's AW feeds it, and the master presents the copy's
W data only after that read's last R flit. This is the case of a DMA master
that has its AW accepted before it issues the read that produces the data.
At most one copy is outstanding.

Each run sets the constants below. The first two runs give collisions of
one ID on two channels in each direction, and the third fills buffers of
depth 2 with bursts of 2 flits. Copy bursts are left out of the run with two
writes, which with them reached 4,000,686 states in 249 s, too close to the
limit. Undefined fields (tags of empty entries, the channel of an ID with
nothing outstanding, the progress of an idle controller port) are cleared
so that equal states compare equal.

.. list-table::
   :header-rows: 1

   * - Constant
     - Meaning
   * - ``DST_DEPTH``
     - Destination buffer depth and initial credit count (1 or 2)
   * - ``SRC_DEPTH``
     - Source queue depth at the sending NI (1)
   * - ``NI_READS``, ``NI_WRITES``
     - Outstanding bursts per direction at the requestor NI
   * - ``READ_LEN``, ``WRITE_LEN``
     - Longest burst in flits, each burst takes any length up to it
   * - ``COPY_WRITES``
     - 1 if a write burst may be a copy, 0 if not
   * - ``CTRL_OUTSTANDING``
     - Reads and writes each that a controller port keeps (2)

Inject unit pipeline
--------------------

No second, cycle-by-cycle model of the inject unit is needed. The inject
unit reads its credit counters, its owed counts and the heads of its source
queues in the decision cycle and writes the counters, the owed counts and
the pops in the same cycle, so no protocol state is read in one stage and
written in a later one. A credit that arrives in the decision cycle is added
in the same update as the credit that a send takes (the counter's next value
is the counter less the send plus the arrival), and it is not used for
eligibility until the next cycle, which only delays a send. An entry freed
in the decision cycle is owed from the next cycle and rides a later flit.
The NI's acceptance rules read the outstanding counts that the previous
cycle's handshakes have updated, and one AR or AW is accepted per cycle, so
they have no such hazard either. Nothing found while building the model
needed a second stage.

Rules the model had to decide
-----------------------------

The following rules were needed to write the model. Each is consistent with
the NoC interface specification, which states most of them, and each is
phrased as it should read there.

* A requestor NI accepts a W flit only for the oldest accepted AW whose W
  data is incomplete, and never waits for W data before accepting an AW.
* While the NoC is stopped, an NI holds an accepted AW whose W data is
  incomplete from the AW handshake until the handshake of the burst's last
  W beat at the requestor port. The AR exception ends at that handshake,
  even if the last W flit is still in the source queue.
* An AR accepted under the stop exception is a normal outstanding read. It
  counts toward the outstanding limit and the same-ID rule, and the drain
  waits for it.
* A read burst stops being outstanding, for the same-ID rule and the
  outstanding count, in the cycle its last R beat is handed to the master,
  and a write burst in the cycle its B is handed to the master.
* Where more than one head is eligible in a turn, any choice keeps the
  protocol correct. The model lets the inject unit take any eligible head,
  which covers the specified round-robin order.
* A credit-only flit is sent only in a turn without an eligible head, and
  every flit, payload or credit only, carries every credit owed on its
  connection.
* A controller port may take W of a burst only after it has accepted the
  burst's AW. A memory NI does not hold W flits back until the AW has been
  issued, and it never reorders W flits.
* Idle is judged only from the NoC's own state: outstanding counts, queues,
  packers, buffers, credit counters at their depth, owed counts at zero and
  an empty mesh. While stopped and idle, no step changes the NoC's state
  until ``RUN`` is set.
* A restart may drop any flit left in the mesh, because the new tables can
  make it meet another flit. Idle must therefore leave the mesh empty. The
  model drops the mesh contents at every restart, and the credit conditions
  of idle already leave none (see Findings).

Limits
------

The model leaves out the following, so that each run finishes in well under
five minutes on two threads.

* A flow has at most one flit in the mesh. Its next turn comes only after
  that flit has reached its destination, so schedules in which two flits of
  one flow are in the mesh at once (slots of a connection closer together
  than its path delay) are not covered. Carrying credits on several flits at
  once only delays them further, and the conservation invariant counts
  every credit wherever it is.
* Slots, periods, path delays and collisions are not modelled, and the
  reconfiguration checker is not modelled. The schedule's timing belongs to
  the formal proofs at the 2 by 2 mesh.
* Beats are not modelled. A flit is one handshake of up to four beats, so
  partial W flits, the W packer's beat count and the R packer are left out.
  Bursts have at most 2 flits, and only the third run has bursts of 2.
* Source queues hold one flit, and the outstanding counts are 1 or 2 instead
  of 16. No run has two reads and two writes outstanding together, because
  that run did not finish within five minutes (see Findings). The NoC keeps
  no order between reads and writes. The checks that involve both
  directions (the stop exception and the copy burst) are in the runs with
  copies, which have at most one write outstanding.
* The controller port answers each direction in order, as the Butterfly-DMC
  port does. With at most two bursts per direction at the NI, its bound of 2
  is reached only when both go to one channel. Refresh, DRAM timing and
  error responses are left out.
* The master picks each AR and AW at its handshake, so a request that waits
  does not hold its channel for the requests behind it, and W presented
  before its AW is modelled only as the NI taking no W until the AW is
  accepted. No acceptance condition of the NI waits for a later request, so
  this should hide no deadlock, but that is argued from the rules and not
  checked.
* Only one requestor NI is modelled, so the sharing of a memory NI between
  requestors and the R port's round robin over more than two channels are
  not covered.
* Reset is not modelled.

Findings
--------

No run of the finished model found a protocol fault. The counterexamples
found while it was built are listed below. Each is a fault of the model or a
limit of its size, not of the specification, so none becomes a test.

One fault run showed that a condition of idle is redundant. The fault
``idle_ignores_mesh`` drops the condition that no router output holds a
flit, and the model still finds no error. Every flit in the mesh either took
a credit of its sub-channel (a payload flit) or carries at least one credit
(a credit-only flit is sent only while credits are owed), so no flit can be
in the mesh while every credit counter is at its depth and nothing is owed.
The condition should stay in the specification, because it also covers a
flit that a fault or a collision leaves in the mesh, but a test cannot
separate it from the credit conditions.

.. list-table::
   :header-rows: 1

   * - Counterexample
     - Cause and change
   * - ``read of undefined value in mem[c].rd_queue[(i + 1)]`` in "controller
       returns an R flit", after a read was answered while one other read
       waited
     - A model fault: the queue shift copied the empty entry behind the last
       one. The shifts now copy only occupied entries.
   * - Every version with more than one flit of a flow in the mesh, and the
       version with two reads and two writes outstanding, ran past five
       minutes (more than 10 million states at depth 1)
     - The mesh now holds one flit per flow, and the run is split into
       ``reads2_writes1`` and ``reads1_writes2``.
   * - Rumur's ``liveness`` property "from every stopped state idle is
       reachable" made the run with two reads and one write at depth 1 take
       252 s, of which about 185 s went to the liveness proof. With the
       property limited to stopped states the proof still had 640,000
       states left after 115 s of exploration and proved about 1,600 per
       second.
     - The drain is checked with the deadlock check over the acyclic
       stopped states instead (see Connection model).

The deliberate faults show that each check can fail, and the trace of each
is a stimulus that a wrong NI must fail. The verification team should turn
the ones below into directed tests in ``dv/noc/tests/test_model_cases.py``.
Each test runs on the reset schedule unless it says otherwise.

.. list-table::
   :header-rows: 1

   * - Fault and test
     - Stimulus
     - Expected outcome
   * - ``read_id_rule_missing``,
       ``test_model_cases.py::test_same_id_read_other_channel_waits``
     - Requestor 0 issues an AR with ID 1 to channel 0 and, while it is
       outstanding, an AR with ID 1 to channel 1. Controller 0 holds
       ``arready`` low for 200 cycles.
     - ``req_arready`` stays low for the second AR until the last R beat of
       the first has been handed over. The R beats of ID 1 return in AR
       order.
   * - ``write_id_rule_missing``,
       ``test_model_cases.py::test_same_id_write_other_channel_waits``
     - As above with AW and W, controller 0 holding ``awready`` low.
     - ``req_awready`` stays low for the second AW until the first B has
       been handed over. The B responses of the ID return in AW order.
   * - ``steer_by_newest_aw``,
       ``test_model_cases.py::test_w_follows_aw_order_across_channels``
     - Requestor 0 issues an AW to channel 0 and an AW to channel 1 before
       any W beat, then the W beats of both bursts.
     - The first burst's W beats reach only ``mem_w*`` of channel 0, and
       the second burst's only channel 1, each with its strobes and WLAST.
   * - ``no_read_while_stopped``,
       ``test_model_cases.py::test_stop_accepts_read_that_feeds_write``
     - Requestor 5 has an AW accepted and withholds its W beats. Software
       writes ``RUN`` 0. The master then issues an AR and, after its last R
       beat, the W beats.
     - The AR is accepted while stopped, the write completes, and
       ``STATUS.IDLE`` is set. An AR issued after the last W beat waits
       with ``req_arready`` low.
   * - ``no_request_credit_only``,
       ``test_model_cases.py::test_stop_returns_read_credit``
     - Requestor 0 reads one line from channel 0, software writes ``RUN`` 0
       after the AR handshake, and the master issues nothing more.
     - After the last R beat the requestor NI sends a credit-only flit on
       connection (0, 0) in its next slot, and ``STATUS.IDLE`` is set once
       that flit has reached memory NI 0.
   * - ``idle_ignores_mesh`` (not caught, see above),
       ``test_model_cases.py::test_idle_waits_for_credit_flit``
     - As above, with ``STATUS`` polled in every cycle after the last R
       beat.
     - ``STATUS.IDLE`` is not set before the credit-only flit has reached
       memory NI 0 and the counter is back at 4.
   * - ``idle_ignores_outstanding``,
       ``test_model_cases.py::test_idle_waits_for_controller``
     - Requestor 0 reads from channel 0, controller 0 accepts the AR and
       holds ``rvalid`` low for 500 cycles, and software writes ``RUN`` 0.
     - ``STATUS.IDLE`` stays clear until the last R beat has been handed to
       the master and its credit has returned.

The other faults change the model's own bookkeeping or the controller
(``send_keeps_credit``, ``r_entry_not_owed``, ``youngest_read_first``,
``ar_to_both_channels``, ``controller_drops_ar``) and need no test of their
own, because the unit tests of the inject and eject units and the AXI
checkers of the testbench cover them.

Deliberate faults
-----------------

The table gives the fault runs of ``bash dv/noc/murphi/run_models.sh
faults``. These are deliberate test bugs in copies of the model, never part
of it.

.. list-table::
   :header-rows: 1

   * - Fault
     - Change
     - Caught by
   * - ``read_id_rule_missing``
     - The NI accepts an AR whatever channel its ID is outstanding at.
     - ``R data passes an older read of its ID``
   * - ``write_id_rule_missing``
     - The same for AW.
     - ``B passes an older write of its ID``
   * - ``no_read_while_stopped``
     - No AR is accepted while stopped.
     - Deadlock: a copy's W data never comes and the drain cannot end.
   * - ``steer_by_newest_aw``
     - W goes to the channel of the newest accepted AW.
     - ``W flit at a channel other than its burst's``
   * - ``send_keeps_credit``
     - A request flit takes no credit.
     - ``request credits conserved``
   * - ``r_entry_not_owed``
     - A freed R buffer entry is not owed.
     - ``response credits conserved``
   * - ``no_request_credit_only``
     - The request flow never sends a credit-only flit.
     - Deadlock: an R credit stays owed after the last request.
   * - ``youngest_read_first``
     - The controller answers its youngest read first.
     - ``R data passes an older read of its ID``
   * - ``ar_to_both_channels``
     - An accepted AR is also queued for the other channel.
     - ``AR flit of no read to this channel``
   * - ``controller_drops_ar``
     - The controller frees an AR entry without keeping the read.
     - Deadlock: the read is never answered.
   * - ``idle_ignores_mesh``
     - Idle does not wait for the mesh to be empty.
     - Not caught, because the credit conditions of idle already imply an
       empty mesh (see Findings).
   * - ``idle_ignores_outstanding``
     - Idle does not wait for outstanding bursts.
     - ``nothing accepted is outstanding at idle``
   * - ``payload_carries_no_credit``
     - Payload flits carry no credits, so credits return only on
       credit-only flits.
     - Not caught. Credits still return in every turn without an eligible
       head, so nothing is lost or deadlocked, only delayed. The delay
       belongs to the flow bounds, which the model does not measure.

The restart drops every flit left in the mesh, but no fault run reaches a
restart with a flit in the mesh, for the same reason. The buffer overflow
assertions never fire first in a fault run either. A flit
reaches a full buffer only when the credits of its sub-channel no longer add
up, and the conservation invariant reports that in the step that breaks it.
