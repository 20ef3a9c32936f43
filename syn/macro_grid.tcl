# Weight store macro grid
# The macros are placed in columns, pins to the left, with a routing channel beside every
# column, because all 769 pins of a fakeram7 macro sit on its left edge. The core area of
# the lgm_wbuf layout in syn/config.mk is sized to this grid, so change both together.
set grid_origin_x 27.0
set grid_origin_y 15.0
set column_pitch 50.0
set row_pitch 90.0
set rows_per_column 4

# Collect macros by name
set macros {}
foreach inst [[ord::get_db_block] getInsts] {
  if { [[$inst getMaster] getType] == "BLOCK" } {
    lappend macros [$inst getName]
  }
}
set macros [lsort -dictionary $macros]

# Place them column by column
set index 0
foreach name $macros {
  set column [expr {$index / $rows_per_column}]
  set row [expr {$index % $rows_per_column}]
  set x [expr {$grid_origin_x + $column * $column_pitch}]
  set y [expr {$grid_origin_y + $row * $row_pitch}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0
  incr index
}
puts "macro_grid: placed $index macros"
