Butterfly-DMC Murphi models
===========================

Two Murphi models check the protocol inside ``bfy_sched`` at the smallest
size at which requests collide: two requestors that own two banks each. The
first model follows the messages between the command generators, the global
FIFO, the arbiter and the refresh engine, one controller cycle per step. The
second follows the arbitration pipeline one controller cycle at a time with
its four DFI phases, its phase vectors and its placement table. Both are
written from the interface specification and the microarchitecture
document. The RTL of the generator, the refresh engine and the rank timer was
read afterwards, only to compare it with the findings below.

Running the models
------------------

You run both models with ``make model``, which calls
``dv/murphi/run_models.sh``. The script generates each verifier with rumur,
compiles it with ``gcc -O2 -mcx16``, runs it and prints its progress, its
state count and its run time. It fails when rumur, gcc, ``timeout`` or
``stdbuf`` is missing, when a model reports an error or a deadlock, and when
a run does not finish within ``MODEL_TIME_LIMIT`` seconds (300 by default).
``MODEL_THREADS`` sets the thread count (2 by default, never more than
``nproc``). Generated verifiers and logs are placed in ``build/murphi``.
``make model`` is not part of CI.

``bash dv/murphi/run_models.sh faults`` applies every deliberate fault of
``dv/murphi/model_faults.tsv`` to a copy of its model under
``build/murphi/faults`` and runs the copy on one thread. Each fault must end
with the error that the table names. A fault marked ``-`` is one that the
models are known to miss (see Limits), and the run fails if such a fault is
caught, because this document would then be out of date.

.. list-table:: Results of ``make model`` (2 threads, on a shared machine)
   :header-rows: 1

   * - Model
     - States
     - Run time
     - Result
   * - ``bfy_fifo_refresh.m``
     - 756,917
     - 62 s
     - no error, no deadlock
   * - ``bfy_arb_pipeline.m``
     - 392,093
     - 50 s
     - no error, no deadlock

The run times leave out generation and compilation, which take a few seconds
per model. They vary from machine to machine. These were taken while other
jobs loaded the machine, and an earlier run under a heavier load took 92 s
and 69 s.

FIFO and refresh model
----------------------

``bfy_fifo_refresh.m`` advances one controller cycle per step. A command that
the arbiter places in a cycle is on DFI in the next cycle, and a generator
that sees its command on DFI may enter its next command in the same cycle,
so that the command can be placed one cycle later. That is the entry rule
``E >= 4 (d + 2)`` at cycle resolution. Phases are left to the pipeline
model.

Every cycle the model delivers the commands on DFI to the bank trackers, the
generators and the observers, starts new accesses, raises the refresh notice
when a refresh falls due, places at most one ACT, one RD or WR and one PRE,
lets the generators enter, and steps the refresh engine. The notice is raised
in the cycle before the due cycle, because a command placed in that cycle is
on DFI in the due cycle. The messages are the FIFO entry, the withdraw, the
command on DFI, the due notice, the drain busy flag of each generator, and
the engine's PREA and REF. Each receiver checks that it expects the message:

* The arbiter refuses an entry into a busy slot and a withdraw of an empty
  slot or of a RD or WR.
* A generator refuses a command on DFI that it did not send, and an access
  offered while it still holds one.
* The DRAM observer refuses ACT to an open bank, PRE to an idle bank, a RD or
  WR to a row that is not open or that is not the current access of its
  requestor, and any command within ``tRFC`` of a REF. Against the bank
  trackers' counters it also refuses ACT, PRE and PREA before the bank
  allows them, and REF before ``tRP``.
* The drain observer refuses a PRE or ACT on DFI from the due cycle until the
  REF, and a RD or WR of an access that started after the due cycle in the
  same span.
* The engine refuses to place PREA or REF while the FIFO holds a command.

Order is checked against an entry order that the observer records on its own,
apart from the age matrix. Ownership is checked on every command on DFI.
Nothing is lost or duplicated because every RD or WR on DFI must be the one
access that its generator holds, must find that access's row open, and
retires it, and because the watched access must finish within its bound.

Environment
~~~~~~~~~~~

Each requestor gets a new access in the cycle its previous RD or WR is on
DFI, so traffic never pauses. An access picks one of its two banks, a row
hit or a miss, and a read or a write. Requestor 0 owns banks 0 and 1, and
requestor 1 owns banks 2 and 3. Bank ``b`` is in bank group ``b mod 2``, so
each requestor has one bank in each group and the ``_L`` constraints act
between requestors.

