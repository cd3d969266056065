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

# Worst slacks of the paths from and to the pins (clock clk_board) as
# <prefix>_<corner>_pin_<check>_ws. The constraint file creates clk_board only
# in a design with pin-facing ports, so a design without it writes no pin rows,
# and a design with it whose pin ports give no path stops with an error.
proc report_pins {summary prefix} {
  set board [get_clocks -quiet clk_board]
  if {[llength $board] == 0} {
    puts "==== no pin-facing ports, no pin rows"
    return
  }
  foreach corner {slow fast} {
    foreach {check delay} {setup max hold min} {
      # A path list is freed by the next search, so each is read at once.
      set worst ""
      foreach direction {-from -to} {
        foreach path [find_timing_paths -corner $corner -path_delay $delay $direction $board] {
          set slack [get_property $path slack]
          if {$worst eq "" || $slack < $worst} {
            set worst $slack
          }
        }
      }
      if {$worst eq ""} {
        error "report_pins: no path to or from the pins at the $corner corner"
      }
      puts $summary [format "%s_%s_pin_%s_ws %.3f" $prefix $corner $check $worst]
    }
  }
}

# Pin rows, then the summary closed. The summary is closed before an error
# from the pin report stops the run, so that it keeps the rows written so far.
proc finish_summary {summary prefix} {
  set failed [catch {report_pins $summary $prefix} message]
  close $summary
  if {$failed} {
    error $message
  }
}
