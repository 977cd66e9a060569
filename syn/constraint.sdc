# One 480 MHz clock for the whole block, ports included
set clk_period 2083
set clk_port [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# Units drive their outputs from flops, so ports get 60% of the cycle outside. The unit
# resets (rst_n, core_rst_n) are synchronizer outputs at arr_top and are timed like data.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
set_input_delay -max [expr {$clk_period * 0.6}] -clock core_clock $data_inputs
set_input_delay -min 0 -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.6}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# The rst_n pad of arr_top is asynchronous, so it is the one false path. Through the AND
# at the synchronizer's output it asserts every reset at once, and release comes from the
# synchronizer's last flop, which stays timed.
if {[current_design] eq "arr_top"} {
  set_false_path -from [get_ports rst_n]
}
