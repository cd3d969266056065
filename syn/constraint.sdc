# -----------------------------------------------------------------------------
# constraint.sdc : clock and port timing for every unit and the top
# -----------------------------------------------------------------------------

set clk_period 10.714
set clk_port   [get_ports clk_i]

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 0.25 [get_clocks clk]

# Unit ports face registers of neighbouring units, so both ends get 30 % of
# the period for wiring and logic outside the unit.
set io_max [expr {$clk_period * 0.30}]
set io_min 0.10

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set reset_port  [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]
}

set_input_delay  -max $io_max -clock clk $data_inputs
set_input_delay  -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The asynchronous reset is released through the reset synchronizer, so its
# assertion edge needs no timing and its release is timed inside the block.
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}

set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 $data_inputs
