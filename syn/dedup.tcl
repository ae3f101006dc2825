# One module for each set of lane instances that elaborated alike

# Modules of lanes other than lane 0 of core 0, with the module they should equal
proc lane_zero {name} {
  regsub -all {gen_lane\[[0-9]+\]} $name {gen_lane[0]} zero
  regsub -all {gen_core\[[0-9]+\]} $zero {gen_core[0]} zero
  return $zero
}
proc module_text {name} {
  set text [tee -q -s result.string dump =$name]
  regsub -all {gen_lane\[[0-9]+\]} $text {gen_lane[0]} text
  regsub -all {gen_core\[[0-9]+\]} $text {gen_core[0]} text
  return $text
}

# Give the generated names of every lane module numbers in order of creation
yosys rename -enumerate =*gen_lane*

set merged 0
set kept 0
foreach name [split [tee -q -s result.string select -list-mod =*] "\n"] {
  set name [string trim $name]
  if {$name eq "" || ![regexp {gen_lane\[[0-9]+\]} $name] || $name eq [lane_zero $name]} {
    continue
  }
  set zero [lane_zero $name]
  if {[module_text $name] ne [module_text $zero]} {
    puts "dedup: $name differs from $zero and is kept"
    incr kept
    continue
  }
  yosys chtype -map $name $zero
  yosys delete =$name
  incr merged
}
puts "dedup: $merged lane modules merged into lane 0 of core 0, $kept kept"
