Butterfly-DMC implementation
============================

Butterfly-DMC is implemented on ASAP7 with the stock OpenROAD flow scripts
at 366.7 MHz (``clk`` at 2,727 ps). The full design is far above 40,000
cells, so it is synthesized and timed as a whole and laid out unit by
unit. Every unit is laid out from one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). A unit's own file in ``syn/units/`` sets only its
parameters and its core utilization.

Running the flow
----------------

You need the OpenROAD flow scripts, with ``FLOW_HOME`` pointing to their
``flow`` folder. Both targets write into ``build/syn``, one folder per
unit, and print their progress as they run.

=============== ==============================================================
Target          What it does
=============== ==============================================================
``make synth``  Synthesizes ``bfy_dmc_top`` and times it at the WC and BC
                corners. It fails on a negative slack or an incomplete report.
``make pnr``    Synthesizes and times each unit, then takes it through
                floorplan, placement, clock tree, routing and the final
                report. It fails on a unit with an unrouted net, a router DRC
                violation, a negative setup or hold slack at WC or BC, or a
                missing figure.
=============== ==============================================================

``syn/run_flow.sh synth bfy_regs`` synthesizes and times one unit alone, and
``syn/run_flow.sh pnr bfy_regs`` lays out one unit alone. In a unit's build
folder, ``reports/asap7/<unit>/base`` holds ``synth_timing.rpt`` and
``final_timing.rpt``, each with a one-line-per-check summary beside it
(``synth_timing_summary.txt`` and ``final_timing_summary.txt``).

Flow settings
-------------

The flow reads the RTL through slang (``SYNTH_HDL_FRONTEND = slang``) from
the shipped file list ``rtl/bfy_dmc.f``, which holds no checkers.
Synthesis runs with ``SYNTH_ARGS = -noabc`` and an empty
``ADDER_MAP_FILE``. Timing repair works at the WC corner
(``CORNER = WC``), and every report covers both ``WC`` and ``BC``
(``CORNERS = WC BC``). No array goes through the RAM wrapper above the
4,096-bit macro threshold, so no macro is placed.

After synthesis, only the clock path groups (register data pins and
outputs) are timed, together with the bounded crossing paths in a unit that
has both clocks. Recovery and removal checks are left out at that stage
because the reset nets are not yet buffered. After layout, every check is
timed with the extracted parasitics of the routed unit.

Constraints
-----------

============================== =============================================
Item                           Value
============================== =============================================
``clk`` period                 2,727 ps (366.7 MHz)
``pclk`` period                5,000 ps (200 MHz), in units with the APB half
Maximum input delay            30% of the period of the port's clock
Minimum input delay            50 ps
Maximum output delay           30% of the period of the port's clock
Minimum output delay           0 ps
Input drive                    ``BUFx2_ASAP7_75t_R``
Output load                    2 fF
============================== =============================================

Ports named ``apb_*`` and ``presetn`` belong to ``pclk``, and every other
port belongs to ``clk``. The 30% budgets assume that the logic on the other
side of a unit port uses no more than that share of the cycle. The
``pclk`` period is not given by the specification (APB may run at any
frequency), so 200 MHz was chosen as a demanding case.

The two clocks are asynchronous, and one exception covers every path
between them. Such a path is bounded to one ``clk`` period rather than cut.
The bridge crosses a toggle through a two-flop synchronizer together with a
request or response word that is held stable while the toggle travels. The
word is captured at least two destination edges after the toggle arrives,
so one period of skew against the toggle is safe. The same bound covers the
core reset reaching the reset synchronizer in the ``pclk`` domain. Hold is
not checked between the two clocks, because they have no phase relation.

Results
-------

Every figure below was measured on the RTL as it stood in the commit that
adds ``syn/config.mk``. Later commits changed ``bfy_cmd_gen``,
``bfy_refresh``, ``bfy_sched``, ``bfy_fifo`` and ``bfy_ram_1r1w``, so the
figures of every unit that contains them must be measured again. The
``bfy_wdata_path`` row was measured again after the write path stopped
copying lines (before, 75,016 cells and 10,114 um2), and the
``bfy_axi_port`` row was first measured after that change. Cells and area are
the synthesis figures (``synth_stat.txt``),
before buffering, clock tree and fill. Slack is in ps, and a failing count
is the number of endpoints with negative slack. The synthesis figures of a
unit come from the synthesis step of ``make pnr``, run alone as
``syn/run_flow.sh synth <unit>``. The layout figures come from
``make pnr``, run one unit at a time as ``syn/run_flow.sh pnr <unit>``.

Synthesis
~~~~~~~~~

============================ ======= ======= ======== ======= ======== =======
Unit                         Cells   Area    WC setup WC hold BC setup BC hold
                                     (um2)
