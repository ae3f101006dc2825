# Worst slack per corner and unrouted nets of the routed design

set file $::env(REPORTS_DIR)/6_corners.rpt
set out [open $file w]

# Report the data checks of the clock and the recovery and removal checks of the reset, which OpenSTA puts in path
# group asynchronous, apart
set clock [get_name [lindex [all_clocks] 0]]
set checks [list $clock setup max $clock hold min asynchronous recovery max asynchronous removal min]

# Report worst slack per check and total negative slack over all checks at every corner
foreach corner $::env(CORNERS) {
  foreach {group check delay} $checks {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -path_group $group -group_path_count 1] 0]
    if {$path eq ""} {
      puts $out "corner $corner $check none"
    } else {
      puts $out "corner $corner $check [format %.1f [get_property $path slack]]"
    }
  }
  puts $out "corner $corner max_tns [format %.1f [total_negative_slack -corner $corner -max]]"
  puts $out "corner $corner min_tns [format %.1f [total_negative_slack -corner $corner -min]]"
}

# Count signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"
close $out
puts "corners: slack per corner and unrouted nets in $file"