A refresh can fall due in every cycle in which no refresh is held. A
refresh that falls due while another is pending is held and served after
it, as the specification states. Bounded waiting is checked on one watched
access at a time. The model may start watching any access in its start
cycle and stops watching it if a second refresh falls due during its life,
because each bound covers at most one refresh. The drain age, the age of a
held refresh and the watched age are undefined while they are not in use.

Timing is scaled to controller cycles, DFI to DFI. A generator decision
reaches DFI two cycles later at the earliest, so a wait of two cycles or
less never shows at entry, and the scaled values are one cycle longer than
that where it matters.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Cycles
   * - ``tRCD``
     - 3
   * - ``tRAS``, write recovery, ``tRP``, ``tRFC``
     - 3
   * - ``tRTP``
     - 2
   * - ``tRRD_L``, ``tCCD_L``
     - 2
   * - ``tRTW``, ``tWTR_S``
     - 3
   * - ``tWTR_L``
     - 4

The drain must place PREA within 11 cycles of the notice. The last pre-due
RD or WR is on DFI at most 9 cycles after the notice (``tRCD`` after an ACT
on DFI in the notice cycle, behind one older RD or WR and two gaps of at most
4 cycles), and write recovery adds 2 cycles before PREA can be placed. A
watched access must have its RD or WR on DFI within 33 cycles of its start.
Without a refresh, PRE, ACT and RD or WR each wait behind at most one older
command of the other requestor, which gives 16 cycles. With a refresh, the
notice withdraws the ACT at most 8 cycles after the start, and the RD or WR
follows within 25 cycles of the notice: 11 for the drain, 3 for ``tRP``, 1
until the REF is on DFI, 5 until the ACT is on DFI behind one other ACT, and
5 until the RD or WR is on DFI behind one other. Both figures are upper
bounds derived from the scaled values, not worst cases that the model
measures.

Pipeline model
--------------

``bfy_arb_pipeline.m`` advances one controller cycle per step with four DFI
phases. A generator enters its requestor's slot in the cycle after its
previous command was on DFI at the earliest, with the first phase that its
bank vector allows, and the slot is placed in that cycle at that phase or
later. The age order is entry cycle, then entry phase, then requestor index.
The arbiter forms the oldest ACT, the oldest RD or WR and the oldest PRE with
a legal phase, takes each candidate's legal-phase vector from the rank
tracker and its entry phase, and places the candidates in age order, each at
its earliest legal phase not taken by an older one.

The rank tracker holds down-counters of the clocks remaining from phase 0 of
the placement cycle (``tRRD_S``, ``tRRD_L`` per group, ``tFAW``, ``tCCD_S``,
``tCCD_L`` per group, ``tRTW``, and the write-to-read gaps for any group and
per group), loaded with the maximum over every command placed so far. The
bank trackers hold the same kind of counter for ACT, RD or WR and PRE. A
vector bit is set when its counter is at or below the phase.

The checker is kept apart from the trackers. It records, per bank, the clocks
since the last ACT, PRE, RD and WR on DFI, and the clocks since the last two
ACTs, and checks every command on DFI against every rank and bank constraint
from that record. It also checks that at most one command is on each DRAM
clock and at most one ACT, one RD or WR and one PRE per cycle, that no
command passes an older one of its type (judged from its own count of
cycles since entry and its own tie order), that every entry keeps the entry
rule, and that every slot is placed within 10 cycles of its entry. An ACT
waits at most 5 cycles for an older ACT to be placed, because no tracker
reads more than 16 clocks at entry and a taken phase adds one cycle. It then
waits at most 5 more for its own ``tFAW`` window, which starts at the ACT
before the older one. RD, WR and PRE wait less.

Traffic is saturated as in the first model, with the same partition. The
scaled values are in DRAM clocks and keep ``tRRD_S`` and ``tCCD_S`` at the
specification's minimum of 4.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Clocks
   * - ``tRRD_S``, ``tCCD_S``
     - 4
   * - ``tRRD_L``, ``tCCD_L``, ``tRCD``, ``tRP``
     - 6
   * - ``tRTW``
     - 7
   * - write to read, other group and same group
     - 5 and 10
   * - ``tRAS``
     - 9
   * - ``tRTP``
     - 5
   * - write recovery
     - 7
   * - ``tFAW``
     - 17, over two ACTs

Limits
------

The models leave out the following, so that each runs in well under five
minutes on two cores.

* The first model works at cycle resolution and has no ``tFAW``. Phases and
  ``tFAW`` are covered by the pipeline model, which in turn has no refresh.
* Rows are reduced to hit or miss, and each requestor owns two banks. MRS,
  ZQCL, initialization and reconfiguration are not modelled.
