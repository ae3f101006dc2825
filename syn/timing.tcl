# Static timing at the slow corner

set top $::env(SYN_TOP)
set reports $::env(SYN_REPORTS)
set ::env(DESIGN_NAME) $top
set start [clock seconds]

# Limit the fanout of a reset buffer, which stands in for the wire load that the unplaced netlist lacks
set reset_fanout 16

# Read the cell views, the RAM models and the netlist
read_lef $::env(SYN_TECH_LEF)
read_lef $::env(SYN_CELL_LEF)
read_lef $reports/rams.lef
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_liberty $reports/rams.lib
read_verilog $::env(SYN_NETLIST)
link_design $top
read_sdc $::env(SYN_SDC)
set_dont_use $::env(SYN_DONT_USE)
set clock [get_name [lindex [all_clocks] 0]]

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
puts "timing: netlist of $top read, [llength $launchers] registers and RAMs, [expr {[clock seconds] - $start}] s"

# Find the reset nets, those that reach an asynchronous set or clear pin from a port or from logic. A driver
# without inputs is a tie cell.
set reset_nets {}
set tied {}
foreach net [get_nets -of_objects [all_registers -async_pins]] {
  set name [get_full_name $net]
  if {[dict exists $reset_nets $name] || [dict exists $tied $name]} {
    continue
  }
  set source cell
  if {[llength [get_ports -quiet -of_objects $net]] > 0} {
    set source port
  } else {
    set driver [get_cells -of_objects [get_pins -of_objects $net -filter "direction == output"]]
    if {[llength [get_pins -of_objects $driver -filter "direction == input"]] == 0} {
      dict set tied $name 1
      continue
    }
  }
  dict set reset_nets $name [list $net $source [llength [get_pins -of_objects $net]]]
}

# Buffer only the reset nets, so that the data paths are timed as synthesized
set_dont_touch [get_nets -hierarchical *]
dict for {name entry} $reset_nets {
  unset_dont_touch [lindex $entry 0]
}

# Give every unit on a reset from a cell, the synchronizer, a buffer of its own at its rst_n, as the unit layout
# places one at each input port. Its input pin is the unit's port in the reports below.
set patterns {}
foreach unit $::env(SYN_UNITS) {
  dict set patterns $unit "^([string map {{[*]} {\[[0-9]+\]} . {\.}} $unit])\[/.\]"
}
set buffer [lindex $::env(SYN_BUFFER) 0]
set ports {}
dict for {name entry} $reset_nets {
  lassign $entry net source
  if {$source ne "cell"} {
    continue
  }
  set groups {}
  foreach pin [get_pins -of_objects $net -filter "direction == input"] {
    set cell [string map {\\ {}} [get_full_name [get_cells -of_objects $pin]]]
    dict for {unit pattern} $patterns {
      if {[regexp $pattern $cell -> instance]} {
        dict lappend groups $instance $pin
        break
      }
    }
  }
  dict for {instance pins} $groups {
    set port_buffer [insert_buffer -buffer_cell $buffer -net $net -load_pins $pins -buffer_name reset_port]
    dict set ports $instance [get_pins -of_objects $port_buffer -filter "direction == input"]
  }
}

# Build the reset trees by fanout, before placement
set_max_fanout $reset_fanout [current_design]
repair_design -pre_placement

# Restore the default delay calculator of OpenSTA, because repair_design -pre_placement leaves its own estimate in
# place, which changed the delay of every data path
set_delay_calculator dmp_ceff_elmore
puts "timing: reset trees built, fanout at most $reset_fanout, [expr {[clock seconds] - $start}] s"

# Report the worst register-to-register path that ends in each unit
set summary [open $reports/units.txt w]
foreach unit [dict keys $units] {
  set cells [dict get $units $unit]
  puts $summary "unit $unit cells [llength $cells]"
  if {[llength $cells] == 0} {
    continue
  }
  set file $reports/path_[regsub -all {[^A-Za-z0-9]+} $unit _].txt
  report_checks -from $launchers -to $cells -path_delay max -path_group $clock -group_path_count 1 -digits 1 \
    -fields {fanout} > $file
  puts $summary "report $unit $file"
}
close $summary
puts "timing: data paths of [dict size $units] units reported, [expr {[clock seconds] - $start}] s"

# Report the recovery and removal slack of the reset in each unit, and the release of the reset at each unit port
set reset [open $reports/reset.txt w]
puts $reset "budget [format %.1f $reset_min] [format %.1f $reset_max]"
dict for {name entry} $reset_nets {
  puts $reset "net [lindex $entry 1] [lindex $entry 2] $name"
}
foreach unit [dict keys $units] {
  set cells [dict get $units $unit]
  foreach {check delay} {recovery max removal min} {
    set path [lindex [find_timing_paths -to $cells -path_delay $delay -path_group asynchronous] 0]
    if {$path eq ""} {
      puts $reset "$check $unit none"
    } else {
      puts $reset "$check $unit [format %.1f [get_property $path slack]]"
    }
  }
}
dict for {instance pin} $ports {
  set early [format %.1f [get_property $pin arrival_min_rise]]
  set late [format %.1f [get_property $pin arrival_max_rise]]
  puts $reset "port [unit_name $instance] $instance $early $late"
}
close $reset
report_checks -path_group asynchronous -path_delay max -digits 1 -fields {fanout} > $reports/recovery.txt
report_checks -path_group asynchronous -path_delay min -digits 1 -fields {fanout} > $reports/removal.txt
puts "timing: reset of [dict size $reset_nets] nets and [dict size $ports] unit ports reported, [expr {[clock seconds] - $start}] s"

# Report the worst paths of the whole design
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end -digits 1 > $reports/worst_endpoints.txt
report_checks -path_delay max -digits 1 -fields {fanout} > $reports/worst_path.txt
report_tns -digits 1 > $reports/tns.txt
report_wns -digits 1 > $reports/wns.txt
report_check_types -max_slew -max_capacitance -violators > $reports/drv.txt
puts "timing: done after [expr {[clock seconds] - $start}] s"
