Butterfly-DMC scheduler proofs
==============================

The scheduler, ``bfy_sched``, is proved with SymbiYosys at two requestors and
four banks (``NUM_REQ_P = 2``, ``NUM_BG_P = 2``, ``BANKS_PER_BG_P = 2``). One
checker, ``bfy_sched_formal_sva``, is bound into the scheduler. It watches the
access handshakes, the staging flags and the issue bus, together with the
signals between the scheduler's units: the generator slots and withdrawals,
the arbiter's placement and the rank and bank timer vectors. It keeps its own
record of the DRAM, built from the issue bus alone: for every bank, bank
group and the rank, the cycle and phase of the last command of each kind, the
open row of every bank, and for every requestor the accesses its generator
has accepted and not yet served.

Every property is written twice in the checker. The proofs read a clocked
``assert property`` of one expression, and Verilator runs a concurrent form
with ``disable iff`` and an implication. ```ifdef FORMAL`` selects the form,
and both forms use the same checker signals. In simulation the environment
assumptions of the proofs become assertions on the testbench.

Running the proofs
------------------

You run everything with ``make formal``, which calls
``dv/formal/run_formal.sh``. The script

#. checks that ``sby``, ``yosys``, ``yosys-abc`` and ``verilator`` are
   installed and that its inputs exist,
#. builds ``bfy_sched_formal_tb`` in Verilator with every checker of
   ``rtl/bfy_sched.f`` and the proof checker, and runs it four times (two
   partitions, with and without a lagging write stage),
#. runs every task of ``dv/formal/bfy_sched.sby``, ``FORMAL_JOBS`` at a time
   (8 by default), each in ``build/formal/<task>``,
#. reads each task's status file and fails on a failed, unknown, timed-out or
   missing result,
#. counts a task that takes another task's properties as assumptions as
   failed when that task did not pass,
#. prints one line per run and task and closes with ``N passed, N failed``.

A task or simulation run listed in ``dv/formal/known_issues.txt`` still runs
and is reported, but does not fail the target. A counterexample is written
to ``build/formal/<task>/engine_0/trace.vcd``.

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
   * - Power-up waits
     - ``T_RESET_CYC`` and ``T_CKE_CYC`` are 1 cycle, ``tXPR`` 6, ``tMRD``
       4, ``tMOD`` 6, ``tZQinit`` and ``tDLLK`` 8. Initialization ends near
       step 17.
   * - Timing
     - CL 7, CWL 6, tRCD 5, tRP 5, tRAS 10, tRC 15, tRRD_S 4, tRRD_L 6, tFAW
       24, tCCD_S 4, tCCD_L 6, tWTR_S 2, tWTR_L 5, tWR 6, tRTP 4, tRTW 7, tRFC
       24, tREFI 1200. tRRD_S and tCCD_S are at their smallest legal value,
       and tFAW is long enough to bind with two requestors. The bounded tasks
       shorten tREFI to 64, so that the first refresh falls due near step 33.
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
   * - Write staging
     - Once raised, ``port_sched_wstage_valid`` stays high until a WR of its
       requestor is on the issue bus. While the generator holds a write, the
       flag is low for at most ``STAGE_WAIT`` (2) cycles in a row.
   * - Reconfiguration
     - ``regs_sched_reseq_start`` stays low.

The simulation drives random traffic under the same access and staging rules,
which it checks as assertions. It uses rows from four values, and besides the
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
   * - ``a_led_capacity``, ``a_led_staged``
     - A generator takes no fourth access, and a WR is on DFI only with its
       data staged
   * - ``a_prg_fifo``, ``a_prg_enter``, ``a_prg_refresh``
     - A command waits at most 12 cycles in the FIFO. A requestor that holds
       an access and has no command in the FIFO enters its next command
       within 4 cycles, not counting cycles with a refresh pending or with the
       oldest access a write whose data is not staged. A refresh is pending
       for at most 28 cycles
   * - ``a_prg_entry``
     - An access gets its RD or WR on DFI at most ``ENTRY_BOUND`` (230)
       cycles after its generator accepted it

Exactly one RD or WR per accepted access combines ``a_led_column`` (no RD
or WR without an accepted access, and each one serves the oldest) with
``a_prg_entry`` (none is left behind), which is not proved (see Bounded
progress).

How the timing proof is split
-----------------------------

The timing properties as a whole did not close in development runs of about
40 minutes under a heavy load, so the proof is split, and some tasks take
other tasks' properties as assumptions. A task holds only when the tasks it
relies on hold, and ``run_formal.sh`` checks that.

* Rank timing (``tim_rank``) assumes ``a_vec_rank`` (``vec_rank``) and
  ``a_vec_place`` (``vec_place``). The rank timer's vectors are sound, the
  arbiter obeys them, and so every ACT, RD and WR on DFI meets the rank
  constraints.
* Bank timing (``tim_bank``) assumes ``a_ord_entry``, ``a_ord_hold``,
  ``a_ord_early`` and ``a_ord_quiet``. A command enters only where its bank
  allows it, nothing else touches the bank while it waits, it stays legal
  while it waits, and it is not placed before its entry phase.
  ``ord_hold`` in turn assumes ``a_ord_entry`` and ``a_ord_quiet``.
* ``a_own_bank`` (``own_bank``) assumes ``a_own_enter`` and
  ``a_own_from_slot``.

No task assumes a property that relies, directly or through other tasks, on
its own. Note that ``a_ord_entry``, ``a_ord_quiet`` and ``a_own_enter`` are
proved only to a bounded depth (see Results), so bank timing and
``a_own_bank`` hold without a depth limit only in the states in which those
three hold.

Bounded progress
----------------

``ENTRY_BOUND`` (N) is 230 cycles from the cycle a generator accepts an
access to the cycle its RD or WR is on DFI. It is the sum of three step
bounds, each stated as a property of its own:

* A requestor that holds an access and has no command in the FIFO enters its
  next command within 4 cycles (``a_prg_enter``). The longest wait of its
  own bank between two commands is write recovery, CWL + 4 + tWR = 16 clocks.
  Cycles with a refresh pending do not count, nor cycles in which the oldest
  access is a write without staged data, which the environment limits to 2.
* A command waits at most 12 cycles in the FIFO (``a_prg_fifo``). An ACT can
  wait behind one older ACT of the other requestor, and both can wait for
  tFAW (24 clocks) and tRRD_L.
* A refresh stays pending for at most 28 cycles (``a_prg_refresh``): the
  drain of RD and WR that started before the due cycle, write recovery
  before PREA, tRP and tRFC.

An access waits behind at most two accesses in its generator, and every
access needs at most three commands (PRE, ACT, then RD or WR). One command
takes at most 1 + 4 + 2 + 12 + 1 = 20 cycles, so three accesses take at
most 180 cycles. A refresh that falls due adds its 28 pending cycles and at
most one command, the ACT that reopens the row, 48 cycles in all. tREFI is
300 cycles, so a window of 228 cycles meets at most one refresh, and N is
rounded up to 230. The bound is loose. The simulation never saw more than 40
cycles.

``a_prg_entry`` is not proved. PDR does not close within its time limit, and
the bounded runs cannot reach an access 230 cycles old. The step bounds are
proved only to depth 32 (``progress_bmc``), which ends before the first
refresh falls due, so ``a_prg_refresh`` is exercised only in simulation.
Bounded progress is therefore a known issue.

Results
-------

The figures below were measured by ``make formal`` on a shared 8-core
machine with 8 jobs. The whole run took 570 s, including the simulation
build and runs. A bounded task ends at its depth in steps, and
initialization ends at step 17. "Proved" means proved for every reachable
state by PDR after signal-correspondence reduction (``abc scorr; dc2; pdr``).

.. list-table:: Results of ``make formal``
   :header-rows: 1
   :widths: 16 34 14 26 10

   * - Task
     - Properties
     - Engine
     - Result
     - Time
   * - ``vec_rank``
     - ``a_vec_rank``
     - abc pdr
     - proved
     - 153 s
   * - ``vec_bank``
     - ``a_vec_bank``, ``a_vec_state``
     - abc pdr
     - proved
     - 45 s
   * - ``vec_place``
     - ``a_vec_place``
     - abc pdr
     - proved
     - 25 s
   * - ``tim_rank``
     - ``a_tim_act_rank``, ``a_tim_col_rank``
     - abc pdr
     - proved, assuming ``vec_rank`` and ``vec_place``
     - 73 s
   * - ``tim_bank``
     - ``a_tim_act_bank``, ``a_tim_col_bank``, ``a_tim_pre``
     - abc pdr
     - proved, assuming ``a_ord_entry``, ``a_ord_hold``, ``a_ord_early``
       and ``a_ord_quiet``
     - 113 s
   * - ``tim_refresh``
     - ``a_tim_prea``, ``a_tim_ref``, ``a_tim_window``
     - abc pdr
     - proved
     - 37 s
   * - ``ord_kind``
     - ``a_ord_kind``
     - abc pdr
     - proved
     - 25 s
   * - ``ord_early``
     - ``a_ord_early``
     - abc pdr
     - proved
     - 25 s
   * - ``ord_hold``
     - ``a_ord_hold``
     - abc pdr
     - proved, assuming ``a_ord_entry`` and ``a_ord_quiet``
     - 59 s
   * - ``ord_entry_bmc``
     - ``a_ord_entry``
     - abc bmc3
     - bounded, depth 26
     - 85 s
   * - ``ord_quiet_bmc``
     - ``a_ord_quiet``
     - abc bmc3
     - bounded, depth 36
     - 42 s
   * - ``own_slot``
     - ``a_own_one_slot``, ``a_own_from_slot``, ``a_own_single``,
       ``a_own_withdraw``
     - abc pdr
     - proved
     - 31 s
   * - ``own_bank``
     - ``a_own_bank``
     - abc pdr
     - proved, assuming ``a_own_enter`` and ``a_own_from_slot``
     - 39 s
   * - ``own_enter_bmc``
     - ``a_own_enter``
     - abc bmc3
     - bounded, depth 48
     - 39 s
   * - ``led_capacity``
     - ``a_led_capacity``, ``a_led_staged``
     - abc pdr
     - proved
     - 32 s
   * - ``ledger_bmc``
     - ``a_led_enter``, ``a_led_column``, ``a_led_row_cmd``
     - abc bmc3
     - bounded, depth 26
     - 127 s
   * - ``progress_bmc``
     - ``a_prg_fifo``, ``a_prg_enter``, ``a_prg_refresh``
     - abc bmc3
     - bounded, depth 32
     - 111 s
   * - ``prg_entry``
     - ``a_prg_entry``
     - abc pdr
     - time-out at 480 s, known issue
     - 482 s
   * - 4 simulation runs
     - every property and environment rule, concurrent form
     - Verilator, 40,000 cycles each
     - passed, longest entry to RD or WR 38 cycles
     -

Unbounded PDR runs of ``a_own_enter``, ``a_ord_entry``, ``a_ord_quiet``,
``a_prg_fifo`` with ``a_prg_enter`` and ``a_prg_refresh``, the three ledger
properties and ``a_prg_entry`` ran for 15 minutes each in development, on an
otherwise idle machine, without a result. Earlier runs of ``a_ord_entry``
and ``a_ord_quiet`` under a heavy load ran for 50 minutes. These are the
properties that carry data through the generator's queue of waiting
accesses, and the ones that count cycles across a whole access. Their
bounded tasks reach no further than the first cycles of traffic, so the
simulation runs carry most of the evidence for them.

What the proofs leave out
-------------------------

* Only the shared partition is proved. Other partitions, a requestor with
  one or no bank, and a partition change while drained are not covered.
* Rows are limited to two values (see Proof environment).
* The bounded tasks end 9 to 31 cycles after initialization (step 17),
  depending on their depth. Only ``own_enter_bmc`` reaches the first refresh,
  which falls due near step 33 with the shortened tREFI, and it ends during
  that refresh.
* Reconfiguration, training, a second initialization and a core reset after
  initialization are not started.
* MRS and ZQCL spacing, the power-up waits and the refresh interval are not
  checked here. ``bfy_refresh_sva`` states them and runs in simulation.
* The start events and classes for the latency monitor, the DFI data path and
  the command encoding on the DFI pins are not checked here.
* The full size (8 requestors, 16 banks) and the other parameter sets are
  left to simulation.

Findings
--------

No counterexample remains against the current RTL.

One case was seen against an earlier generator, in simulation with a write
stage that lags after each WR, and in a bounded run of ``a_led_staged``.
Requestor 0 writes lines A and B to the same open row. A's WR is on DFI in
cycle d, B's WR enters the FIFO in cycle d + 1 on the staging flag that
still described A, the port drops the flag after taking A's data, and B's
WR is on DFI in cycle d + 2 with no data staged. FIFO entry requires that a WR
enter only once its port has staged its data. The current generator ignores
the flag in the cycle its own WR is on the issue bus, and ``a_led_staged``
now holds without a depth limit.

In a development run, a copy of the rank timer with tCCD_L replaced by
tCCD_S made ``a_vec_rank`` fail in simulation 30 cycles after reset. That
copy is not part of ``make formal``.
