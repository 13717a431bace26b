`verilator_config

// The NoC top has the controller's three reset synchronizers, waived in
// bfy_lint.vlt with their reasons, under its own hierarchy.
lint_off -rule SYNCASYNCNET -file "*/bfy_reset_sync.sv" -match "Signal flopped as both synchronous and async: 'bfy_noc_top.u_core_reset_sync.stage_q'"
lint_off -rule SYNCASYNCNET -file "*/bfy_reset_sync.sv" -match "Signal flopped as both synchronous and async: 'bfy_noc_top.u_apb_bridge.u_core_reset_sync.stage_q'"
lint_off -rule SYNCASYNCNET -file "*/bfy_reset_sync.sv" -match "Signal flopped as both synchronous and async: 'bfy_noc_top.u_apb_bridge.u_apb_reset_sync.stage_q'"

// The NoC package serves every NoC build, and no one build uses all of it.
lint_off -rule UNUSEDPARAM -file "*/bfy_noc_pkg.sv"

// The payload functions take the low bits of the payload field on purpose,
// because each payload kind is placed at bit 0 of that field.
lint_off -rule UNUSEDSIGNAL -file "*/bfy_noc_pkg.sv" -match "*of function variable are not used: 'payload'*"
