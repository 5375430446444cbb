define_corners WC BC
foreach corner {WC BC} {
  foreach lib [glob $::env(SR_LIB_DIR)/*${corner}*] {
    read_liberty -corner $corner $lib
  }
}
read_verilog $::env(SR_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SR_SDC)

report_checks -path_delay max -corner WC -group_path_count 5 -format full_clock_expanded
report_checks -path_delay min -corner BC -group_path_count 3
report_worst_slack -max -corner WC
report_worst_slack -min -corner BC
report_tns -max
