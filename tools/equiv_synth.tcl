lassign $argv out_dir text top boxes_file reset sdc_file
set lib_files [lrange $argv 6 end]

set handle [open $boxes_file]
set boxes [split [string trim [read $handle]]]
close $handle
set box_options {}
foreach box $boxes {
  if {$box ne ""} {
    lappend box_options -blackbox $box
  }
}

# read
# One module of the elaborated text, with the modules it places as boxes, is
# built on its own, so that its stages guide the check of this module alone.
read_liberty {*}$lib_files
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_design_rules -same_polarity
if {$reset ne "-"} {
  set_reset_inputs $reset
}
read_rtl -top $top {*}$box_options $text
link_design $top
read_sdc $sdc_file

# build
set_layout_estimate -figures {aim 0.9}
set_thread_count 1
synthesize -stages $out_dir/stages
write_verilog $out_dir/netlist.v
report_design_area > $out_dir/area.rpt
