Butterfly NoC implementation
============================

The Butterfly NoC is implemented with the controller's flow: the stock
OpenROAD flow scripts on ASAP7 at 366.7 MHz (``clk`` at 2,727 ps), one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``). A NoC unit's own file in ``syn/units/`` sets only
its parameters and its core utilization. The configuration reads the NoC's
shipped file list ``rtl/bfy_noc.f`` for every unit whose name begins with
``bfy_noc_`` and the controller's ``rtl/bfy_dmc.f`` for every other unit, so
the controller's units build as before.

Running the checks
------------------

You run every command from the repository root. Verilator lints the NoC
with and without its checkers, at the 4 by 3 mesh and at the 2 by 2 mesh of
the proofs::

  verilator --lint-only -Wall --assert rtl/lint/bfy_lint.vlt rtl/lint/bfy_noc_lint.vlt \
    -f rtl/bfy_noc.f -f rtl/bfy_noc_sva.f --top-module bfy_noc_top
  verilator --lint-only -Wall rtl/lint/bfy_lint.vlt rtl/lint/bfy_noc_lint.vlt \
    -f rtl/bfy_noc.f --top-module bfy_noc_top
  verilator --lint-only -Wall --assert -GNX_P=2 -GNY_P=2 rtl/lint/bfy_lint.vlt \
    rtl/lint/bfy_noc_lint.vlt -f rtl/bfy_noc.f -f rtl/bfy_noc_sva.f --top-module bfy_noc_top

slang lints the same builds::

  slang -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-package-typedef \
    --top bfy_noc_top -f rtl/bfy_noc.f -f rtl/bfy_noc_sva.f
  slang -Weverything -Werror -Wno-unused-package-parameter -Wno-unused-package-typedef \
    -G NX_P=2 -G NY_P=2 --top bfy_noc_top -f rtl/bfy_noc.f -f rtl/bfy_noc_sva.f

Yosys elaborates ``bfy_noc_top`` at both mesh sizes and fails on a latch, a
logic loop, or an undriven or multiply driven net. The script writes its
latch lists into ``build/elab``, which must exist::

  mkdir -p build/elab
  TMPDIR=/tmp yosys -q -l build/elab/noc_elab.log syn/noc_elab.ys

The smoke test builds the top in Verilator with every checker and runs in
``build/noc_top``::

  python3 dv/noc/run_noc_smoke.py

Synthesis needs the OpenROAD flow scripts, with ``FLOW_HOME`` pointing to
their ``flow`` folder. It synthesizes and times one unit at the WC and BC
corners, writes one folder per unit under ``BUILD_DIR``, and fails on a
negative slack or an incomplete report::

  BUILD_DIR=$PWD/build/noc_syn bash syn/run_flow.sh synth bfy_noc_router

The smoke test (``dv/noc/tests/test_noc_smoke.py``) writes one 64-byte line
from requestor 0 to channel 0 and reads it back, checks the line in the
memory behind master port 0 at the address with the channel bits removed,
and reads ``ID`` and ``STATUS`` over APB. Its testbench wrapper
(``dv/noc/tb/bfy_noc_tb.sv``) shows every requestor port as ``g_req[q]`` and
every master port as ``g_mem[k]``, each with flat ``axi_*`` names, so that an
AXI model attaches to any of them.

Unit configurations
-------------------

A unit with parameters is synthesized in its largest or busiest form.

======================== ============================================ ==================================
Unit                     Parameters                                   Form
======================== ============================================ ==================================
``bfy_noc_router``       ``X_P 1 Y_P 1``                              Centre router, all five ports used
``bfy_noc_inject``       ``NODE_P 5 CONN_P 8 SUBS_P 2 RSUBS_P 3``     Memory node, eight connections
``bfy_noc_eject``        ``NODE_P 5``                                 Memory node
``bfy_noc_ni_req``       ``REQ_P 1``                                  Requestor 1
``bfy_noc_ni_mem``       ``CH_P 1``                                   Channel 1, eight masters
``bfy_noc_check``        defaults                                     4 by 3 mesh
``bfy_noc_regs``         defaults                                     4 by 3 mesh
``bfy_noc_top``          defaults                                     4 by 3 mesh
======================== ============================================ ==================================

A unit's ports take the controller's boundary budgets (30% of the period on
each side, see the *Butterfly-DMC implementation* document, section
Constraints), and no NoC unit has a feed-through bound of its own. Two units
have paths from an input port to an output port by design, and they carry
the worst paths of their units. In ``bfy_noc_regs`` the accepted start
reaches ``regs_check_start`` in the cycle of the write, because the checker
must be busy from the next cycle. In ``bfy_noc_inject`` the period input
reaches the pop outputs. Inside ``bfy_noc_top`` both paths start and end at
flops, so they have a whole cycle.

Results
-------

The figures below were measured with ``syn/run_flow.sh synth <unit>``, one
unit at a time (``make synth`` runs the same command for every NoC unit).
Cells and area are the synthesis figures (``synth_stat.txt``), before
buffering, clock tree and fill. Slack is in ps. The router, inject, eject
and checker were measured on the RTL of their first commit, which is
unchanged since, and the two network interfaces and the register file on
today's RTL.

======================== ======= ======= ======== ======= ======== =======
Unit                     Cells   Area    WC setup WC hold BC setup BC hold
                                 (um2)
======================== ======= ======= ======== ======= ======== =======
``bfy_noc_router``       21,405  3,132   1,481.3  87.3    1,703.3  44.2
``bfy_noc_inject``       11,785  1,567   485.2    79.5    803.4    37.0
``bfy_noc_eject``        603     44      991.2    79.5    1,042.8  64.4
``bfy_noc_check``        14,377  1,879   1,188.2  75.7    1,568.2  37.2
``bfy_noc_regs``         33,374  4,247   496.8    54.7    807.1    36.9
``bfy_noc_ni_req``       88,631  12,411  452.7    52.0    782.8    37.2
``bfy_noc_ni_mem``       172,345 23,821  803.2    79.5    952.4    37.0
======================== ======= ======= ======== ======= ======== =======

Every unit meets setup and hold at both corners before placement. The first
synthesis of the two network interfaces failed setup by 4,543.2 ps
(``bfy_noc_ni_req``) and 2,853.1 ps (``bfy_noc_ni_mem``) at WC, on paths
from the core reset input ``rst_n``, which both units used as logic to hold
their AXI ready outputs low in reset. Before placement that net is one
unbuffered net with 1,893 and 1,282 loads. The ready outputs now open from
a flop one cycle after reset, as the interface specification (Resets)
states, and the reset reaches only reset pins.

Not yet run
-----------

``bfy_noc_top`` has not been synthesized. One run was started and stopped
by hand after 19 minutes, while Yosys was still in technology mapping,
because the machine's memory was needed by another layout and the run could
not have finished in the time left. From the units above the full NoC comes
to about 1.7 million cells before buffering.

No NoC unit has been laid out, so there are no placement, routing, DRC or
post-layout timing figures. ``syn/run_flow.sh pnr`` lays out only the
controller's units, and its feed-through lists cover only those units, so
none exists for a NoC unit.
