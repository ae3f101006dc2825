# Worst slack per corner and unrouted nets of the routed design

set file $::env(REPORTS_DIR)/6_corners.rpt
set out [open $file w]

# Report worst and total negative setup and hold slack at every corner
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] 0]
    if {$path eq ""} {
      puts $out "corner $corner $check none"
    } else {
      puts $out "corner $corner $check [format %.1f [get_property $path slack]]"
    }
    puts $out "corner $corner ${check}_tns [format %.1f [total_negative_slack -corner $corner -$delay]]"
  }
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
