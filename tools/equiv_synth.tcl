lassign $argv out_dir file_list sdc_file
set lib_files [lrange $argv 3 end]
set top nks_top

# file list words, without the macro models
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
# Every module keeps its own ports and nothing crosses a border, so each
# module of the netlist can be compared with its own text.
read_liberty {*}$lib_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
set_reset_inputs rst_n
set_keep_hierarchy -all -ports
read_rtl -top $top -modules_apart {*}$defines {*}$sources
link_design $top
read_sdc $sdc_file

# build
set_layout_estimate -figures {aim 0.9}
set_thread_count 2
synthesize -stages $out_dir/stages
write_verilog $out_dir/$top.v
write_register_record $out_dir/registers.tsv
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_worst_slack -max > $out_dir/wns.rpt
