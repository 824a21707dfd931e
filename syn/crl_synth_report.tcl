# ============================================================================
# crl_synth_report.tcl
# Cell counts and buffered timing of each unit
# ============================================================================

set units {
  u_ingress u_sequencer u_risk u_instrument u_dispatch u_match
  u_order_pool u_ladder u_auction u_journal u_report u_control
}
set array_limit_bits 4096
set report [open $::env(CRL_REPORT) w]

# Unit of an instance or pin name, "top" for the engine glue and the ports.
# OpenDB escapes the divider and brackets of flattened names.
proc unit_of { name } {
  if { [regexp {^\\?u_engine[./](u_[a-z_]+)\\?[./]} $name -> unit]
       && [lsearch -exact $::units $unit] >= 0 } {
    return $unit
  }
  return top
}

proc section { title } {
  puts $::report "== $title"
  flush $::report
  puts "crl_synth_report: $title at [clock format [clock seconds] -format %T]"
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

# The flow resolves the slow-corner Liberty and the LEFs, and they are read
# where they lie in the platform.
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
source $::env(SET_RC_TCL)
set_dont_use $::env(DONT_USE_CELLS)

set block        [ord::get_db_block]
set dbu          [$block getDbUnitsPerMicron]
set first_new_id 1
foreach inst [$block getInsts] {
  set first_new_id [expr { max($first_new_id, [$inst getId] + 1) }]
}

# ----------------------------------------------------------------------------
# Cells per unit
# ----------------------------------------------------------------------------

# Buffers added by the resizer have names outside every unit, so they are
# counted with the unit of the cell that drives them.
proc inst_unit { inst } {
  global first_new_id driver_unit
  set id [$inst getId]
  if { $id < $first_new_id } {
    return [unit_of [$inst getName]]
  }
  if { [info exists driver_unit($id)] } {
    return $driver_unit($id)
  }
  set unit top
  foreach iterm [$inst getITerms] {
    if { [$iterm isInputSignal] && [$iterm getNet] ne "NULL" } {
      set driver [[$iterm getNet] getFirstOutput]
      if { $driver ne "NULL" } {
        set unit [inst_unit [$driver getInst]]
      }
      break
    }
  }
  set driver_unit($id) $unit
  return $unit
}

proc count_cells { title } {
  global block dbu units
  set master_area [dict create]
  foreach unit [concat $units top] {
    foreach key {cells area macros macro_area} {
      set count($unit,$key) 0
    }
  }

  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set master_name [$master getName]
    if { ![dict exists $master_area $master_name] } {
      dict set master_area $master_name \
        [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
    }
    set area [dict get $master_area $master_name]
    set unit [inst_unit $inst]
    if { [$master isBlock] } {
      incr count($unit,macros)
      set count($unit,macro_area) [expr { $count($unit,macro_area) + $area }]
    } else {
      incr count($unit,cells)
      set count($unit,area) [expr { $count($unit,area) + $area }]
    }
  }

  section $title
  puts $::report [format "%-14s %9s %12s %7s %12s" unit cells area_um2 macros macro_um2]
  foreach unit [concat $units top] {
    puts $::report [format "%-14s %9d %12.1f %7d %12.1f" $unit $count($unit,cells) \
                      $count($unit,area) $count($unit,macros) $count($unit,macro_area)]
  }
}

count_cells "cells after synthesis"

# ----------------------------------------------------------------------------
# Flop arrays
# ----------------------------------------------------------------------------

# Flops are grouped by register name with the mapping suffix and the bit
# and word indices removed, so one group is one array or vector of the RTL.
# Indices of generate blocks are kept, so each copy counts alone.
foreach inst [$block getInsts] {
  if { ![regexp {DFF} [[$inst getMaster] getName]] } {
    continue
  }
  set name [string map {\\ {}} [$inst getName]]
  set unit [unit_of $name]
  regsub {^u_engine[./]u_[a-z_]+[./]} $name {} register
  regsub {\$.*$} $register {} register
  regexp {^(.*\.)?([^.]*)$} $register -> scope register
  regsub -all {\[[0-9]+\]} $register {} register
  set register $scope$register
  incr flop_bits([list $unit $register])
}

section "flop arrays over $array_limit_bits bits"
puts $report [format "%-14s %9s  %s" unit bits register]
foreach key [lsort [array names flop_bits]] {
  if { $flop_bits($key) > $array_limit_bits } {
    puts $report [format "%-14s %9d  %s" [lindex $key 0] $flop_bits($key) [lindex $key 1]]
  }
}

# ----------------------------------------------------------------------------
# Buffering
# ----------------------------------------------------------------------------

# No placement exists, so wires have no length and the resizer buffers for
# the pin loads alone. Without -pre_placement it resizes the driver of a
# net to hundreds of macro pins but inserts no buffer.
repair_design -pre_placement -verbose

section "design rules after repair"
puts $report [format "%-14s %9d" max_slew [sta::max_slew_violation_count]]
puts $report [format "%-14s %9d" max_cap [sta::max_capacitance_violation_count]]
puts $report [format "%-14s %9d" max_fanout [sta::max_fanout_violation_count]]

count_cells "cells after repair"

# ----------------------------------------------------------------------------
# Setup per unit
# ----------------------------------------------------------------------------

# Endpoints are flop data pins and macro inputs, so rst_ni, which has no
# buffer tree before placement, is not timed.
source [file join [file dirname [info script]] crl_path_depth.tcl]

set macro_inputs [get_pins -quiet -of_objects [get_cells -filter "is_memory == 1" *] \
                    -filter "direction == input"]
foreach pin [concat [all_registers -data_pins] $macro_inputs] {
  if { ![regexp {/clk$|/[rw]clk$} [get_full_name $pin]] } {
    lappend ends([unit_of [get_full_name $pin]]) $pin
  }
}

section "setup per unit"
puts $report [format "%-14s %9s %7s %5s  %s" unit slack_ps failing depth "start -> end"]
foreach unit [concat $units top] {
  if { ![info exists ends($unit)] } {
    puts $report [format "%-14s %9s %7s %5s  no endpoint" $unit - - -]
    continue
  }
  set failing 0
  foreach pin $ends($unit) {
    set slack [get_property $pin slack_max]
    if { $slack ne "INF" && $slack < 0 } {
      incr failing
    }
  }
  set path_end [find_timing_paths -path_delay max -to $ends($unit) -group_path_count 1]
  if { $path_end eq "" } {
    puts $report [format "%-14s %9s %7d %5s  unconstrained" $unit - $failing -]
    continue
  }
  puts $report [format "%-14s %9.1f %7d %5d  %s -> %s" $unit [get_property $path_end slack] \
                  $failing [depth_of $path_end] \
                  [get_full_name [get_property $path_end startpoint]] \
                  [get_full_name [get_property $path_end endpoint]]]
}

# ----------------------------------------------------------------------------
# Register and port paths per unit
# ----------------------------------------------------------------------------

# A unit's register paths start at one of its flops or macros and end at
# another. Its port paths cross its boundary, in or out, so a path from one
# unit into another counts for both.
foreach inst [$block getInsts] {
  if { [$inst getId] >= $first_new_id } {
    set added_unit([$inst getName]) [inst_unit $inst]
  }
}

proc pin_unit { pin } {
  global added_unit
  set cell [cell_of $pin]
  if { [info exists added_unit($cell)] } {
    return $added_unit($cell)
  }
  return [unit_of $cell/]
}

foreach pin [all_registers -clock_pins] {
  lappend starts([pin_unit $pin]) $pin
  set clock_pin([get_full_name $pin]) 1
}
foreach pin $macro_inputs {
  if { [regexp {/clk$|/[rw]clk$} [get_full_name $pin]] } {
    lappend starts([pin_unit $pin]) $pin
    set clock_pin([get_full_name $pin]) 1
  }
}

# The worst path through a load pin whose net is driven from another unit,
# or from a port, is the worst path that crosses there. Clock pins are left
# out, because their slack is that of the paths their flop starts.
foreach unit [concat $units top] {
  set port_worst($unit) 1e30
}
foreach net [get_nets -quiet *] {
  set source_unit ""
  set loads {}
  foreach pin [get_pins -quiet -of_objects $net] {
    if { [get_property $pin direction] eq "output" } {
      set source_unit [pin_unit $pin]
    } else {
      lappend loads $pin
    }
  }
  foreach port [get_ports -quiet -of_objects $net] {
    if { [get_property $port direction] eq "input" } {
      set source_unit top
    } else {
      lappend loads $port
    }
  }
  if { $source_unit eq "" } {
    continue
  }
  foreach load $loads {
    set load_unit [pin_unit $load]
    if { $load_unit eq $source_unit || [info exists clock_pin([get_full_name $load])] } {
      continue
    }
    set slack [get_property $load slack_max]
    if { $slack eq "INF" || abs($slack) >= 1e29 } {
      continue
    }
    foreach unit [list $source_unit $load_unit] {
      set port_worst($unit) [expr { min($port_worst($unit), $slack) }]
    }
  }
}

proc slack_text { slack } {
  if { abs($slack) >= 1e29 } {
    return -
  }
  return [format "%.1f" $slack]
}

# The worst path into a unit's endpoints is often a register path already,
# and only the other units need a search of their own
section "register and port paths per unit"
puts $report [format "%-14s %12s %12s" unit registers_ps ports_ps]
foreach unit [concat $units top] {
  set register_worst 1e30
  if { [info exists ends($unit)] && [info exists starts($unit)] } {
    set path_end [find_timing_paths -path_delay max -to $ends($unit) -group_path_count 1]
    set start ""
    if { $path_end ne "" } {
      set start [get_property $path_end startpoint]
    }
    if { $start ne "" && [pin_unit $start] eq $unit
         && [string first / [get_full_name $start]] >= 0 } {
      set register_worst [get_property $path_end slack]
    } else {
      set path_end [find_timing_paths -path_delay max -from $starts($unit) -to $ends($unit) \
                      -group_path_count 1]
      if { $path_end ne "" } {
        set register_worst [get_property $path_end slack]
      }
    }
  }
  puts $report [format "%-14s %12s %12s" $unit [slack_text $register_worst] \
                  [slack_text $port_worst($unit)]]
}

section end
close $report
