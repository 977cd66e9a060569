# Worst setup slack of one unit by path group: internal, from inputs, to outputs, port to port
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(SLACK_STAGE)] ? $::env(SLACK_STAGE) : "2_1_floorplan"}]
load_design $stage.odb $stage.sdc

set clk_port [get_ports clk]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
group_path -name port_to_port -from $data_inputs -to [all_outputs]
group_path -name input -from $data_inputs
group_path -name output -to [all_outputs]

# The clock group then holds only internal paths, macros included
foreach group {core_clock input output port_to_port} {
  set paths [find_timing_paths -path_group $group -sort_by_slack -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts "slack $group none"
    continue
  }
  set path [lindex $paths 0]
  set slack [get_property $path slack]
  puts [format "slack %s %.0f ps from %s to %s" $group $slack \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

set cells [llength [get_cells -hierarchical *]]
set macros [llength [get_cells -hierarchical -filter "ref_name =~ fakeregfile*"]]
puts "cells $cells macros $macros"
