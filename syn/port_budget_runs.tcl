# Run membership of leaf pins for the port budget scripts

# Innermost run around a leaf pin, "" for the top level
set run_of_cell {}
proc fl_run { pin_name } {
  set cell [string range $pin_name 0 [expr { [string last "/" $pin_name] - 1 }]]
  if { [dict exists $::run_of_cell $cell] } {
    return [dict get $::run_of_cell $cell]
  }
  set scope $cell
  set run ""
  while { [set cut [string last "/" $scope]] > 0 } {
    set scope [string range $scope 0 [expr { $cut - 1 }]]
    if { [dict exists $::run_names $scope] } {
      set run $scope
      break
    }
  }
  dict set ::run_of_cell $cell $run
  return $run
}
