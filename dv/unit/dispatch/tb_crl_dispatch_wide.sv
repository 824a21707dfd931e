// ============================================================================
// tb_crl_dispatch_wide.sv
// Dispatcher test with a window of 32
// ============================================================================

module tb_crl_dispatch_wide;

  tb_crl_dispatch #(.InFlight(32)) u_test ();

endmodule
