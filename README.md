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
make lint elab test mutants-ci
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every shipped build, waivers in `rtl/lint/` |
| `make elab` | Yosys elaboration, failing on latches, loops, undriven or multiply driven nets, and on a path through `bfy_sched` from an input to an output that meets no flop |
| `make test` | Unit testbenches and the top-level cocotb suite on Verilator, with the environment's and the model's pytest suites |
| `make mutants-ci` | The mutant rows marked for CI in `dv/mutants/mutants.tsv`, each against its catching test |
| `make mutants` | Every mutant row, including the equivalence proofs with eqy (outside CI) |
| `make coverage` | Line and branch coverage and the test plan's cover points (outside CI, see known issues) |
| `make formal` | SymbiYosys proofs on the scheduler at two requestors and four banks (outside CI) |
| `make model` | Murphi models (outside CI) |
| `make synth` | OpenROAD flow synthesis of the full design on ASAP7, timed at WC and BC (outside CI) |
| `make pnr` | OpenROAD flow layout of every unit on ASAP7, one unit at a time (outside CI) |

You need Verilator 5.052, slang, Yosys with `read_slang`, Python 3.11 and the
packages in `dv/requirements.txt`. `.ci/run` installs the Python packages and
checks the tools. `python3 dv/run_tests.py --long` also runs the
initialization with the power-up waits at their reset values, which takes
about 263,000 cycles and stays outside CI.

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
| Tightness of the closed-write bound, worst constructed pattern | at least 90% | not measured since write staging was removed (listed); 91.2% (207 of 227 cycles, requestor 0, reset parameter set) before, and 199 of 227 cycles (87.7%) against a working copy of the reference model without the staging rule, with the bound calculator not yet updated | `make test` (`test_closed_write_tightness`) |
| Data-bus utilization, all ports streaming row-hit reads, reset partition | at least 60% | 72.9% | `make test` (`test_row_hit_read_utilization`) |
| Clock, ASAP7 slow corner | 366.7 MHz (2,727 ps) | full design +732.3 ps WC setup after synthesis (timing step run again on the same netlist, see known issues); read data path, register file and APB bridge routed with no negative slack at WC and BC; four units not routed | `make synth`; `syn/run_flow.sh pnr` (part of `make pnr`) |
| RTL line coverage | 90% | 89.9% (425 of 473 points) | `make coverage` |
| RTL branch coverage | 90% | 98.8% (494 of 500 points) | `make coverage` |
| Test plan cover points | all | 85 of 85 | `make coverage` |
| Murphi models | no error, under 5 minutes | both pass, 756,917 and 392,093 states in 62 s and 50 s | `make model` |
| Mutants | every one caught or proved equivalent, at most two waived | 30 rows: 24 caught by tests, 3 proved equivalent with eqy, 3 surviving (listed) | `make mutants-ci`, `make mutants` |

## Known issues

`dv/known_issues.txt` is the one list of failing tests, missed targets and
features not yet built, with the reason for each. The main open items are
the unproved bounded progress in `make formal`, the layout
(`make pnr` has routed three of seven units on today's RTL), the full-design
synthesis, the netlist check, the line coverage figure, three surviving
mutants and the area of the write data path's in-flight line queue.
