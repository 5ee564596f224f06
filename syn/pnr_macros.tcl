# Macro rows for the layout runs

# The macros go in rows along the bottom of the core, tallest first, each
# with its pin edge facing a channel on its left. The flow's macro placer
# then gets an empty command in its place, because its clustering of a flat
# unit ran over ten minutes for three macros on this machine.
set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set core [$block getCoreArea]
set core_left [expr { [$core xMin] / $dbu }]
set core_right [expr { [$core xMax] / $dbu }]
set core_bottom [expr { [$core yMin] / $dbu }]
set channel 10.0
# FL_MACRO_ROW_GAP widens the space between two rows of macros, so that the
# logic can sit between the rows instead of all above them.
set row_gap $channel
if { [info exists ::env(FL_MACRO_ROW_GAP)] } {
  set row_gap $::env(FL_MACRO_ROW_GAP)
}

proc fl_macro_height { inst } {
  return [[$inst getMaster] getHeight]
}

proc fl_by_height { first second } {
  return [expr { [fl_macro_height $second] - [fl_macro_height $first] }]
}

set x [expr { $core_left + $channel }]
set y [expr { $core_bottom + $channel / 2 }]
set row_height 0.0
foreach inst [lsort -command fl_by_height [find_macros]] {
  set width [expr { [[$inst getMaster] getWidth] / $dbu }]
  set height [expr { [[$inst getMaster] getHeight] / $dbu }]
  if { $x + $width > $core_right - $channel / 2 && $row_height > 0 } {
    set x [expr { $core_left + $channel }]
    set y [expr { $y + $row_height + $row_gap }]
    set row_height 0.0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  set x [expr { $x + $width + $channel }]
  set row_height [expr { max($row_height, $height) }]
}

proc rtl_macro_placer { args } {
  puts "Macros placed in rows by pnr_macros.tcl"
}
