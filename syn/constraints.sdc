# asap7 libraries count time in picoseconds
set clk_period 2083
set clk_port [get_ports clk]
set reset_port [get_ports rst_n]

create_clock -name clk -period $clk_period $clk_port

set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]

# port budgets
set_input_delay -clock clk -max [expr {0.2 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.2 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] [all_outputs]

# reset release, synchronous to clk
set_input_delay -clock clk -max [expr {0.2 * $clk_period}] $reset_port
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $reset_port

# The reset net has no buffers until placement repairs it, so only data pins
# are timed before then. The layout takes this exception back before the
# clock tree is built.
set_false_path -from $reset_port
