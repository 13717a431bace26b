Butterfly-DMC implementation
============================

Butterfly-DMC is implemented on ASAP7 with the stock OpenROAD flow scripts
at 366.7 MHz (``clk`` at 2,727 ps). The full design is far above 40,000
cells (one port alone synthesizes to 60,488), so it is synthesized and timed
as a whole and laid out unit by unit. Every unit is laid out from one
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

After the synthesis timing of a unit, both targets also list its
feed-throughs, which are the paths from an input port to an output port that
meet no flop. ``synth_feedthrough.rpt`` has one line per bit pair and
``synth_feedthrough_summary.txt`` one line per pair of ports, with the logic
depth and the WC delay of the worst bit. ``syn/run_flow.sh feedthrough
<unit>`` lists them again from an existing synthesis. The list is not made
for ``bfy_dmc_top``, whose ports are the controller's own.

Flow settings
-------------

The flow reads the RTL through slang (``SYNTH_HDL_FRONTEND = slang``) from
the shipped file list ``rtl/bfy_dmc.f``, which holds no checkers.
Synthesis runs with ``SYNTH_ARGS = -noabc`` and an empty
``ADDER_MAP_FILE``. Timing repair works at the WC corner
(``CORNER = WC``), and every report covers both ``WC`` and ``BC``
(``CORNERS = WC BC``). No array goes through the RAM wrapper above the
4,096-bit macro threshold, so no macro is placed.

The timing repair after clock tree synthesis and after global route may
insert buffers up to 60% of the instance count instead of the resizer's
default of 20%. ``syn/hold_repair.tcl`` sets this limit through the flow's
``PRE_CTS_TCL`` and ``PRE_GLOBAL_ROUTE_TCL`` hooks, because the flow has
no variable for it. The read data path needs it for the hold buffers on its
512 ``dfi_rddata`` inputs (see Input hold below).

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
side of a unit port uses no more than that share of the cycle.

The two clocks are asynchronous, and one exception covers every path
between them. Such a path is bounded to one ``clk`` period rather than cut.
The bridge crosses a toggle through a two-flop synchronizer together with a
request or response word that is held stable while the toggle travels. The
word is captured at least two destination edges after the toggle arrives,
so one period of skew against the toggle is safe. The same bound covers the
core reset reaching the reset synchronizer in the ``pclk`` domain. Hold is
not checked between the two clocks, because they have no phase relation.

Feed-through bounds
~~~~~~~~~~~~~~~~~~~

Every feed-through has a ``set_max_delay`` from its input to its output
port. The bound counts from the input delay to the output delay, so the
feed-through's own share of the cycle is the bound less the two 30%
budgets. A bound applies only in a unit that has both ports.

==================================================== ========================= ===== ==========
From                                                 To                        Share Bound (ps)
==================================================== ========================= ===== ==========
``sched_regs_init_done``, ``sched_regs_reseq_busy``  ``regs_port_open``        20%   2,181.6
``regs_port_open``, ``regs_port_drain``              ``s_axi_arready``,        20%   2,181.6
                                                     ``s_axi_awready``,
                                                     ``s_axi_wready``
``sched_issue``                                      ``rdp_regs_idle``         40%   2,727.0
``sched_issue``                                      ``wdp_regs_idle``         40%   2,727.0
``sched_issue``, ``cfg_dfi_timing``                  ``wdp_port_line_read``,   40%   2,727.0
                                                     ``wdp_port_line_idx``
==================================================== ========================= ===== ==========

The port's open state runs from the scheduler's status flops through
``bfy_regs`` and then through ``bfy_axi_port`` to the AXI ready outputs,
two feed-throughs in series. They split the 40% that a single feed-through
has between the two 30% budgets. The issue bus and the DFI timing fields
leave flops, and the idle flags and the line request end in flops of
``bfy_regs`` and in the port's buffer read register, so each data path
keeps the whole 40%. In the full
design the bounds do not apply, and these paths are timed end to end.

Input hold
~~~~~~~~~~

