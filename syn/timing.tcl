# Static timing at the slow corner

set top $::env(SYN_TOP)
set reports $::env(SYN_REPORTS)
set ::env(DESIGN_NAME) $top

# Read the libraries, the RAM models and the netlist
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_liberty $reports/rams.lib
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc $::env(SYN_SDC)

# Time data pins only, because the reset tree is not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Group the registers and RAMs by unit, all lanes and cores of a unit together
proc unit_name {name} {
  regsub -all {\\} $name {} name
  regsub -all {gen_lane\[[0-9]+\]} $name {gen_lane[*]} name
  regsub -all {gen_core\[[0-9]+\]} $name {gen_core[*]} name
  return $name
}

set units {}
foreach unit $::env(SYN_UNITS) {
  dict set units $unit {}
}
set rest {}
set rams [get_cells -hierarchical -filter "ref_name =~ nbl_ram_*"]
set launchers [concat [all_registers -cells] $rams]
foreach cell $launchers {
  set name [unit_name [get_full_name $cell]]
  set owner ""
  foreach unit [dict keys $units] {
    if {[string first "$unit/" $name] == 0 || [string first "$unit." $name] == 0} {
      set owner $unit
      break
    }
  }
  if {$owner eq ""} {
    lappend rest $cell
  } else {
    dict lappend units $owner $cell
  }
}
dict set units $top $rest

# Report the worst register-to-register path that ends in each unit
set summary [open $reports/units.txt w]
foreach unit [dict keys $units] {
  set cells [dict get $units $unit]
  puts $summary "unit $unit cells [llength $cells]"
  if {[llength $cells] == 0} {
    continue
  }
  set file $reports/path_[regsub -all {[^A-Za-z0-9]+} $unit _].txt
  report_checks -from $launchers -to $cells -path_delay max -group_path_count 1 -digits 1 \
    -fields {fanout} > $file
  puts $summary "report $unit $file"
}
close $summary

# Report the worst paths of the whole design
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1 > $reports/worst_endpoints.txt
report_checks -path_delay max -digits 1 -fields {fanout} > $reports/worst_path.txt
report_tns -digits 1 > $reports/tns.txt
report_wns -digits 1 > $reports/wns.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $reports/drv.txt
puts "timing: done"