============================ ======= ======= ======== ======= ======== =======
``bfy_sched`` (8 requestors) 44,192  5,325   505.5    52.3    812.8    36.9
``bfy_axi_port``             60,488  8,504   988.5    75.4    1,041.6  35.9
``bfy_wdata_path``           11,305  1,472   525.8    72.3    822.1    33.1
``bfy_rdata_path``           10,275  1,531   870.6    35.9    984.0    28.3
``bfy_regs``                 8,129   1,016   1,017.9  59.8    1,056.3  36.9
``bfy_apb_bridge``           688     110     1,713.3  63.1    1,831.9  30.8
``bfy_lat_mon``              26,718  3,502   1,144.7  56.9    1,537.6  28.3
``bfy_dmc_top``              n/m     n/m     n/m      n/m     n/m      n/m
============================ ======= ======= ======== ======= ======== =======

The figures marked n/m were not measured. ``make synth`` of
``bfy_dmc_top`` was still in Yosys when the run ended, so there is no cell
count, area or slack for the full design.

No unit has a failing endpoint after synthesis at either corner. In every
unit the worst setup path runs from an input port, so its slack depends on
the 30% boundary budgets.

Layout
~~~~~~

=================== ======== ===== ======== ======= ======== =======
Unit                Routed   DRC   WC setup WC hold BC setup BC hold
=================== ======== ===== ======== ======= ======== =======
``bfy_apb_bridge``  yes      0     1,655.5  6.0     1,792.8  25.7
``bfy_regs``        running  n/m   n/m      n/m     n/m      n/m
``bfy_sched``       running  n/m   n/m      n/m     n/m      n/m
``bfy_rdata_path``  running  n/m   n/m      n/m     n/m      n/m
``bfy_axi_port``    no       n/m   n/m      n/m     n/m      n/m
``bfy_wdata_path``  no       n/m   n/m      n/m     n/m      n/m
``bfy_lat_mon``     no       n/m   n/m      n/m     n/m      n/m
=================== ======== ===== ======== ======= ======== =======

``bfy_apb_bridge`` passes ``make pnr``: every net is routed, the router
reports no DRC violation, and no slack is negative at either corner. Its
worst WC setup path is the core reset reaching the ``pclk`` reset
synchronizer under the crossing bound.

A unit marked running was still in the flow when the run ended, and a unit
marked no was not started, so none of them has a layout figure yet. The three
not started were held back to leave the machine to the scheduler's layout,
and ``bfy_axi_port`` had not been synthesized yet.

Scheduler after placement
~~~~~~~~~~~~~~~~~~~~~~~~~

The placed scheduler was timed with placement parasitics and ideal clocks
by ``syn/run_flow.sh place bfy_sched``, the placement half of
``make pnr``. This is the latest figure for the arbiter loop.

=========== ======== ======= ======== =======
Check       WC setup WC hold BC setup BC hold
=========== ======== ======= ======== =======
Worst slack 121.0    83.8    604.9    38.7
Failing     0        0       0        0
=========== ======== ======= ======== =======

The worst path (121.0 ps at WC) is a feed-through from ``port_sched_acc``
to ``sched_mon_start`` in ``bfy_cmd_gen``. The access at the start of the
queue (``start_acc``) selects its bank's open row (``bank_gen_row``), a
16-bit compare gives ``start_hit``, and that sets
``gen_mon_start.acc_class`` with no register in between. The arbiter loop
itself, from ``u_refresh.ref_gen_due`` through the arbiter's candidate
selection and placement table to ``u_rank_timer.rank_arb_act_ok``,
arrives at 2,131 ps and has 557 ps of slack at WC. The worst path into the
arbiter's slot state (``u_arbiter.occupied_q``) has 302 ps. These two
figures come from a register-to-register ``report_checks`` on the same
placed database, which no target runs.

Failing paths
-------------

No path failed at 2,727 ps in any run that finished: not after synthesis in
the seven units that were synthesized, not in the placed scheduler, and not
in the routed ``bfy_apb_bridge``. Failing paths can still appear in what
was not measured, which is the routed scheduler, the full design and the
layouts listed as running or not started.

Findings
--------

* ``bfy_wdata_path`` keeps only a queue of 19 tags of 8 bits and reads
  each line from its port's write buffer. It has 11,305 cells, against
  75,016 while it copied every line into a queue of 20 lines of 579 bits.
* ``bfy_sched`` at 8 requestors (44,192 cells) and ``bfy_axi_port``
  (60,488 cells) are each above 40,000 cells, the size past which a block
  is laid out at reduced sizes or unit by unit.
  The data paths, register file, bridge and monitor together come to about
  57,000 cells after synthesis.
* The tightest scheduler path (``port_sched_acc`` to ``sched_mon_start``)
  is combinational through the unit. At the top level it joins logic in
  ``bfy_axi_port`` before it and ``bfy_lat_mon`` after it, so its real
  slack is known only from ``make synth`` of the full design, which did
  not finish.
