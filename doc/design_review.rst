Design review
=============

The plan was reviewed before design work began by reviewers who had only the
requirements and the plan. Each fault below was shown with a concrete case
and fixed in the plan before the RTL was written. A second review of the
plan added the cases S1 to S5, and cases found later while the units were
built and tested are listed as F1 onwards. Every fix is in the interface
specification, which the RTL and the reference model follow.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A command entered the global FIFO as soon as its requestor's previous
       command issued. Requestor B's WR, still 21 clocks from tRCD, won a tie
       against requestor A's row-hit RD, which then waited 53 clocks instead
       of 8.
     - High
     - A command enters the FIFO, and takes its age, only at the clock its
       own bank allows. The slot may be written early.
     - ``dv/unit/sched`` test_r1_row_hit_not_blocked, ``dv/tests``
       test_r1_two_requestors and test_model_r1_two_requestors
   * - R2
     - A refresh fell due while requestor A streamed row hits. A's next
       access started as open, lost its row to PREA and needed an ACT behind
       the other requestors, about 64 clocks over an open bound. Row hits
       that kept starting also kept the drain going.
     - High
     - The drain waits only for accesses that started before the due cycle,
       and an access that starts inside the refresh window is classed
       closed.
     - ``dv/unit/refresh`` test_drain_waits_for_pre_flags, ``dv/tests``
       test_row_hit_streams_across_refresh, the Murphi drain model
   * - R3
     - A write took its place in the stream at AW. A copy engine that feeds
       W from a read issued after the AW hung its own port.
     - High
     - A write line enters the stream when its data is complete. The
       specification states the same-address outcome.
     - ``dv/unit/port`` test_copy_engine_drain, ``dv/tests``
       test_copy_engine_with_drain
   * - R4
     - Write data was driven tphy_wrlat after the WR, ignoring tphy_wrdata.
     - High
     - ``dfi_wrdata_en`` follows the WR by tphy_wrlat and the data follows
       it by tphy_wrdata.
     - ``dv/unit/datapath`` write path tests at tphy_wrdata 0 and 2, every
       top-level test on the CL 22 parameter set (tphy_wrdata nonzero)
   * - R5
     - Read data was matched to reads by order alone, so one dropped burst
       shifted later data onto other reads with OKAY.
     - High
     - See S4, which replaced the deadline with an exact expected clock.
     - ``dv/unit/datapath`` dropped and delayed burst tests, ``dv/tests``
       test_dropped_read_burst, test_delayed_read_burst,
       test_core_reset_under_traffic
   * - R6
     - The monitor checked latency only at completion, so a hung access was
       never counted.
     - High
     - The monitor compares the age of each requestor's oldest unfinished
       read and write with its bound every cycle.
     - ``dv/unit/datapath`` hung-access monitor test, ``dv/tests``
       test_monitor_counts_violation_in_flight
   * - R7
     - Software changed MR0 and CL while drained, and no MRS reached the
       DRAM.
     - Medium
     - A mode register, CL or CWL write while drained makes the engine issue
       PREA and the MRS sequence before the drain is released.
     - ``dv/unit/refresh`` test_reseq_mrs, ``dv/tests``
       test_cl_change_while_drained
   * - R8
     - Init start was accepted under traffic.
     - Medium
     - Init start is accepted only before the first initialization or while
       drained, and marks every bank idle.
     - ``dv/unit/apb`` test_init_start, ``dv/tests``
       test_init_start_under_traffic and test_reinit_while_drained
   * - R9
     - Four phase-by-phase searches in series came to 3.2 to 3.5 ns.
     - High
     - Three candidates placed by a fixed table over their legal-phase
       vectors and relative ages, at most one PRE per cycle.
     - ``make synth`` timing of the scheduler (doc/implementation.rst)
   * - R10
     - A port's write buffer with strobes was 4,608 bits, over the macro
       threshold, and no ASAP7 macro has a write mask.
     - Medium
     - Data (4,096 bits) and strobes (512 bits) are separate flop arrays
       with byte enables.
     - ``make elab`` and ``make synth`` (no macro in a port)
   * - R11
     - Power-up waits at their reset values took about 257,000 cycles per
       initialization in CI.
     - Medium
     - CI tests program short waits. One test outside CI runs the reset
       values.
     - CI run time, ``dv/tests`` test_power_up_reset_values (outside CI)
   * - R12
     - The layout plan left about 21,000 cells never laid out.
     - Medium
     - Every unit is laid out from one configuration and SDC.
     - ``make pnr`` (doc/implementation.rst)

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A refresh fell due while requestor 0 waited tRCD for its RD, and
       requestor 1's row-hit RD from an access that started after the due
       cycle entered the FIFO. Requestor 0's RD could not pass the older
       RD, the drain waited for requestor 0, and PREA never issued.
     - High
     - From the due cycle until the REF, only the RD or WR of an access
       that started before the due cycle enters the FIFO, and a PRE or ACT
       already there is withdrawn. After the refresh every generator
       chooses again from the idle bank.
     - ``dv/tests`` test_drain_row_hit_after_due, ``dv/unit/sched``
       test_no_row_command_from_due_cycle and test_due_meets_entry, the
       Murphi drain model
   * - S2
     - Replaying the mode registers reset the DRAM DLL, and reads resumed
       before it locked.
     - Medium
     - A replay clears MR0's DLL reset bit. Initialization waits tDLLK after
       the MR0 write, and the DFI checker checks tDLLK before the first RD.
     - ``dv/unit/refresh`` test_reseq_mrs and test_init_training_dllk, the
       DFI checker on every top-level test
   * - S3
     - PHY training needs a DRAM that is out of reset with its mode
       registers loaded, but the plan ran the init handshake first.
     - High
     - The first handshake only says that the PHY is ready. Training runs
       after ZQCL through its own handshake, with the ports closed, and the
       trained MR6 is kept.
     - ``dv/unit/refresh`` test_init_training_dllk and
       test_reseq_mrs_training, ``dv/unit/sched`` test_init_and_reseq
   * - S4
     - With a PHY faster than the read deadline, one missing burst gave
       later requestors' data to the wrong reads with OKAY.
     - High
     - The controller takes tphy_rdlat as the exact trained delay. Each RD
       accepts data only at its own expected clocks. Missing data gives
       SLVERR, and data at any other clock is dropped and flagged.
     - ``dv/unit/datapath`` dropped and delayed burst tests, ``dv/tests``
       test_dropped_read_burst and test_delayed_read_burst
   * - S5
     - A drain stopped AR on a port whose accepted write needed data from a
       read not yet accepted, so the drain never completed.
     - Medium
     - During a drain, AR stays open on a port that holds an accepted write
       with incomplete W data.
     - ``dv/unit/port`` test_copy_engine_drain, ``dv/tests``
       test_copy_engine_with_drain

