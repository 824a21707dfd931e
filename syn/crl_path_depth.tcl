# ============================================================================
# crl_path_depth.tcl
# Cell count along a timing path
# ============================================================================

proc cell_of { pin } {
  set name [get_full_name $pin]
  return [string range $name 0 [expr { [string last "/" $name] - 1 }]]
}

# Cells between the start point and the end point
proc depth_of { path_end } {
  set start_cell [cell_of [get_property $path_end startpoint]]
  set cells {}
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    set cell [cell_of $pin]
    if { [get_property $pin direction] == "output" && $cell != "" && $cell != $start_cell } {
      lappend cells $cell
    }
  }
  return [llength [lsort -unique $cells]]
}
