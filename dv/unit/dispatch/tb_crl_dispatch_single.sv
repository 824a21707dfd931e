// ============================================================================
// tb_crl_dispatch_single.sv
// Dispatcher test with a window of 1
// ============================================================================

module tb_crl_dispatch_single;

  tb_crl_dispatch #(.InFlight(1)) u_test ();

endmodule
