# ============================================================================
# crl_signoff_report.tcl
# Per-corner slack, reset checks and routing after layout
# ============================================================================

# Sourced by make pnr at the end of the flow's final report, with the routed
# design and its parasitics loaded. The flow's own metrics give the worst
# slack over both corners together, so each corner is reported here on its
# own. syn/run reads this file and fails on any line it cannot parse.

set report [open [file join $::env(REPORTS_DIR) crl_signoff.rpt] w]
set path_limit 1000000

# Formats a slack in picoseconds, or a dash when no path exists
proc crl_slack { value } {
  if { abs($value) >= 1e29 } {
    return "-"
  }
  return [format "%.1f" $value]
}

# ----------------------------------------------------------------------------
# Setup and hold per corner
# ----------------------------------------------------------------------------

foreach {title min_max} {setup max hold min} {
  puts $report "== $title"
  foreach corner $::env(CORNERS) {
    set slack [worst_slack -corner $corner -$min_max]
    set failing 0
    foreach path_end [find_timing_paths -corner $corner -path_delay $min_max -slack_max 0 \
        -group_path_count $path_limit -endpoint_path_count 1] {
      if { [$path_end slack] < 0 } {
        incr failing
      }
    }
    puts $report [format "%-4s %10s %8d" $corner [crl_slack $slack] $failing]
  }
}

# ----------------------------------------------------------------------------
# Reset recovery and removal
# ----------------------------------------------------------------------------

# Every endpoint reached from rst_ni is listed by its check. A corner with no
# recovery or no removal check shows that reset is not timed at all.
foreach {title min_max role} {recovery max recovery removal min removal} {
  puts $report "== $title"
  foreach corner $::env(CORNERS) {
    set count 0
    set worst 1e30
    foreach path_end [find_timing_paths -from [get_ports rst_ni] -corner $corner \
        -path_delay $min_max -group_path_count $path_limit -endpoint_path_count 1] {
      if { [$path_end check_role] == $role } {
        incr count
        set worst [expr { min($worst, [$path_end slack]) }]
      }
    }
    if { $count > 0 } {
      set worst [sta::time_sta_ui $worst]
    }
    puts $report [format "%-4s %10s %8d" $corner [crl_slack $worst] $count]
  }
}

# ----------------------------------------------------------------------------
# Port constraints
# ----------------------------------------------------------------------------

# One line per kind of missing input delay, output delay or constraint, with
# the number of pins it names
puts $report "== unconstrained"
foreach problem [sta::check_timing_cmd 1 1 0 0 1 0 0] {
  puts $report [format "%8d %s" [expr { [llength $problem] - 1 }] [lindex $problem 0]]
}

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A signal net with two or more pins and no wire has not been routed
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "== routing"
puts $report [format "nets     %8d" $nets]
puts $report [format "unrouted %8d" $unrouted]

puts $report "== end"
close $report
