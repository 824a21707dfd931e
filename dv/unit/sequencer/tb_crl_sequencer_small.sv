// ============================================================================
// tb_crl_sequencer_small.sv
// Sequencer testbench at the small corner
// ============================================================================

module tb_crl_sequencer_small;

  tb_crl_sequencer #(.Cfg(crl_pkg::CfgSmall)) u_bench ();

endmodule
