# ============================================================================
# HOLD REPAIR PAST THE BUFFER CAP
# ============================================================================
# The flow's hold repair after the clock tree stops once it has added buffers for a fifth of
# the instances. Where ends still fall short of the hold margin, repair runs again with a wider
# cap, and the cells are legalized again as after the flow's own repair.
set hold_margin $::env(HOLD_SLACK_MARGIN)
set hold_worst [worst_slack -min]
puts [format "hold_repair: worst hold slack %.2f against a margin of %s" $hold_worst $hold_margin]

if {$hold_worst < $hold_margin} {
    repair_timing -hold -hold_margin $hold_margin -max_buffer_percent 50 -verbose
    detailed_placement
    check_placement -verbose
    puts [format "hold_repair: worst hold slack %.2f after repair" [worst_slack -min]]
}
