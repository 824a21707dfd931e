// ============================================================================
// tb_crl_formal_scoreboard.sv
// Random run of the scoreboard proof wrapper
// ============================================================================

module tb_crl_formal_scoreboard;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned WatchdogCycles = Cycles + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed;
  int unsigned cycle = 0;
  int unsigned events = 0;

  logic insert_request;
  logic front_done;
  logic instrument;
  logic barrier;
  logic issue_ready;
  logic finish_request;
  logic [1:0] finish_select;
  logic park_request;
  logic retire_request;

  crl_formal_scoreboard u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .insert_request_i(insert_request),
      .front_done_i    (front_done),
      .instrument_i    (instrument),
      .barrier_i       (barrier),
      .issue_ready_i   (issue_ready),
      .finish_request_i(finish_request),
      .finish_select_i (finish_select),
      .park_request_i  (park_request),
      .retire_request_i(retire_request)
  );

  always #1 clk = ~clk;

  // Random stimulus
  always @(negedge clk) begin
    insert_request <= 1'($urandom_range(1));
    front_done     <= ($urandom_range(7) == 0);
    instrument     <= 1'($urandom_range(1));
    barrier        <= ($urandom_range(15) == 0);
    issue_ready    <= 1'($urandom_range(1));
    finish_request <= 1'($urandom_range(1));
    finish_select  <= 2'($urandom);
    park_request   <= ($urandom_range(3) == 0);
    retire_request <= 1'($urandom_range(1));
  end

  // Progress and watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && (u_dut.issued && u_dut.issue.resume)) begin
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
      $error("no resumed issues in %0d cycles", Cycles);
    end else begin
      $display("%0d resumed issues in %0d cycles", events, Cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
