# ============================================================================
# crl_constraints.sdc
# Clock and port timing of the engine
# ============================================================================

# ASAP7 timing units are picoseconds
set clock_period     1876
set input_max_delay  [expr {0.40 * $clock_period}]
set input_min_delay  32
set output_max_delay [expr {0.40 * $clock_period}]
set output_min_delay 0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

# rst_ni takes the same input delays as the data inputs, so that its
# recovery and removal checks are timed once it is no longer false-pathed.
set timed_inputs [all_inputs]
set timed_inputs [lsearch -inline -all -not -exact $timed_inputs [get_ports clk_i]]

# Port delays count from the clock at a register of the block, because the
# logic on the other side of a port hangs off the same clock tree. After
# clock tree synthesis an input then arrives with the tree's insertion
# delay, and hold repair does not pad every input path by that delay. Before
# the tree exists the clock is ideal and this is the same as the port.
set reference [list]
set clock_pins [all_registers -edge_triggered -clock_pins]
if { [llength $clock_pins] != 0 } {
  set reference [list -reference_pin [lindex $clock_pins 0]]
}

# Every input of a unit is driven by a flop of another unit, a RAM macro or
# the engine's peer on the same clock, at times through logic. The hold
# check therefore credits no more than the fastest clock-to-output of any
# flop in the library with no logic after it, DFFHQNx1 at the fast corner
# (32.2 ps at the smallest slew and load), rounded down. The flops that
# synthesis maps to are slower (DFFASRHQNx1 36.5 ps, DFFHQx4 46.2 ps) and
# the macros give 218 ps. A path between two units has its hold checked at
# the receiving unit from that minimum, so an output only needs a
# non-negative arrival.
set_input_delay  -clock clk_i -max $input_max_delay  {*}$reference $timed_inputs
set_input_delay  -clock clk_i -min $input_min_delay  {*}$reference $timed_inputs
set_output_delay -clock clk_i -max $output_max_delay {*}$reference [all_outputs]
set_output_delay -clock clk_i -min $output_min_delay {*}$reference [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# rst_ni is released by the chip reset synchronizer. Before placement the net
# has no buffer tree, so its recovery paths would only report the missing
# tree and setup slack covers data pins only. The flow canonicalizes this
# file after synthesis, and make pnr lifts the exception before clock tree
# synthesis with syn/crl_reset_timing.tcl.
set_false_path -from [get_ports rst_ni] ;# unbuffered until placement, lifted before CTS

# The auction unit takes its level entries from the matching core's entry
# registers with no logic between, so when the unit is laid out or timed
# alone these ports arrive after those flops' clock-to-output delay instead
# of 40 percent of the period. The registers have no reset and map to
# DFFHQx4, which gives 93 to 104 ps at the slow corner at its smallest slew
# and load, and 135 ps with its output buffer on a routed unit. The maximum
# is that figure with a margin for the wire between the units, and the
# minimum stays the common one above.
if { [current_design] eq "crl_auction" } {
  set entry_ports [get_ports {entry_valid_i entry_side_i* entry_occupied_i entry_quantity_i*}]
  set_input_delay -clock clk_i -max 150 {*}$reference $entry_ports ;# flop-driven, see above
}
