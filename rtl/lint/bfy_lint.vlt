`verilator_config

// Checkers sample the resets at the clock, in properties and in disable iff.
// The file lists give paths from the repository root, so the pattern has no
// slash in front of rtl.
lint_off -rule SYNCASYNCNET -file "*rtl/sva/*.sv"

// Each reset synchronizer shifts its chain in one vector (stage_q), and the
// last bit of that vector is the asynchronous reset of the flops it serves.
// The lint takes the vector as one net. The chain is cleared by its own input,
// its lower bits feed only the next bit, and its output is used only as a
// reset. The controller and the NoC top hold the same three synchronizers.
lint_off -rule SYNCASYNCNET -file "*/bfy_reset_sync.sv" -match "Signal flopped as both synchronous and async: 'bfy_*_top.u_core_reset_sync.stage_q'"
lint_off -rule SYNCASYNCNET -file "*/bfy_reset_sync.sv" -match "Signal flopped as both synchronous and async: 'bfy_*_top.u_apb_bridge.u_core_reset_sync.stage_q'"

// The synchronized APB reset (apb_rst_n) is also data in bfy_apb_bridge,
// where it gates apb_launch and the request toggle enable, so that a presetn
// assertion drops a launch before the toggle flips. It is a flop output
// released on a pclk edge, so it is glitch-free and timed like any pclk
// signal. Its assertion is asynchronous but only turns the launch off, and it
// stays low until the second pclk edge after presetn is released. A flop that
// catches the assertion near an edge therefore settles before its value is
// used, and the core reads the toggle only through bfy_sync.
lint_off -rule SYNCASYNCNET -file "*/bfy_reset_sync.sv" -match "Signal flopped as both synchronous and async: 'bfy_*_top.u_apb_bridge.u_apb_reset_sync.stage_q'"

// The shared package serves every build, and no one build uses all of it.
lint_off -rule UNUSEDPARAM -file "*/bfy_pkg.sv"
