# -----------------------------------------------------------------------------
# layout_check.tcl : routed nets and signoff timing of a finished unit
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
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# ============================================================================
# Routing completeness
# ============================================================================

# A signal net with two or more pins must carry a routed wire.
set block [ord::get_db_block]
set unrouted 0
set signal_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted: [$net getName]"
  }
}

# ============================================================================
# Timing
# ============================================================================

set summary [open $::env(TG_SUMMARY) w]
puts $summary "layout_signal_nets $signal_nets"
puts $summary "layout_unrouted_nets $unrouted"
foreach corner {slow fast} {
  puts "==== $corner corner, setup"
  report_checks -corner $corner -path_delay max -format full_clock_expanded \
    -fields {fanout slew cap} -digits 3
  puts "==== $corner corner, hold"
  report_checks -corner $corner -path_delay min -format full_clock_expanded \
    -fields {fanout slew cap} -digits 3
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack -corner $corner -$delay]
    puts $summary [format "layout_%s_%s_ws %.3f" $corner $check $slack]
  }
}
puts "==== max slew, capacitance and fanout"
report_check_types -max_slew -max_capacitance -max_fanout -violators
close $summary
