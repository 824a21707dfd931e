// ============================================================================
// tb_crl_risk_lean.sv
// Front pipeline test with every optional feature removed
// ============================================================================

module tb_crl_risk_lean;

  tb_crl_risk #(.Features(1'b0)) u_test ();

endmodule
