# -----------------------------------------------------------------------------
# layout_check.tcl : routed nets and signoff timing of a finished unit
# -----------------------------------------------------------------------------

set results $::env(TG_RESULTS)

# ============================================================================
# Libraries and design
# ============================================================================

source [file join [file dirname [info script]] corner_timing.tcl]
read_corner_libs
read_db $results/6_final.odb
# Sign-off reads the constraint file itself, not the copy the flow wrote.
read_sdc $::env(TG_SDC)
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
report_corners $summary layout
finish_summary $summary layout
