// ============================================================================
// tb_crl_book_lean.sv
// Book testbench at the lean build
// ============================================================================

module tb_crl_book_lean;

  tb_crl_book #(.Cfg(crl_pkg::CfgLean)) u_tb ();

endmodule
