// ============================================================================
// tb_crl_journal_one.sv
// Journal testbench with one message in flight
// ============================================================================

module tb_crl_journal_one;

  tb_crl_journal #(.MaxInFlight(1)) u_tb ();

endmodule
