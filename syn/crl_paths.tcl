# ============================================================================
# crl_paths.tcl
# Worst setup paths of each engine unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(CRL_PATHS_STAGE)
if { [file exists $::env(RESULTS_DIR)/$stage.odb] } {
  load_design $stage.odb $stage.sdc
} else {
  load_design $stage.v $stage.sdc
}

set units {
  u_ingress u_sequencer u_risk u_instrument u_dispatch u_match
  u_order_pool u_ladder u_auction u_journal u_report u_control
}
set per_unit     $::env(CRL_PATHS_PER_UNIT)
set report_file  $::env(CRL_PATHS_REPORT)

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

# Unit of a pin, from its instance path below the engine. Flattened names
# join the levels with a dot, kept hierarchy with a slash.
proc unit_of { pin } {
  set name [get_full_name $pin]
  if { [regexp {u_engine[./](u_[a-z_]+)[./]} $name -> unit] } {
    return $unit
  }
  if { [regexp {u_engine[./]} $name] } {
    return engine
  }
  return port
}

# Instance part of a pin name, empty for a port
proc cell_of { pin } {
  set name [get_full_name $pin]
  set slash [string last "/" $name]
  return [expr { $slash < 0 ? "" : [string range $name 0 [expr { $slash - 1 }]] }]
}

# Cells between the start and end points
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

# ----------------------------------------------------------------------------
# Worst endpoints of each unit
# ----------------------------------------------------------------------------

# Setup only. Reset recovery is not timed before placement because rst_ni
# has no buffer tree yet and is false-pathed in the constraints. Endpoints
# are the flop data pins and macro inputs below the unit's instance.
set out [open $report_file w]
puts $out [format "%-12s %9s %5s  %s" unit slack depth "start -> end"]
foreach unit $units {
  set ends [get_pins -quiet u_engine?${unit}?*/D]
  set ends [concat $ends [get_pins -quiet u_engine?${unit}?*u_macro/*_in*]]
  if { [llength $ends] == 0 } {
    puts $out [format "%-12s %9s %5s  no endpoint found" $unit - -]
    continue
  }
  set path_ends [find_timing_paths -path_delay max -to $ends -group_path_count $per_unit \
                   -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack]
  foreach path_end $path_ends {
    puts $out [format "%-12s %9.1f %5d  %s -> %s" $unit [get_property $path_end slack] \
                 [depth_of $path_end] [get_full_name [get_property $path_end startpoint]] \
                 [get_full_name [get_property $path_end endpoint]]]
  }
}
close $out
