Butterfly-DMC microarchitecture
===============================

This document describes how the controller is built and where its units
meet. The behaviour at the ports is specified in the interface
specification, which decides wherever the two differ.

Block diagram
-------------

::

   axi0..7 ──► bfy_axi_port ──► bfy_addr_map ──┐ accesses
   (x8)         │  ▲   ▲                        ▼
                │  │   │              ┌──────────────── bfy_sched ────────────────┐
                │  │   │              │ bfy_cmd_gen x8 ──► bfy_arbiter ──► DFI cmd │
                │  │   │              │ bfy_bank_timer x16  bfy_rank_timer         │
                │  │   │              │ bfy_refresh (init, refresh, MRS replay)    │
                │  │   │              └─────────────┬──────────────────────────────┘
                │  │   │                            │ issue bus (per phase)
                │  │   └── bfy_rdata_path ◄─────────┤◄── dfi_rddata
                │  └────── bfy_wdata_path ◄─────────┤──► dfi_wrdata
                │                                   ▼
                │                             bfy_lat_mon ──► irq
   apb ──► bfy_apb_bridge ══ CDC ══► bfy_regs ──► configuration to every unit

Clocks and resets
-----------------

Everything but the APB half of the bridge runs on ``clk``. Both resets are
released through ``bfy_reset_sync`` in their own domain. The bridge crosses
one request and one response by a toggle handshake through ``bfy_sync``.

Pipeline and cycle alignment
----------------------------

The arbiter places commands in internal cycle ``c`` and registers them onto
the DFI pins, where they appear in cycle ``c + 1``. The *issue bus*
(``sched_issue``, one ``bfy_issue_t`` per phase) is the registered copy of
what the DFI command pins carry in the same cycle. Every unit outside the
arbiter loop uses the issue bus, so "the cycle a command is on DFI" means the
same cycle everywhere.

Start events (``sched_mon_start``) leave a flop in ``bfy_cmd_gen``, so they
are high in the cycle after the start cycle of an access as the interface
specification defines it. Completion events (``wdp_mon_wr_done``,
``rdp_mon_rd_done``) are high in the completion cycle. The monitor dates
every start event one cycle back, so its latencies and ages are exactly those
of the specification.

Units and their boundaries
--------------------------

Shared types live in ``bfy_pkg``. Names follow
``source_destination_meaning`` with a ``_q`` suffix on registered signals.

bfy_sched
~~~~~~~~~

Parameters ``NUM_REQ_P``, ``NUM_BG_P`` and ``BANKS_PER_BG_P`` size it (8, 4
and 4 in the product, 2, 2 and 2 in the proofs). Structs keep the full
package widths.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``cfg_timing`` (``bfy_timing_t``), ``cfg_mr``, ``cfg_part``, ``cfg_train_en``
     - in
     - Configuration from ``bfy_regs``
   * - ``regs_sched_init_start``
     - in
     - One-cycle pulse, already checked legal by ``bfy_regs``
   * - ``regs_sched_reseq_start``, ``regs_sched_reseq_mrs``
     - in
     - Pulse when a drain is released after a reconfiguration, with whether MRS must be replayed
   * - ``sched_regs_init_done``, ``sched_regs_init_busy``, ``sched_regs_reseq_busy``, ``sched_regs_ref_pending``
     - out
     - Status
   * - ``sched_mon_ref_done``, ``sched_mon_ref_delay``
     - out
     - Pulse in the REF cycle with its due-to-REF delay in cycles
   * - ``sched_regs_idle``
     - out
     - No access held in any generator and no command in the FIFO
   * - ``port_sched_acc_valid``, ``port_sched_acc`` (``bfy_access_t``), ``sched_port_acc_ready``
     - in, in, out
     - Access from each port's mapper, per requestor
   * - ``sched_issue`` (``bfy_issue_t`` x 4)
     - out
     - Issue bus, aligned with the DFI command pins
   * - ``sched_mon_start`` (``bfy_start_t`` per requestor)
     - out
     - Start event with class, in the cycle after the start cycle
   * - DFI command pins, ``dfi_init_start``, ``dfi_init_complete``, ``dfi_train_start``, ``dfi_train_done``
     - out, in
     - As in the interface specification

Inside, ``bfy_cmd_gen`` writes its requestor's slot of ``bfy_arbiter``
(``gen_arb_slot``, a ``bfy_slot_t`` whose ``enter`` bit is high in the
internal cycle of entry, with the entry phase) and can withdraw it
(``gen_arb_withdraw``). The arbiter clears a slot when it issues it. Each
``bfy_bank_timer`` gives, for the next internal cycle, its open row and a
four-bit vector of DFI phases at which ACT, RD/WR and PRE meet its own
constraints. It also gives the open state without the initialization clear
(``bank_gen_open_cmd_d``), which only the generators' refresh busy flags
read, so that no path runs from ``regs_sched_init_start`` through those
flags to the refresh PREA. The two differ only in the cycle of an
initialization start, where the refresh engine either ignores the flags or
sees every bank closed by a REF. ``bfy_rank_timer`` gives the same vectors per bank group for
ACT, RD and WR against the rank constraints, updated with the commands placed
in the current cycle, so the arbiter loop holds no counter compare.
``bfy_refresh`` owns the bus through ``ref_arb_own`` and ``ref_arb_maint``
(``bfy_maint_t``). It knows every due cycle one cycle ahead and raises
``ref_gen_due_early`` in the cycle before it, so that a generator can cancel
or withdraw a PRE or ACT before it would reach DFI in the due cycle.
``ref_gen_owed`` is high from the due cycle until the REF is placed, and
``ref_gen_pending`` until ``tRFC`` after it, which decides the class of an
access that starts inside the refresh. The engine waits for ``gen_ref_busy``
(a pre-due RD or WR still to issue) to clear. It times its own sequence
(``tXPR``, ``tMRD``, ``tMOD``, ``tZQinit``, ``tDLLK``, ``tRP`` after PREA and
``tRFC``) with its own counters, because it runs one step at a time, and it
reads the bank timers' PRE vectors before a PREA. The busy flags and the
bank vectors are registered, which places PREA two cycles after the last
drained RD or WR at the earliest. A refresh already owed at the REF of the
one before keeps the bus and has its PREA placed straight from the ``tRFC``
wait, to be on DFI in its last cycle. One that falls due during that wait
drains as usual, and its PREA waits for the same end.

