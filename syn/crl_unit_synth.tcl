# ============================================================================
# crl_unit_synth.tcl
# Yosys mapping of one unit for timing
# ============================================================================

yosys -import

set top      $::env(CRL_UNIT_TOP)
set libs     $::env(CRL_UNIT_LIBS)
set seq_lib  $::env(CRL_UNIT_SEQ_LIB)
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# ----------------------------------------------------------------------------
# Read
# ----------------------------------------------------------------------------

# The fakeram macros are read as cells, so the RAM wrappers map onto them
foreach lib [concat $libs $::env(CRL_UNIT_MACRO_LIBS)] {
  read_liberty -lib $lib
}
read_slang -D SYNTHESIS {*}$::env(CRL_UNIT_SOURCES) --top $top
setattr -unset init

# ----------------------------------------------------------------------------
# Map
# ----------------------------------------------------------------------------

# Adders take the flow's Kogge-Stone carry map. ABC maps for the clock period
# and then buffers and sizes the netlist, as the flow does. The driver and
# load are the platform's values for ABC.
synth -flatten -top $top -noabc -extra-map $::env(CRL_UNIT_ADDER_MAP)
opt -purge
dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
set constraints [open $::env(CRL_UNIT_ABC_CONSTR) w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
abc -script $::env(CRL_UNIT_ABC_SCRIPT) -constr $::env(CRL_UNIT_ABC_CONSTR) \
  -D $::env(CRL_UNIT_PERIOD) {*}$liberty_args {*}$dont_use
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
write_verilog -noattr -noexpr $::env(CRL_UNIT_NETLIST)