The minimum input delay is referenced to the ideal clock, while after clock
tree synthesis the capturing flops sit down the propagated tree. In the
routed read data path the insertion delay is 146.7 to 167.2 ps at WC and
82.7 to 96.5 ps at BC. An input that goes straight into a flop therefore
needs hold buffers for about the insertion delay less 50 ps, and the WC
corner needs the most. ``bfy_rdata_path`` registers all 512 bits of
``dfi_rddata`` at its input, and the clock tree step found 698 endpoints
with hold violations (worst -143.8 ps). The resizer inserted 3,184 hold buffers
(3,183 ``BUFx2_ASAP7_75t_R`` and one ``BUFx8_ASAP7_75t_R``), about five per
input bit, which is 232.2 um2 or 15% of the unit's synthesized area. With
the default limit it stopped at 2,365 buffers with -76.4 ps left. The
counts and the worst slacks come from the clock tree step of ``make pnr``.
The cell mix, the area and the insertion delays were read from the routed
unit with OpenSTA by hand, which no target does.

Results
-------

Each figure names the RTL it was measured on by the subject of a commit on
the main branch. Cells and area in the synthesis table are the synthesis
figures (``synth_stat.txt``), before buffering, clock tree and fill. Slack
is in ps, and no figure below has a failing endpoint. The synthesis figures
of a unit come from the synthesis step of ``make pnr``, run one unit at a
time as ``syn/run_flow.sh pnr <unit>`` or alone as ``syn/run_flow.sh synth
<unit>``. The layout figures come from ``make pnr``, run one unit at a time
as ``syn/run_flow.sh pnr <unit>``. The full design's figures come from
``make synth``.

The RTL is named by these commits:

=== ==========================================================================
Key Commit subject
=== ==========================================================================
A   Return once from the register and MRS order functions so that every case
    arm is a measurable line
B   Merge the registered start event, the queued refresh PREA and the refresh
    tests
C   Merge the write path that reads lines from the port buffers
D   Cross the core reset into pclk from a flop of its own instead of the core
    reset net, and move the bridge mutant rows to their lines
E   Merge the monitor's exact age past 131,071 cycles, VIOL with the count,
    and the irq timing
F   Give the generators' refresh busy flags the bank open state from before
    the initialization clear, so that no path runs from the start input
    through them to the refresh PREA
=== ==========================================================================

F is today's RTL, the release RTL of the controller, and the full design's
synthesis and netlist check are on F. F differs from E only in ``bfy_sched``
(its bank timers and command generators), so the figures of every other unit
on E hold for F. E differs from D only in ``bfy_lat_mon``, whose start
FIFO now keeps a small age count per entry and whose violation flag reaches
the register file a cycle earlier, so the figures of every other unit on D
hold for E. D differs from C only by one flop in ``bfy_apb_bridge``, which
takes the core reset into ``pclk`` from a flop of its own, so the figures of
every unit but that one on C hold for D. ``bfy_regs`` and
``bfy_rdata_path`` are the same in A to E.

Synthesis
~~~~~~~~~

============================ === ======= ======= ======== ======= ======== =======
Unit                         RTL Cells   Area    WC setup WC hold BC setup BC hold
                                         (um2)
============================ === ======= ======= ======== ======= ======== =======
``bfy_dmc_top``              F   571,877 79,566  806.7    35.9    1,389.2  28.3
``bfy_sched`` (8 requestors) F   43,457  5,282   633.7    64.5    1,299.7  35.3
``bfy_axi_port``             C   60,488  8,504   443.1    75.4    496.2    35.9
``bfy_wdata_path``           C   11,305  1,472   525.8    72.3    822.1    33.1
``bfy_rdata_path``           A   10,295  1,530   883.4    35.9    988.9    28.3
``bfy_regs``                 C   8,140   1,016   469.8    56.0    509.7    36.6
``bfy_apb_bridge``           D   693     111     1,793.7  63.1    1,857.5  30.8
``bfy_lat_mon``              E   28,207  3,704   1,091.7  56.7    1,510.8  40.7
============================ === ======= ======= ======== ======= ======== =======

Reading write lines from the port buffers instead of copying them took
``bfy_wdata_path`` from 75,016 cells (10,114 um2, the 20-line copy queue)
to 11,305 cells (1,472 um2), and one ``bfy_axi_port`` from 58,209 cells
(8,301 um2) to 60,488 cells (8,504 um2), both with
``syn/run_flow.sh synth``. The cause of the port's growth has not been
analysed.

