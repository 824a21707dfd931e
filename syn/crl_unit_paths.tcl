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

set count $::env(CRL_UNIT_PATHS)
set flops [all_registers -clock_pins]
set macros [get_pins -quiet *u_macro/clk]
set ends [concat [all_registers -data_pins] [get_pins -quiet *u_macro/*_in*]]

# ----------------------------------------------------------------------------
# Paths
# ----------------------------------------------------------------------------

# Unit ports carry the constraint file's 40 percent input and output delays,
# which stand in for the neighbouring units. Internal paths are listed first
# because they hold no such budget.
puts "== internal"
report_checks -path_delay max -from [concat $flops $macros] -to $ends \
  -group_path_count $count -endpoint_path_count 1 -format end
report_checks -path_delay max -from [concat $flops $macros] -to $ends -fields {fanout} -digits 0
puts "== from inputs"
report_checks -path_delay max -from [all_inputs] -to $ends \
  -group_path_count $count -endpoint_path_count 1 -format end
report_checks -path_delay max -from [all_inputs] -to $ends -fields {fanout} -digits 0
puts "== to outputs"
report_checks -path_delay max -to [all_outputs] -group_path_count $count \
  -endpoint_path_count 1 -format end
report_checks -path_delay max -to [all_outputs] -fields {fanout} -digits 0
puts "== worst slack"
report_worst_slack -max -digits 1
