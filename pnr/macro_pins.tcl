# ============================================================================
# MACRO PIN ACCESS
# ============================================================================
# The RAM macros have narrow pins on one edge, beside their own supply stripes.
# Where a track of the layer above runs through such a pin, the router drops a
# via onto it whose landing reaches the stripes, and the spacing violations do
# not clear. Each macro is moved sideways by less than a track pitch, so that
# no track of that layer crosses a signal pin.
set block [ord::get_db_block]
set tech [[ord::get_db] getTech]

# Whether a track of any pattern of the grid lies within a span moved by shift
proc crosses {grid span shift} {
    lassign $span low high
    for {set index 0} {$index < [$grid getNumGridPatternsX]} {incr index} {
        lassign [$grid getGridPatternX $index] origin count step
        set first [expr {int(ceil(double($low + $shift - $origin) / $step))}]
        if {$first < 0} {
            set first 0
        }
        if {$first < $count && $origin + $first * $step <= $high + $shift} {
            return 1
        }
    }
    return 0
}

foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
        continue
    }

    # Signal pin spans across the tracks of the layer above each pin's layer
    set spans_by_layer [dict create]
    foreach iterm [$inst getITerms] {
        set mterm [$iterm getMTerm]
        if {[$mterm getSigType] ni {SIGNAL CLOCK}} {
            continue
        }
        set layer [[lindex [[lindex [$mterm getMPins] 0] getGeometry] 0] getTechLayer]
        if {$layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL"} {
            continue
        }
        set above [[$layer getUpperLayer] getUpperLayer]
        if {$above eq "NULL"} {
            continue
        }
        set rect [$iterm getBBox]
        dict lappend spans_by_layer [$above getName] [list [$rect xMin] [$rect xMax]]
    }
    if {[dict size $spans_by_layer] == 0} {
        continue
    }

    # The least shift, within one pitch, that leaves every pin off the tracks
    set best {}
    dict for {layer_name spans} $spans_by_layer {
        set layer [$tech findLayer $layer_name]
        set grid [$block findTrackGrid $layer]
        if {$grid eq "NULL"} {
            continue
        }
        set pitch [$layer getPitchX]
        set margin [expr {[$layer getWidth] / 4}]
        for {set step 0} {$step <= $pitch && $best eq ""} {incr step} {
            foreach shift [list $step [expr {-$step}]] {
                set clear 1
                foreach span $spans {
                    lassign $span low high
                    if {[crosses $grid [list [expr {$low - $margin}] [expr {$high + $margin}]] $shift]} {
                        set clear 0
                        break
                    }
                }
                if {$clear} {
                    set best $shift
                    break
                }
            }
        }
    }
    if {$best eq "" || $best == 0} {
        continue
    }

    lassign [$inst getLocation] x y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$x + $best}] $y
    $inst setPlacementStatus $status
    puts "macro_pins: [$inst getName] moved by $best database units"
}
