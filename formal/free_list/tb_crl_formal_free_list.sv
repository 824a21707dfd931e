// ============================================================================
// tb_crl_formal_free_list.sv
// Random run of the free list proof wrapper
// ============================================================================

module tb_crl_formal_free_list;

  `include "crl_formal_random_run.svh"

  int unsigned events = 0;

  logic enable;
  logic pop_request;
  logic return_request;
  logic [1:0] return_slot;
  logic [14:0] return_generation;

  crl_formal_free_list u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enable_i           (enable),
      .pop_request_i      (pop_request),
      .return_request_i   (return_request),
      .return_slot_i      (return_slot),
      .return_generation_i(return_generation)
  );

  // Random stimulus
  always @(negedge clk) begin
    enable            <= ($urandom_range(15) != 0);
    pop_request       <= 1'($urandom_range(1));
    return_request    <= 1'($urandom_range(1));
    return_slot       <= 2'($urandom);
    return_generation <= 15'($urandom);
  end

  // Progress
  always @(posedge clk) begin
    if (rst_n && (u_dut.alloc_pop && u_dut.return_valid)) begin
      events <= events + 1;
    end
  end

  initial begin
    run_cycles();
    if (events == 0) begin
      $error("no pops beside returns in %0d cycles", Cycles);
    end else begin
      $display("%0d pops beside returns in %0d cycles", events, Cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
