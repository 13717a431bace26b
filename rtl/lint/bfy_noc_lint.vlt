`verilator_config

// The NoC package serves every NoC build, and no one build uses all of it.
lint_off -rule UNUSEDPARAM -file "*/bfy_noc_pkg.sv"

// The payload functions take the low bits of the payload field on purpose,
// because each payload kind is placed at bit 0 of that field.
lint_off -rule UNUSEDSIGNAL -file "*/bfy_noc_pkg.sv" -match "*of function variable are not used: 'payload'*"