bfy_axi_port and bfy_addr_map
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One port and one mapper per requestor. Toward the scheduler they present
``port_sched_acc_*``. A write line stays in the port's write buffer until
its data has been sent. The write data path reads it through the buffer's
read port: it raises ``wdp_port_line_read`` for one cycle with the line in
``wdp_port_line_idx`` (shared by all ports), and the port's read register
holds the line and its DFI mask on ``port_wdp_line`` (``bfy_wline_t``) from
the next cycle until the next read. The port learns that a write line's data
has left on ``wdp_port_wr_done`` and frees the line in the next cycle, and
it learns that a read line has arrived on ``rdp_port_rline``
(``bfy_rline_t``, shared by all ports, selected by ``req``). It reports ``port_regs_idle`` when no accepted access
still needs DRAM, and takes ``regs_port_open``, ``regs_port_drain`` and
``cfg_part`` from the register file.

bfy_wdata_path, bfy_rdata_path and bfy_lat_mon
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The write path watches the issue bus for WR and schedules
``dfi_wrdata_en`` from ``cfg_dfi_timing``. For the data it keeps a tag
queue of requestor, buffer line and start phase, with one delay-line bit per
tag that marks its read cycle, two cycles before the cycle of its first data
clock. In that cycle it pops the tag and reads the line from its port. A WR
whose read cycle is its own cycle (``tphy_wrlat + tphy_wrdata`` plus its
phase below 12) is read straight from the issue bus and never queued. The
read's requestor and phase move to a fetch register. In the next cycle the
path selects that port's read data, rotates it to the start phase, merges it
with the tail of the previous burst and registers it onto the pins, and the
tail chunks follow in the cycle after. Tags leave in WR order because every
WR has the same delay. A tag waits at most 18 cycles at the field maxima
(``tphy_wrlat`` 63, ``tphy_wrdata`` 15, phase 3), so the queue holds 19 tags
of 8 bits, one more than can wait because it takes no push while full. The
write path reports idle only from the cycle after the last data clock, so
``STATUS.DRAINED`` never rises while a line still waits. The tail and the
data pins are cleared by reset. The read path
watches for RD, pushes a tag with its expected data clock into a FIFO, and
matches ``dfi_rddata_valid`` against the head. Both report completions to
the monitor and the ports, and errors to the register file
(``rdp_regs_rd_missing``, ``rdp_regs_rd_stray``). Both report
``*_regs_idle``.

The monitor keeps, per requestor and direction, a FIFO of start stamps and
classes, because each direction completes in start order. It compares the
age of each head with its bound every cycle. A start event arrives when the
access is already one cycle old. The access is stamped with the cycle before,
and it enters the head register with age 2. When no older access of its
direction is left, it is also compared at age 1 in the cycle of the event,
which only a bound of 0 can fail. An access therefore must complete at least
2 cycles after its start cycle ``s``. Every access does, because its RD or WR
is on DFI at clock ``4 (s + 2)`` at the earliest and its data follows by at
least 8 clocks.

bfy_apb_bridge and bfy_regs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bridge turns one APB transfer into a request toggle into the core
domain and waits for the response toggle. The core side performs the access
exactly once per request toggle. The register file checks every write
(range, drain-only, partition rules, init start) and returns the error with
the response. It drives the configuration, ``regs_port_open`` and
``regs_port_drain``, and the interrupt.

Timing budget
-------------

At the ASAP7 slow corner a 32-bit add stage takes about 1.1 ns of the
2.727 ns cycle. The arbiter loop (candidate selection, placement table and
the rank timer's next-cycle vectors) is the critical path. The bank and rank
timers keep remaining-clock down-counters and turn them into phase vectors
one cycle ahead.

No path runs through ``bfy_sched`` from an input to an output without
meeting a flop, so the unit's boundary budgets apply to every port as they
are and no feed-through needs its own constraint. Every output is a flop or
logic fed only by flops (``sched_regs_idle`` combines the generators' held
counts and the arbiter's slot flags). ``make elab`` checks this on the
elaborated scheduler and fails on any such path.

Memories
--------

Every array is held in flops. An array over 4,096 bits would need a macro,
and the PDK's macros have no write mask, so ``bfy_ram_1r1w`` stops
elaboration for such an array until a macro mapping with its own simulation
model is added. No such array exists. The largest are each port's read-return
buffer and write-buffer data (8 lines of 512 bits, 4,096 bits each, behind
``bfy_ram_1r1w``).

The write buffer's strobes are a separate array of 64 bits per line with one
write enable per bit. The beat that takes a line writes the whole strobe
word, its own strobes and zeros elsewhere, so no strobe of an earlier use of
the line survives. Every later beat of the line sets only its own strobe
bits, so the line keeps the union of its beats' strobes. Data bytes are
written under the beat's strobes, and bytes without a strobe are masked on
DFI.
