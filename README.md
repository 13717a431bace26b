# Butterfly-DMC

Butterfly-DMC is a predictable DDR4 memory controller. It serves eight AXI4
requestors on one 64-bit DDR4-2933 rank through a DFI 1:4 interface, gives
every requestor private banks with an open-row policy, and checks every
access against a worst-case latency bound that software programs per
requestor and class.

```
 axi0..axi7 ─► bfy_axi_port ─► bfy_addr_map ─┐ line accesses
   (x8)          ▲     ▲                      ▼
                 │     │        ┌──────────── bfy_sched ────────────┐
                 │     │        │ bfy_cmd_gen x8 ─► bfy_arbiter ─────┼─► DFI command
                 │     │        │ bfy_bank_timer x16, bfy_rank_timer │
                 │     │        │ bfy_refresh (init, refresh, MRS)   │
                 │     │        └───────────────┬────────────────────┘
                 │     │                        │ issue bus
                 │     └── bfy_rdata_path ◄─────┼──── dfi_rddata
                 └──────── bfy_wdata_path ◄─────┼───► dfi_wrdata
                                                ▼
                                          bfy_lat_mon ─► irq
 apb ─► bfy_apb_bridge ══ CDC ══► bfy_regs ─► configuration
```

## Features

- Eight AXI4 slave ports with 128-bit data, 8 reads and 8 writes outstanding
  each, INCR and WRAP bursts, narrow and unaligned transfers, split into
  64-byte BL8 accesses, with a read-return buffer per port.
- Private bank partitioning through a checked partition table, and an
  open-row policy per requestor.
- A global FIFO arbiter that places at most one ACT, one RD or WR and one
  PRE per controller cycle, each in the DFI phase at which it first becomes
  legal, with same-type age order.
- Programmable timing trackers for every DDR4 constraint the analysis uses,
  including bank groups and tFAW.
- DDR4 power-up, mode-register and training handshake sequence, all-bank
  refresh with a bounded drain, and mode-register replay after
  reconfiguration.
- A latency monitor with 32 programmable bounds, in-flight violation
  detection, maxima, counters and an interrupt.
- An APB4 register port in its own clock domain, with a C register header
  in `sw/include/bfy_dmc_regs.h`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, registers and behaviour, enough to verify from |
| `doc/architecture.rst` | Microarchitecture and unit boundaries |
| `doc/design_review.rst` | Review cases, fixes and the tests that cover them |
| `doc/formal.rst` | SymbiYosys proofs of the scheduler |
| `doc/models.rst` | Murphi models of the FIFO protocol and the arbitration pipeline |
| `doc/test_plan.rst` | Verification plan and cover points |
| `doc/implementation.rst` | Synthesis and layout results |
| `dv/known_issues.txt` | Known issues: failing tests, missed targets, missing features |

## Build and test

The test command, which CI runs after installing its packages, is

```
make -k lint elab test coverage formal mutants
```

