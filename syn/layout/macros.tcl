# sram macros in one row along the bottom and one along the top of the core, pins facing inwards
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_lx [ord::dbu_to_microns [$core xMin]]
set core_ly [ord::dbu_to_microns [$core yMin]]
set core_ux [ord::dbu_to_microns [$core xMax]]
set core_uy [ord::dbu_to_microns [$core yMax]]

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [$inst getName]
  }
}
set macros [lsort $macros]
set per_row [expr { ([llength $macros] + 1) / 2 }]

set master [[$block findInst [lindex $macros 0]] getMaster]
set width [ord::dbu_to_microns [$master getWidth]]
set height [ord::dbu_to_microns [$master getHeight]]
set gap [expr { ($core_ux - $core_lx - $per_row * $width) / ($per_row + 1) }]

set index 0
foreach name $macros {
  set column [expr { $index % $per_row }]
  set x [expr { $core_lx + $gap + $column * ($width + $gap) }]
  if { $index < $per_row } {
    place_macro -macro_name $name -location [list $x $core_ly] -orientation MX
  } else {
    place_macro -macro_name $name -location [list $x [expr { $core_uy - $height }]] -orientation R0
  }
  [$block findInst $name] setPlacementStatus LOCKED
  incr index
}
