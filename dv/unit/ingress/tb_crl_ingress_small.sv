// ============================================================================
// tb_crl_ingress_small.sv
// Ingress testbench at the small corner
// ============================================================================

module tb_crl_ingress_small;

  tb_crl_ingress #(.Cfg(crl_pkg::CfgSmall)) u_bench ();

endmodule
