define_corners WC BC
foreach lib $::env(SR_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(SR_BC_LIBS) {
  read_liberty -corner BC $lib
}
read_verilog $::env(SR_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SR_SDC)

set registers [all_registers]
puts "REGISTER TO REGISTER"
report_checks -path_delay max -corner WC -from $registers -to $registers -group_path_count 3
puts "INPUT TO REGISTER"
report_checks -path_delay max -corner WC -from [all_inputs] -group_path_count 3
puts "REGISTER TO OUTPUT"
report_checks -path_delay max -corner WC -to [all_outputs] -group_path_count 3
puts "HOLD"
report_checks -path_delay min -corner BC -group_path_count 3
puts "SUMMARY"
report_worst_slack -max
report_worst_slack -min
report_tns