In ``bfy_regs`` and ``bfy_axi_port`` the worst
setup path is a feed-through under its 20% bound (``sched_regs_reseq_busy``
to ``regs_port_open`` and ``regs_port_open`` to ``s_axi_arready``). On A,
before the staging was removed, one port had 58,209 cells (8,301 um2), and
on B the scheduler had 44,628 cells and +613.4 ps of WC setup slack.

The full design meets 2,727 ps at both corners after synthesis on F. Its
worst WC setup path runs from the AXI input ``axi3_arsize`` through the
burst arithmetic of the port's read front end to ``u_rd_front.burst_q``, so
it depends on the 30% input budget. Every path that crosses a unit
feed-through is timed end to end in the full design and therefore has at
least 806.7 ps of slack at WC. Yosys took 1,629 s of wall time for 1,652 s
of processor time, with a peak of 2.0 GB, and ``make synth`` of the full
design took 1,718 s. On E the full design had 573,500 cells and +763.5 ps of
WC setup slack, with its worst path from ``axi6_awsize`` into the write
front end of its port, and on D 570,667 cells and +851.5 ps. The ports are
the same in D, E and F, so the worst path moves with the mapping of the
whole netlist, not with a change of the port.

On C, the first timing of ``make synth`` failed with -45,207.0 ps on two
endpoints. The crossing bound from ``clk`` to ``pclk`` was timed as a
recovery check at the reset pin of the ``pclk`` reset synchronizer, through
the core reset net, which before placement is one unbuffered inverter
driving 9,264 pins. ``syn/timing.tcl`` now leaves recovery and removal
checks out of the synthesis timing, as it already meant to. The run on D
went through ``make synth`` end to end with that script.

The synthesis of ``bfy_axi_port`` on A finished in 608 s, of which 556 s
were spent in the ABC technology mapping (99 s of processor time on a
loaded machine). Every ``proc`` pass took less than 0.2 s, so no slow
construct remains in the port. The elapsed times are long because the
machine was shared with other jobs. The synthesis of ``bfy_sched`` on B
took 1,430 s for 556 s of processor time.

Layout
~~~~~~

=================== === ====== === ======== ======= ======== ======= ====== =====
Unit                RTL Routed DRC WC setup WC hold BC setup BC hold Cells  Area
                                                                            (um2)
=================== === ====== === ======== ======= ======== ======= ====== =====
``bfy_rdata_path``  A   yes    0   764.6    40.3    941.6    25.5    14,991 1,897
``bfy_regs``        C   yes    0   382.4    16.6    473.1    17.9    11,194 1,213
``bfy_apb_bridge``  D   yes    0   1,656.5  0.8     1,793.2  20.1    1,264  142
``bfy_wdata_path``  D   yes    0   44.3     68.7    606.2    26.6    24,178 2,332
``bfy_sched``       F   yes    0   83.4     82.4    1,044.5  36.4    53,087 5,938
``bfy_lat_mon``     E   yes    0   721.3    83.1    1,360.5  37.9    31,978 3,992
``bfy_axi_port``    D   yes    0   113.5    79.2    348.2    36.3    75,406 9,799
=================== === ====== === ======== ======= ======== ======= ====== =====

Cells and area in this table are the instances of the routed unit, with
buffers, clock tree, hold buffers and tap cells and without fill. Every
routed unit passes ``make pnr``: every net is routed,
the router reports no DRC violation, and no slack is negative at either
corner.
``bfy_rdata_path`` carries the 3,184 hold buffers described under Input
hold, ``bfy_regs`` needed 74 and ``bfy_apb_bridge`` 88. The worst WC hold
slack of ``bfy_apb_bridge`` (0.8 ps) is a removal check from ``rst_n``,
and its worst WC setup path runs from its request register to the output
``bridge_regs_req_wdata`` under the 30% output budget.

