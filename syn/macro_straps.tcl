# Macro columns on the power straps

# A fakeram_512x8 macro is 4.18 um wide, narrower than the 5.4 um pitch of
# the platform's M5 power straps, so a macro that falls between two straps
# has no via to its M4 power pins and the power grid fails (PDN-0233). Each
# macro is therefore placed in a column whose left edge lies 0.2 um left of
# a strap. The 1.026 um between the core and the die origin keeps the strap
# inside the macro whichever of the two the grid counts its offset from.
set strap_pitch 5.4
set strap_offset 0.3
set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / $dbu}]
set core_right [expr {[$core xMax] / $dbu}]
set core_bottom [expr {[$core yMin] / $dbu}]
set core_top [expr {[$core yMax] / $dbu}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Fill rows from the bottom left
set x [expr {$core_left + $halo_x}]
set y [expr {$core_bottom + $halo_y}]
set row_height 0
foreach inst [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} [find_macros]] {
  set width [expr {[[$inst getMaster] getWidth] / $dbu}]
  set height [expr {[[$inst getMaster] getHeight] / $dbu}]

  # Find the first strap far enough right of the last column
  set strap [expr {$strap_offset + ceil(($x + 0.2 - $strap_offset) / $strap_pitch) * $strap_pitch}]
  if {$strap - 0.2 + $width + $halo_x > $core_right} {
    set x [expr {$core_left + $halo_x}]
    set y [expr {$y + $row_height + 2 * $halo_y}]
    set row_height 0
    set strap [expr {$strap_offset + ceil(($x + 0.2 - $strap_offset) / $strap_pitch) * $strap_pitch}]
  }
  if {$y + $height + $halo_y > $core_top} {
    error "macro_straps: [$inst getName] does not fit in the core"
  }

  set left [expr {$strap - 0.2}]
  place_macro -macro_name [$inst getName] -location [list $left $y] -orientation R0
  set x [expr {$left + $width + 2 * $halo_x}]
  set row_height [expr {max($row_height, $height)}]
}
