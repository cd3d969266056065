# -----------------------------------------------------------------------------
# synth_timing.tcl : netlist timing at the slow and fast corners
# -----------------------------------------------------------------------------

source [file join [file dirname [info script]] corner_timing.tcl]
read_corner_libs
read_verilog $::env(TG_NETLIST)
link_design $::env(TG_TOP)
read_sdc $::env(TG_SDC)

# The reset net is not buffered before placement, so only data pins and
# outputs are timed here and the recovery checks wait for the layout.
set endpoints [all_outputs]
foreach pin [all_registers -data_pins] {
  if {[get_property $pin lib_pin_name] ne "RESET_B"} {
    lappend endpoints $pin
  }
}

set summary [open $::env(TG_SUMMARY) w]
foreach corner {slow fast} {
  puts "==== $corner corner, setup"
  report_checks -corner $corner -path_delay max -to $endpoints \
    -format full_clock_expanded -fields {fanout slew cap} -digits 3
  puts "==== $corner corner, hold"
  report_checks -corner $corner -path_delay min -to $endpoints \
    -format full_clock_expanded -fields {fanout slew cap} -digits 3

  foreach {check delay} {setup max hold min} {
    set worst 1e9
    foreach path [find_timing_paths -corner $corner -path_delay $delay -to $endpoints] {
      set worst [expr {min($worst, [get_property $path slack])}]
    }
    puts $summary [format "synth_%s_%s_ws %.3f" $corner $check $worst]
  }
}
finish_summary $summary synth
