`verilator_config
// Shared constants: a build does not use every one
lint_off -rule UNUSEDPARAM -file "*lmg_pkg.sv"
// Assertions sample the asynchronous resets in their disable iff clauses
lint_off -rule SYNCASYNCNET
// PPROT carries no meaning for this slave
lint_off -rule UNUSEDSIGNAL -file "*lmg_apb_bridge.sv" -match "*apb_req*"
// Flit field helpers take a whole flit and read one field of it
lint_off -rule UNUSEDSIGNAL -file "*lmg_pkg.sv" -match "*flit*"
// Outputs that a unit drives only in its other mode are left open
lint_off -rule PINCONNECTEMPTY -file "*lmg_port.sv"
// Engine and security signals have no reader in builds without those units
lint_off -rule UNUSEDSIGNAL -file "*lmg_tile.sv" -match "*red_reg_req*"
lint_off -rule UNUSEDSIGNAL -file "*lmg_tile.sv" -match "*result_ready*"
lint_off -rule UNUSEDSIGNAL -file "*lmg_tile.sv" -match "*red_granules*"
lint_off -rule UNUSEDSIGNAL -file "*lmg_tile.sv" -match "*engine_mode*"
lint_off -rule UNUSEDSIGNAL -file "*lmg_port.sv" -match "*sec_reg_req*"
lint_off -rule UNUSEDSIGNAL -file "*lmg_port.sv" -match "*top_seq*"
lint_off -rule UNUSEDSIGNAL -file "*lmg_port.sv" -match "*hole_seq*"
