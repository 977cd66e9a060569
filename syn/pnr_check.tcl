# Sign-off checks of one routed layout: every net routed, no router DRC violation, and no
# negative setup or hold slack at either corner with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef
sta::set_recovery_removal_checks_enabled 1

set failed 0
proc verdict {name value ok} {
  global failed
  if { !$ok } {
    set failed 1
  }
  puts [format "pnr %-22s %s %s" $name $value [expr {$ok ? "pass" : "FAIL"}]]
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
verdict unrouted_nets $unrouted [expr {$unrouted == 0}]

# The detailed router's last report lists one violation per entry
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  verdict router_drc "no report" 0
} else {
  set handle [open $drc_file]
  set violations [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
  verdict router_drc $violations [expr {$violations == 0}]
}

# The router's own last count must agree, so a report in another format cannot pass as empty
set route_log $::env(LOG_DIR)/5_2_route.log
set logged ""
if { [file exists $route_log] } {
  set handle [open $route_log]
  foreach {_ count} [regexp -all -inline -line {Number of violations = (\d+)} [read $handle]] {
    set logged $count
  }
  close $handle
}
verdict router_log_drc [expr {$logged eq "" ? "not found" : $logged}] [expr {$logged eq "0"}]

# Worst slack at each corner, recovery and removal included
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack -group_path_count 1]
    if { [llength $paths] == 0 } {
      verdict ${check}_$corner "no paths" 0
      continue
    }
    set path [lindex $paths 0]
    set slack [get_property $path slack]
    set where "[get_full_name [get_property $path startpoint]] to [get_full_name [get_property $path endpoint]]"
    verdict ${check}_$corner [format "%.0f ps (%s)" $slack $where] [expr {$slack >= 0}]
  }
}

set cells [llength [get_cells -hierarchical *]]
set macros [llength [get_cells -hierarchical -filter "ref_name =~ fakeregfile*"]]
set die [[ord::get_db_block] getDieArea]
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
set area [format "%.0f" [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]]
puts "pnr cells $cells macros $macros die_um2 $area"
puts "pnr result [expr {$failed ? "FAIL" : "pass"}]"
