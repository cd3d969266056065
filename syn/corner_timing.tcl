# -----------------------------------------------------------------------------
# corner_timing.tcl : corner libraries and worst-slack report
# -----------------------------------------------------------------------------

proc read_corner_libs {} {
  define_corners slow fast
  foreach lib $::env(TG_SLOW_LIBS) {
    read_liberty -corner slow $lib
  }
  foreach lib $::env(TG_FAST_LIBS) {
    read_liberty -corner fast $lib
  }
}

# Full paths to the report, worst slacks to the summary as <prefix>_<corner>_<check>_ws.
proc report_corners {summary prefix} {
  foreach corner {slow fast} {
    puts "==== $corner corner, setup"
    report_checks -corner $corner -path_delay max -format full_clock_expanded \
      -fields {fanout slew cap} -digits 3
    puts "==== $corner corner, hold"
    report_checks -corner $corner -path_delay min -format full_clock_expanded \
      -fields {fanout slew cap} -digits 3
    foreach {check delay} {setup max hold min} {
      set slack [worst_slack -corner $corner -$delay]
      puts $summary [format "%s_%s_%s_ws %.3f" $prefix $corner $check $slack]
    }
  }
  puts "==== max slew, capacitance and fanout"
  report_check_types -max_slew -max_capacitance -max_fanout -violators
}
