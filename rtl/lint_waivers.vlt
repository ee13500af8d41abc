`verilator_config

// The package holds the specification's constants for RTL and testbench, and the RTL reads
// only some of them.
lint_off -rule UNUSEDPARAM -file "*/eam_pkg.sv"

// Banks switch their flag buffers and scan or sweep their counts in lockstep, so bank 0's
// full flag, slot, copy hold, sweep and frozen scan stand for all.
lint_off -rule UNUSEDSIGNAL -file "*/eam_top.sv" -match "*'flag_full'*"
lint_off -rule UNUSEDSIGNAL -file "*/eam_top.sv" -match "*'flag_slot'*"
lint_off -rule UNUSEDSIGNAL -file "*/eam_top.sv" -match "*'copy_hold'*"
lint_off -rule UNUSEDSIGNAL -file "*/eam_top.sv" -match "*'sweep_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*/eam_top.sv" -match "*'scan_frozen'*"
