# -----------------------------------------------------------------------------
# elab.tcl : elaboration check for latches, loops and drivers
# -----------------------------------------------------------------------------

yosys -import

set tops  $::env(ELAB_TOPS)
set flist $::env(ELAB_FLIST)

set top_args {}
foreach top $tops {
  lappend top_args --top $top
}

yosys read_slang -DSYNTHESIS -f $flist {*}$top_args
yosys hierarchy -check
yosys proc

# the front end drives an undriven variable from an x constant through a
# buffer, so such a buffer marks an undriven bit
set rtlil "/tmp/tg_elab_[pid].il"
yosys write_rtlil $rtlil
set fh [open $rtlil r]
set undriven 0
set in_buf 0
while {[gets $fh line] >= 0} {
  if {[regexp {^\s*cell \$buf } $line]} {
    set in_buf 1
  } elseif {[regexp {^\s*end$} $line]} {
    set in_buf 0
  } elseif {$in_buf && [regexp {^\s*connect \\A .*[0-9]+'[01]*x} $line]} {
    puts "undriven: $line"
    incr undriven
  }
}
close $fh
file delete $rtlil
if {$undriven > 0} {
  error "elab: $undriven undriven connections"
}

# an inferred latch is a design error here
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys opt_clean
yosys check -assert
