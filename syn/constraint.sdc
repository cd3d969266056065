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

# Ports between units refer to a copy of the clock that arrives with the
# insertion delay of a neighbouring unit's clock tree (0.6 ns, about this
# unit's own), so that input hold is not fixed against a launch at the clock
# pin.
set io_latency 0.60
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]

# ============================================================================
# Board budget at the pins
# ============================================================================

# Clock skew between clk_i and a device, and trace delay, ns
set board_skew      0.30
set board_trace_min 0.20
set board_trace_max 0.60

# Device clock to output (min max) and input setup and hold, ns
set adc_tco  {1.50 5.00}
set host_tco {1.00 4.00}
set dac_tsu  2.00
set dac_th   0.50
set dds_tsu  3.00
set dds_th   0.00
set host_tsu 2.50
set host_th  0.50

proc board_input {ports tco} {
  global board_skew board_trace_min board_trace_max
  set max [expr {[lindex $tco 1] + $board_trace_max + $board_skew}]
  set min [expr {[lindex $tco 0] + $board_trace_min - $board_skew}]
  set_input_delay -max $max -clock clk_board $ports
  set_input_delay -min $min -clock clk_board $ports
}

proc board_output {ports tsu th} {
  global board_skew board_trace_min board_trace_max
  set max [expr {$tsu + $board_trace_max + $board_skew}]
  set min [expr {$board_trace_min - $board_skew - $th}]
  set_output_delay -max $max -clock clk_board $ports
  set_output_delay -min $min -clock clk_board $ports
}

# ============================================================================
# Ports
# ============================================================================

# Pin-facing ports: every port of tg_top but the clock and reset, and the
# ports of the units that wire straight to the pins (the ADC and DAC ports of
# tg_front, the APB port of tg_csr, the stream port of tg_out and the DDS
# port of tg_meas)
set adc_ports  [get_ports -quiet {adc_data_i* adc_or_i}]
set dac_ports  [get_ports -quiet {agc_dac_o*}]
set host_in    [get_ports -quiet {axis_tready_i}]
set host_out   [get_ports -quiet {axis_tdata_o* axis_tvalid_o axis_tlast_o}]
set dds_ports  [get_ports -quiet {dds_word_o* dds_valid_o}]
set pps_port   {}
switch -- [current_design] {
  tg_top {
    set host_in  [concat $host_in [get_ports {apb_paddr_i* apb_psel_i apb_penable_i \
                                             apb_pwrite_i apb_pwdata_i* apb_pstrb_i* apb_pprot_i*}]]
    set host_out [concat $host_out [get_ports {apb_prdata_o* apb_pready_o apb_pslverr_o irq_o}]]
    set pps_port [get_ports pps_i]
  }
  tg_csr {
    set host_in  [get_ports {paddr_i* psel_i penable_i pwrite_i pwdata_i* pstrb_i* pprot_i*}]
    set host_out [get_ports {prdata_o* pready_o pslverr_o irq_o}]
  }
}
set board_ports [concat $adc_ports $dac_ports $host_in $host_out $dds_ports $pps_port]

# The designs that face the pins, with the port groups each must have. A
# design outside this list has no board port, and one inside it that misses a
# group stops here, so that a renamed port cannot drop its pin timing.
array set board_groups {
  tg_top   {adc_ports dac_ports host_in host_out dds_ports pps_port}
  tg_front {adc_ports dac_ports}
  tg_csr   {host_in host_out}
  tg_out   {host_in host_out}
  tg_meas  {dds_ports}
  tg_core  {dds_ports}
}
set design [current_design]
if {[info exists board_groups($design)]} {
  foreach group $board_groups($design) {
    if {[llength [set $group]] == 0} {
      error "constraint.sdc: $design has no $group"
    }
  }
} elseif {[llength $board_ports] > 0} {
  error "constraint.sdc: $design has board ports but is not listed as facing the pins"
}

# Ports at the chip pins face the ADC, the AGC DAC, the DDS, the APB host and
# the stream sink, which launch and capture against the clock at clk_i. They
# refer to clk_board, which has no latency and exists only in a design with
# such ports.
if {[llength $board_ports] > 0} {
  create_clock -name clk_board -period $clk_period
  set_clock_uncertainty -setup 0.25 [get_clocks clk_board]
  set_clock_uncertainty -hold  0.05 [get_clocks clk_board]
}

proc drop_ports {ports drop} {
  foreach port $drop {
    set ports [lsearch -inline -all -not -exact $ports $port]
  }
  return $ports
}

# Unit ports face registers of neighbouring units, so both ends get 30 % of
# the period for wiring and logic outside the unit.
set io_max [expr {$clk_period * 0.30}]
set io_min 0.10

set reset_port  [get_ports -quiet rst_ni]
set unit_inputs [drop_ports [all_inputs] [concat $clk_port $reset_port $board_ports]]
set unit_outputs [drop_ports [all_outputs] $board_ports]

if {[llength $unit_inputs] > 0} {
  set_input_delay  -max $io_max -clock clk_io $unit_inputs
  set_input_delay  -min $io_min -clock clk_io $unit_inputs
}
if {[llength $unit_outputs] > 0} {
  set_output_delay -max $io_max -clock clk_io $unit_outputs
  set_output_delay -min $io_min -clock clk_io $unit_outputs
}

# Board devices
if {[llength $adc_ports] > 0} {
  board_input $adc_ports $adc_tco
}
if {[llength $dac_ports] > 0} {
  board_output $dac_ports $dac_tsu $dac_th
}
if {[llength $host_in] > 0} {
  board_input $host_in $host_tco
}
if {[llength $host_out] > 0} {
  board_output $host_out $host_tsu $host_th
}
if {[llength $dds_ports] > 0} {
  board_output $dds_ports $dds_tsu $dds_th
}

# The PPS input is asynchronous and enters a two-stage synchronizer, so its
# delays only bound the wire to the first stage.
if {[llength $pps_port] > 0} {
  set_input_delay -max $io_max -clock clk_board $pps_port
  set_input_delay -min 0.0     -clock clk_board $pps_port
}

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
set_driving_cell -lib_cell sg13g2_buf_2 [drop_ports [all_inputs] $clk_port]
