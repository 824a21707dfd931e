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
# Register and port paths per corner
# ----------------------------------------------------------------------------

# Register paths run from a flop or macro to a flop data pin or macro input.
# Port paths start at an input or end at an output and carry the port
# budgets of the constraints. rst_ni is left out, because its recovery
# checks have their own section.
set register_starts [all_registers -clock_pins]
set register_ends   [all_registers -data_pins]
foreach pin [get_pins -quiet -of_objects [get_cells -quiet -filter "is_memory == 1" *] \
               -filter "direction == input"] {
  if { [regexp {/clk$|/[rw]clk$} [get_full_name $pin]] } {
    lappend register_starts $pin
  } else {
    lappend register_ends $pin
  }
}
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]

# Worst slack from and to the given pins, where an empty list is any pin
proc crl_worst { corner from to } {
  set worst 1e30
  set limits {}
  if { [llength $from] > 0 } {
    lappend limits -from $from
  }
  if { [llength $to] > 0 } {
    lappend limits -to $to
  }
  foreach path_end [find_timing_paths -corner $corner -path_delay max -group_path_count 1 \
                      {*}$limits] {
    set worst [expr { min($worst, [sta::time_sta_ui [$path_end slack]]) }]
  }
  return $worst
}

puts $report "== setup by path class"
foreach corner $::env(CORNERS) {
  set registers 1e30
  if { [llength $register_starts] > 0 && [llength $register_ends] > 0 } {
    set registers [crl_worst $corner $register_starts $register_ends]
  }
  set ports 1e30
  if { [llength $data_inputs] > 0 } {
    set ports [crl_worst $corner $data_inputs {}]
  }
  if { [llength [all_outputs]] > 0 } {
    set ports [expr { min($ports, [crl_worst $corner {} [all_outputs]]) }]
  }
  puts $report [format "%-4s %-9s %10s" $corner registers [crl_slack $registers]]
  puts $report [format "%-4s %-9s %10s" $corner ports [crl_slack $ports]]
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
