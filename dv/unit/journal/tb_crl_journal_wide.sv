// ============================================================================
// tb_crl_journal_wide.sv
// Journal testbench with 32 messages in flight
// ============================================================================

module tb_crl_journal_wide;

  tb_crl_journal #(.MaxInFlight(32)) u_tb ();

endmodule
