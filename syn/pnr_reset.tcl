# Time the reset from the clock tree step on, once placement has buffered it.
# It is driven by a reset synchronizer register outside the unit and given
# the pin budget of a quarter period.
if {[llength [get_ports -quiet rst_ni]] > 0} {
  set reset [get_ports rst_ni]
  unset_path_exceptions -from $reset
  set period [get_property [get_clocks core_clock] period]
  set_input_delay -max [expr {0.25 * $period}] -clock port_clock $reset
  set_input_delay -min 20 -clock port_clock $reset
}
