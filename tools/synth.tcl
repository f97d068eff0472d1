lassign $argv out_dir file_list sdc_file
set lib_files [lrange $argv 3 end]

# the detector unless the caller names another top
set top nks_top
if {[info exists ::env(NKS_TOP)] && $::env(NKS_TOP) ne ""} {
  set top $::env(NKS_TOP)
}

# file list words
# Macro models are left out, because the macro Liberty cells stand in for them.
set defines {}
set sources {}
set handle [open $file_list]
foreach word [split [read $handle]] {
  if {$word eq ""} {
    continue
  }
  if {[regexp {^\+define\+(.+)$} $word -> names]} {
    foreach name [split $names +] {
      if {$name ne ""} {
        lappend defines -define $name
      }
    }
  } elseif {![string match */models/* $word]} {
    lappend sources $word
  }
}
close $handle

# read
# The first Liberty file sets the time unit, so macro libraries must come last.
read_liberty {*}$lib_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_reset_inputs rst_n
read_rtl -top $top {*}$defines {*}$sources
link_design $top
read_sdc $sdc_file

# build
# Sign-off is report_checks with ideal clocks, which comes out later than the
# layout estimate that synthesis sizes to, so synthesis aims at 90% of the
# period to close the gap.
set_layout_estimate -figures {aim 0.9}
set_thread_count 2
synthesize -stages $out_dir/stages
write_verilog $out_dir/$top.v
write_register_record $out_dir/registers.tsv

# equivalence reference, with the macro as a box of its own pins
write_reference -findings $out_dir/reference.findings $out_dir/reference.v

# reports
report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_checks -path_delay max -group_path_count 10 > $out_dir/setup.rpt
report_worst_slack -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_delay max -group_path_count 100000 -slack_max 0 -format end \
  > $out_dir/failing.rpt
