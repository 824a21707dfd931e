// ============================================================================
// tb_crl_sequencer_large.sv
// Sequencer testbench at the large corner
// ============================================================================

module tb_crl_sequencer_large;

  tb_crl_sequencer #(.Cfg(crl_pkg::CfgLarge)) u_bench ();

endmodule
