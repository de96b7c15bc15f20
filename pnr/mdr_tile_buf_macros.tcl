# Only Metal5, a horizontal layer, crosses a macro, and every signal pin lies on its lower
# edge. The macros of one 64-bit slice share their data nets, so each slice gets a row: the
# banks of half 0 face down onto a channel and those of half 1 face up onto it.

source [file join [file dirname [info script]] core_geometry.tcl]

# MACROS BY ROW AND SLOT
# Slots 0 to 3 are the upper macros from left to right, slots 4 to 7 the lower ones.
set rows [dict create]
set stage {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set index {\\?\[([0-9]+)\\?\]}
  if {[regexp "^u_(color|depth)_plane\\.u_bank\\.g_half$index\\.g_bank$index\\..*g_col$index" \
        $name -> plane half bank column]} {
    dict set rows "$plane $column" [expr {4 * $half + $bank}] $name
  } elseif {[string match "u_store.*" $name]} {
    lappend stage $name
  } else {
    error "tile-buffer floorplan: no place for macro $name"
  }
}
set slot 0
foreach name [lsort -dictionary $stage] {
  dict set rows "store" $slot $name
  incr slot
}

# Depth slices at the bottom, the staging macros between the color slices that feed them
set order {}
for {set column 0} {$column < 8} {incr column} {
  lappend order "depth $column"
}
for {set column 0} {$column < 8} {incr column} {
  if {$column == 4} {
    lappend order "store"
  }
  lappend order "color $column"
}
if {[llength $order] != [dict size $rows]} {
  error "tile-buffer floorplan: [dict size $rows] macro rows, expected [llength $order]"
}

# PITCHES
set master [[$block findInst [dict get $rows "depth 0" 0]] getMaster]
set macro_width  [expr {double([$master getWidth]) / $dbu}]
set macro_height [expr {double([$master getHeight]) / $dbu}]
set back_gap 3.78        ;# one cell row between the backs of neighbouring rows
set row_pitch [expr {$core_height / [llength $order]}]
set channel [expr {$row_pitch - 2 * $macro_height - $back_gap}]
if {$channel < 100.0} {
  error "tile-buffer floorplan: channels of [format %.1f $channel] um"
}

# Vertical wires pass in the gaps between the macro columns. The store and load logic draws
# the color slices together in the middle, so the middle gap takes most of the width.
set margin 150.0
set side_gap 300.0
set middle_gap [expr {$core_width - 4 * $macro_width - 2 * $margin - 2 * $side_gap}]
if {$middle_gap < 600.0} {
  error "tile-buffer floorplan: a middle gap of [format %.1f $middle_gap] um"
}
set column_left [list \
  [expr {$core_left + $margin}] \
  [expr {$core_left + $margin + $macro_width + $side_gap}] \
  [expr {$core_left + $margin + 2 * $macro_width + $side_gap + $middle_gap}] \
  [expr {$core_left + $margin + 3 * $macro_width + 2 * $side_gap + $middle_gap}]]

# PLACEMENT
set row 0
foreach key $order {
  set lower_y [expr {$core_bottom + $back_gap / 2 + $row * $row_pitch}]
  set upper_y [expr {$lower_y + $macro_height + $channel}]
  dict for {slot name} [dict get $rows $key] {
    set x [lindex $column_left [expr {$slot % 4}]]
    if {$slot < 4} {
      place_macro -macro_name $name -location [list $x $upper_y] -orientation R0
    } else {
      place_macro -macro_name $name -location [list $x $lower_y] -orientation MX
    }
    [$block findInst $name] setPlacementStatus LOCKED
  }
  incr row
}
