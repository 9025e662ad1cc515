# Places the unit's macros in one column at the west edge of the core, top down in name order,
# each mirrored so that its pin edge, drawn on the west side, faces east into the cells.
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set core [$block getCoreArea]
set gap 4.0
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set x [expr {double([$core xMin]) / $dbu}]
set top [expr {double([$core yMax]) / $dbu}]
foreach entry [lsort -index 0 $macros] {
  lassign $entry name inst
  set height [expr {double([[$inst getMaster] getHeight]) / $dbu}]
  set y [expr {$top - $height}]
  place_macro -macro_name $name -location [list $x $y] -orientation MY
  set top [expr {$y - $gap}]
}
