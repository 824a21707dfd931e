# ============================================================================
# crl_unit_paths.tcl
# Worst setup paths of one synthesized unit
# ============================================================================

foreach lib [concat $::env(CRL_UNIT_LIBS) $::env(CRL_UNIT_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(CRL_UNIT_NETLIST)
link_design $::env(CRL_UNIT_TOP)
read_sdc $::env(CRL_UNIT_SDC)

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
set flop_cell DFFHQNx1_ASAP7_75t_R
set flop_clock_to_output 69
set flop_driven {}
if {$::env(CRL_UNIT_TOP) eq "crl_match"} {
  set flop_driven [get_ports -quiet {order_rdata_i* next_rdata_i* prev_rdata_i* level_rdata_i*
    bitmap_read_data_i* ffs_low_found_i ffs_low_index_i* ffs_high_found_i ffs_high_index_i*
    rob_head_i*}]
  set_input_delay -clock clk_i -max $flop_clock_to_output $flop_driven
  set_input_delay -clock clk_i -min $flop_clock_to_output $flop_driven
}

# The auction unit's level entries leave the core's entry register with no
# logic too. The constraint file already gives them the flop delay, because
# a layout of the unit alone needs it as well, so only the driver is added.
if {$::env(CRL_UNIT_TOP) eq "crl_auction"} {
  set flop_driven [get_ports -quiet {entry_valid_i entry_side_i* entry_occupied_i entry_quantity_i*}]
}

if {[llength $flop_driven] > 0} {
  set_driving_cell -lib_cell $flop_cell -from_pin CLK -pin QN $flop_driven
}

# The ladder's level and bitmap requests leave the core's request registers.
# These nets reach the macro pins without the buffer tree that placement
# builds, so a flop driver would time an unbuffered net of several hundred
# loads. They take the flop's delay with an ideal driver instead, and the
# tree itself is left to the full-size flow.
set request_ports {}
if {$::env(CRL_UNIT_TOP) eq "crl_ladder"} {
  set request_ports [get_ports -quiet {level_req_i level_we_i level_row_i* level_tick_i*
    level_wdata_i* bitmap_read_i bitmap_read_row_i* bitmap_write_i bitmap_write_row_i*
    bitmap_write_data_i*}]
}
if {[llength $request_ports] > 0} {
  set_input_delay -clock clk_i -max $flop_clock_to_output $request_ports
  set_input_delay -clock clk_i -min $flop_clock_to_output $request_ports
  set flop_driven [concat $flop_driven $request_ports]
}
set other_inputs [all_inputs]
foreach port $flop_driven {
  set other_inputs [lsearch -inline -all -not -exact $other_inputs $port]
}

set count $::env(CRL_UNIT_PATHS)
set flops [all_registers -clock_pins]
set macros [get_pins -quiet *u_macro/clk]
set ends [concat [all_registers -data_pins] [get_pins -quiet *u_macro/*_in*]]

# ----------------------------------------------------------------------------
# Paths
# ----------------------------------------------------------------------------

# Other unit ports carry the constraint file's 40 percent input and output
# delays, which stand in for the neighbouring units. Internal paths are listed
# first because they hold no such budget.
puts "== internal"
report_checks -path_delay max -from [concat $flops $macros] -to $ends \
  -group_path_count $count -endpoint_path_count 1 -format end
report_checks -path_delay max -from [concat $flops $macros] -to $ends -fields {fanout} -digits 0
if {[llength $flop_driven] > 0} {
  puts "== from flop-driven inputs"
  report_checks -path_delay max -from $flop_driven -to $ends \
    -group_path_count $count -endpoint_path_count 1 -format end
  report_checks -path_delay max -from $flop_driven -to $ends -fields {fanout} -digits 0
}
puts "== from inputs"
report_checks -path_delay max -from $other_inputs -to $ends \
  -group_path_count $count -endpoint_path_count 1 -format end
report_checks -path_delay max -from $other_inputs -to $ends -fields {fanout} -digits 0

# The instrument row of the matching core comes from a register file macro
# of the instrument unit without an output flop, so it keeps the 40 percent
# input delay. Its paths are listed apart, because the paths of the other
# inputs fill the list above.
if {$::env(CRL_UNIT_TOP) eq "crl_match"} {
  puts "== from the instrument row"
  report_checks -path_delay max -from [get_ports dyn_read_data_i*] -to $ends \
    -group_path_count $count -endpoint_path_count 1 -format end
  report_checks -path_delay max -from [get_ports dyn_read_data_i*] -to $ends -fields {fanout} \
    -digits 0
}

puts "== to outputs"
report_checks -path_delay max -to [all_outputs] -group_path_count $count \
  -endpoint_path_count 1 -format end
report_checks -path_delay max -to [all_outputs] -fields {fanout} -digits 0
puts "== worst slack"
report_worst_slack -max -digits 1