``bfy_wdata_path`` on D passes ``make pnr`` too. It carries 10,462 timing
repair buffers after routing (``6_report.json``). Its clock tree step found 1,847 hold endpoints (worst
-256.5 ps, a removal check from ``rst_n``) and inserted 4,485 hold
buffers, 16.3% of the unit's area. The last endpoint it repaired was a
``dfi_wrdata`` flop, which takes its line straight from the port inputs.
Its first two
attempts stopped in pin placement, because the unit has 5,440 ports and the
die at 40% and then 9% utilization had room for 2,632 and 5,432 of them,
so its core utilization is now 8%. ``bfy_lat_mon`` on E passes ``make pnr``
as well, with 2,830 timing repair buffers after routing. On D it passed with
30,453 cells, 3,800 um2 and +832.9 ps of WC setup slack.

``bfy_axi_port`` on D passes ``make pnr``, at 52% utilization with 17,222
timing repair buffers and a minimum clock period of 2,316.9 ps
(``6_report.json``). After global routing it had +75.5 ps of WC setup
slack. Its first layout on D was ended at the start of detailed routing,
because the scheduler's detailed routing held 16 GB of the machine's 23 GB
at the time. The detailed routing was then resumed from the global-route
database alone and took 1 hour 28 minutes with a peak of 21.0 GB.

``bfy_sched`` on F passes ``make pnr`` (``syn/run_flow.sh pnr bfy_sched``).
The router reported 24,326 DRC violations after its first pass and none after
its last. In the layout on D, the detailed routing took 2 hours 10 minutes
with a peak of 17.4 GB.

The generators' refresh busy flags take the bank open state from before the
initialization clear (``bank_gen_open_cmd_d``). No path then runs from the
input ``regs_sched_init_start`` through the flags to the refresh PREA, and
after synthesis on F the worst path from that input has +904.2 ps of WC
setup slack and ends at a generator's slot register.

Feed-throughs
~~~~~~~~~~~~~

==================== === ========================= ========================= ==== ===== =======
Unit                 RTL From                      To                        Bits Cells WC (ps)
==================== === ========================= ========================= ==== ===== =======
``bfy_wdata_path``   C   ``cfg_dfi_timing``        ``wdp_port_line_read``    80   12    565.0
``bfy_wdata_path``   C   ``sched_issue``           ``wdp_port_line_read``    256  12    552.5
``bfy_wdata_path``   C   ``sched_issue``           ``wdp_port_line_idx``     72   9     401.1
``bfy_wdata_path``   C   ``sched_issue``           ``wdp_regs_idle``         20   7     301.8
``bfy_rdata_path``   A   ``sched_issue``           ``rdp_regs_idle``         20   4     207.4
``bfy_axi_port``     C   ``regs_port_open``        ``s_axi_arready``         1    2     102.3
``bfy_axi_port``     C   ``regs_port_drain``       ``s_axi_arready``         1    3     100.6
``bfy_axi_port``     C   ``regs_port_drain``       ``s_axi_awready``         1    3     86.6
``bfy_axi_port``     C   ``regs_port_open``        ``s_axi_awready``         1    2     78.2
``bfy_axi_port``     C   ``regs_port_open``        ``s_axi_wready``          1    1     53.8
``bfy_regs``         C   ``sched_regs_reseq_busy`` ``regs_port_open``        1    2     75.6
``bfy_regs``         C   ``sched_regs_init_done``  ``regs_port_open``        1    1     62.2
``bfy_sched``        C   none
``bfy_lat_mon``      C   none
``bfy_apb_bridge``   D   none
==================== === ========================= ========================= ==== ===== =======

The list comes from ``syn/feedthrough.tcl`` on the synthesized netlist of
each unit, with the bit pairs counted, the largest logic depth in cells and
the WC delay of the worst bit pair before placement. In ``bfy_rdata_path``
and for ``wdp_regs_idle`` the 20 bits are the valid flag and command of the
four phases of the issue bus. The line request of ``bfy_wdata_path``
(``wdp_port_line_read`` and ``wdp_port_line_idx``) is taken straight from
the issue bus when the DFI write delays are at their smallest, and it
depends on ``cfg_dfi_timing`` for that choice. Every pair is bounded as
listed under Feed-through bounds.

A structural search with Yosys on C, which follows the forward cone of
every input up to the flops as ``make elab`` does for the scheduler, finds
the same pairs of ports in every unit. It also names ``cfg_dfi_timing`` to
``wdp_port_line_idx``, which the search on single bits does not find, so
that pair comes from following whole buses. This search is not part of a
target, and it gives no delay.