* Before placement the reset nets are unbuffered, so the flow's floorplan
  step reports a recovery slack of -6,598.7 ps on ``rst_n`` (2,783 reset
  pins in ``bfy_sched``) and its timing repair works on those paths. They
  are met after placement buffers the reset.

Not done
--------

* ``make synth`` of the full design was started and had not finished.
* Layouts of ``bfy_sched``, ``bfy_regs`` and ``bfy_rdata_path`` were
  started and had not finished. Layouts of ``bfy_axi_port``,
  ``bfy_wdata_path`` and ``bfy_lat_mon`` were not started.
* ``make pnr`` has therefore not passed. Only ``bfy_apb_bridge`` has been
  through it.
* The check of the synthesized netlist (one top-level test on the netlist,
  and Icarus from unknown values leaving reset with every control output
  known) has not been written or run.
* No DRC deck beyond the router's own check was run, and no LVS.

Netlist check
-------------

``make netlist`` simulates the netlist that ``make synth`` leaves in
``build/syn/bfy_dmc_top/results/asap7/bfy_dmc_top/base`` (``1_2_yosys.v`` in
the flow version used here, or ``1_synth.v`` where the flow writes that
name). The cell models are the ASAP7 RVT files and ``empty.v`` of the
platform folder under ``FLOW_HOME``, read in place. The target runs outside
CI and prints each step with its run time. It fails when the netlist or the
cell models are missing, when a check fails, and when a step does not end
within its limit (4 hours for each Icarus step, 8 hours for each Verilator
step).

=========================== ================= ==========================================
Check                       Simulator         Passes when
=========================== ================= ==========================================
Reset from unknown values   Icarus Verilog 13 Every flop starts unknown. ``rst_n`` and
                                              ``presetn`` are asserted for 8 cycles and
                                              released for 200 more, with every other
                                              input idle. In each of the 208 cycles the
                                              51 control outputs are known, and all but
                                              ``apb_pready`` and ``apb_pslverr`` hold
                                              their reset values, because no software
                                              starts the initialization.
Smoke test                  Verilator 5.052   ``test_smoke.test_bringup_two_ports``
                                              passes on the netlist.
=========================== ================= ==========================================

The 51 control outputs are the ready and valid outputs of the eight AXI
ports, ``apb_pready``, ``apb_pslverr``, ``irq``, ``dfi_cs_n``,
``dfi_act_n``, ``dfi_cke``, ``dfi_reset_n``, ``dfi_odt``,
``dfi_wrdata_en``, ``dfi_rddata_en``, ``dfi_init_start`` and
``dfi_train_start``. ``dfi_act_n`` and the address, bank and bank group of a
phase must also be known whenever that phase's ``dfi_cs_n`` is low. The
Icarus testbench is generated from the netlist's port list into
``build/netlist``.

The smoke test brings the controller up on ``ddr4_2933_jedec``, whose
power-up waits are cut to 734 and 1,834 cycles, writes four lines on each of
ports 0 and 5 and reads them back, then runs 16 random bursts per port with
half of them writes. The scoreboards, the DFI timing checker and the DRAM
model judge it, as in ``make test``, where the same test runs on the RTL.
It is built with ``--x-assign unique`` and ``--x-initial unique`` and run
with ``+verilator+rand+reset+2``. The checker modules of ``rtl/sva`` are not
part of a netlist, so they do not run here.

Both simulations are zero-delay. Verilator ignores the specify blocks of the
cell models, and Icarus runs without SDF. Icarus also reports that it cannot
model three ``ifnone`` edge paths of the sequential cells, which are timing
arcs and do not change the function.

Results
~~~~~~~

The netlist was synthesized from the RTL before the write path stopped
copying lines, so it does not contain that change. Its synthesis took 57
minutes of wall time (32 minutes of CPU) on the shared machine and wrote
634,725 cells (87,882 um2) before the run stopped on its timing check.

=========================== ============================================ ==================
Check                       Result                                       Run time
=========================== ============================================ ==================
Reset from unknown values   pass: 51 outputs in 208 cycles, 8 in reset   138 s compile,
                                                                         157 s run
Smoke test                  not run: the Verilator build was stopped     63 min, stopped
                            while still converting the netlist (6.6 GB)
=========================== ============================================ ==================

``make netlist`` therefore failed, after 68 minutes. The Verilator build
runs with the cocotb flags, which keep every signal public, and it had
written no C++ when it was stopped, so the smoke test has not yet run on
any netlist of the full design. It passes on the RTL in ``make test``.

So that the first check is known to be able to fail, the generated
testbench was also run by hand with ``rst_n`` and ``presetn`` held high.
It reported unknown ready and valid outputs from the first cycle (10,818
errors in 208 cycles). Before the ASAP7 netlist existed, both checks also
passed on a Yosys netlist of the RTL without cell mapping. That run tested
the target's own steps and is no netlist check. Neither run is part of the
target.
