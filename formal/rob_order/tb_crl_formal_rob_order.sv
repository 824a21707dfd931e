// ============================================================================
// tb_crl_formal_rob_order.sv
// Random run of the reorder buffer proof wrapper
// ============================================================================

module tb_crl_formal_rob_order;

  `include "crl_formal_random_run.svh"

  int unsigned events = 0;

  logic write_request;
  logic complete;
  logic result_request;
  logic [1:0] result_select;
  logic last_request;
  logic retire_ready;
  logic item_ready;

  crl_formal_rob_order u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .write_request_i (write_request),
      .complete_i      (complete),
      .result_request_i(result_request),
      .result_select_i (result_select),
      .last_request_i  (last_request),
      .retire_ready_i  (retire_ready),
      .item_ready_i    (item_ready)
  );

  // Random stimulus
  always @(negedge clk) begin
    write_request  <= 1'($urandom_range(1));
    complete       <= ($urandom_range(3) == 0);
    result_request <= 1'($urandom_range(1));
    result_select  <= 2'($urandom);
    last_request   <= ($urandom_range(2) == 0);
    retire_ready   <= ($urandom_range(3) != 0);
    item_ready     <= ($urandom_range(7) != 0);
  end

  // Progress
  always @(posedge clk) begin
    if (rst_n && (u_dut.retire_taken && u_dut.retire_ordinal_q > 1)) begin
      events <= events + 1;
    end
  end

  initial begin
    run_cycles();
    if (events == 0) begin
      $error("no third or later results retired in %0d cycles", Cycles);
    end else begin
      $display("%0d third or later results retired in %0d cycles", events, Cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
