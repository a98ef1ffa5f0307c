`verilator_config
// Shared constants: a build does not use every one
lint_off -rule UNUSEDPARAM -file "*lmg_pkg.sv"
// Assertions sample the asynchronous resets in their disable iff clauses
lint_off -rule SYNCASYNCNET
// PPROT carries no meaning for this slave
lint_off -rule UNUSEDSIGNAL -file "*lmg_apb_bridge.sv" -match "*apb_req*"
// Flit field helpers take a whole flit and read one field of it
lint_off -rule UNUSEDSIGNAL -file "*lmg_pkg.sv" -match "*flit*"
