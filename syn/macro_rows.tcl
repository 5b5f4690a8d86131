# Macro rows facing the core's middle

# Half of the macros go in a row along the bottom of the core (R0) and the
# rest in a row along the top, mirrored (MX), so that the pin edge of every
# macro ends with its clock pins next to the band of standard cells between
# the rows, which keeps the leaf wires of the macros' clock tree short.
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $dbu}]
set core_right [expr {[$core xMax] / $dbu}]
set core_bottom [expr {[$core yMin] / $dbu}]
set core_top [expr {[$core yMax] / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]]
set half [expr {([llength $macros] + 1) / 2}]
set tallest 0
foreach inst $macros {
  set tallest [expr {max($tallest, [[$inst getMaster] getHeight] / $dbu)}]
}
if {2 * ($tallest + 2 * $halo_y) > $core_top - $core_bottom} {
  error "macro_rows: the two rows do not fit in the core"
}

# Fill each row from the left
foreach row {bottom top} first [list 0 $half] last [list [expr {$half - 1}] end] {
  set x [expr {$core_left + $halo_x}]
  foreach inst [lrange $macros $first $last] {
    set width [expr {[[$inst getMaster] getWidth] / $dbu}]
    set height [expr {[[$inst getMaster] getHeight] / $dbu}]
    if {$x + $width + $halo_x > $core_right} {
      error "macro_rows: [$inst getName] does not fit in the $row row"
    }
    if {$row eq "bottom"} {
      place_macro -macro_name [$inst getName] -location [list $x [expr {$core_bottom + $halo_y}]] \
        -orientation R0
    } else {
      place_macro -macro_name [$inst getName] \
        -location [list $x [expr {$core_top - $halo_y - $height}]] -orientation MX
    }
    set x [expr {$x + $width + 2 * $halo_x}]
  }
}
