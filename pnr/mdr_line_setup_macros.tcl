# Every signal pin of a macro lies on its lower edge and only Metal5 crosses it. Placed freely,
# pairs of macros faced each other across one channel shut against the die edge, and global
# routing could not take their nets out. Here each macro faces down onto a channel of its own,
# open at both ends: the early half in the left column, the late half in the right one.

source [file join [file dirname [info script]] core_geometry.tcl]

# MACROS BY COLUMN
set columns [dict create early {} late {}]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp {^u_store\.u_(early|late)\.} $name -> half]} {
    dict lappend columns $half $name
  } else {
    error "line-setup floorplan: no place for macro $name"
  }
}

set rows 0
dict for {half names} $columns {
  dict set columns $half [lsort -dictionary $names]
  set rows [expr {max($rows, [llength $names])}]
}
if {$rows == 0} {
  error "line-setup floorplan: no macros"
}

# PITCHES
set master [[$block findInst [lindex [dict get $columns early] 0]] getMaster]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]
set top_gap 3.78          ;# one cell row above the top macros
set row_pitch [expr {($core_height - $top_gap) / $rows}]
set channel [expr {$row_pitch - $macro_height}]
if {$channel < 100.0} {
  error "line-setup floorplan: channels of [format %.1f $channel] um"
}

set margin 150.0
set middle_gap [expr {$core_width - 2 * $macro_width - 2 * $margin}]
if {$middle_gap < 300.0} {
  error "line-setup floorplan: a middle gap of [format %.1f $middle_gap] um"
}
set column_left [dict create \
  early [expr {$core_left + $margin}] \
  late  [expr {$core_left + $margin + $macro_width + $middle_gap}]]

# PLACEMENT
dict for {half names} $columns {
  set x [dict get $column_left $half]
  set row 0
  foreach name $names {
    set y [expr {$core_bottom + $row * $row_pitch + $channel}]
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    [$block findInst $name] setPlacementStatus LOCKED
    incr row
  }
}
