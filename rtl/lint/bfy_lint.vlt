`verilator_config

// Checkers sample the asynchronous reset synchronously in disable iff.
lint_off -rule SYNCASYNCNET

// The shared package serves every build, and no one build uses all of it.
lint_off -rule UNUSEDPARAM -file "*/bfy_pkg.sv"