Not done
--------

* The feed-through list is not made for ``bfy_dmc_top``.
* No DRC deck beyond the router's own check was run, and no LVS.

Netlist check
-------------

``make netlist`` simulates the netlist that ``make synth`` leaves in
``build/syn/bfy_dmc_top/results/asap7/bfy_dmc_top/base`` (``1_2_yosys.v`` in
the flow version used here, or ``1_synth.v`` where the flow writes that
name). Set ``NETLIST_SYN_DIR`` to take the netlist from the ``syn`` folder of
another build. The cell models are the ASAP7 RVT files and ``empty.v`` of the
platform folder under ``FLOW_HOME``, read in place. Both checks run in
Icarus Verilog 13. The target runs outside CI and prints each step with its
run time, and during the top-level test it repeats the simulated clk cycle
every 10 minutes. It fails when the netlist, the cell models, ``iverilog``
or ``vvp`` are missing, when a check fails or prints no result line, when
the top-level test's process ends with an error even though its results
file shows a pass, and when a step does not end within 4 hours. It also fails after the compile
when Icarus reports that it leaves the delayed clock and data signals of the
cell models' timing checks undriven, because no flop then ever loads. Icarus
12 does this, so you need Icarus 13.

=========================== ==================================================
Check                       Passes when
=========================== ==================================================
Reset from unknown values   ``rst_n`` and ``presetn`` are asserted for 8
                            cycles and released for 200 more, with every
                            other input idle. In each of the 208 cycles the
                            53 checked outputs are known, and all but
                            ``apb_pready`` and ``apb_pslverr`` hold their
                            reset values, because no software starts the
                            initialization.
Top-level test              ``test_smoke.test_bringup_two_ports`` passes on
                            the netlist.
=========================== ==================================================

The 53 checked outputs are the ready and valid outputs of the eight AXI
ports, ``apb_pready``, ``apb_pslverr``, ``irq``, ``dfi_cs_n``,
``dfi_cke``, ``dfi_reset_n``, ``dfi_odt``, ``dfi_wrdata_en``,
``dfi_rddata_en``, ``dfi_init_start``, ``dfi_train_start``, ``dfi_wrdata``
and ``dfi_wrdata_mask``. ``dfi_act_n`` and the address, bank and bank group of a
phase must also be known whenever that phase's ``dfi_cs_n`` is low. The
testbench of this check is generated from the netlist's port list into
``build/netlist``.

The top-level test brings the controller up on ``ddr4_2933_jedec``, whose
power-up waits are cut to 734 and 1,834 cycles, writes four lines on each of
ports 0 and 5 and reads them back, then runs 16 random bursts per port with
half of them writes. The scoreboards, the DFI timing checker and the DRAM
model judge it with the same stimulus and seed as in ``make test``, where
the same test runs on the RTL in Verilator. The checker modules of
``rtl/sva`` are not part of a netlist, so they do not run here.

The test runs on a top module, ``bfy_dmc_netlist``, that the target
generates into ``build/netlist/smoke``. It instantiates the netlist and
has the same ports, and besides them only a counter that prints the clk
cycle every 500 cycles. The bus helpers of the testbench look a signal up by listing every object of the
top module, which on the flat netlist means every net. With ``bfy_dmc_top``
itself as the top module, the test was still at time zero after 4 minutes.

Both simulations are zero-delay. Icarus runs without SDF and reports that it
cannot model three ``ifnone`` edge paths of the sequential cells, which are
timing arcs and do not change the function.

Unknown values
~~~~~~~~~~~~~~

Flops without reset start differently in the two simulators that run this
test.

==================== ======================================== ==============================
Run                  Flops without reset                      Unknown bit at an output
==================== ======================================== ==============================
``make netlist``,    Every flop is a UDP of the cell models   Fails the test. The DRAM model
Icarus on the        and starts unknown, as does every net.   reads ``dfi_cs_n``, the
netlist              Nothing is randomized, so a flop stays   enables and the init and reset
                     unknown until it is loaded, and an       outputs every cycle, and the
                     unknown value propagates through the     command and write data buses
                     gates.                                   when they are used, as
                                                              integers. The AXI masters read
                                                              ready and valid as booleans,
                                                              and the monitors read the read
                                                              data as integers. Each stops
                                                              the test with an error on an
                                                              unknown or floating bit.
