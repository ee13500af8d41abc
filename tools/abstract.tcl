# ============================================================================
# ARGUMENTS
# ============================================================================
# The router's shell takes no script arguments, so the make include passes
# them in the environment.
foreach name {ABSTRACT_TOP ABSTRACT_NETLIST ABSTRACT_SDC ABSTRACT_LIBS ABSTRACT_OUT} {
    if {![info exists ::env($name)] || $::env($name) eq ""} {
        error "abstract.tcl: $name is not set"
    }
}
set top $::env(ABSTRACT_TOP)

# ============================================================================
# DESIGN
# ============================================================================
foreach library $::env(ABSTRACT_LIBS) {
    read_liberty $library
}
read_verilog $::env(ABSTRACT_NETLIST)
link_design $top
read_sdc $::env(ABSTRACT_SDC)

# ============================================================================
# TIMING MODEL
# ============================================================================
# The netlist has no placement, so the arcs see pin loads only and an ideal
# clock. The unit's own run times what lies inside it.
write_timing_model -library_name ${top}_model -cell_name $top $::env(ABSTRACT_OUT)
