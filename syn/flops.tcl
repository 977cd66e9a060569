# Flop bits of one unit after elaboration, grouped by the first three levels of instance path
yosys -import
read_slang -f design.f --top $::env(UNIT)
hierarchy -top $::env(UNIT)
yosys proc
opt_clean

set totals [dict create]
set all 0
foreach type {$dff $adff $dffe $adffe $sdff $sdffe $aldff $dffsr} {
  foreach path [split [string trim [tee -q -s result.string select -list t:$type]] "\n"] {
    if {$path eq ""} {
      continue
    }
    set index [string first "/" $path]
    set module [string range $path 0 [expr {$index - 1}]]
    set cell [string range $path [expr {$index + 1}] end]
    set width [rtlil::get_param -uint $module $cell WIDTH]

    # $driver$lane[1].fifo.storage$123 becomes lane[].fifo.storage
    regsub {^\$driver\$} $cell {} name
    regsub {\$[0-9]+$} $name {} name
    regsub -all {\[[0-9]+\]} $name {[]} name
    set group [join [lrange [split $name "."] 0 2] "."]
    dict incr totals $group $width
    incr all $width
  }
}

puts "flops total $all"
foreach {group bits} [lsort -stride 2 -index 1 -integer -decreasing $totals] {
  puts "flops $group $bits"
}
