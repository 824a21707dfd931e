// ============================================================================
// crl_formal_random_run.svh
// Clock, reset and watchdog of a wrapper's random run
// ============================================================================

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // Seeds the caller, holds reset for 4 cycles and runs for Cycles more
  task automatic run_cycles();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);
  endtask