With `-k` every check runs even after an earlier one has failed, and the
command fails when any of them does.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint/` |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets, and on a path through `bfy_sched` from an input to an output that meets no flop |
| `make test` | Unit testbenches and the top-level cocotb suite on Verilator, with the environment's and the model's pytest suites |
| `make coverage` | Line and branch coverage and the test plan's cover points, over the unit and top-level testbenches |
| `make formal` | SymbiYosys proofs on the scheduler at two requestors and four banks, with their simulation run |
| `make mutants` | Every row of `dv/mutants/mutants.tsv`, each against its catching test or its eqy proof |
| `make mutants-ci` | The rows marked for CI only, for a quicker check |
| `make model` | Murphi models (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full design on ASAP7, timed at WC and BC (outside CI) |
| `make pnr` | OpenROAD flow layout of every unit on ASAP7, one unit at a time (outside CI) |
| `make netlist` | Icarus from unknown values on the `make synth` netlist, then `test_smoke` on the same netlist, both in Icarus with the platform's cell models (outside CI) |

When `test` and `coverage` are given in one call, `make test` builds the
RTL testbenches with coverage into `build/cov`, and `make coverage` only
merges and checks that data. Every runner leaves a stamp with a hash of
`rtl/`, `dv/` and `scripts/`, and `make coverage` fails when a runner's
stamp or data is missing, incomplete or from other sources. On its own,
`make coverage` runs every testbench with coverage first. Put `test` before
`coverage` on the command line.

Every runner sizes its worker pool from `nproc`, so a run under `taskset`
or in a container with fewer CPUs uses only those.

`.ci/run` was timed from a clean clone with an empty HOME. On the final
tree, on 6 CPUs with no other build running, the whole run took 1,598 s,
split as below. A run of the same tests on 6 CPUs shared with a unit layout
and the netlist check took 1,777 s. On 2 CPUs (`taskset -c 0,1`) an earlier
tree without the specification tests took 3,077 s in full.

| Target, 6 CPUs | Time |
|---|---|
| Package installation, `make lint` and `make elab` | 36 s |
| `make test`, unit runners built with coverage | 192 s |
| `make test`, model and environment pytest suites | 430 s |
| `make test`, top level with its build | 366 s |
| `make coverage`, from the test data | 4 s |
| `make formal` | 85 s |
| `make mutants`, 30 rows with 4 eqy proofs | 485 s |

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy,
Yices, Python 3.11 and the packages in `dv/requirements.txt`. `.ci/run`
installs the system and Python packages and fails when one of the
preinstalled tools is missing. `python3 dv/run_tests.py --long` also runs
the initialization with the power-up waits at their reset values, which
takes about 263,000 cycles and stays outside CI. `make model` needs the
Debian package `rumur`, and `make synth`, `make pnr` and `make netlist` need
the OpenROAD flow scripts (`FLOW_HOME`) and Icarus Verilog 13.

The design is laid out unit by unit. The full design is far above 40,000
cells (one AXI port alone synthesizes to about 60,000), which is past the
size that the flow can place and route in one piece within the memory and
time of a build machine. `make synth` therefore synthesizes and times the
full design as a whole, and `make pnr` takes each unit through layout on its
own with the same configuration and constraints. `doc/implementation.rst`
describes the flow and its results.

## Measured results

Each figure names the target that measured it. Misses and unmeasured figures
are also listed in `dv/known_issues.txt`.

| Item | Target | Measured | Make target |
|---|---|---|---|
| Latency bound, 8 requestors, 50% row hits, 20% writes, random and adversarial | no access over its class bound | no violation counted, every `MAXLAT` within its bound | `make test` (`test_model_bounds`) |
| Tightness of the closed-write bound, worst constructed pattern, each requestor | at least 90% | requestors 0 to 7: 90.6%, 93.4%, 90.7%, 90.2%, 91.7%, 92.0%, 91.7%, 90.1% (203 of 224 to 246 of 273 cycles, reset parameter set) | `make test` (`test_closed_write_tightness`) |
| Data-bus utilization, all ports streaming row-hit reads, reset partition | at least 60% | 72.9% | `make test` (`test_row_hit_read_utilization`) |
| Clock, ASAP7 slow corner | 366.7 MHz (2,727 ps) | full design +763.5 ps WC setup and +35.9 ps WC hold after synthesis (573,500 cells); AXI port, read data path, write data path, register file, APB bridge and latency monitor routed with no negative slack at WC and BC (write data path +44.3 ps WC setup, port +113.5 ps); scheduler routed at -4.9 ps WC setup on an input path (listed) | `make synth`; `syn/run_flow.sh pnr` (part of `make pnr`) |
| RTL line coverage | 90% | 100.0% (478 of 478 points) | `make test coverage` |
| RTL branch coverage | 90% | 100.0% (528 of 528 points) | `make test coverage` |
| Test plan cover points | all | 85 of 85 | `make test coverage` |
| Scheduler proofs, two requestors and four banks | timing legality and bounded progress proved | 15 of 15 proof tasks pass with no depth limit, progress bound 300 cycles from generator entry, and the 4 simulation runs of the same properties pass | `make formal` |
| Synthesized netlist of the full design | leaves reset with every control output known from unknown values, and passes one top-level test | pass: 51 control outputs known in 208 cycles, `test_smoke.test_bringup_two_ports` passes in 7,839 cycles (Icarus, 573,500 cells) | `make netlist` |
| Murphi models | no error, under 5 minutes | both pass, 756,917 and 392,093 states in 43 s and 30 s | `make model` |
| Mutants | every one caught or proved equivalent, at most two waived | 30 rows: 26 caught by tests, 4 proved equivalent with eqy (rows 16, 18, 21 and 25), none waived | `make mutants` |

## Known issues

`dv/known_issues.txt` is the one list of failing tests, missed targets and
features not yet built, with the reason for each. The open item is the
layout. `make pnr` has routed every unit on today's RTL, and six of the
seven pass, while the scheduler misses WC setup by 4.9 ps on an input path
that is false in the unit and does not exist in the full design.
