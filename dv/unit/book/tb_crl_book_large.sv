// ============================================================================
// tb_crl_book_large.sv
// Book testbench at the large corner
// ============================================================================

module tb_crl_book_large;

  tb_crl_book #(.Cfg(crl_pkg::CfgLarge)) u_tb ();

endmodule