* ``tFAW`` is scaled to two ACTs per window. With two requestors each
  requestor's ACTs are separated by a RD or WR and a PRE, so five ACTs never
  fall into a window short enough to keep the model small. At 17 clocks the
  window binds only while a requestor still has an idle bank, which is after
  the start, because later a requestor's ACTs are at least 21 clocks apart.
  The fault ``no_faw`` shows that it binds at the start.
* Two commands of one type never enter in the same cycle at different
  phases at this size, so the tie order by entry phase is never used between
  commands of one type. The fault ``tie_by_index``, which orders such ties by
  index alone, is not caught.
* The pipeline model checks the outcome of the placement table (legality, one
  command per clock, order, bounded waiting) but not which phase it chooses.
  The fault ``candidates_youngest_first``, which places the candidates in
  reverse age order, is not caught.
* The bounds above are upper bounds, not measured worst cases, and are not
  figures for the bound calculator.

Findings
--------

An earlier version of the FIFO and refresh model reported "access waits
without bound". Its trace is a model fault: refreshes fell due every 9 DRAM
clocks, and each one withdrew the ACT of requestor 0 in the cycle it had
entered again, until the access was 40 clocks old. The specification
excludes this, because ``tREFI`` is far longer than a refresh and each bound
covers one refresh. The model now lets a refresh fall due in every cycle in
which none is held and stops watching an access that meets a second refresh.
The fault ``refresh_every_cycle`` restores the earlier behaviour and fails
the same way.

The following findings concern the protocol. Each is a fault of the
specification or of the microarchitecture document that a variant of the
model shows, named by the fault of the table that reproduces it.

.. list-table::
   :header-rows: 1

   * - Fault
     - Finding
     - Decision
   * - ``late_notice``
     - If PRE and ACT are withdrawn only from the due cycle on, as the
       scheduler interface in the microarchitecture document reads, an ACT
       placed in the cycle before the due cycle is on DFI in the due cycle.
       In the trace both requestors enter an ACT, and in the next cycle the
       ACT of requestor 0 is placed before the withdraw and is on DFI in the
       due cycle.
     - The notice reaches the generators in the cycle before the due cycle,
       and PRE and ACT are withdrawn in that cycle. The RTL does this with
       ``ref_gen_due_early``. The microarchitecture document and the
       specification should state this alignment.
   * - ``held_refresh_skips_rfc``
     - A refresh that falls due while another waits for its REF may, by the
       rule ``c >= max(D + 2, L + 2)``, place its PREA before the earlier REF
       plus ``tRFC``. In the trace the second PREA is on DFI two cycles after
       the first REF, inside ``tRFC``.
     - A held refresh places its PREA at or after the previous REF plus
       ``tRFC``, as the RTL refresh engine does. The specification's PREA
       rule should say so.
   * - ``drain_waits_for_every_hit``
     - Without the due-cycle entry restriction the drain never ends. In the
       trace requestor 0 streams row-hit reads, each access starting at the
       previous RD, and PREA never comes.
     - The restriction stays as specified. With only the generator's part
       removed (``late_start_enters``), a row-hit WR of an access that
       started after the due cycle waits in the FIFO when PREA is due.
   * - ``last_wr_only``
     - A tracker that keeps only the last WR misses ``tWTR_L`` of an earlier
       WR to the same group when a WR to the other group follows it. In the
       trace a RD is placed 9 clocks after a WR to its group, which needs 10.
     - The rank rules apply to every earlier command, as the specification
       states. The RTL rank timer keeps one write-to-read timer per bank
       group.

The following decisions were needed to write the models. The specification
leaves them open or states them only for the product.

* A refresh held behind another keeps the pre-due set of the first one. An
  access that starts while a refresh is pending stays held through the
  queued refresh, which matches the RTL. No such access can hold an open
  row, because no ACT issues before the queued REF.
* A generator that sees a REF on DFI enters its next command in that cycle
  at the earliest, which is the rule that ``d`` is the cycle of the REF.
* The pipeline model orders a slot that entered in an earlier cycle ahead of
  every slot that enters now, whatever the phases.

Each counterexample is covered by a directed case in the scheduler unit
tests, with the stimulus of its trace and the behaviour that the
specification requires.

.. list-table::
   :header-rows: 1

   * - Fault
     - Scheduler test
   * - ``late_notice``
     - ``test_acts_entering_for_due_cycle``
   * - ``held_refresh_skips_rfc``
     - ``test_queued_refresh_waits_rfc``
   * - ``drain_waits_for_every_hit``
     - ``test_row_hit_stream_across_refresh``
   * - ``last_wr_only``
     - ``test_wtr_l_across_other_group_write``
   * - ``ignore_enter_phase``
     - ``test_pre_at_entry_phase``

