Butterfly-DMC scheduler proofs
==============================

The scheduler, ``bfy_sched``, is proved with SymbiYosys at two requestors and
four banks (``NUM_REQ_P = 2``, ``NUM_BG_P = 2``, ``BANKS_PER_BG_P = 2``). One
checker, ``bfy_sched_formal_sva``, is bound into the scheduler. It watches the
access handshakes and the issue bus, together with the
signals between the scheduler's units: the generator slots and withdrawals,
the arbiter's placement and the rank and bank timer vectors. It keeps its own
record of the DRAM, built from the issue bus alone: for every bank, bank
group and the rank, the cycle and phase of the last command of each kind, the
open row of every bank, and for every requestor the accesses its generator
has accepted and not yet served (the ledger).

Every property is written twice in the checker. The proofs read a clocked
``assert property`` of one expression, and Verilator runs a concurrent form
with ``disable iff`` and an implication. ```ifdef FORMAL`` selects the form,
and both forms use the same checker signals. In simulation the environment
assumptions of the proofs become assertions on the testbench.

Besides the properties of the interface specification, the checker states
invariants that tie its record to the state the scheduler keeps of the same
thing. They are read through hierarchical names (for example the generator's
current access and waiting queue, the arbiter's occupied slots and age
matrix, the refresh engine's state and counters, the timer counts), and they
are what lets k-induction close without looking back to reset.

Running the proofs
------------------

You run everything with ``make formal``, which calls
``dv/formal/run_formal.sh``. The script

#. checks that ``sby``, ``yosys``, ``yosys-abc``, ``yosys-smtbmc``,
   ``yices-smt2``, ``verilator`` and ``python3`` are installed and that its
   inputs exist,
#. runs the simulation and every task of ``dv/formal/bfy_sched.sby`` as
   parallel jobs, as many as ``nproc`` reports (``FORMAL_JOBS`` overrides
   it), each task in ``build/formal/<task>``,
#. gives every task the time-out of its ``timeout`` option and stops an
   ``sby`` run that outlives it by two minutes,
#. builds ``bfy_sched_formal_tb`` in Verilator with every checker of
   ``rtl/bfy_sched.f`` and the proof checker, and runs it four times (two
   partitions, two seeds each),
#. passes the results to ``dv/formal/formal_report.py``, which prints one
   line per task and run and closes with ``N passed, N failed, N known
   issues``.

A task passes only when its status file says ``PASS``. A failed, unknown or
timed-out proof, a missing status file, a task without a result and a
simulation run that does not print its closing line all fail. A task that
takes another task's properties as assumptions fails when that task did not
pass. Failing tasks and runs listed in ``dv/known_issues.txt`` under the
runner ``formal`` (for example ``test formal.prg_entry <reason>``) are
reported as known issues and do not fail the target. A counterexample is
written to ``build/formal/<task>/engine_0/``.

Proof environment
-----------------

``dv/formal/bfy_sched_formal.sv`` instantiates the scheduler and drives it
the way the rest of the controller does. Its constants are in
``dv/formal/bfy_formal_pkg.sv``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Setting
   * - Reset and initialization
     - ``rst_n`` is asserted in the first step. ``regs_sched_init_start``
       pulses in the second, and the refresh engine runs the whole power-up
       and mode-register sequence through its own reset path.
       ``dfi_init_complete`` is a free input. Training is off.
   * - Configuration
     - Timing, mode registers, partition and ``TRAIN_EN`` are tied to
       constants, so they hold the same value from reset on and never change
       after initialization.
   * - Power-up waits
     - ``T_RESET_CYC`` and ``T_CKE_CYC`` are 1 cycle, ``tXPR`` 6, ``tMRD``
       4, ``tMOD`` 6, ``tZQinit`` and ``tDLLK`` 8.
   * - Timing
     - CL 5, CWL 5, tRCD 3, tRP 3, tRAS 8, tRC 11, tRRD_S 4, tRRD_L 5, tFAW
       20, tCCD_S 4, tCCD_L 5, tWTR_S 2, tWTR_L 3, tWR 3, tRTP 3, tRTW 6, tRFC
       12, tREFI 1300. This is a proof-size set, not a speed bin. tRRD_S and
       tCCD_S are at their smallest legal value, tFAW binds with two
       requestors, and ``tREFI`` / 4 cycles is longer than every progress
       bound.
   * - Partition
     - Requestor 0 owns banks 0 and 4, requestor 1 banks 1 and 5, so both
       requestors have a bank in each bank group.
   * - Accesses
     - Any access in any cycle after ``STATUS.INIT_DONE``, to a bank of its
       requestor's partition. Column and buffer index are free.
   * - Rows
     - Rows take two values. The generators and bank timers only compare
       rows for equality, and an access is compared with the row its bank
       holds when the access starts, so two values give every hit and miss
       sequence.
   * - Reconfiguration
     - ``regs_sched_reseq_start`` stays low.

The simulation drives random traffic under the same access rule, which it
checks as an assertion. It uses rows from four values, and besides the
shared partition one in which each requestor owns one bank group.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - What it states
   * - ``a_tim_act_bank``, ``a_tim_col_bank``, ``a_tim_pre``
     - Every ACT, RD, WR and PRE on the issue bus meets the constraints of its
       own bank: no ACT to an open bank, no RD or WR to a closed one, ACT
       after PRE or PREA plus tRP, ACT plus tRC and REF plus tRFC, RD and WR
       after ACT plus tRCD, PRE after ACT plus tRAS, RD plus tRTP and WR plus
       CWL + 4 + tWR
   * - ``a_tim_act_rank``, ``a_tim_col_rank``
     - ACT after the last ACT plus tRRD_S or tRRD_L and the fourth-last ACT
       plus tFAW. RD and WR after the last RD or WR plus tCCD_S or tCCD_L, RD
       after WR + CWL + 4 + tWTR_S or tWTR_L, WR after the last RD plus tRTW
   * - ``a_tim_prea``, ``a_tim_ref``
     - PREA meets tRAS, tRTP and write recovery in every bank. REF finds
       every bank closed, comes tRP after the PREA and tRFC after the last
       REF
   * - ``a_tim_window``
     - The checker's marks reach past the longest gap of the parameter set
   * - ``a_vec_rank``, ``a_vec_bank``, ``a_vec_state``
     - A phase that a rank or bank timer marks legal is legal against the
       checker's own record, and the bank timers' open row agrees with it
   * - ``a_vec_place``
     - Every ACT, RD and WR placed takes a phase its rank vector allows, with
       at most one ACT and one RD or WR per cycle
   * - ``a_own_bank``
     - Every ACT, RD, WR and PRE goes to an existing bank of its requestor's
       partition
   * - ``a_own_enter``
     - Every command that enters the FIFO is for a bank of its requestor's
       partition
   * - ``a_own_one_slot``, ``a_own_from_slot``, ``a_own_single``,
       ``a_own_withdraw``
     - A requestor enters only while it has no command in the FIFO, every
       command on DFI is the one its requestor entered, at most one per
       requestor and cycle, and only a waiting command is withdrawn
   * - ``a_ord_kind``
     - No ACT is placed while an older ACT waits, no RD or WR while an older
       RD or WR waits, and no PRE while an older PRE waits. Age comes from
       the entry events as the checker sees them
   * - ``a_ord_entry``, ``a_ord_hold``, ``a_ord_early``, ``a_ord_quiet``
     - A command enters the FIFO only at a clock its own bank allows, stays
       legal while it waits, is not placed before its entry phase, and no
       other command reaches its bank while it waits
   * - ``a_led_enter``, ``a_led_column``, ``a_led_row_cmd``
     - Every command that enters, and every RD or WR on DFI, belongs to the
       oldest accepted access of its requestor with its bank, row, column,
       buffer index and direction. ACT opens that access's row and PRE closes
       another row
   * - ``a_led_capacity``
     - A generator takes no fourth access
   * - ``a_inv_ledger``, ``a_inv_slot``, ``a_inv_order``
     - The ledger holds exactly the generator's current and waiting
       accesses, in order and inside the partition, with ordered ages. The
       generator's slot, the arbiter's slot and age matrix and the checker's
       copy agree, and while a refresh is owed only a RD or WR of an access
       that started before the due cycle waits in the FIFO
   * - ``a_inv_refresh``, ``a_inv_timer``
     - The refresh engine's state, owed count, pending flag, interval
       counter and step waits are in range and agree with each other. No rank
       or bank timer count exceeds its gap
   * - ``a_prg_fifo``, ``a_prg_enter``, ``a_prg_refresh``, ``a_prg_due``
     - A command waits at most ``FIFO_BOUND`` cycles in the FIFO. A requestor
       that holds an access and has no command in the FIFO enters its next
       command within ``ENTER_BOUND`` cycles, not counting cycles with a
       refresh pending. A refresh is pending for at most ``REFRESH_BOUND`` cycles, so
       no refresh is queued behind another
   * - ``a_prg_step``
     - Between two commands of the oldest access, or its start and its first
       command, at most ``STEP_BOUND`` cycles pass without a refresh pending.
       The access needs at most PRE and ACT before its RD or WR and one ACT
       more after a refresh, and at most one refresh falls into its service
   * - ``a_prg_service``
     - An access gets its RD or WR on DFI at most ``SERVICE_BOUND`` cycles
       after it starts
   * - ``a_prg_queue``, ``a_prg_entry``
     - An access waits behind at most two older ones, and gets its RD or WR
       on DFI at most ``ENTRY_BOUND`` cycles after its generator accepted it

Exactly one RD or WR per accepted access combines ``a_led_column`` (no RD
or WR without an accepted access, and each one serves the oldest) with
``a_prg_entry`` (none is left behind).

Bounded progress
----------------

The bounds are in cycles and follow from the proof-size timing.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Bound
     - Cycles
     - Reason
   * - ``FIFO_BOUND``
     - 8
     - An ACT can wait behind one older ACT of the other requestor, and both
       can wait for tFAW (20 clocks) and tRRD_L.
   * - ``ENTER_BOUND``
     - 4
     - The longest wait of its own bank between two commands of one
       requestor is write recovery, CWL + 4 + tWR = 12 clocks.
   * - ``REFRESH_BOUND``
     - 24
     - The drain of a RD or WR that started before the due cycle, write
       recovery before PREA, tRP and tRFC.
   * - ``STEP_BOUND``
     - 15
     - ``ENTER_BOUND`` + ``FIFO_BOUND`` + 3, for the entry cycle, the issue
       cycle and the cycle after a withdrawal, before the refresh is pending.
   * - ``SERVICE_BOUND``
     - 100
     - Five steps (PRE, ACT, RD or WR, one step cut short by a refresh and
       the ACT after it) and ``REFRESH_BOUND`` + 1 pending cycles.
   * - ``ENTRY_BOUND``
     - 300
     - Three services, the access's own and those of the two accesses ahead
       of it.

The bounds are loose. In the simulation runs of ``make formal`` no access
waited more than 31 cycles from entry to its RD or WR, and no service took
more than 18 cycles. Every bound is below ``tREFI`` / 4 = 325 cycles, so each
covers at most one refresh.

How the proof is split
----------------------

Some tasks take other tasks' properties as assumptions. A task holds only
when the tasks it relies on hold, and ``formal_report.py`` checks that.

* The base tasks (``vec_rank``, ``vec_bank``, ``vec_place``, ``own_slot``,
  ``led_capacity``, ``ord_kind``, ``ord_early``, ``tim_refresh``) assume
  nothing.
* Rank timing (``tim_rank``) assumes ``a_vec_rank`` and ``a_vec_place``.
* ``ledger`` proves the invariants with ``a_own_enter``, ``a_ord_entry``,
  ``a_ord_hold``, ``a_ord_quiet`` and the three ledger properties, assuming
  the properties of the base tasks.
* Bank timing (``tim_bank``) assumes ``a_ord_entry``, ``a_ord_hold``,
  ``a_ord_early`` and ``a_ord_quiet``. ``a_own_bank`` (``own_bank``) assumes
  ``a_own_enter`` and ``a_own_from_slot``.
* ``progress`` proves the step bounds assuming everything ``ledger`` proves
  and assumes, ``service`` proves ``a_prg_step`` and ``a_prg_service``
  assuming in addition the step bounds, and ``prg_entry`` proves
  ``a_prg_queue`` and ``a_prg_entry`` assuming in addition
  ``a_prg_service``.

No task assumes a property that relies, directly or through other tasks, on
its own.

Results
-------

The figures below were measured by ``make formal`` with ``FORMAL_JOBS=4``
on an 8-core machine shared with other jobs (load average 10 to 16). The
whole run took 199 s, and the simulation build and its four runs 103 s of
it. A run with eight jobs on an idle machine, and a run on a 2-core machine,
were not measured. On two cores the time-outs (600 s for ``progress``, 400 s
for ``vec_rank`` and ``tim_bank``, 240 s for every other task, 900 s for the
simulation build and for each simulation run) bound the proofs to 4,280 s of
work, about 36 minutes, even if every task runs to its time-out. "Proved"
means proved for every reachable state, by k-induction with yices
(``smtbmc``) or by PDR after signal-correspondence reduction (``abc scorr;
dc2; pdr``).

.. list-table:: Results of ``make formal``
   :header-rows: 1
   :widths: 14 38 14 24 10

   * - Task
     - Properties
     - Engine
     - Result
     - Time
   * - ``ledger``
     - ``a_inv_*``, ``a_own_enter``, ``a_ord_entry``, ``a_ord_hold``, ``a_ord_quiet``, ``a_led_enter``, ``a_led_column``, ``a_led_row_cmd``
     - k-induction, depth 8
     - proved, assuming the base tasks
     - 89 s
   * - ``progress``
     - ``a_prg_fifo``, ``a_prg_enter``, ``a_prg_refresh``, ``a_prg_due``
     - k-induction, depth 16
     - proved, assuming ``ledger`` and the base tasks
     - 168 s
   * - ``service``
     - ``a_prg_step``, ``a_prg_service``
     - k-induction, depth 4
     - proved, assuming ``progress``, ``ledger`` and the base tasks
     - 20 s
   * - ``prg_entry``
     - ``a_prg_queue``, ``a_prg_entry``
     - k-induction, depth 4
     - proved, assuming ``service``, ``ledger`` and the base tasks
     - 10 s
   * - ``vec_rank``
     - ``a_vec_rank``
     - PDR
     - proved
     - 49 s
   * - ``vec_bank``
     - ``a_vec_bank``, ``a_vec_state``
     - PDR
     - proved
     - 32 s
   * - ``vec_place``
     - ``a_vec_place``
     - PDR
     - proved
     - 22 s
   * - ``tim_rank``
     - ``a_tim_act_rank``, ``a_tim_col_rank``
     - PDR
     - proved, assuming ``vec_rank`` and ``vec_place``
     - 56 s
   * - ``tim_bank``
     - ``a_tim_act_bank``, ``a_tim_col_bank``, ``a_tim_pre``
     - PDR
     - proved, assuming ``ledger`` and ``ord_early``
     - 80 s
   * - ``tim_refresh``
     - ``a_tim_prea``, ``a_tim_ref``, ``a_tim_window``
     - PDR
     - proved
     - 29 s
   * - ``ord_kind``
     - ``a_ord_kind``
     - PDR
     - proved
     - 21 s
   * - ``ord_early``
     - ``a_ord_early``
     - PDR
     - proved
     - 19 s
   * - ``own_slot``
     - ``a_own_one_slot``, ``a_own_from_slot``, ``a_own_single``, ``a_own_withdraw``
     - PDR
     - proved
     - 26 s
   * - ``own_bank``
     - ``a_own_bank``
     - PDR
     - proved, assuming ``ledger`` and ``own_slot``
     - 29 s
   * - ``led_capacity``
     - ``a_led_capacity``
     - PDR
     - proved
     - 19 s
   * - 4 simulation runs
     - every property and environment rule, concurrent form
     - Verilator, 40,000 cycles each
     - passed, longest entry to RD or WR 31 cycles, longest service 18
     - 103 s

What the proofs leave out
-------------------------

* Only the shared partition and the proof-size timing are proved. Other
  partitions, a requestor with one or no bank, a partition change while
  drained and other timing sets are not covered.
* Rows are limited to two values (see Proof environment).
* Reconfiguration, training, a second initialization and a core reset after
  initialization are not started.
* A refresh queued behind another (``tREFI`` / 4 cycles shorter than a whole
  refresh) cannot occur under the proof-size timing, so its PREA rule is not
  proved here.
* MRS and ZQCL spacing, the power-up waits and the refresh interval are not
  checked here. ``bfy_refresh_sva`` states them and runs in simulation.
* The start events and classes for the latency monitor, the DFI data path and
  the command encoding on the DFI pins are not checked here.
* The full size (8 requestors, 16 banks) and the other parameter sets are
  left to simulation.

Findings
--------

No counterexample remains against the current RTL.

In a development run, a copy of the rank timer with tCCD_L replaced by
tCCD_S made ``a_vec_rank`` fail in simulation 30 cycles after reset. That
copy is not part of ``make formal``.
