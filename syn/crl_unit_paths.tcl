# ============================================================================
# crl_unit_paths.tcl
# Buffered worst setup paths of one unit
# ============================================================================

set report     [open $::env(CRL_REPORT) w]
set path_count 10
set top        $::env(DESIGN_NAME)

proc section { title } {
  puts $::report "== $title"
  flush $::report
  puts "crl_unit_paths: $title at [clock format [clock seconds] -format %T]"
}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

# Same Liberty, LEFs, constraints and wire model as the full-size report
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_lef $::env(TECH_LEF)
read_lef $::env(SC_LEF)
foreach lef $::env(ADDITIONAL_LEFS) {
  read_lef $lef
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $top
read_sdc $::env(RESULTS_DIR)/1_2_yosys.sdc
source $::env(SET_RC_TCL)
set_dont_use $::env(DONT_USE_CELLS)

set block [ord::get_db_block]

# ----------------------------------------------------------------------------
# Flop-driven inputs
# ----------------------------------------------------------------------------

# The matching core takes the read data of the two-cycle book arrays and the
# search results straight from a flop in the RAM wrapper or the search unit.
# Those ports start at that flop's clock edge instead of taking 40 percent of
# the period. The flop is the cell that Yosys maps the wrapper's register to.
# The reorder buffer head leaves the journal's retire head register with no
# logic, so it is timed the same way.
# OpenSTA's driving cell adds only the part of the clock-to-output delay that
# grows with the load, so the input delay holds the rest, the 69 ps of the
# slow-corner table at its smallest load and slew.
set flop_cell            DFFHQNx1_ASAP7_75t_R
set flop_clock_to_output 69
set flop_driven          {}
if { $top eq "crl_match" } {
  set flop_driven [get_ports -quiet {order_rdata_i* next_rdata_i* prev_rdata_i* level_rdata_i*
    bitmap_read_data_i* ffs_low_found_i ffs_low_index_i* ffs_high_found_i ffs_high_index_i*
    rob_head_i*}]
  set_input_delay -clock clk_i -max $flop_clock_to_output $flop_driven
  set_input_delay -clock clk_i -min $flop_clock_to_output $flop_driven
}

# The auction unit's level entries leave the core's entry register with no
# logic too. The constraint file already gives them the flop delay, because
# a layout of the unit alone needs it as well, so only the driver is added.
if { $top eq "crl_auction" } {
  set flop_driven [get_ports -quiet {entry_valid_i entry_side_i* entry_occupied_i
    entry_quantity_i*}]
}

if { [llength $flop_driven] > 0 } {
  set_driving_cell -lib_cell $flop_cell -from_pin CLK -pin QN $flop_driven
}

# The ladder's level and bitmap requests leave the core's request registers.
# These nets reach the macro pins without the buffer tree that placement
# builds, so a flop driver would time an unbuffered net of several hundred
# loads. They take the flop's delay with an ideal driver instead, and the
# tree itself is left to the full-size flow.
set request_ports {}
if { $top eq "crl_ladder" } {
  set request_ports [get_ports -quiet {level_req_i level_we_i level_row_i* level_tick_i*
    level_wdata_i* bitmap_read_i bitmap_read_row_i* bitmap_write_i bitmap_write_row_i*
    bitmap_write_data_i*}]
}
if { [llength $request_ports] > 0 } {
  set_input_delay -clock clk_i -max $flop_clock_to_output $request_ports
  set_input_delay -clock clk_i -min $flop_clock_to_output $request_ports
  set flop_driven [concat $flop_driven $request_ports]
}

# ----------------------------------------------------------------------------
# Buffering
# ----------------------------------------------------------------------------

section "cells"
puts $report [format "%-10s %9d" synthesis [llength [$block getInsts]]]

# As in the full-size report, wires have no length and the resizer buffers
# for the pin loads alone
repair_design -pre_placement -verbose
puts $report [format "%-10s %9d" repair [llength [$block getInsts]]]

section "design rules after repair"
puts $report [format "%-10s %9d" max_slew [sta::max_slew_violation_count]]
puts $report [format "%-10s %9d" max_cap [sta::max_capacitance_violation_count]]
puts $report [format "%-10s %9d" max_fanout [sta::max_fanout_violation_count]]

# ----------------------------------------------------------------------------
# Setup by start and end
# ----------------------------------------------------------------------------

source [file join [file dirname [info script]] crl_path_depth.tcl]

# Register endpoints are flop data pins and macro inputs, as in the
# full-size report. The unit's outputs carry the constraint file's output
# delay for the flops of the neighbouring unit.
set register_starts [all_registers -clock_pins]
set register_ends {}
foreach pin [all_registers -data_pins] {
  if { ![regexp {/clk$|/[rw]clk$} [get_full_name $pin]] } {
    lappend register_ends $pin
  }
}
foreach pin [get_pins -quiet -of_objects [get_cells -quiet -filter "is_memory == 1" *] \
               -filter "direction == input"] {
  if { [regexp {/clk$|/[rw]clk$} [get_full_name $pin]] } {
    lappend register_starts $pin
  } else {
    lappend register_ends $pin
  }
}

set other_inputs [all_inputs]
foreach port [concat $flop_driven [get_ports clk_i] [get_ports rst_ni]] {
  set other_inputs [lsearch -inline -all -not -exact $other_inputs $port]
}
set row_inputs {}
if { $top eq "crl_match" } {
  set row_inputs [get_ports dyn_read_data_i*]
  foreach port $row_inputs {
    set other_inputs [lsearch -inline -all -not -exact $other_inputs $port]
  }
}

# Ports other than the flop-driven ones take 40 percent of the period, which
# stands in for the logic of the neighbouring unit. The instrument row comes
# from a register file macro without an output flop and is listed apart.
set groups [list \
  registers      $register_starts $register_ends \
  flop_inputs    $flop_driven     $register_ends \
  inputs         $other_inputs    $register_ends \
  instrument_row $row_inputs      $register_ends \
  outputs        {}               [all_outputs]]

section "setup by start and end"
puts $report [format "%-15s %9s %7s %5s  %s" group slack_ps failing depth "start -> end"]
foreach {group starts ends} $groups {
  set from {}
  if { $group ne "outputs" } {
    if { [llength $starts] == 0 } {
      puts $report [format "%-15s %9s %7s %5s  no start point" $group - - -]
      continue
    }
    set from [list -from $starts]
  }
  set failing [llength [find_timing_paths -path_delay max {*}$from -to $ends -slack_max 0 \
                          -group_path_count 1000000 -endpoint_path_count 1]]
  set path_end [find_timing_paths -path_delay max {*}$from -to $ends -group_path_count 1]
  if { $path_end eq "" } {
    puts $report [format "%-15s %9s %7d %5s  no path" $group - $failing -]
    continue
  }
  puts $report [format "%-15s %9.1f %7d %5d  %s -> %s" $group [get_property $path_end slack] \
                  $failing [depth_of $path_end] \
                  [get_full_name [get_property $path_end startpoint]] \
                  [get_full_name [get_property $path_end endpoint]]]
}

# ----------------------------------------------------------------------------
# Worst paths
# ----------------------------------------------------------------------------

# One path per endpoint, so that one wide register does not fill the list.
# Port paths at the 40 percent budget can fill the first list, so the
# register paths get a list of their own. Every pin of each path goes to
# the paths file.
set path_lists [list \
  "worst paths"          {} \
  "worst register paths" [list -from $register_starts -to $register_ends]]

sta::redirect_file_begin $::env(CRL_PATHS)
foreach {title limits} $path_lists {
  section $title
  puts $report [format "%-5s %9s %5s  %s" rank slack_ps depth "start -> end"]
  set rank 0
  foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count \
                      -endpoint_path_count 1 -sort_by_slack {*}$limits] {
    incr rank
    puts $report [format "%-5d %9.1f %5d  %s -> %s" $rank [get_property $path_end slack] \
                    [depth_of $path_end] [get_full_name [get_property $path_end startpoint]] \
                    [get_full_name [get_property $path_end endpoint]]]
  }
  puts "== $title"
  report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
    -sort_by_slack -fields {input_pin net fanout capacitance slew} -digits 1 {*}$limits
}
sta::redirect_file_end

section "worst slack"
puts $report [format "%-10s %9.1f" setup [worst_slack -max]]

section end
close $report
