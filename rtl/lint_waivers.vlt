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

// The clock gate's latch model assigns its state with a nonblocking assignment, as a latch
// should, which Verilator runs as a blocking one. Both give the same result here, because the
// enable and test inputs change only while the clock is high and the latch is closed.
lint_off -rule COMBDLY -file "*/eam_clock_gate.sv"
