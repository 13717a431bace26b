Butterfly-DMC verification plan
===============================

Butterfly-DMC is verified in cocotb on Verilator at two levels. The hardest
units (scheduler, arbiter, refresh engine, AXI port, data paths with the
latency monitor, and the APB bridge with the register file) have unit
testbenches of their own under ``dv/unit``. The top-level suite in
``dv/tests`` drives ``bfy_dmc_top`` through eight cocotbext-axi masters and a
cocotbext-apb master, with a DDR4 rank model behind DFI that stores data.
Every rule of the interface specification is mapped below to the tests that
exercise it, the checker that judges it and the cover point that records
that the case happened.

Expected values come from the interface specification, through the models
and checkers below, never from the RTL. The checker modules bound into the
RTL (``rtl/sva``) run in every simulation, because every build uses
``--assert``. The one exception is a second build of the refresh engine
harness without ``bfy_refresh_sva``, made by the refresh runner for the two
tests that drive a refresh configuration error (see Refresh configuration
errors below).

Checkers
--------

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Checker
     - What it judges
     - Where it runs
   * - DFI timing checker (``dv/env/dfi_checker.py``)
     - Every command encoding, every bank and rank timing rule from the
       parameter table, the initialization steps and waits, the refresh
       interval and drain rules, quiet periods while the refresh engine owns
       the bus, and bank ownership against the partition table
     - Every top-level test and the scheduler unit testbench
   * - Scoreboard (``dv/env/scoreboard.py``) with the DRAM model
     - Every R beat and B response in order, data, IDs and response codes,
       and at the end every committed byte at its DRAM location
     - Every top-level test
   * - Reference model (``dv/model/bfy_model.py``)
     - The cycle and phase of every DFI command, the start, class and
       latency of every access, and the monitor registers
     - ``test_model_compare``, ``test_model_bounds``, ``test_model_worst``,
       and the scheduler unit testbench at generator level
   * - Bound calculator (``dv/model/bound_calc.py``)
     - The bound per requestor and class. The tests program it into
       ``BOUND`` and require ``VIOL`` to stay zero, so the monitor checks
       every access against it while the access is in flight
     - Every top-level test that uses the common setup
   * - SVA checker modules (``rtl/sva/*_sva.sv``)
     - Handshakes, FIFOs, timer invariants, ownership and arbiter placement
       inside the units
     - Every build, unit and top level, except the refresh runner's build
       without ``bfy_refresh_sva``
   * - Unit models (``arbiter_model.py``, ``port_model.py``,
       ``spec_regs.py``, the data path bench)
     - Placement, port behaviour, register access rules and data path
       timing, each written from its section of the interface
       specification
     - The unit testbench of that unit

Every top-level test runs on one or more of the three parameter sets in
``dv/tests/cases``: ``ddr4_2933_jedec`` (the reset values),
``ddr4_2933_cl22`` (CL 22, CWL 18, tRFC 880 and ``tphy_wrdata`` 3) and
``short_timing`` (deliberately shortened, with many refreshes and the
smallest supported DFI latencies). The power-up waits are cut to a few
microseconds in all three. A test parametrized over
the sets is marked "3 sets" below.

Running
-------

You run every unit runner and the top-level suite with ``make test``. With
``make coverage`` the same testbenches are built with Verilator coverage
into ``build/cov`` and run through their own runners, the data is merged
with ``verilator_coverage`` (``build/cov/merged.dat``, an lcov file and
annotated sources beside it) and the targets below are checked. The closing
line is ``N passed, N failed`` over the targets, the cover points and the
data of every runner, and the make target fails when anything failed.

In ``make test coverage``, as CI runs it, the tests themselves are built
with coverage into ``build/cov`` and ``make coverage`` only merges and
checks their data. Each runner writes a stamp with a hash of ``rtl/``,
``dv/`` and ``scripts/`` when it starts and ends. A runner whose stamp is
missing, whose sources differ from the checkout or changed during the run,
which printed no summary line or which left no data (for the top level,
fewer data files than jobs) fails ``make coverage``, so stale or partial
data is never reported as a result.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Target
     - Figure
     - Measured as
   * - Line coverage
     - 90%
     - Verilator line points of the design files in ``rtl/bfy_dmc.f``. A
       line point is a statement block or one arm of an ``if`` or ``case``,
       so the figure is a share of blocks, not of source lines.
   * - Branch coverage
     - 90%
     - Verilator branch points of the same files, the two arms of an
       ``if`` or of a ``?:`` operator
   * - Cover points
     - every one
     - ``rtl/sva/bfy_dmc_cover.sv``, bound into ``bfy_dmc_top``

A point counts as hit when any build reaches it, whatever the
parameterization or instance of its module. The checker modules and the
testbench harnesses are compiled but not counted. Toggle coverage is off.
Coverage from a failing test still counts, because the test failure is
reported by ``make test``. A runner that leaves no coverage data fails
``make coverage``.

Exclusions go in ``dv/coverage_exclusions.txt``, one file line range or
cover point per line, each with its reason and, for a range, the text of
its first line. Only code that cannot be reached by design is excluded. An
excluded point that is reached, an exclusion that matches nothing and one
whose first line no longer reads as quoted each fail the run.

Feature map
-----------

Test names are given as module and test. Modules named ``test_sched``,
``test_arbiter``, ``test_refresh``, ``test_port``, ``test_wdata_path``,
``test_rdata_path``, ``test_lat_mon`` and ``test_apb`` are unit
testbenches. The others are top-level tests.

Commands, address map and AXI
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 36 20 20

   * - Rule (specification section)
     - Tests
     - Cover points
     - Checker
   * - Command encoding of every command kind (Command encoding)
     - Every top-level test, ``test_bringup.test_bringup`` (3 sets) for MRS
       and ZQCL
     - ``c_act_p0`` to ``c_pre_p3``, ``c_prea``, ``c_ref``, ``c_mrs``,
       ``c_zqcl``
     - DFI timing checker
   * - Owned banks, capacity and DECERR (Address mapping)
     - ``test_axi.test_error_responses``,
       ``test_faults.test_partition_table_writes``,
       ``test_port.test_error_responses``
     - ``c_r_decerr``, ``c_b_decerr``
     - Scoreboard, DFI timing checker (ownership), port model
   * - Out of range judged from the burst's start, DECERR ahead of SLVERR
       (Port stream)
     - ``test_cover_axi.test_fixed_out_of_range``,
       ``test_cover_axi.test_forbidden_bursts_out_of_range``,
       ``test_port.test_error_bursts_out_of_range``
     - ``c_r_decerr``, ``c_b_decerr``
     - Scoreboard, the test's own checks from the specification, DFI
       timing checker (no command), port model
   * - INCR up to 256 beats, WRAP of 2 to 16 beats, narrow and unaligned
       transfers (Bursts and lines)
     - ``test_axi.test_burst_types``, ``test_port.test_incr_traffic``,
       ``test_port.test_long_bursts``, ``test_port.test_wrap_bursts``
     - ``c_ar_incr``, ``c_aw_incr``, ``c_ar_wrap``, ``c_aw_wrap``,
       ``c_wrap2`` to ``c_wrap16``, ``c_ar_size1`` to ``c_aw_size16``,
       ``c_incr_256``
     - Scoreboard, port model
   * - FIXED, reserved type, oversize beats and other WRAP lengths end
       SLVERR with no DRAM access (Bursts and lines)
     - ``test_axi.test_error_responses`` (FIXED),
       ``test_cover_axi.test_forbidden_bursts``,
       ``test_port.test_forbidden_bursts``
     - ``c_ar_fixed``, ``c_aw_fixed``, ``c_ar_reserved``,
       ``c_aw_reserved``, ``c_ar_size_over``, ``c_aw_size_over``,
       ``c_wrap_bad_len``, ``c_r_slverr``, ``c_b_slverr``
     - Scoreboard, the test's own checks from the specification, DFI
       timing checker (no command), port model
   * - INCR crossing 4 KB wraps inside its page (Bursts and lines)
     - ``test_cover_axi.test_incr_crossing_4k``
     - none
     - The test's own checks, DRAM model
   * - Exclusive access is a normal access (Bursts and lines)
     - ``test_axi.test_error_responses``
     - ``c_exclusive``
     - Scoreboard
   * - 8 reads and 8 writes outstanding, buffers of 8 lines (Acceptance)
     - ``test_port.test_outstanding_limits``,
       ``test_traffic.test_bready_held_low``
     - ``c_eight_reads``, ``c_eight_writes``
     - Port model, the test's count of accepted bursts
   * - Ready low until initialization and during a resequence (Acceptance)
     - ``test_reset.test_core_reset_under_traffic``,
       ``test_port.test_reset_mid_traffic``
     - ``c_request_after_core_reset``
     - The test's checks of every ready output
   * - Stream order, write first on a tie, s + 2 entry (Port stream),
       consecutive WRs of one port (FIFO entry)
     - ``test_port.test_write_first_tie``, ``test_port.test_stream_timing``,
       ``test_port.test_write_then_read_same_line``,
       ``test_sched.test_back_to_back_writes``
     - none (internal to the port)
     - Port model, reference model
   * - Same-address outcome and the copy engine (Same-address outcome)
     - ``test_corner.test_copy_engine_with_drain``,
       ``test_port.test_copy_engine_drain``
     - ``c_drain_busy``
     - Scoreboard (old or new data while B is pending), port model
   * - Response order, error lines and zero data (Responses)
     - ``test_port.test_read_error_lines``,
       ``test_faults.test_dropped_read_burst`` (2 sets),
       ``test_faults.test_delayed_read_burst``
     - ``c_r_slverr``, ``c_rd_missing``, ``c_rd_stray``
     - Scoreboard, port model

Scheduling
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 36 20 20

   * - Rule (specification section)
     - Tests
     - Cover points
     - Checker
   * - Open-row policy, start and class of an access, closed class while
       a refresh is pending (Command generation, review case R2)
     - ``test_refresh_cases.test_row_hit_streams_across_refresh`` (3 sets),
       ``test_model_compare.test_model_single_port``,
       ``test_model_compare.test_model_eight_ports`` (3 sets),
       ``test_sched.test_random_jedec``, ``test_sched.test_random_cl22``,
       ``test_sched.test_random_short``
     - ``c_act_p0`` to ``c_pre_p3``
     - Reference model, DFI timing checker
   * - Entry clock from the own bank's constraints (FIFO entry, review
       case R1)
     - ``test_sched.test_r1_row_hit_not_blocked``,
       ``test_corner.test_r1_two_requestors`` (3 sets),
       ``test_model_compare.test_model_r1_two_requestors``
     - none (the FIFO is internal)
     - Reference model, the tests' latency checks
   * - Rank constraints tRRD_S and tRRD_L, tFAW, tCCD_S and tCCD_L, tWTR_S
       and tWTR_L, tRTW (Global FIFO arbitration)
     - Every top-level test, ``test_arbiter.four_act_window``,
       ``test_arbiter.read_to_write_one_group``,
       ``test_arbiter.write_to_read_wtr_long``, the random arbiter tests
     - ``c_act_rrd_s``, ``c_act_rrd_l``, ``c_four_act_faw``,
       ``c_act_at_faw``, ``c_col_ccd_s``, ``c_col_ccd_l``,
       ``c_wr_rd_wtr_s``, ``c_wr_rd_wtr_l``, ``c_rd_wr_rtw``
     - DFI timing checker, arbiter model, SVA (rank timer)
   * - Age order, same-kind rule, PRE overtaking, ties by index (Global
       FIFO arbitration)
     - ``test_arbiter.tie_order_by_requestor``,
       ``test_arbiter.blocked_rdwr_lets_act_and_pre_pass``,
       ``test_arbiter.age_order_of_three_kinds``,
       ``test_sched.test_ties_same_entry_clock``,
       ``test_sched.test_blocked_oldest_younger_act_pre``
     - ``c_three_cmds``
     - Arbiter model, reference model, SVA (arbiter)
   * - Phase placement and entry at a late phase (Global FIFO arbitration)
     - ``test_arbiter.late_entry_phase``, ``test_arbiter.withdraw_frees_slot``
     - ``c_act_p0`` to ``c_pre_p3``
     - Arbiter model
   * - No FIFO command while the refresh engine owns the bus (Global FIFO
       arbitration)
     - ``test_arbiter.maintenance_ownership``, every refresh in the
       top-level tests
     - ``c_act_at_trfc``
     - DFI timing checker (quiet periods), arbiter model

Data, monitor, refresh and resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 36 20 20

   * - Rule (specification section)
     - Tests
     - Cover points
     - Checker
   * - Write data at tphy_wrlat and tphy_wrdata, data mask, zero data on
       clocks without data (Write data)
     - ``test_wdata_path.write_wrlat8_wrdata0``,
       ``test_wdata_path.write_wrlat8_wrdata2``,
       ``test_wdata_path.write_odd_latencies``,
       ``test_wdata_path.write_field_maxima_stream``,
       ``test_wdata_path.write_wrlat_max_wrdata0``,
       ``test_wdata_path.write_one_port_tccd_s``,
       ``test_wdata_path.write_tail_then_burst``,
       ``test_refresh_cases.test_wrdata_zero_without_data`` (3 sets),
       ``test_spec_phy_timing.test_latency_rewrite`` (6 rewrites), and
       every top-level write
     - ``c_wr_straddle``
     - Data path bench, DRAM model, scoreboard
   * - Read data at trddata_en plus tphy_rdlat, bursts across two cycles
       (Read data)
     - ``test_rdata_path.read_back_to_back``,
       ``test_rdata_path.read_field_maxima_stream``,
       ``test_spec_phy_timing.test_latency_rewrite`` (6 rewrites)
     - ``c_rd_straddle``
     - Data path bench, scoreboard
   * - Missing and stray read data, data ignored before initialization
       (Read data, review case R5)
     - ``test_rdata_path.read_dropped_burst``,
       ``test_rdata_path.read_delayed_burst``,
       ``test_rdata_path.read_before_init_done``,
       ``test_faults.test_dropped_read_burst`` (2 sets),
       ``test_faults.test_delayed_read_burst``
     - ``c_rd_missing``, ``c_rd_stray``, ``c_rd_before_init``
     - Data path bench, scoreboard, ``ERR`` register checks
   * - Smallest DFI timing (Smallest supported DFI timing)
     - ``test_bringup.test_register_reset_values``,
       ``test_apb.test_pslverr_cases``
     - none
     - Register model
   * - Bound check every cycle, ``VIOL``, ``VIOL_CNT``, ``MAXLAT``, clear
       (Latency and the monitor)
     - ``test_lat_mon.monitor_hung_access``,
       ``test_lat_mon.monitor_bound_edges``,
       ``test_lat_mon.monitor_enable_and_clear``,
       ``test_lat_mon.monitor_random``,
       ``test_faults.test_monitor_counts_violation_in_flight``
     - ``c_irq_rise``
     - Data path bench, reference model, bound calculator
   * - Saturation of the age, ``MAXLAT`` and ``VIOL_CNT``, a read and a
       write over their bounds in one cycle, ``MON_CLEAR`` among updates,
       ``irq`` with ``VIOL`` (Latency and the monitor, Interrupt)
     - ``test_lat_mon.monitor_age_and_latency_saturation``,
       ``test_lat_mon.monitor_oldest_after_age_saturation``,
       ``test_lat_mon.monitor_violation_count_saturation``,
       ``test_spec_monitor.test_read_and_write_exceed_in_one_cycle``,
       ``test_spec_monitor.test_mon_clear_among_updates``,
       ``test_spec_monitor.test_irq_with_first_excess``
     - ``c_irq_rise``
     - Data path bench, reference model
   * - No access over its class bound, and the bound is tight (Latency and
       the monitor)
     - ``test_model_bounds.test_bounds_adversarial`` (2 sets),
       ``test_model_bounds.test_bounds_random_reads_writes``,
       ``test_traffic.test_random_traffic`` (3 sets),
       ``test_model_worst.test_closed_write_tightness`` (8 requestors)
     - none
     - Bound calculator, reference model
   * - Initialization sequence and waits, training (Initialization)
     - ``test_refresh.test_init_sequence``,
       ``test_refresh.test_init_short_set``,
       ``test_refresh.test_init_training_dllk``,
       ``test_bringup.test_bringup`` (3 sets), and outside CI
       ``test_reset_values.test_power_up_reset_values`` (the power-up waits
       at their reset values, which neither ``make test`` nor
       ``make coverage`` runs)
     - ``c_mrs``, ``c_zqcl``
     - DFI timing checker, the refresh tests' expected sequence
   * - ``INIT_START`` legality and a second initialization
       (Initialization, review case R8)
     - ``test_faults.test_init_start_under_traffic``,
       ``test_bringup.test_reinit_while_drained``,
       ``test_apb.test_init_start``, ``test_refresh.test_init_rerun``,
       ``test_spec_phy_timing.test_ctrl_write_crossing``
     - ``c_init_refused``, ``c_reinit``
     - Register model, DFI timing checker
   * - Fixed refresh schedule, drain, PREA and REF placement (Refresh)
     - ``test_refresh_cases.test_drain_row_hit_after_due`` (3 sets),
       ``test_refresh.test_refresh_schedule``,
       ``test_refresh.test_late_ref_keeps_schedule``,
       ``test_refresh.test_drain_waits_for_pre_flags``,
       ``test_sched.test_no_row_command_from_due_cycle``,
       ``test_sched.test_due_meets_entry``,
       ``test_sched.test_row_command_in_due_cycle``
     - ``c_ref``, ``c_prea_after_drain``, ``c_act_at_trfc``
     - DFI timing checker, reference model
   * - A second refresh due while one is pending, a third with one owed,
       and refreshes dropped while two wait (Refresh)
     - ``test_refresh.test_refresh_queued_due``,
       ``test_refresh.test_queued_refresh_delay``,
       ``test_refresh.test_ref_in_due_cycle_with_one_owed``,
       ``test_refresh.test_refresh_due_with_two_owed`` (without the
       checker), ``test_refresh.test_queue_bound_at_third_due``,
       ``test_spec_dfi.test_refresh_due_while_pending``
     - none
     - The refresh tests' expected sequence, DFI timing checker, and
       ``a_queue_bound`` for ``test_queue_bound_at_third_due``
   * - ``REF_MAX`` and ``REF_LATE`` (Refresh)
     - ``test_lat_mon.monitor_random``, ``test_apb.test_interrupt``,
       ``test_corner.test_refresh_due_with_closed_write_waiting``
       (``REF_MAX``), ``test_spec_dfi.test_ref_limit_and_late``,
       ``test_refresh.test_refresh_delay_saturates`` (the engine's delay
       output, without the checker)
     - none
     - Data path bench, register model, DFI timing checker
   * - MRS replay and partition change on drain release (Reconfiguration,
       review case R7)
     - ``test_faults.test_cl_change_while_drained`` (2 sets),
       ``test_faults.test_partition_table_writes``,
       ``test_refresh.test_reseq_mrs``,
       ``test_refresh.test_reseq_mrs_training``,
       ``test_refresh.test_reseq_partition_only``,
       ``test_refresh.test_reseq_during_refresh``,
       ``test_sched.test_init_and_reseq``,
       ``test_spec_phy_timing.test_ctrl_write_crossing``
     - ``c_mrs_replay``, ``c_part_write``, ``c_part_refused``
     - DFI timing checker, DRAM model (CL), register model
   * - Order and PREA cycles of a refresh and a reconfiguration that meet,
       with and without MRS, and two reconfigurations back to back
       (Refresh, Reconfiguration)
     - ``test_reseq_refresh_timing.test_reseq_refresh_mrs``,
       ``test_reseq_refresh_timing.test_reseq_refresh_no_mrs``
     - none
     - The test's own PREA predictions from DFI, with the start cycle
       ``S`` read from the refresh engine and checked against the APB
       write. The DFI timing checker places the refresh PREA exactly,
       with the ``F + 3`` term, and the reconfiguration PREA within the
       window of its ``CTRL`` write, which is exactly ``U + 3`` when the
       write completed by ``U``.
   * - Drain (Drain)
     - ``test_faults.test_drain_under_traffic`` (2 sets),
       ``test_corner.test_copy_engine_with_drain``
     - ``c_drain_busy``
     - The test's handshake watch, DRAM model
   * - Core reset alone (Resets)
     - ``test_reset.test_core_reset_under_traffic``,
       ``test_refresh_cases.test_first_cycle_after_core_reset``,
       ``test_refresh_cases.test_core_reset_refresh_pending`` (3 sets),
       ``test_port.test_reset_mid_traffic``,
       ``test_port.test_reset_lines_waiting``,
       ``test_lat_mon.monitor_reset_under_traffic``,
       ``test_rdata_path.read_reset_under_traffic``,
       ``test_wdata_path.write_reset_under_traffic``,
       ``test_apb.test_core_reset``
     - ``c_core_reset_busy``, ``c_request_after_core_reset``,
       ``c_apb_in_core_reset``
     - Scoreboard, DFI reset state checks, register model
   * - APB reset alone (Resets)
     - ``test_reset.test_apb_reset_mid_transfer``,
       ``test_cover_reset.test_apb_reset_in_access_phase``,
       ``test_apb.test_apb_reset``,
       ``test_apb.test_first_access_after_apb_reset``
     - ``c_apb_reset_busy``, ``c_apb_after_apb_reset``
     - Register model, the test's ``apb_pready`` checks
   * - Register map, access types, PSLVERR order, interrupt (Registers,
       Interrupt)
     - ``test_apb.test_reset_values``, ``test_apb.test_access_types``,
       ``test_apb.test_pslverr_cases``, ``test_apb.test_interrupt``,
       ``test_apb.test_random_traffic``,
       ``test_bringup.test_register_reset_values``
     - ``c_irq_rise``, ``c_part_refused``
     - Register model, the register header check

Refresh configuration errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A refresh that falls due while two others wait for their REF is a
configuration error (Refresh). It is dropped and never placed, and the
refreshes after it keep their due cycles. No drain of the whole design is
that long, so only the refresh unit testbench reaches the case, by holding
the generators' busy inputs. The checker assertion ``a_queue_bound`` of
``bfy_refresh_sva`` reports the error and stops the simulation. The refresh
runner therefore builds the same harness and RTL a second time without
``bfy_refresh_sva``, into a folder beside its own with ``_unchecked``
appended (``build/refresh_unchecked`` by default), and runs the tests that
compare the engine's schedule under the error there. Nothing in the design
changes between the two builds.

.. list-table::
   :header-rows: 1
   :widths: 25 12 33 30

   * - Test
     - Build
     - Stimulus
     - Expected
   * - ``test_refresh.test_refresh_due_with_two_owed``
     - without the checker
     - tREFI of 2,403 clocks. Refresh 1 is held by the busy flags of
       generators 0 and 7 from its due cycle until halfway between the
       fourth and fifth due cycles.
     - Refreshes 3 and 4 are dropped, 1 and then 2 are served with their
       own delays, and 5 and 6 are served within 10 cycles of their due
       cycles. Every maintenance command, flag and delay report matches the
       testbench's model of the Refresh section.
   * - ``test_refresh.test_refresh_delay_saturates``
     - without the checker
     - The same parameter set. Refresh 1 is held by generator 2 for 66,283
       cycles, until 200 cycles after the first due cycle more than 65,635
       cycles after its own.
     - The held REF reports a delay of 65,535, the owed refresh is served
       next, every refresh falling due in between is dropped, and the next
       two are served within 10 cycles of their due cycles.
   * - ``test_refresh.test_queue_bound_at_third_due``
     - with the checker
     - The hold of ``test_refresh_due_with_two_owed``
     - ``a_queue_bound`` stops the simulation at the clock edge that starts
       the third due cycle, and no other assertion fails.

The runner judges ``test_queue_bound_at_third_due`` from the simulator log.
Before the third due cycle the test writes the time step at which it
expects the report. The case passes only when the simulator stopped with an
error, the test did not pass, and the log holds exactly one assertion
report, from ``a_queue_bound``, at that step. If the checker stays silent,
the test itself fails 20 cycles after the due cycle. A run of the test in
the build without the checker failed this way. The edge was taken from the
first runs, in which the report fell on the edge that starts the due cycle
with both seeds, and not from a rule of the checker or the specification.
The testbench cannot tell which cycle's sampled values the assertion
judged, because the signals it reads are internal to the engine.

Port, register and monitor rules from the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The modules ``test_spec_axi``, ``test_spec_regs`` and ``test_spec_monitor``
test the AXI ports, the register map and the latency monitor against the
interface specification alone. Every expected value comes from the
scoreboard, the reference model, the register table or the DFI commands
seen by the testbench, never from a value read back from the design. You run them with
``python3 dv/run_tests.py -k 'test_spec_*' --no-unit``.

The environment gained three checks for them. The line checker
(``LineChecker`` in ``dv/env/scoreboard.py``) pairs every RD and WR on DFI
with the read or write line it serves, in stream order. It checks the bank,
row and column of the line, the earliest RD and WR cycle from the port
stream rules, the earliest R beat and B response from the response rules,
and that no RD issues while eight earlier read lines still hold the
read-return buffer. It also judges every RD and WR that falls between a
due cycle and its REF. The access it serves cannot have started before
cycle t + 3 + i for read line i of a burst whose AR was taken in cycle t,
before 3 cycles after the W beat that completed a write line, or before
the port's previous RD or WR. When that earliest start is at or after the
due cycle, the access started inside the pending time and must not drain,
so the checker reports it. The write-buffer monitor now also fails a W beat of a
burst without DRAM access that is accepted while all 8 buffer lines are
taken. ``dv/env/tests/test_spec_tables.py`` reads the register and timing
tables of the specification and compares them with the testbench register
map and with ``sw/include/bfy_dmc_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Test
     - Rules (specification section)
     - Checkers
   * - ``test_spec_axi.test_narrow_unaligned_strobes``
     - Sparse strobes on every beat size, unaligned INCR starts, narrow
       WRAP bursts and INCR bursts of every size that cross 4 KB, over
       lines already written and buffer lines already used (Bursts and
       lines)
     - Scoreboard, DRAM model, line checker
   * - ``test_spec_axi.test_wrap_line_order``
     - WRAP reads and writes of 2 to 16 beats of 8 and 16 bytes from every
       start beat take their lines in first-touch order, and a write line
       that the burst comes back to waits for its last beat (Bursts and
       lines, Port stream)
     - Line checker, scoreboard
   * - ``test_spec_axi.test_error_bursts_keep_order``
     - FIXED, reserved type, 32-byte beats, WRAP of 3 beats, page revisit,
       out of range and exclusive bursts between normal ones, with many IDs
       and random back-pressure, answered in AR and AW order (Bursts and
       lines, Responses)
     - Scoreboard, line checker (no RD or WR for a burst without DRAM
       access, answer timing)
   * - ``test_spec_axi.test_read_outstanding_limit``
     - With RREADY held low, 8 read bursts accepted of 12, FIXED reads
       included, 8 RDs for 8 return lines, a WRAP read holding its first
       line until its last beat, no W beat taken before its AW, and 8
       FIXED writes accepted with BREADY low (Acceptance)
     - The test's counts, scoreboard, line checker
   * - ``test_spec_axi.test_error_beats_wait_on_full_buffer``
     - W beats of bursts without DRAM access wait while all 8 write-buffer
       lines are taken, and AWREADY is high in exactly the cycles that
       start with fewer than 8 write bursts outstanding (Acceptance)
     - Write-buffer monitor, the test's AWREADY watch, line checker
   * - ``test_spec_axi.test_partition_sizes``
     - One requestor with 16 banks, two with 8, scattered masks of 4, 2 and
       1 banks, the first and last line of every space, DECERR beyond it and
       on requestors without banks, with the bounds of each table
       programmed (Address mapping)
     - Scoreboard, DRAM placement, line checker, DFI timing checker
   * - ``test_spec_axi.test_eight_ports_mixed_bursts``
     - Every port at once with random burst types, sizes, strobes, IDs,
       error bursts and random ``AxCACHE``, ``AxPROT`` and ``AxQOS``, under
       back-pressure on every channel (Ports, Bursts and lines)
     - Scoreboard, line checker, bound calculator
   * - ``test_spec_axi.test_wlast_ignored``
     - WLAST driven wrong on normal and error bursts, the burst length
       decides where a burst ends (Bursts and lines)
     - Scoreboard, line checker
   * - ``test_spec_axi.test_ready_low_during_reconfiguration``
     - Every ready output low from before the ``CTRL`` write that clears
       ``DRAIN_REQ`` until the reconfiguration's last wait ends, counted
       by the wait rule of Initialization from its PREA or last MRS, after
       a mode register write and after a partition write, with requests
       waiting on every port (Acceptance, Reconfiguration)
     - The test's watch of every ready output, DFI commands
   * - ``test_spec_regs.test_access_rules_before_init``
     - Writes to every read-only register, unmapped words and aliases
       above 0x3FF, address bits 1:0, ``apb_pprot``, bits outside the
       fields, minimums and strobes of every writable register (each
       refused value differs from the reset value in every field bit and
       is followed by a read-back), W1C and W1P bits, the order of the checks through ``ERR.PART``, PART bank
       counts, ``irq`` and ``IRQ_STATUS`` against ``ERR_IRQ_EN``, then
       ``INIT_START`` and drain-only writes refused during the first
       initialization (Registers, Interrupt, Initialization)
     - Register table in ``dv/env/regs.py``, DFI timing checker
   * - ``test_spec_regs.test_writes_while_running``
     - Every drain-only register refused while traffic runs, for a legal
       value other than its own that is then read back unchanged, without
       ``ERR.PART`` for a bad PART value, other registers accepted, a
       refused ``INIT_START`` refusing the whole ``CTRL`` write, drain-only
       writes accepted while drained and followed by no PREA or MRS when
       they do not touch ``CL`` or ``CWL``, ``STATUS.REF_PENDING`` across
       two refreshes, and ``STATUS.DRAINED`` clear while a refresh is
       pending during a drain (Registers, Refresh, Reconfiguration, Drain)
     - Register table, DFI timing checker (pending times)
   * - ``test_spec_regs.test_monitor_bounds_per_class``
     - Bounds of 0, tight and unchecked mixed over every requestor and
       class, ``VIOL_CNT``, ``MAXLAT``, ``REF_MAX`` and ``VIOL``,
       ``VIOL_IRQ_EN``, ``MON_CLEAR`` keeping ``VIOL``, and ``VIOL``
       cleared bit by bit (Latency and the monitor, Interrupt)
     - Reference model
   * - ``test_spec_regs.test_monitor_enable_and_bound_in_flight``
     - A latency at its bound not counted and one cycle over it counted,
       ``MON_EN`` clear stopping the count but not ``MAXLAT``, an excess
       while ``MON_EN`` is clear never counted after it is set again, and
       a ``BOUND`` write below the age of an access in flight counted
       before the access completes (Latency and the monitor)
     - Reference model
   * - ``test_spec_regs.test_ref_limit_and_ref_max``
     - ``ERR.REF_LATE`` with ``REF_LIMIT`` at the idle due-to-REF delay
       and one below it, its interrupt enable, ``REF_MAX`` under traffic
       and after ``MON_CLEAR`` (Refresh, Registers)
     - Due-to-REF delays on DFI
   * - ``test_spec_monitor.test_read_and_write_exceed_in_one_cycle``
     - A row-miss read and a row-miss write of requestor 6 are measured
       once, and the same pair is run again with the bound of the earlier
       access set to the distance of their start cycles and the other bound
       to 0, so that both first exceed their bounds in the cycle after the
       later start.
       ``VIOL_CNT[6]`` must read 2 and ``VIOL`` only bit 6 (Latency and the
       monitor)
     - Reference model (start and completion cycles, and that the two
       first excesses fall in one cycle)
   * - ``test_spec_monitor.test_irq_with_first_excess``
     - A read over a bound of 3, with ``irq`` required to rise exactly 2
       cycles after its first excess, the cycle in which ``VIOL`` changes
       (Latency and the monitor, Interrupt)
     - Reference model
   * - ``test_spec_monitor.test_mon_clear_among_updates``
     - ``MON_CLEAR`` written while traffic on all ports updates the
       monitor every few cycles, with bound 0 on requestors 0 to 3. One
       cycle of the APB transfer must explain every ``VIOL_CNT``,
       ``MAXLAT`` and ``REF_MAX`` value read afterwards, with the update of
       that cycle kept (Latency and the monitor)
     - Reference model (update cycles of every violation, completion and
       REF)

Before these tests, the top-level suite left the following rules of this
area unchecked or checked only in part. The unit testbenches named in the
feature map cover several of them at unit level.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Rule
     - Top-level coverage before
   * - Lines in first-touch order, RD and WR order on DFI
     - Data only, through the scoreboard
   * - Union of sparse strobes, masking whatever a reused buffer line held
     - Full strobes only, from cocotbext-axi
   * - Earliest R beat and B response of bursts with DRAM access, earliest
       RD and WR after AR and W
     - The reference model in the model tests, whole-line traffic only
   * - Error bursts outstanding among normal ones, IDs other than the
       master's defaults
     - One error burst at a time
   * - 8 read bursts outstanding, read-return buffer of 8 lines
     - Writes only (``test_traffic.test_bready_held_low``)
   * - W beats of bursts without DRAM access on a full write buffer
     - Not checked by the write-buffer monitor
   * - Partitions of 8 and 16 banks and scattered masks
     - 0, 1, 2 and 4 banks
   * - WLAST not used, ``AxCACHE``, ``AxPROT``, ``AxQOS`` and
       ``apb_pprot`` ignored
     - None
   * - Ready outputs during a reconfiguration, AWREADY independent of the
       write buffer, W beats only after their AW
     - None
   * - Read-only writes, unmapped words, bits outside fields, strobes
     - ``ID`` and ``STATUS``, one address, one register each
   * - Order of the PSLVERR checks, a refused ``INIT_START`` refusing the
       whole ``CTRL`` write, drain-only writes while running
     - ``PART[0]`` only, the rest none
   * - Specification tables against the C header
     - Hand-copied values in the header check
   * - ``irq`` against ``ERR_IRQ_EN`` and ``VIOL_IRQ_EN``,
       ``STATUS.REF_PENDING`` and ``STATUS.DRAINED`` during a refresh
     - Enables at their reset values only, the status bits none
   * - Bounds per class with violations, bound edge, ``MON_EN``, ``BOUND``
       written in flight, ``MON_CLEAR`` and ``VIOL``, ``REF_LATE``
     - One tight bound (``test_faults.test_monitor_counts_violation_in_flight``)

The table below gives the last run of both modules with
``python3 dv/run_tests.py -k 'test_spec_*' --no-unit -j 2``, which no make
target runs on its own (``make test`` runs them with the rest). That run
also ran ``test_spec_dfi``, and its 31 jobs took 181 s of wall time on 2
workers while a layout run loaded the machine (load average 14 to 16).

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Test
     - Simulated cycles
     - Result
   * - ``test_spec_axi.test_narrow_unaligned_strobes``
     - 13,832
     - pass
   * - ``test_spec_axi.test_wrap_line_order``
     - 7,696
     - pass
   * - ``test_spec_axi.test_error_bursts_keep_order``
     - 9,804
     - pass
   * - ``test_spec_axi.test_read_outstanding_limit``
     - 11,024
     - pass
   * - ``test_spec_axi.test_error_beats_wait_on_full_buffer``
     - 8,253
     - pass
   * - ``test_spec_axi.test_partition_sizes``
     - 13,059
     - pass
   * - ``test_spec_axi.test_eight_ports_mixed_bursts``
     - 8,381
     - pass
   * - ``test_spec_axi.test_wlast_ignored``
     - 6,871
     - pass
   * - ``test_spec_axi.test_ready_low_during_reconfiguration``
     - 7,593
     - pass
   * - ``test_spec_regs.test_access_rules_before_init``
     - 42,509
     - pass
   * - ``test_spec_regs.test_writes_while_running``
     - 22,399
     - pass
   * - ``test_spec_regs.test_monitor_bounds_per_class``
     - 14,148
     - pass
   * - ``test_spec_regs.test_monitor_enable_and_bound_in_flight``
     - 13,279
     - pass
   * - ``test_spec_regs.test_ref_limit_and_ref_max``
     - 12,780
     - pass

The figures below come from a run of the whole top-level suite with
``python3 dv/run_tests.py --no-unit -j 2`` on today's RTL.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Test
     - Simulated cycles
     - Result
   * - ``test_spec_monitor.test_read_and_write_exceed_in_one_cycle``
     - 7,736
     - pass
   * - ``test_spec_monitor.test_irq_with_first_excess``
     - 7,454
     - pass
   * - ``test_spec_monitor.test_mon_clear_among_updates``
     - 11,706
     - pass

In ``test_mon_clear_among_updates`` the transfer ran from cycle 6,881 to
6,916 and the registers fit a clear in any cycle from 6,898 to 6,910, out
of eight different outcomes over the transfer.

Probes of these tests
^^^^^^^^^^^^^^^^^^^^^

The three ``test_spec`` modules were read in full against the
specification and then probed with six deliberate test bugs. Each bug was
planted in its own copy of the RTL, never in ``rtl/``, and the copy was
built without the checker modules of ``rtl/bfy_dmc_sva.f``, so that only
the tests and the testbench checkers judged it. The table gives the
outcome of the named tests before and after the changes that the probes
led to.

.. list-table::
   :header-rows: 1
   :widths: 28 22 25 25

   * - Deliberate test bug
     - Tests run
     - Before
     - After
   * - ``bfy_regs`` writes ``REF_LIMIT`` and ``BOUND`` on a write refused
       for its strobes or for bits outside the fields
     - ``test_spec_regs.test_access_rules_before_init``
     - Passed, because every refused value equalled the reset value once
       masked
     - Fails, ``REF_LIMIT`` and every ``BOUND`` read 0 after the refused
       writes
   * - ``bfy_regs`` writes a drain-only register on a write refused only
       because the controller is not drained
     - ``test_spec_regs.test_writes_while_running``
     - Passed, because the refused writes carried the register's own value
     - Fails, every timing register reads the refused value
   * - ``bfy_regs`` arms the MRS replay on a write to any timing register
       under a drain
     - ``test_spec_dfi.test_reconfiguration_replay``,
       ``test_spec_regs.test_writes_while_running``
     - Both passed. No test looked for the absence of a PREA after such a
       write, and the DFI checker accepts a replay that no test armed.
     - Both fail. ``test_reconfiguration_replay`` sees a PREA and MRS to
       MR3 to MR0 in its new ``tRCD`` and ``tRAS`` case, and
       ``test_writes_while_running`` sees them after its drained writes to
       ``tRCD``, ``tRAS``, ``tFAW``, ``TPHY_RDLAT`` and ``TIMING[20]``.
   * - ``bfy_regs`` opens the ports in the cycle of the resequence start
       pulse
     - ``test_spec_axi.test_ready_low_during_reconfiguration``
     - Failed on the scoreboard (lost read data). The ready watch, which
       started after the APB write had ended, saw nothing.
     - Fails in the ready watch as well, which now starts before the
       ``CTRL`` write
   * - ``bfy_cmd_gen`` admits into a refresh hold the RD or WR of an
       access that started in the pending time
     - ``test_spec_dfi.test_refresh_eight_ports`` (3 sets),
       ``test_spec_dfi.test_open_row_commands`` (2 sets)
     - All failed (DFI checker, scoreboard)
     - All fail, and the line checker, which now runs in
       ``test_refresh_eight_ports``, reports these RD and WR by their
       earliest start
   * - ``bfy_arbiter`` places a younger RD or WR ahead of an older ACT in
       one cycle (one of the six age orders of its placement table)
     - ``test_spec_dfi.test_open_row_commands``,
       ``test_open_row_partitions`` and ``test_refresh_eight_ports``
       (7 runs)
     - All 7 passed, because the phase rule took a phase held by any
       command as not free
     - 2 of 7 fail on the new age order rule (``partition=mixed``,
       ``set_name=jedec``). The other 5 still pass.

The sixth bug sits in the arbiter, so it was probed again on the arbiter
unit testbench. ``test_arbiter.age_order_of_three_kinds`` enters an ACT, a
RD or WR and a PRE that are all legal at phase 0, in each of the six age
orders and in three of them a second time with the other column command.
Each order is given once by requestor index within one cycle and once by
entry cycle against the index order, with the older commands held while
the refresh engine owns the bus. The three must take phases 0, 1 and 2 in
age order. Each copy of the tree below had one arm of the placement table
relabelled to a cyclic age code, so that its order fell to the default
order (RD or WR, ACT, PRE). The copies are deliberate test bugs and were
never part of ``rtl/``. The test was run at product size with cocotb seeds
1, 20260101 and 777. Its stimulus draws no random numbers, so the seed
cannot change its outcome, and the runs confirm that.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Relabelled arm (age order)
     - Committed arbiter tests, both sizes
     - ``age_order_of_three_kinds``
   * - ACT, RD or WR, PRE (``3'b100``)
     - 9 of 16 fail, ``maintenance_ownership`` and every random run
     - Fails in all 3 runs
   * - ACT, PRE, RD or WR (``3'b101``)
     - 1 of 16 fails, ``random_short_timing`` at product size
     - Fails in all 3 runs
   * - PRE, ACT, RD or WR (``3'b111``)
     - 7 of 16 fail, random runs only
     - Fails in all 3 runs
   * - RD or WR, PRE, ACT (``3'b010``)
     - 4 of 16 fail, the random runs at product size
     - Fails in all 3 runs
   * - PRE, RD or WR, ACT (``3'b011``)
     - 6 of 16 fail, random runs only
     - Fails in all 3 runs

The first three arms are the ones in which this fault places a younger RD
or WR ahead of an older ACT. The probe record does not say which of them
the top-level probe used, so all five were tried. The committed random runs
already failed on every arm, which shows that the sixth probe's survival
was a weakness of the top-level tests alone. On the unmodified tree the
arbiter runner passes all 17 tests, the new one included. No make target
runs these copies. They were made by a script outside the repository.

Reading alone found one more weakness, which was not probed.
``test_ready_low_during_reconfiguration`` took the end of a
reconfiguration without MRS as PREA + tRP rounded down to a cycle, one
cycle before the wait rule of Initialization lets the ports open, and it
could take a refresh PREA for the reconfiguration's. It now rounds up, as
the wait rule does, and leaves out a PREA that a REF follows.

These rules of the area are still not tested at the top level:

* ``MAXLAT`` and ``REF_MAX`` saturation. Each needs an access or a drain
  held for more than 65,535 cycles, and no top-level test drives the design
  into one. ``test_lat_mon.monitor_age_and_latency_saturation`` tests
  ``MAXLAT`` saturation at unit level. ``test_refresh.test_refresh_delay_saturates``
  tests the saturated due-to-REF delay at the refresh engine's output, in
  the build without the checker (see Refresh configuration errors). No test
  reads a saturated ``REF_MAX``.
* ``VIOL_CNT`` saturation. Its time was measured with a test module that
  was run once through ``dv/run_tests.py`` and not kept, and no make target
  measures it. With bound 0 on requestor 0 and 4 KB read and write bursts
  on its two banks, 8,192 violations took 31,816 cycles and 38.6 s of wall
  time (32,688 cycles and 40.5 s with a new row for every two bursts), at a
  load average of about 13. The 65,536 violations of a saturation test
  would take about 255,000 cycles and 5.2 minutes of traffic, well over
  the 3 minutes a top-level test may take in CI, so the case is tested only
  by ``test_lat_mon.monitor_violation_count_saturation``.
* ``MON_CLEAR`` in the same cycle as an update. The specification places
  the core cycle of an APB write only within the window of the transfer
  (Registers), so a test cannot place it from the ports. ``dfi_init_start``
  shows that cycle only for an accepted ``INIT_START``, which is accepted
  only before the first initialization or while drained, when no update can
  fall in its cycle.
  ``test_spec_monitor.test_mon_clear_among_updates`` tests the nearest case
  and cannot tell a kept update of the clear's own cycle from a clear one
  cycle later. ``test_lat_mon.monitor_enable_and_clear`` tests the
  same-cycle rule at unit level.
* The read-return lines taken lowest free index first. No port, register
  or DFI signal carries the index of a return-buffer line, and R beats
  leave in AR order whatever line holds them, so the rule cannot be
  observed at the top level.

When a master's WLAST differs from the burst length, the port follows the
burst length, as the specification says, and the checker module
``bfy_axi_port_sva`` counts the burst end the same way. Its
``a_wlast_position`` reports such a beat as a warning of the master's fault
and lets the run go on, so ``test_spec_axi.test_wlast_ignored`` checks the
port's answers and data for these bursts.

DFI timing, initialization and refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DFI timing checker judges every top-level test from the commands and
pin edges on DFI, and the reconfiguration PREA also from the cycles of the
``CTRL`` write that the environment reports. The rules below were added to
it when the checker was compared with the interface specification. Each one
has a case in ``dv/env/tests/test_dfi_checker.py`` that feeds a hand-made
command stream which breaks it by one clock or one cycle and requires the
checker to report it, next to a stream at the limit that must pass.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Rule (specification section)
     - What the checker requires
     - Unit test
   * - Refresh PREA placement (Refresh)
     - A refresh PREA is at phase 0 of exactly the first cycle from
       max(D + 2, L + 2, F + 3) at which tRAS, tRTP and write recovery of
       every open bank and tRFC of the previous REF allow it. F is the end
       cycle of the last reconfiguration placed before it, taken by the
       wait rule from tRP after its PREA or tMOD after its last MRS. The
       term is left out when the ``CTRL`` write shows that this
       reconfiguration started in cycle D - 1 or later. A PREA from the due
       cycle on counts as the refresh's when a REF follows it and as a
       reconfiguration's when an MRS or another PREA does.
     - ``test_refresh_prea_placement`` (3 sets),
       ``test_refresh_after_reconfiguration`` (3 sets, with and without
       MRS)
   * - Reconfiguration PREA placement (Reconfiguration)
     - The environment reports every ``CTRL`` write that clears
       ``DRAIN_REQ`` with the first cycle in which ``apb_psel`` is high and
       the cycle in which the write completes, and S lies after the first
       and no later than the second. The PREA must lie between the
       placements that the earliest and the latest S give, each at phase 0
       of the first cycle from max(S, U) + 3 at which every bank allows a
       PRE. When the write completed by U, that is exactly U + 3. A write
       that has not completed at the PREA leaves the latest placement open.
       A refresh pending at the PREA limits S to D - 2 and the last
       refresh placed limits it to D - 1 or later, so a reconfiguration on
       the wrong side of a refresh is reported. A reconfiguration PREA
       without a reported write is an error in the top-level environment.
     - ``test_reconfiguration_after_refresh`` (3 sets, with and without
       MRS), ``test_reconfiguration_prea_window`` (3 sets),
       ``test_reconfiguration_order`` (3 sets),
       ``test_reconfiguration_without_release``
   * - Drain (Refresh)
     - From the due cycle to the REF, each requestor places at most one RD
       or WR, because only an access that started before the due cycle may
       drain and the next one starts after its RD or WR
     - ``test_one_drain_access_per_requestor`` (3 sets)
   * - Refresh bound P (Refresh)
     - With ``pending_limit_cyc`` set, no refresh stays pending longer than
       P cycles from its due cycle. A refresh that waited for a
       reconfiguration is judged instead against
       ``reconfig_pending_limit_cyc`` (``P_R``) when that is set.
     - ``test_pending_limit`` (3 sets),
       ``test_reconfiguration_pending_limit`` (3 sets)
   * - Phase placement (Global FIFO arbitration)
     - A FIFO command at phase 1 to 3 was not legal at any free earlier
       phase of its cycle, with legality taken from its own bank's entry
       constraints, the rank constraints against the commands before that
       phase and the quiet periods of REF, MRS and ZQCL
     - ``test_earliest_free_phase`` (3 sets)
   * - Age order within a cycle (FIFO entry, Global FIFO arbitration)
     - A phase taken by a provably younger candidate counts as free for
       a command placed after it. The checker knows the entry clock of an
       ACT after its requestor's PRE to the same bank, and of a RD or WR
       after its requestor's ACT to the same bank, exactly, when no
       refresh or reconfiguration command lies between them. For every
       other command it knows a lower bound, from 2 cycles after its
       requestor's previous command and its own bank's entry constraints.
       A candidate is provably younger when that lower bound (then the
       requestor index) is above the exact entry clock.
     - ``test_younger_candidate_takes_no_earlier_phase`` (3 sets)
   * - One command of each kind per cycle (Global FIFO arbitration)
     - At most one ACT, one RD or WR and one PRE per cycle
     - ``test_one_pre_per_cycle``
   * - Requestor spacing (FIFO entry)
     - A requestor's command is at least 2 cycles after its previous one
     - ``test_requestor_command_gap`` (3 sets)
   * - Open-row policy (Command generation)
     - The first ACT to a bank after a PRE opens a different row
     - ``test_open_row_policy``
   * - Initialization handshakes (Initialization)
     - ``dfi_train_start`` rises exactly in the cycle in which the tZQinit
       and tDLLK waits end, ``dfi_init_start`` falls in cycle I + 1 and
       ``dfi_train_start`` in the cycle after ``dfi_train_done`` is seen
     - ``test_init_handshake_levels`` (3 sets)
   * - DRAM reset and CKE levels (Initialization, Resets)
     - ``dfi_reset_n`` and ``dfi_cke`` are low when ``dfi_init_complete``
       is first seen, ``dfi_cke`` never falls alone after the CKE rise, and
       ``dfi_reset_n`` never falls while ``dfi_cke`` stays high
     - ``test_init_handshake_levels``,
       ``test_reset_level_at_init_complete``,
       ``test_core_reset_in_handshake``
   * - Waits of 0 (Initialization)
     - ``T_RESET_CYC`` and ``T_CKE_CYC`` of 0 act as 1, and every wait ends
       at least one cycle after its event, so MRS with a tMRD of 0 are one
       cycle apart
     - ``test_zero_power_up_waits``,
       ``test_initialization_mrs_with_short_waits``
   * - MRS replay timing and completeness (Reconfiguration)
     - The first MRS of a replay is at the first phase 0 tRP after its
       PREA and each later one tMRD after the one before, and a started
       replay runs to its end. After ``arm_reconfig`` the next PREA outside
       a refresh must be followed by the replay, or by no MRS at all after
       a partition write alone.
     - ``test_reconfiguration_mrs_timing``,
       ``test_reconfiguration_arming``

The PHY model reports ``dfi_odt`` high on any phase as an error, and it
passes the falling edges of ``dfi_reset_n``, ``dfi_cke``,
``dfi_init_start`` and ``dfi_train_start`` and the assertion of ``rst_n``
to the checker (``test_phy_model.test_pin_events_and_odt``). The phase
placement and the requestor spacing are rules of the arbiter and the
generators, so the hand-made timing streams of the unit tests turn them
off with ``check_arbitration=False``. Every testbench that drives the checker from
the design or from the reference model keeps them on.

The top-level tests in ``dv/tests/test_spec_dfi.py`` drive the design into
the cases these rules judge. Each one ends with the environment's final
checks and compares ``REF_MAX`` with the largest due-to-REF delay on DFI.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it drives and asserts
   * - ``test_open_row_commands`` (short, jedec)
     - Batches of up to four reads or four writes on every port, about a
       third of them to another row, through refreshes. A generator model takes
       each port's lines in AR and AW order and requires every ACT, PRE, RD
       and WR to belong to the port's oldest open access, with the bank,
       row and column of its address, an ACT only to an idle bank and a PRE
       only to a bank holding another row.
   * - ``test_open_row_partitions`` (mixed, single)
     - The same checks on ``short_timing`` with requestors of 8, 4, 2, 1
       and 1 banks and three without banks, or with one requestor owning
       all 16 banks. Every owned bank must be opened.
   * - ``test_refresh_eight_ports`` (3 sets)
     - Traffic on all eight ports through 8 refreshes (short) or 2
       (jedec, cl22), with P from the bound calculator as the pending
       limit. At least one hold must drain two or more RD or WR, and the
       line checker must find every drained RD and WR to serve an access
       that can have started before its due cycle.
   * - ``test_refresh_due_while_pending``
     - A tREFI 5 cycles longer than an idle refresh, so that a drain makes
       the next refresh fall due while one is pending. Its PREA must wait
       for tRFC of the REF before it.
   * - ``test_ref_limit_and_late``
     - Idle refreshes, whose delay is 2 + ceil(tRP / 4) cycles.
       ``ERR.REF_LATE`` stays clear with ``REF_LIMIT`` at that delay, is set
       with ``irq`` one below it, and clears on a write of 1.
   * - ``test_reconfiguration_replay``
     - MRS replays after writes to ``MR[1]`` (a new value), ``CWL`` and
       ``MR[6]`` with training off (MR6 replayed), a PREA alone after
       a ``PART`` write, and neither a PREA nor an MRS after writes to
       ``tRCD`` and ``tRAS`` alone
   * - ``test_reconfiguration_near_refresh``
     - Twelve MRS replays whose drain release is swept from 24 cycles
       before a due cycle to 9 after it, so that the refresh waits for the
       replay and the replay for the refresh
   * - ``test_init_without_training``
     - Initialization with ``CTRL.TRAIN_EN`` clear and tDLLK 160 clocks
       longer than tZQinit. AWREADY of port 0 must first be high in T0.
       After traffic through two refreshes, a second initialization with
       training and a new MR1 value while drained, in which every pin edge
       of the sequence must appear.
   * - ``test_zero_waits``
     - Initialization with ``T_RESET_CYC``, ``T_CKE_CYC``, tXPR, tMRD and
       tMOD at 0, so that the MRS and the ZQCL are one cycle apart
   * - ``test_core_reset_during_initialization`` (4 points)
     - A core reset after the rise of ``dfi_init_start``, of
       ``dfi_init_complete``, of ``dfi_cke`` or of ``dfi_train_start``. The
       DFI outputs must hold their reset state, and the next
       initialization, traffic and a refresh must pass the checker.

The PHY model takes its four DFI latencies, and the CL and CWL that its PHY
is trained for, from the controller's ``TPHY_WRLAT``, ``TPHY_WRDATA``,
``TRDDATA_EN``, ``TPHY_RDLAT``, ``MR[0]`` and ``MR[2]`` registers. It
watches the APB port and follows every write that ends without PSLVERR,
from the middle of the ``pclk`` cycle in which the transfer completes, and
it returns to the reset values when ``rst_n`` is asserted. These registers
are drain-only, so no RD or WR with data in flight can see a change. A DRAM
whose CL or CWL (from the MRS it has seen) differs from the programmed
``MR[0]`` or ``MR[2]`` moves its data by the difference. Note that a write
abandoned by an APB reset and still completed in the core is not seen by
the model. For each rewrite of ``test_latency_rewrite`` below,
``test_phy_model.test_latency_rewrite_followed`` drives a hand-made stream
at the old latencies and requires the model to report it, by an enable error
or by data that the DRAM did not store or that came at another clock.

A reconfiguration starts in a cycle ``S`` after the first ``clk`` cycle in
which ``apb_psel`` is high for the ``CTRL`` write and no later than the
cycle in which that write completes, and its PREA is in the first cycle from
``S + 3`` at which every bank allows a PRE (Reconfiguration). With every bank
idle and no refresh near, the test expects PREA from 4 cycles after the
first cycle in which it samples ``apb_psel`` high to 3 cycles after the
handshake. For initialization ``dfi_init_start`` rises two cycles after the
write's core cycle, so the test requires the rise from 2 cycles after that
first sample to 2 cycles after the handshake. The handshake completes at a
``pclk`` edge, which the test places in the cycle of its last ready sample
or in the next one. The test samples ``apb_psel`` at the falling edge of
``clk``, so its first sample is in the write's first cycle or in the one
after it. In the first case the rise window starts a cycle earlier than the
specification allows, and in the second the PREA window starts a cycle later
than it allows. This was found by reasoning.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test (``test_spec_phy_timing``)
     - What it drives and asserts
   * - ``test_latency_rewrite`` (6 rewrites)
     - On the reset set, a drain and then ``TPHY_WRLAT`` 14 to 9,
       ``TPHY_WRDATA`` 2 to 0, ``TRDDATA_EN`` 19 to 24 or ``TPHY_RDLAT``
       8 to 3 alone, or the pairs ``TPHY_WRLAT`` 9 with ``TPHY_WRDATA`` 6
       and ``TRDDATA_EN`` 13 with ``TPHY_RDLAT`` 14 (the read data clock
       unchanged), with the bounds programmed for the new values. Ports 0,
       3, 5 and 6 then write whole lines to fresh addresses, read them back
       and read unwritten lines. From the rewrite on, ``dfi_wrdata_en``,
       ``dfi_rddata_en`` and the written line on ``dfi_wrdata`` must come at
       exactly the clocks of the new values, with zero write data and mask
       on every other clock. The PHY model must run the new values, the
       read data must match and ``ERR`` must stay clear, so read data taken
       at the old clock ends in ``RD_MISSING``.
   * - ``test_ctrl_write_crossing``
     - On ``short_timing``, the first initialization and a second one while
       drained, in which ``dfi_init_start`` must rise in the window above,
       and a refused ``INIT_START`` that must not raise it. Then
       reconfigurations after a ``PART[2]`` write and an ``MR[1]`` write,
       with a read waiting on every port. The PREA must be at phase 0 in
       the window above, and no read may be accepted while drained or
       before the end cycle ``F`` (tRP after the PREA, or tMOD after the
       last MRS of a replay).

These rules are still not judged by the DFI checker, and you should read
the named tests as the only evidence for them:

* That the one RD or WR a requestor drains belongs to an access that
  started before the due cycle. The line checker judges it from a lower
  bound of the start, in ``test_spec_axi`` and
  ``test_refresh_eight_ports``, so an access whose earliest start lies
  before the due cycle but which started later is caught only by
  ``test_refresh_cases.test_drain_row_hit_after_due``.
* Age order across cycles, age order within a cycle where neither entry
  clock is known exactly, and the class of an access (the reference
  model tests).
* The cycle of the ``dfi_init_start`` rise after the ``CTRL`` write, two
  cycles after the write's core cycle. No port shows that cycle, so
  ``test_spec_phy_timing.test_ctrl_write_crossing`` checks the window the
  specification gives for it (Registers).
* Zero write data between bursts, checked only in
  ``test_refresh_cases.test_wrdata_zero_without_data`` and
  ``test_spec_phy_timing.test_latency_rewrite``.
* The cycle of a reconfiguration PREA, beyond the window of its ``CTRL``
  write. The scheduler unit testbench has no APB port, so there the checker
  does not judge this cycle at all and counts it in
  ``reconfig_prea_unjudged``.
* A refresh held while a second one falls due. With its default limit the
  checker reports any REF after the next due cycle, so a test of that case
  must pass a larger ``ref_limit_cyc``.
* When ``CTRL.TRAIN_EN`` is sampled during initialization.

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 20 40 20 20

   * - Corner case
     - Tests
     - Cover points
     - Checker
   * - Refresh falling due while a closed write waits
     - ``test_corner.test_refresh_due_with_closed_write_waiting`` (3 sets),
       ``test_sched.test_refresh_closed_write_waits``
     - ``c_ref_closed_write``, ``c_prea_after_drain``
     - DFI timing checker (drain rules), bound calculator, scoreboard,
       reference model in the unit test
   * - Four ACTs from four requestors inside one tFAW window
     - ``test_corner.test_four_acts_in_tfaw`` (3 sets),
       ``test_sched.test_faw_four_requestors``,
       ``test_arbiter.four_act_window``
     - ``c_four_act_faw``, ``c_act_at_faw``
     - DFI timing checker, arbiter model, reference model, SVA (rank
       timer)
   * - Read-to-write turnaround in one bank group
     - ``test_corner.test_read_write_turnaround_one_group`` (3 sets),
       ``test_sched.test_turnaround_same_group``,
       ``test_arbiter.read_to_write_one_group``,
       ``test_arbiter.write_to_read_wtr_long``
     - ``c_rd_wr_rtw``, ``c_wr_rd_wtr_l``
     - DFI timing checker, arbiter model, reference model
   * - A master holding RREADY low for thousands of cycles while the other
       ports' latencies stay unchanged
     - ``test_traffic.test_rready_stall_isolation`` (4,000 cycles),
       ``test_port.test_rready_held_low``
     - ``c_rready_low_1000``
     - The test's latency comparison of ports 1 to 7, scoreboard
   * - Reset under full traffic
     - ``test_reset.test_core_reset_under_traffic``,
       ``test_refresh_cases.test_core_reset_refresh_pending`` (3 sets), and
       the unit reset tests listed under Resets
     - ``c_core_reset_busy``, ``c_request_after_core_reset``
     - Scoreboard, DFI reset state checks, SVA

Note that ``test_corner.test_read_write_turnaround_one_group`` asserts the
number of turnarounds only. That each one keeps its spacing is judged by
the DFI timing checker, and that one happened at exactly tRTW is recorded
by ``c_rd_wr_rtw``, not asserted by the test.

Cover points
------------

The cover points sit in ``bfy_dmc_cover``, bound into ``bfy_dmc_top``. They
read only top-level ports and the issue bus ``u_sched.sched_issue``. The
timing values they compare against are a shadow of the accepted APB writes
to the timing registers, reset with the core. Clocks are DFI clocks (4c +
phase).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover point
     - Hit when
   * - ``c_act_p0`` to ``c_act_p3``, and likewise ``c_rd_``, ``c_wr_``,
       ``c_pre_``
     - That command is on DFI at that phase
   * - ``c_prea``, ``c_ref``, ``c_mrs``, ``c_zqcl``
     - That command is on DFI. These are placed at phase 0 only.
   * - ``c_act_rrd_s``, ``c_act_rrd_l``
     - An ACT follows the previous ACT by exactly tRRD_S in another bank
       group, or tRRD_L in the same one
   * - ``c_four_act_faw``
     - The fourth of four ACTs from four requestors falls within tFAW of
       the first
   * - ``c_act_at_faw``
     - An ACT falls exactly tFAW after the fourth ACT before it
   * - ``c_col_ccd_s``, ``c_col_ccd_l``
     - Two RDs or two WRs follow each other by exactly tCCD_S across bank
       groups, or tCCD_L within one
   * - ``c_rd_wr_rtw``
     - A WR follows a RD of the same bank group by exactly tRTW
   * - ``c_wr_rd_wtr_s``, ``c_wr_rd_wtr_l``
     - A RD follows a WR by exactly CWL + 4 + tWTR_S across bank groups,
       or CWL + 4 + tWTR_L within one
   * - ``c_act_at_trfc``
     - The first ACT after a REF falls exactly tRFC after it
   * - ``c_three_cmds``
     - Three commands are placed in one cycle
   * - ``c_ref_closed_write``
     - A requestor completed the W data of a write burst at least three
       cycles before a due cycle, a REF followed with no WR of that
       requestor in between, and its next WR came after the REF
   * - ``c_prea_after_drain``
     - A RD or WR was on DFI between the due cycle and the refresh PREA,
       so the PREA waited for the drain
   * - ``c_mrs_replay``
     - An MRS is on DFI after initialization, in a reconfiguration
   * - ``c_reinit``
     - A ZQCL is on DFI after a completed initialization
   * - ``c_rd_straddle``, ``c_wr_straddle``
     - A read data burst or a write data burst runs from phase 3 of one
       cycle into phase 0 of the next and did not start at phase 0
   * - ``c_rd_missing``, ``c_rd_stray``
     - Read data valid is low at a clock where a RD expects it, or high
       where none does, after initialization
   * - ``c_rd_before_init``
     - Read data valid is high before initialization has completed
   * - ``c_ar_fixed``, ``c_ar_incr``, ``c_ar_wrap``, ``c_ar_reserved``,
       and the ``c_aw_`` twins
     - An AR or AW of that burst type is accepted on any port
   * - ``c_ar_size1`` to ``c_ar_size16``, ``c_ar_size_over``, and the
       ``c_aw_`` twins
     - An AR or AW of that beat size, or above 16 bytes, is accepted
   * - ``c_wrap2`` to ``c_wrap16``, ``c_wrap_bad_len``
     - A WRAP burst of 2, 4, 8 or 16 beats, or of another length, is
       accepted
   * - ``c_incr_256``, ``c_exclusive``
     - A 256-beat INCR burst, or an exclusive access, is accepted
   * - ``c_eight_reads``, ``c_eight_writes``
     - A port holds 8 read bursts, or 8 write bursts, outstanding
   * - ``c_r_slverr``, ``c_r_decerr``, ``c_b_slverr``, ``c_b_decerr``
     - An R beat or a B response with that code is taken
   * - ``c_rready_low_1000``, ``c_bready_low_1000``
     - A port holds RVALID, or BVALID, for 1,000 cycles with its master's
       ready low
   * - ``c_core_reset_busy``
     - ``rst_n`` is asserted while at least four ports have bursts
       outstanding
   * - ``c_request_after_core_reset``
     - An AR or AW is presented in the two cycles after the first edge
       that follows a core reset
   * - ``c_apb_reset_busy``, ``c_apb_after_apb_reset``
     - ``presetn`` is asserted during an APB transfer, or a transfer is
       set up in the two ``pclk`` cycles after the first edge that follows
       an APB reset
   * - ``c_apb_in_core_reset``
     - An APB transfer completes with PSLVERR while the core is in reset
   * - ``c_drain_busy``
     - ``CTRL.DRAIN_REQ`` is written while a port has bursts outstanding
   * - ``c_part_write``, ``c_part_refused``, ``c_init_refused``
     - A ``PART`` write is accepted, a ``PART`` write ends with PSLVERR,
       or an ``INIT_START`` write ends with PSLVERR
   * - ``c_irq_rise``
     - ``irq`` rises

The cover module takes T0 as the cycle after ``dfi_train_done`` is first
seen high, and refresh k as due in the first cycle c with 4c >= 4 T0 + k
tREFI, as the interface specification defines them. It does not model the
T0 of an initialization without training. Every top-level test trains, but
note that in a run with ``CTRL.TRAIN_EN`` clear the points that need T0
(``c_ref_closed_write``, ``c_prea_after_drain``, ``c_mrs_replay``,
``c_rd_missing``, ``c_rd_stray``) can never be hit and ``c_rd_before_init``
counts every read data clock.

Results
-------

The figures below were measured by ``make test coverage`` in ``.ci/run``
on today's tree, from a clean clone on 6 CPUs with no other build running.
Every unit runner and every top-level test job passed, and every runner's
stamp matched the sources.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit (files)
     - Line points
     - Branch points
   * - Common wrappers (``rtl/common``)
     - 8 of 8
     - 24 of 24
   * - Scheduler (``rtl/sched``)
     - 174 of 174
     - 210 of 210
   * - AXI port and address mapper (``rtl/port``)
     - 72 of 72
     - 106 of 106
   * - Data paths (``rtl/datapath``)
     - 49 of 49
     - 64 of 64
   * - Latency monitor (``rtl/mon``)
     - 13 of 13
     - 46 of 46
   * - APB bridge and register file (``rtl/regs``)
     - 162 of 162
     - 78 of 78
   * - Total
     - 478 of 478 (100.0%)
     - 528 of 528 (100.0%)

All 85 cover points were hit, and the line and branch targets are met. The
unit runners took 192 s and the top level 366 s with its C++ build. The
report itself took 4 s.

The exclusions in ``dv/coverage_exclusions.txt`` remove 8 line points:
the constant function ``part_reset`` of ``bfy_regs``, which runs only at
elaboration, the default arms of four ``bfy_regs`` cases whose selector
cannot take another value, and the NOP and default arms of the DFI encoder
in ``bfy_arbiter``, which a valid issue never reaches. No cover point is
excluded.

Gaps and weaknesses
-------------------

Branch points reached by the saturation and refresh queue tests. Coverage
runs of two unit runners alone (``python3 scripts/coverage.py --runner
datapath`` and ``--runner refresh``, no make target) and a second run of the
older tests alone on the same builds show where they come from. The three
of ``bfy_lat_mon`` (head age held at its maximum, a latency saturated to 16
bits, ``VIOL_CNT`` saturating) are reached only by the ``test_lat_mon``
saturation cases. The REF in the due cycle of the next refresh is already
reached by ``test_refresh.test_queued_refresh_delay``. The empty arm for a
refresh falling due while two are owed is reached by
``test_refresh.test_refresh_due_with_two_owed`` and
``test_refresh.test_refresh_delay_saturates`` in the build without the
checker, and by ``test_refresh.test_queue_bound_at_third_due`` in the cycle
of its stop. The due-to-REF delay saturating at its maximum (a ``?:`` at
line 161 of ``bfy_refresh``) is reached only by
``test_refresh.test_refresh_delay_saturates``.

Findings of the saturation and refresh queue tests.

* ``test_lat_mon.monitor_oldest_after_age_saturation`` failed. A read that
  waited more than 131,071 cycles behind an older read of its requestor was
  not counted in the cycle in which it became the oldest, and its
  ``MAXLAT`` read 209 (131,281 cycles less 2^17) instead of the saturated
  65,535. The monitor now keeps an age count per waiting entry, and the
  test passes (design review F5).
* ``test_spec_monitor.test_irq_with_first_excess`` failed. ``VIOL`` changed
  3 cycles after the first excess, a cycle after ``VIOL_CNT``, and ``irq``
  rose a cycle after that. The monitor now sets ``VIOL`` with the count,
  the specification gives the ``irq`` timing (Interrupt), and the test
  passes (design review F6).
* A refresh that falls due while two earlier ones wait for their REF is a
  configuration error under the specification, which ``a_queue_bound``
  reports. ``test_refresh.test_refresh_due_with_two_owed`` and
  ``test_refresh.test_refresh_delay_saturates`` pass in the build without
  the checker, and ``test_refresh.test_queue_bound_at_third_due`` passes
  under it (see Refresh configuration errors).
* A REF on DFI in the due cycle of another refresh counts first (Refresh).
  ``test_refresh.test_ref_in_due_cycle_with_one_owed`` takes the REF as
  placed first, so the refresh falling due waits and is served, and the
  design agrees.
* ``REF_MAX`` is now called saturating in the register table, like
  ``MAXLAT`` and ``VIOL_CNT``. ``test_refresh.test_refresh_delay_saturates``
  expects the engine's 16-bit delay output to saturate at 65,535, and it
  does. A delay saturated this way is not over ``REF_LIMIT`` at its reset
  value 0xFFFF, so ``ERR.REF_LATE`` would stay clear for a refresh more
  than 65,535 cycles late. This was found by reasoning. Only the
  configuration error above makes a refresh that late. The refresh harness
  has no ``REF_LIMIT`` input and no ``ERR`` output (the engine passes only
  the delay and the REF pulse to the monitor), so its tests cannot show the
  case, and no other test reaches it.

Weaknesses found while the cover points were brought up:

* ``test_reset.test_apb_reset_mid_transfer`` asserts ``presetn`` before any
  ``pclk`` edge has sampled its transfer, so the bridge never sees the
  write that its log calls interrupted in the access phase.
  ``c_apb_reset_busy`` stayed at zero until
  ``test_cover_reset.test_apb_reset_in_access_phase`` was added, which
  resets 0 to 5 cycles into the access phase.
* ``test_corner.test_read_write_turnaround_one_group`` asserts only the
  number of turnarounds (see above).
* Several cover points approximate their case from the pins.
  ``c_ref_closed_write`` marks a write as waiting from three cycles after
  its last W beat until its requestor's next WR, so a second write of the
  same requestor is not followed. ``c_core_reset_busy`` counts AXI bursts
  outstanding, not DRAM commands in flight.

A refresh that falls due in cycle ``S + 2`` or later of a reconfiguration
waits for its end ``F`` and can stay pending longer than ``P``. The ports
open only in ``F``, so an access that meets this refresh sees it like one
that falls due at its own start with nothing to drain, and only the shorter
time to the next refresh is new. The bound calculator therefore takes the
largest supported bound as ``tREFI`` div 4 less the larger of ``P`` and
``P_R`` (Refresh), where ``P_R`` comes from ``reconfiguration_pending_cycles``.
That a refresh held this way delays an access no more than the analysis
allows was found by reasoning and is not proved. ``P_R`` is an upper bound,
because it takes the reconfiguration PREA as waiting for a command in cycle
``S - 1`` and seven MRS, while a drained controller has no command that late
and a replay with ``CTRL.TRAIN_EN`` set writes six. For the three standard
sets ``P_R`` stays below ``P``, so no bound and no refusal of these sets
changed, which the model tests of ``make test`` confirm.

``test_reconfiguration_refresh_bound.test_refresh_waits_for_replay`` drives
the case on ``short_timing`` with only requestors 0 and 1 owning banks,
where the calculator gives 24 cycles for ``P`` and 33 for ``P_R``, which
the test logs and requires in that order. It releases an MRS replay so
that a refresh falls due in ``S + 2`` to ``S + 5``, with reads and writes
waiting on both ports, and requires the refresh PREA in ``F + 3``, a pending time above
``P`` and at most ``P_R``, no request taken between the drain and ``F``, at
least one taken between ``F`` and the refresh's pending end, and no
violation in ``VIOL`` through two more refreshes. The DFI checker judges a
refresh held by a reconfiguration against ``reconfig_pending_limit_cyc``
when a test sets it, and every other refresh against
``pending_limit_cyc`` (``test_dfi_checker.test_reconfiguration_pending_limit``).
The test aims the release with the start cycle read from the refresh
engine, as ``test_reseq_refresh_timing`` does, and judges from DFI and the
ports alone.

Its last run, with ``python3 dv/run_tests.py --no-unit -j 1 -k
test_reconfiguration_refresh_bound`` (``make test`` runs it with the rest),
passed in 8,799 cycles. The refresh fell due in ``S + 3`` at the first try,
the replay ended 9 cycles after the due cycle, the refresh PREA was in
``F + 3`` and the refresh stayed pending for 29 cycles, and 8 requests were
taken between ``F`` and its pending end. An earlier version of the test,
which accepted ``S + 2`` to ``S + 4`` only, needed four tries.

The top-level set ``write_latency_max`` keeps the rule of Write data. It
has ``CWL`` 20, the largest that MR2 encodes, with MR2 to match,
``tphy_wrlat`` 8 and ``tphy_wrdata`` 12, so the write data delay equals
``CWL``, and ``tRTW`` 7 (``CL`` + 4 + 2 - ``CWL``).
``test_write_path.test_write_buffer_full``,
``test_write_path.test_core_reset_with_write_data_due`` and
``test_spec_axi.test_error_beats_wait_on_full_buffer`` run on it. Because
of the rule, the field maxima of ``tphy_wrlat`` and ``tphy_wrdata`` (63 and
15) are tested only in the data path unit testbench
(``test_wdata_path.write_field_maxima_stream``) and, as a hand-made stream,
in ``test_phy_model.test_write_data_at_dfi_latency_with_cwl_above_mr2``.
``test_core_reset_with_write_data_due`` resets with two WRs whose data is
at least 2 cycles ahead, because a delay of 20 clocks leaves at most 5.
In their last runs with ``python3 dv/run_tests.py --no-unit -j 1``, the
three tests passed on this set in 22,465, 13,169 and 7,942 cycles, and
``test_write_buffer_full`` on ``write_latency_min`` in 22,784.

``ERR.REF_LATE``, a second refresh falling due while one is pending, and
initialization with ``CTRL.TRAIN_EN`` clear are tested at the top level by
``test_spec_dfi`` (see DFI timing, initialization and refresh). The power-up test at
the reset values (``test_reset_values``) runs outside CI, and
``make coverage`` does not run it. Coverage from a failing test would
still count, and ``make test`` reports the failure.

Weaknesses found when the ``test_spec`` modules, the line checker, the
newest DFI checker rules and ``scripts/netlist_check.py`` were read in
full, and still open:

* The DFI checker accepts a reconfiguration PREA and MRS replay that no
  test armed, and only ``test_spec_dfi`` arms them. A replay after a write
  that must not start one is therefore caught only where a test looks for
  its absence, which ``test_reconfiguration_replay`` and
  ``test_writes_while_running`` now do for ``tRCD``, ``tRAS``, ``tFAW``,
  ``TPHY_RDLAT`` and ``TIMING[20]``. The other timing and DFI timing
  registers are not each tried.
* The age order rule within a cycle applies only where the later command's
  entry clock is known exactly, so the sixth probe still passes 5 of its 7
  top-level runs. The arbiter unit test ``age_order_of_three_kinds`` fails
  on it in every run (see Probes of these tests). The top-level runs were
  not repeated.
* ``test_spec_regs`` does not read ``PART`` back after a write refused for
  its strobes, because ``PART`` stays outside the loop over writable
  registers, and the drain-only writes it makes while drained carry the
  register's own value, so an accepted write that is dropped goes unseen.
  ``STATUS`` reads within 12 cycles of a pending-time edge are not judged,
  and ``irq`` is sampled 8 cycles after the change that should move it.
  The specification gives no figure for either delay.
* ``scripts/netlist_check.py`` holds every input at zero, so its
  known-output check sees the closed state only, for 200 cycles after
  reset. The check now also requires ``dfi_wrdata`` and ``dfi_wrdata_mask``
  to be zero, and the script fails before any simulation when the hashes
  that ``make synth`` records beside the netlist (``rtl_sources.sha256``,
  the file list ``rtl/bfy_dmc.f`` and every file in it) are missing or
  differ from the tree's. These changes were tried on a generated bench
  around a stand-in top and on a results folder written by a stand-in for
  the flow, not on a synthesized netlist. ``make netlist`` has not been run
  since, so the netlist row of the README's results predates them.
