// ============================================================================
// tb_crl_formal_free_list.sv
// Random run of the free list proof wrapper
// ============================================================================

module tb_crl_formal_free_list;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed;
  int unsigned cycle = 0;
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

  always #1 clk = ~clk;

  // Random stimulus
  always @(negedge clk) begin
    enable            <= ($urandom_range(15) != 0);
    pop_request       <= 1'($urandom_range(1));
    return_request    <= 1'($urandom_range(1));
    return_slot       <= 2'($urandom);
    return_generation <= 15'($urandom);
  end

  // Progress and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (u_dut.alloc_pop && u_dut.return_valid)) begin
      events <= events + 1;
    end
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
    if (events == 0) begin
      $error("no pops beside returns in %0d cycles", Cycles);
    end else begin
      $display("%0d pops beside returns in %0d cycles", events, Cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
