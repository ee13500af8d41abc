# ============================================================================
# ARGUMENTS
# ============================================================================
set option [dict create params {} dont_use {} threads 1 models {} blackboxes {} stages {}]
foreach word $argv {
    if {![regexp {^(\w+)=(.*)$} $word -> key value]} {
        error "synth.tcl: expected key=value, got '$word'"
    }
    dict set option $key $value
}
foreach key {top list out sdc libs macros} {
    if {![dict exists $option $key]} {
        error "synth.tcl: missing $key="
    }
}
set top [dict get $option top]
set out [dict get $option out]
file mkdir $out
set start_ms [clock milliseconds]

# ============================================================================
# FILE LIST
# ============================================================================
# Takes the subset of the list syntax that rtl/*.f uses: -F and -f lists, -G
# parameters and one source per line.
proc read_list {path relative_to_list} {
    global sources parameters
    set channel [open $path]
    set text [read $channel]
    close $channel
    set base [expr {$relative_to_list ? [file dirname $path] : "."}]
    foreach line [split $text "\n"] {
        set line [string trim [regsub {//.*$} $line ""]]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^-F\s+(\S+)$} $line -> nested]} {
            read_list [file join $base $nested] 1
        } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
            read_list $nested 0
        } elseif {[regexp {^-G(\w+)=(\S+)$} $line -> name value]} {
            dict set parameters $name $value
        } elseif {[string index $line 0] eq "-"} {
            error "synth.tcl: unsupported line in $path: $line"
        } else {
            lappend sources [file join $base $line]
        }
    }
}

set sources {}
set parameters [dict create]
read_list [dict get $option list] 1
foreach pair [dict get $option params] {
    if {![regexp {^(\w+)=(\S+)$} $pair -> name value]} {
        error "synth.tcl: expected NAME=VALUE in params, got '$pair'"
    }
    dict set parameters $name $value
}

# ============================================================================
# LIBRARIES AND DESIGN
# ============================================================================
# The standard cells go first because the first library sets the time unit (ps).
read_liberty -dont_use [dict get $option dont_use] [dict get $option libs]
read_liberty [dict get $option macros]

# Timing models of units synthesized on their own, which stand in for their instances
foreach model [dict get $option models] {
    read_liberty $model
}

set read_options [list -top $top]
dict for {name value} $parameters {
    lappend read_options -parameter $name=$value
}
foreach module [dict get $option blackboxes] {
    lappend read_options -blackbox $module
}
read_rtl {*}$read_options {*}$sources

# Arrays that the RAM wrappers leave in the RTL are meant as flops (dup's keep list
# holds 23,040 bits), so the memory limit only guards against a missed macro.
set_memory_limit 65536

set_reset_inputs i_rst_n
set_design_rules -same_polarity

# The RTL places its own clock gates (the kit's ICG cell in eam_clock_gate), and synthesis
# adds none. The ICG cells stay on the dont-use list, so the instances are kept as written
# (OUT-012 lists them) and no enable is turned into a gate.
set_clock_gating -off

set_thread_count [dict get $option threads]
read_sdc [dict get $option sdc]

# ============================================================================
# SYNTHESIS
# ============================================================================
# The stages are hints for the equivalence checker
set synthesize_options {}
if {[dict get $option stages] ne ""} {
    lappend synthesize_options -stages [dict get $option stages]
}
synthesize {*}$synthesize_options
write_netlist $out/netlist.v

report_results > $out/results.rpt
report_checks > $out/timing.rpt
report_checks -path_count 20 -format end >> $out/timing.rpt
report_estimate > $out/estimate.rpt
report_cell_usage > $out/cells.rpt

# Clock-gating setup checks on the enable and test inputs of the gate cells. Only the ICG cells
# have an ENA pin, and of the cells with an SE pin the scan flops are barred.
set gate_pins [get_pins -quiet -hierarchical */ENA]
set test_pins [get_pins -quiet -hierarchical */SE]
if {[llength $gate_pins] > 0} {
    report_checks -to [concat $gate_pins $test_pins] > $out/gates.rpt
    report_checks -to [concat $gate_pins $test_pins] -path_count 20 -format end >> $out/gates.rpt
}

# ============================================================================
# SUMMARY
# ============================================================================
proc slurp {path} {
    set channel [open $path]
    set text [read $channel]
    close $channel
    return $text
}

# Register cells carry a mapping suffix ($_SDFFE_PP0P_ and the like), which is
# taken off so that the summary names the RTL register.
proc rtl_name {name} {
    return [regsub -all {\$_[A-Z0-9_]+} $name ""]
}

proc json_string {text} {
    return "\"[string map {\\ \\\\ \" \\\" \n \\n \t \\t} $text]\""
}

set results [slurp $out/results.rpt]
set timing [slurp $out/timing.rpt]
set estimate [slurp $out/estimate.rpt]
set summary [dict create]

foreach {key pattern} {cells {cells (\d+)} registers {registers (\d+)} area {area ([\d.]+)}
        cpu_s {cpu ([\d.]+) s} memory_mb {peak memory (\d+) MB}} {
    if {[regexp -line "^$pattern\$" $results -> value]} {
        dict set summary $key $value
    }
}

set worst_path [lindex [regexp -inline {Endpoint[^\n]*\n(?:.*?\n)*?[^\n]*slack \((?:met|violated)\)} $timing] 0]
if {[regexp -line {^Endpoint (\S+), slack (-?[\d.]+)$} $worst_path -> endpoint slack]} {
    dict set summary slack_ps $slack
    dict set summary endpoint [rtl_name $endpoint]
}
if {[regexp -line {^Startpoint (\S+),} $worst_path -> startpoint]} {
    dict set summary startpoint [rtl_name $startpoint]
}
if {$worst_path ne ""} {
    dict set summary levels [regexp -all -line {\S+ -> \S+ \(} $worst_path]
}

# The first row of an estimated path is its launching flop or port driver
set estimate_slack {}
foreach block [split [regsub -all {\n\s*\n} $estimate "\x01"] "\x01"] {
    if {![regexp -line {^Path from (\S+) to (\S+): .*, slack (-?[\d.]+)$} $block -> from to slack]} {
        continue
    }
    if {$estimate_slack eq "" || $slack < $estimate_slack} {
        set estimate_slack $slack
        dict set summary estimate_slack_ps $slack
        dict set summary estimate_startpoint [rtl_name $from]
        dict set summary estimate_endpoint [rtl_name $to]
        set rows [regexp -all -line {^\s+[\d.]+\s+[\d.]+\s+[\d.]+\s+\d+\s+\S+\s+\(} $block]
        dict set summary estimate_levels [expr {$rows - 1}]
    }
}

dict set summary clock_gates [llength $gate_pins]
if {[llength $gate_pins] > 0} {
    set gate_timing [slurp $out/gates.rpt]
    if {![regexp -line {^Endpoint \S+, slack (-?[\d.]+)$} $gate_timing -> gate_slack]} {
        error "synth.tcl: no slack in $out/gates.rpt"
    }
    dict set summary gate_slack_ps $gate_slack
}

dict set summary unit [file tail $out]
dict set summary top $top
dict set summary blackboxes [dict get $option blackboxes]
dict set summary parameters [join [lmap {name value} $parameters {string cat $name=$value}] " "]
dict set summary period_ps [get_property [get_clocks clk] period]
dict set summary wall_s [format %.1f [expr {([clock milliseconds] - $start_ms) / 1000.0}]]

set fields {}
dict for {key value} $summary {
    if {[string is double -strict $value]} {
        lappend fields "  [json_string $key]: $value"
    } else {
        lappend fields "  [json_string $key]: [json_string $value]"
    }
}
set channel [open $out/summary.json w]
puts $channel "\{\n[join $fields ",\n"]\n\}"
close $channel
