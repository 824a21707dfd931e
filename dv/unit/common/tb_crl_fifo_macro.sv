// ============================================================================
// tb_crl_fifo_macro.sv
// FIFO random test with RAM-backed storage
// ============================================================================

// The two deeper queues exceed the macro threshold, so with SYNTHESIS defined
// they store into crl_ram_1r1w and its fakeram models.
module tb_crl_fifo_macro;

  tb_crl_fifo #(
      .NumDuts (4),
      .Depths  ('{2, 3, 8, 16}),
      .DataBits(600)
  ) u_test ();

endmodule
