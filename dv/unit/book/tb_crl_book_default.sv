// ============================================================================
// tb_crl_book_default.sv
// Book testbench at the default build
// ============================================================================

module tb_crl_book_default;

  tb_crl_book #(.Cfg(crl_pkg::CfgDefault)) u_tb ();

endmodule
