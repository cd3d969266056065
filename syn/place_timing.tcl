# -----------------------------------------------------------------------------
# place_timing.tcl : placed unit timing at the slow and fast corners
# -----------------------------------------------------------------------------

set results $::env(TG_RESULTS)

# ============================================================================
# Libraries and design
# ============================================================================

define_corners slow fast
foreach lib $::env(TG_SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(TG_FAST_LIBS) {
  read_liberty -corner fast $lib
}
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
foreach corner {slow fast} {
  puts "==== $corner corner, setup"
  report_checks -corner $corner -path_delay max -format full_clock_expanded \
    -fields {fanout slew cap} -digits 3
  puts "==== $corner corner, hold"
  report_checks -corner $corner -path_delay min -format full_clock_expanded \
    -fields {fanout slew cap} -digits 3
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    puts $summary [format "place_%s_%s_ws %.3f" $corner $check $slack]
  }
}
puts "==== max slew, capacitance and fanout"
report_check_types -max_slew -max_capacitance -max_fanout -violators
close $summary