``make test``,       Verilator has two values. Built with     Cannot occur.
Verilator on the RTL ``--x-assign unique`` and
                     ``--x-initial unique`` and run with
                     ``+verilator+rand+reset+2``, every flop
                     without reset starts at a random value.
==================== ======================================== ==============================

Results
~~~~~~~

The netlists are named by the RTL commits listed under Results, where
before C means the RTL before the write path stopped copying lines. All
come from ``make synth``.

======================== ========================= ====================================== =========================
Netlist                  Check                     Result                                 Run time
======================== ========================= ====================================== =========================
F, 571,877 cells         Reset from unknown values pass, 53 outputs known and at their    61 s compile, 95 s run
                                                   reset values in 208 cycles, 8 of them
                                                   in reset
F                        Top-level test            pass in 7,839 cycles                   66 s compile, 1,622 s run
E, 573,500 cells         Reset from unknown values pass, 51 outputs known and at their    63 s compile, 85 s run
                                                   reset values in 208 cycles, 8 of them
                                                   in reset
E                        Top-level test            pass in 7,839 cycles                   60 s compile, 1,690 s run
D, 570,667 cells         Reset from unknown values pass, as on E                          74 s compile, 96 s run
D                        Top-level test            pass in 7,839 cycles                   63 s compile, 1,848 s run
Before C, 634,725 cells  Reset from unknown values pass, as on D                          87 s compile, 131 s run
Before C                 Top-level test            pass in 7,839 cycles                   77 s compile, 2,065 s run
======================== ========================= ====================================== =========================

``make netlist`` passed on the netlist of F in 1,847 s, on the netlist of E
in 1,902 s, on the netlist of D in 2,083 s and on the netlist from before C
in 2,363 s. In each run the top-level test ended in the same cycle as in
``make test`` on the same RTL, with the same closing summary of bursts, DFI
commands, ``ERR``, ``VIOL`` and every ``MAXLAT``. The run on E used the
check before it also failed on an error exit of the test's process, and its
results file shows the test passed. The runs on E and earlier netlists
checked 51 outputs, because ``dfi_wrdata`` and ``dfi_wrdata_mask`` joined
the check after the run on E. The run on F found the source hashes recorded
beside the netlist equal to those of ``rtl/bfy_dmc.f`` and its files.

The Icarus compile of the full netlist needs about 6 GB, and the test then
runs in about 2 GB. In an earlier run on the netlist of D, beside a layout
run, the out-of-memory killer ended both compiles, at 5.3 and 5.5 GB, and
the target failed.

Verilator was tried first for the top-level test. With the build flags of
cocotb, which make every signal public, the build was still converting the
netlist from before C after 63 minutes (6.6 GB). A build that made only the
ports of the shell public had reached 6.0 GB after 5 minutes of conversion
and was stopped, because the machine had run out of memory beside the layout
runs. No Verilator build of a netlist has finished.

So that both checks are known to be able to fail, they were also run by hand
on the faults below, each put into a copy of a generated file. None of these
runs is part of the target.

======================================== ============== ======================================
Probe                                    Netlist        Result
======================================== ============== ======================================
Known-output check with ``rst_n`` and    Before C       fail, unknown ready and valid outputs
``presetn`` held high                                   from the first cycle (10,818 errors in
                                                        208 cycles)
Top-level test with bit 0 of             D              fail at the first falling edge of clk,
``dfi_cs_n`` unknown in the shell                       because the DRAM model cannot read
                                                        ``dfi_cs_n`` as an integer
Top-level test with bit 0 of             D              fail at the first read-back in cycle
``dfi_wrdata`` inverted in the shell                    5,795 (port 0, line 0x28000 reads back
                                                        other data)
Both checks compiled with Icarus 12      D              fail, the compile warns that the
                                                        delayed timing-check signals are not
                                                        driven. Before the target checked for
                                                        that warning, both checks ran. The
                                                        control outputs were unknown from the
                                                        first cycle (11,232 errors in 208
                                                        cycles), and the top-level test failed
                                                        in its first cycle.
======================================== ============== ======================================
