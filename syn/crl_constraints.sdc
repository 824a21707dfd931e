# ============================================================================
# crl_constraints.sdc
# Clock and port timing of the engine
# ============================================================================

# ASAP7 timing units are picoseconds
set clock_period     1876
set input_max_delay  [expr {0.40 * $clock_period}]
set input_min_delay  [expr {0.05 * $clock_period}]
set output_max_delay [expr {0.40 * $clock_period}]
set output_min_delay 0

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------

set data_inputs [all_inputs]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_ni]]

set_input_delay  -clock clk_i -max $input_max_delay  $data_inputs
set_input_delay  -clock clk_i -min $input_min_delay  $data_inputs
set_output_delay -clock clk_i -max $output_max_delay [all_outputs]
set_output_delay -clock clk_i -min $output_min_delay [all_outputs]

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# rst_ni is released by the chip reset synchronizer, whose distribution tree
# is timed at chip level. Inside the block the net is unbuffered before
# placement, so its recovery paths would only report the missing tree. Setup
# slack read before placement therefore covers data pins only.
set_false_path -from [get_ports rst_ni]