Found during design and test
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The generators learned of a refresh in the due cycle, so a PRE placed
       in the cycle before it reached DFI in the due cycle (PRE at clock
       2756, due cycle 689, short parameter set).
     - Medium
     - The refresh engine gives the generators the due one cycle early.
     - ``dv/unit/sched`` test_row_command_in_due_cycle and
       test_no_row_command_from_due_cycle
   * - F2
     - ``STATUS.DRAINED`` could be set while an initialization ran under a
       drain, so a second ``INIT_START`` or a drain-only write could land in
       the middle of it.
     - Medium
     - ``STATUS.DRAINED`` also requires that no initialization runs.
     - ``dv/unit/apb`` test_init_start
   * - F3
     - A port's window of five accesses freed one cycle after an access's
       RD or WR instead of two, so a read line entered the stream one cycle
       before a write line it should have tied with and lost to (RD in cycle
       6800 and WR in 6803, where the write should have gone first).
     - Low
     - The command generator keeps the place of an access for one more
       cycle after its RD or WR.
     - ``dv/tests`` test_model_single_port, ``dv/unit/port``
       test_port_tie tests
   * - F4
     - A refresh queued behind another placed its PREA inside the first
       refresh's tRFC in a model that followed the written rule.
     - Low
     - The specification now holds a queued refresh's PREA until tRFC after
       the previous REF, and the engine goes from its tRFC wait straight to
       that PREA.
     - ``dv/unit/sched`` test_queued_refresh_waits_rfc, ``dv/unit/refresh``
       test_refresh_queued_due and test_queued_refresh_delay, and the
       reference model's queued refresh case
   * - F5
     - An access that waited behind an older one of its requestor took its
       age from its 17-bit start stamp when it became the oldest, so the age
       wrapped after 131,071 cycles. A closed read that waited 131,272
       cycles behind an open read was not counted and left 209 in
       ``MAXLAT``, where 65,535 was due.
     - Medium
     - Every monitor FIFO entry counts the toggles of stamp bit 15 while it
       waits, up to 3. An entry with 3 is at least 65,540 cycles old and
       becomes the oldest with its age saturated. One with fewer is at most
       98,306 cycles old and takes the exact stamp difference.
     - ``dv/unit/datapath`` monitor_oldest_after_age_saturation
   * - F6
     - The monitor registered its violation flag once more than its count,
       so ``VIOL`` changed 3 cycles after the first excess, one cycle after
       ``VIOL_CNT``, and ``irq`` rose a cycle late.
     - Low
     - The monitor passes its registered hit straight to the register file,
       which sets ``VIOL`` in the cycle the count rises.
     - ``test_spec_monitor`` test_irq_with_first_excess

