# ============================================================================
# SLACK BY CORNER
# ============================================================================
# The flow's own reports give the worst of all corners, so each corner is
# written here on the extracted parasitics of the final report.
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
    foreach {kind side} {setup -max hold -min} {
        set worst [worst_slack $side -corner $corner]
        set total [total_negative_slack $side -corner $corner]
        puts $report [format "slack %s %s worst %.2f total %.2f" $corner $kind $worst $total]
    }
}

# ============================================================================
# ROUTING
# ============================================================================
# A signal net with two or more terminals and no wire was left unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK}} {
        continue
    }
    set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$terminals > 1 && [$net getWire] eq "NULL"} {
        incr unrouted
    }
}
puts $report "unrouted_nets $unrouted"
puts $report "design_is_routed [design_is_routed]"
close $report
