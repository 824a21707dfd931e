// ============================================================================
// tb_crl_formal_scoreboard.sv
// Random run of the scoreboard proof wrapper
// ============================================================================

module tb_crl_formal_scoreboard;

  `include "crl_formal_random_run.svh"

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

  // Progress
  always @(posedge clk) begin
    if (rst_n && (u_dut.issued && u_dut.issue.resume)) begin
      events <= events + 1;
    end
  end

  initial begin
    run_cycles();
    if (events == 0) begin
      $error("no resumed issues in %0d cycles", Cycles);
    end else begin
      $display("%0d resumed issues in %0d cycles", events, Cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