Write data path without the line copy
-------------------------------------

The write data path once copied every line into a queue of 20 lines of
579 bits in flops. It now reads each line from its port's write buffer just
before the line's data clocks, and the ports no longer stage a line. The
plan for this change was reviewed with the cases below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - INCR at 0x20, 256 beats of 16 bytes, crosses 4 KB and wraps in its
       page back to its first line. Read against the written rule (one
       access per line), the first line completes only with the last two
       beats. Lines enter the stream in order, so once all 8 lines are
       taken WREADY stays low and neither B nor ``STATUS.DRAINED`` comes.
       Read from ``bfy_port_beat_walk``, the RTL before the change gave the
       returning beats a new line instead, which the rule did not allow
       either.
     - Medium
     - An INCR burst whose wrapped beats come back to the line of its first
       beat (beats of 16 bytes, length plus bits 5:4 of the start address at
       least 257) is answered SLVERR with no DRAM access and its W beats
       consumed, like a FIXED burst, on both AW and AR.
     - ``dv/unit/port`` test_incr_page_revisit, ``dv/tests``
       test_incr_page_revisit and test_incr_page_revisit_short
   * - W2
     - A strobe array with byte enables would keep only the last narrow
       beat's strobes of a lane, and a reused line could keep stale strobes.
     - High
     - None needed. The strobe array has one enable per bit. The beat that
       takes a line writes the whole strobe word and later beats set only
       their own bits, so the line keeps the union of its beats' strobes and
       nothing of its earlier use.
     - ``dv/unit/port`` test_wrap_bursts and test_incr_traffic (sparse and
       narrow strobes checked on every line read)
   * - W3
     - Tags that leave at completion: at ``tphy_wrlat`` 63, ``tphy_wrdata``
       15 and one WR per cycle, 21 to 22 tags are live in a queue of 20.
     - Medium
     - A tag leaves at its line read. The fetch register carries the
       requestor and phase to the data stage, and completion follows from
       the phase. At most 18 tags wait, and the queue holds 19 because it
       takes no push while full. Idle stays low until the cycle after the
       last data clock. The checker asserts no overflow, the read cycle and
       idle against the last data clock.
     - ``dv/unit/datapath`` write_field_maxima_stream (18 tags queued) and
       every write path test through its checker
   * - W4
     - A tag with only the phase cannot tell when its line read is due.
     - Low
     - A delay line with one bit per waiting tag marks each read cycle.
     - ``dv/unit/datapath`` write path tests (read cycle checked every
       cycle)
   * - W5
     - ``tphy_wrlat`` 9, WR1 at cycle C phase 0 and WR2 at C + 3 phase 0. A
       burst tail held past its cycle or kept over a reset would reach the
       pins.
     - Low
     - The tail is used only in the cycle after its burst starts, and the
       tail and data pins are cleared by reset. Clocks without write data
       carry zero data and mask, which the checker asserts.
     - ``dv/unit/datapath`` write_tail_then_burst and
       write_reset_under_traffic
   * - W6
     - Without staging, consecutive WRs of one port are 2 cycles apart at
       least (``E >= 4 (d + 2)``), not 1, and before the change 3.
     - Low
     - None needed. The specification keeps only the entry rule
       ``E >= 4 (d + 2)``.
     - ``dv/unit/sched`` test_back_to_back_writes
   * - W7
     - With ``tphy_wrlat`` 63, ``tphy_wrdata`` 15 and ``CWL`` 16, a RD of
       the same line and a PRE are legal before the WR's data is on DFI.
     - Low
     - The specification requires ``tphy_wrlat + tphy_wrdata <= CWL`` as
       well as the PHY's own relation. The controller does not check it.
     - Not tested at the field maxima within the rule, because MR2 encodes
       a CWL of at most 20. The three standard parameter sets have
       ``tphy_wrlat + tphy_wrdata = CWL``, and so does the top-level set of
       ``dv/tests`` test_write_buffer_full (``CWL`` 20, ``tphy_wrlat`` 8,
       ``tphy_wrdata`` 12). The field maxima 63 and 15 are run at unit level
       only (``dv/unit/datapath`` write_field_maxima_stream).
