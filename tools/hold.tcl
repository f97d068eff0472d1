foreach name {NKS_NETLIST NKS_SDC NKS_LIBS NKS_REPORTS} {
  if {![info exists ::env($name)]} {
    puts "error: $name is not set"
    exit 1
  }
}
set reports $::env(NKS_REPORTS)

foreach lib $::env(NKS_LIBS) {
  read_liberty $lib
}
read_verilog $::env(NKS_NETLIST)
if {[info exists ::env(NKS_TOP)] && $::env(NKS_TOP) ne ""} {
  link_design $::env(NKS_TOP)
} else {
  link_design nks_top
}
read_sdc $::env(NKS_SDC)

# ideal clocks and no wires
report_checks -path_delay min -group_path_count 10 > $reports/hold.rpt
report_worst_slack -min > $reports/hold_wns.rpt
report_tns -min > $reports/hold_tns.rpt
report_checks -path_delay min -group_path_count 100000 -slack_max 0 -format end > $reports/hold_failing.rpt
