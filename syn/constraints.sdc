# CLOCK
# The flow reads the ABC clock period from this line, so the value stays a literal.
set clk_period 1667

set clock_port [get_ports -quiet clk]
if {[llength $clock_port] > 0} {
  create_clock -name clk -period $clk_period $clock_port
} else {
  # A unit without a clock (sfx_link_crc16) is timed port to port against a
  # virtual clock of the same period.
  create_clock -name clk -period $clk_period
}

# PORT GROUPS
set reset_ports [get_ports -quiet rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# DELAY BUDGETS
# The fabric, the PHY adapter and the APB bridge launch and capture at flops
# next to the bridge, and each side gets 30 % of the period for its own logic
# and wire. The minimum input delay is the fastest clock-to-output of an ASAP7
# flop at the fast corner (about 34 ps, DFFHQNx1), rounded down. The minimum
# output delay of -10 ps asks the bridge to cover a receiving flop with no
# logic in front of it (hold up to about 6 ps at the fast corner).
set input_max  [expr {0.30 * $clk_period}]
set input_min  30
set output_max [expr {0.30 * $clk_period}]
set output_min -10

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# CLOCK REFERENCE
# The flops on the other side of a port sit on the bridge's own clock tree,
# so the port delays are taken from the clock arrival at one flop of the unit
# that clk drives directly, not from the ideal edge. Measured from the ideal
# edge, every input would have to cover the whole insertion delay of the
# unit's tree in hold, and every output would get it as extra setup margin.
# Before clock tree synthesis the arrival is zero and nothing changes.
set reference_args {}
if {[llength $clock_port] > 0} {
  set clock_pins [all_registers -clock_pins -edge_triggered]
  foreach pin [get_pins -quiet -of_objects [get_nets -quiet clk]] {
    if {[lsearch -exact $clock_pins $pin] >= 0} {
      set reference_args [list -reference_pin $pin]
      break
    }
  }
  if {[llength $reference_args] == 0} {
    error "constraints.sdc: no flop is clocked directly by clk"
  }
}

# DATA PORTS
set_input_delay -clock clk -max $input_max {*}$reference_args $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference_args $data_inputs
set_output_delay -clock clk -max $output_max {*}$reference_args [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference_args [all_outputs]

# RESET
# rst_n drives every flop through one net until repair_design buffers it after
# global placement, so its delay means nothing before that. The pre-placement
# report (syn/run_synth.sh sets sfx_before_placement) leaves rst_n unconstrained
# and times the data pins only. Every flow stage times it with the same budget
# as the data pins.
if {[llength $reset_ports] > 0 && ![info exists ::sfx_before_placement]} {
  set_input_delay -clock clk -max $input_max {*}$reference_args $reset_ports
  set_input_delay -clock clk -min $input_min {*}$reference_args $reset_ports
}
