# -----------------------------------------------------------------------------
# constraint.sdc : clock and port timing for every unit and the top
# -----------------------------------------------------------------------------

set clk_period 10.714
set clk_port   [get_ports clk_i]

# ============================================================================
# Clocks
# ============================================================================

create_clock -name clk -period $clk_period $clk_port

# Hold needs no jitter allowance, because launch and capture share one edge.
# The flow adds its own hold margin on top of this.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold  0.05 [get_clocks clk]

# Port delays refer to a copy of the clock that arrives with the insertion
# delay of a neighbouring unit's clock tree (0.6 ns, about this unit's own),
# so that input hold is not fixed against a launch at the clock pin.
set io_latency 0.60
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]

# ============================================================================
# Ports
# ============================================================================

# Unit ports face registers of neighbouring units, so both ends get 30 % of
# the period for wiring and logic outside the unit.
set io_max [expr {$clk_period * 0.30}]
set io_min 0.10

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set reset_port  [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]
}

set_input_delay  -max $io_max -clock clk_io $data_inputs
set_input_delay  -min $io_min -clock clk_io $data_inputs
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# At the top the asynchronous reset only reaches the reset synchronizer, so
# its assertion edge needs no timing and its release is timed inside the
# block. A unit receives the synchronizer's output, whose release must meet
# recovery and removal at every flop, so there it is timed like the inputs.
if {[llength $reset_port] > 0} {
  if {[current_design] eq "tg_top"} {
    set_false_path -from $reset_port
  } else {
    set_input_delay -max $io_max -clock clk_io $reset_port
    set_input_delay -min $io_min -clock clk_io $reset_port
  }
}

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 [concat $data_inputs $reset_port]
