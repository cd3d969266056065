# -----------------------------------------------------------------------------
# place_timing.tcl : placed unit timing at the slow and fast corners
# -----------------------------------------------------------------------------

set results $::env(TG_RESULTS)

# ============================================================================
# Libraries and design
# ============================================================================

source [file join [file dirname [info script]] corner_timing.tcl]
read_corner_libs
read_db $results/3_place.odb
read_sdc $results/3_place.sdc

# Clocks stay ideal, because the clock tree is built after placement.
source $::env(TG_PLATFORM_DIR)/setRC.tcl
estimate_parasitics -placement

# ============================================================================
# Timing
# ============================================================================

set summary [open $::env(TG_SUMMARY) w]
puts $summary "place_cells [llength [get_cells *]]"
report_corners $summary place
close $summary