Closed-write bound and its worst pattern
----------------------------------------

The bound calculator (``dv/model/bound_calc.py``) takes the worst closed
write of a requestor to be one that meets a refresh. The refresh falls due
in the cycle in which the victim's ACT would issue, so the ACT is withdrawn
and the victim pays its own PRE and ``tRP`` and the whole refresh.
``dv/model/worst_search.py`` builds patterns around one refresh that try to
reach this bound in the reference model, and
``test_model_worst.test_closed_write_tightness`` runs them at the top level,
where the requirement is 90% of the bound.

The table gives the terms for requestors 1 and 5 with the reset parameter
set at the programmed ``tRCD``, with the figures of the pattern that each
case file holds. The due cycle counts from the victim's start, PREA and REF
from the due cycle, and the completion from the REF. The calculator keeps
the largest bound over every shorter ``tRCD``, which adds one cycle to both
bounds (a ``tRCD`` of 8 or less puts the due cycle at 36 and shortens the
rest).

.. list-table:: Closed-write terms, reset parameter set, in cycles
   :header-rows: 1

   * - Term
     - Scenario of the bound
     - Requestor 1, bound
     - Requestor 1, pattern
     - Requestor 5, bound
     - Requestor 5, pattern
   * - Due cycle
     - The victim's PRE waits for write recovery and five older PREs. Its
       ACT enters ``tRP`` later and waits for seven older ACTs, every gap
       at ``tRRD_L``, and for the phases of two older column commands.
     - 32
     - 23
     - 32
     - 23
   * - PREA
     - Every other requestor drains one RD or WR, alternating WR and RD
       with every gap at its ``_L`` value, and PREA waits for write
       recovery of the last WR.
     - 45
     - 42
     - 45
     - 42
   * - REF
     - PREA + ``tRP``, at phase 0.
     - 51
     - 48
     - 51
     - 48
   * - Completion
     - ``tRFC``, the ACTs after the refresh in requestor order, and the
       victim's WR behind one RD or WR per lower requestor, with the
       phases that older ACTs take.
     - 143
     - 141
     - 177
     - 169
   * - Latency
     -
     - 226
     - 212
     - 260
     - 240

The earlier patterns reached 206 of 233 cycles for requestor 1 and 233 of
261 for requestor 5. Both lost most on the due cycle (20 and 22) and on
PREA (39 and 36). The burst-level search, which you start with
``worst_search.py --bursts --start`` and a case file, lets every burst of
the other requestors move, change bank, row and direction, or go, and adds
new ones. From the earlier patterns it found
drains with WR and RD pairs in one bank group, which put PREA 42 cycles
after the due cycle, and a train of ACTs of the other requestors that keeps
the victim's ACT waiting until 23 cycles after its start. The pattern
figures are the model's, and ``make test`` (``test_closed_write_tightness``)
reads the same latencies from ``MAXLAT``. Whether the due cycle and PREA
terms can be reached in full has not been decided.

The completion term of requestor 1 was 149 cycles, because the calculator
placed a RD or WR just ahead of the victim's, at clock ``4 (c - 2) + 3``
where ``c`` is the cycle of the victim's FIFO entry, as it does without a
refresh. After a refresh that command cannot exist. PREA leaves every bank
idle and an ACT is legal only from REF + ``tRFC`` on, so no RD or WR is on
DFI after PREA until the ACT + ``tRCD`` of the first requestor after the
refresh. At the reset values that is clock 739 after the due cycle, while
the history command would sit at 735. Two cases remain, and the calculator
takes the worse of them (``post_refresh_column_wait``):

* A RD or WR was on DFI after the refresh and before the victim's entry. It
  is at clock 739 or later, and the chain of older commands follows it as
  without a refresh. A history command that would have to come before 739
  is not counted.
* None was. The oldest command ahead of the victim is then the first RD or
  WR after the refresh. It is legal at its entry unless the longest gap
  after the last RD or WR before the refresh ends later, and that RD or WR
  is on DFI before PREA, at least ``tRP`` + ``tRFC`` before the ACTs may
  start.

For requestor 1 both cases put the WR at clock 760 instead of 783, and its
closed-write bound falls from 233 to 227 cycles (closed read 236 to 235).
The WR of a requestor of higher index enters later, which leaves room for a
history command after the refresh, so the other bounds of the reset set
stay as they were. With ``ddr4_2933_cl22`` the closed-write bound of
requestor 1 falls from 328 to 321 cycles, and with ``short_timing`` from
74 to 71 (closed read 75 to 74).
