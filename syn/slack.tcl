# Worst slack of one unit by path group, and the reset paths apart from the data paths
source $::env(SCRIPTS_DIR)/load.tcl
set stage [expr {[info exists ::env(SLACK_STAGE)] ? $::env(SLACK_STAGE) : "2_1_floorplan"}]

# A step inside a stage writes no SDC, so take the last one written up to it
set sdc $stage.sdc
foreach file [lsort [glob -tails -directory $::env(RESULTS_DIR) *.sdc]] {
  if { [string compare $file $stage.sdc] <= 0 } {
    set sdc $file
  }
}
load_design $stage.odb $sdc

# Placed stages get wire parasitics from placement, as the flow's own steps do
if { [string compare $stage 3_3] >= 0 } {
  estimate_parasitics -placement
}

proc report_worst {label note args} {
  set paths [find_timing_paths {*}$args -sort_by_slack -group_path_count 1]
  if { [llength $paths] == 0 } {
    puts "slack $label none"
    return
  }
  set path [lindex $paths 0]
  puts [format "slack %s %.0f ps from %s to %s%s" $label [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]] $note]
}

set clk_port [get_ports clk]
set resets [get_ports -quiet {rst_n core_rst_n}]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]
foreach reset $resets {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset]
}

# Reset trees get their buffers from the repair in placement, so before 3_4_place_resized
# the recovery and removal figures come from unbuffered nets and mean nothing
set note [expr {[string compare $stage 3_4] < 0 ? ", not meaningful on unbuffered reset trees" : ""}]
report_worst recovery $note -path_group asynchronous -path_delay max
report_worst removal $note -path_group asynchronous -path_delay min

# With those checks off, whatever is left from the reset ports is a data use
sta::set_recovery_removal_checks_enabled 0
group_path -name reset_data -from $resets
group_path -name port_to_port -from $data_inputs -to [all_outputs]
group_path -name input -from $data_inputs
group_path -name output -to [all_outputs]

# The clock group then holds only internal paths, macros included
foreach group {core_clock input output port_to_port reset_data} {
  report_worst $group "" -path_group $group
}

set cells [llength [get_cells -hierarchical *]]
set macros [llength [get_cells -hierarchical -filter "ref_name =~ fakeregfile*"]]
puts "cells $cells macros $macros"
