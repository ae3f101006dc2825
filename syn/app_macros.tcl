# Macro array of nbl_app

# The automatic placer spread the macros along the core boundary, and their clock tree skewed by 360 ps. This array
# keeps them close, with the two macro rows of a bank column stacked. Pairs of macro columns face each other across a
# channel for the cells at their pins, and the array sits in the middle of the core.
set channel 12.0
set back_gap 4.0
set tier_gap 4.0

# Flip every odd tier upside down when asked, so that the clock pins at the top edge of a macro meet those of the
# tier above across the tier gap
set face_tiers [expr {[info exists ::env(NBL_APP_FACE_TIERS)] && $::env(NBL_APP_FACE_TIERS)}]

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]

# Find every macro with its bank, macro row and macro column
set macros {}
set banks 0
set rows 0
set columns 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {gen_bank\\?\[(\d+)\\?\].*gen_rows\\?\[(\d+)\\?\].*gen_columns\\?\[(\d+)\\?\]} $name -> bank row column]} {
    error "app_macros: macro $name has no bank, row and column in its name"
  }
  lappend macros [list $inst $bank $row $column]
  set banks [expr {max($banks, $bank + 1)}]
  set rows [expr {max($rows, $row + 1)}]
  set columns [expr {max($columns, $column + 1)}]
}
if {[llength $macros] != $banks * $rows * $columns} {
  error "app_macros: [llength $macros] macros for $banks banks of $rows x $columns"
}
set master [[lindex $macros 0 0] getMaster]
set width [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

# Put half the banks side by side in each half of the array, or fewer across when that array is wider
# than the core, as the wider words of the GF(256) build make it
set core [$block getCoreArea]
set core_w [expr {([$core xMax] - [$core xMin]) / double($dbu)}]
set core_h [expr {([$core yMax] - [$core yMin]) / double($dbu)}]
set pair_w [expr {2 * $width + $channel + $back_gap}]

proc array_size {banks banks_across rows columns width height pair_w back_gap tier_gap} {
  set array_columns [expr {$banks_across * $columns}]
  set array_tiers [expr {(($banks + $banks_across - 1) / $banks_across) * $rows}]
  set array_w [expr {($array_columns / 2) * $pair_w + ($array_columns % 2) * ($width + $back_gap) - $back_gap}]
  set array_h [expr {$array_tiers * ($height + $tier_gap) - $tier_gap}]
  return [list $array_columns $array_tiers $array_w $array_h]
}

set banks_across [expr {($banks + 1) / 2}]
lassign [array_size $banks $banks_across $rows $columns $width $height $pair_w $back_gap $tier_gap] \
  array_columns array_tiers array_w array_h
# A build whose banks hold many macro rows, as LANES 2 at GF_PMAX 8 with 14 banks of 6 macros, stacks
# its banks higher than the core, so put more of them side by side
while {$array_h > $core_h && $banks_across < $banks} {
  incr banks_across
  lassign [array_size $banks $banks_across $rows $columns $width $height $pair_w $back_gap $tier_gap] \
    array_columns array_tiers array_w array_h
}
while {$array_w > $core_w && $banks_across > 1} {
  set banks_across [expr {($banks_across + 1) / 2}]
  lassign [array_size $banks $banks_across $rows $columns $width $height $pair_w $back_gap $tier_gap] \
    array_columns array_tiers array_w array_h
}

# Centre the array in the core
set x0 [expr {([$core xMin] + [$core xMax]) / 2.0 / $dbu - $array_w / 2.0}]
set y0 [expr {([$core yMin] + [$core yMax]) / 2.0 / $dbu - $array_h / 2.0}]
if {$x0 < [$core xMin] / double($dbu) || $y0 < [$core yMin] / double($dbu)} {
  error "app_macros: array of ${array_w} x ${array_h} um larger than the core of ${core_w} x ${core_h} um"
}

# Place each macro, the left column of a pair mirrored so that its pins face the channel
foreach entry $macros {
  lassign $entry inst bank row column
  set array_column [expr {($bank % $banks_across) * $columns + $column}]
  set tier [expr {($bank / $banks_across) * $rows + $row}]
  set x [expr {$x0 + ($array_column / 2) * $pair_w}]
  set facing [expr {$face_tiers && $tier % 2}]
  if {$array_column % 2} {
    set x [expr {$x + $width + $channel}]
    set orient [expr {$facing ? "MX" : "R0"}]
  } else {
    set orient [expr {$facing ? "R180" : "MY"}]
  }
  set y [expr {$y0 + $tier * ($height + $tier_gap)}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
}
puts "app_macros: [llength $macros] macros in $array_columns columns and $array_tiers tiers, ${array_w} x ${array_h} um[expr {$face_tiers ? ", odd tiers flipped" : ""}]"
