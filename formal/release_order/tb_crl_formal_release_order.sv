// ============================================================================
// tb_crl_formal_release_order.sv
// Random run of the sequencer release order proof wrapper
// ============================================================================

module tb_crl_formal_release_order;

  `include "crl_formal_random_run.svh"

  int unsigned events = 0;
  int unsigned full_cycles = 0;

  logic [1:0] time_step;
  logic [2:0] skew;
  logic [1:0] port_request;
  logic [1:0] heartbeat;
  logic [1:0][1:0] stamp_step;
  logic control_request;
  logic retire_request;
  logic stop;
  logic release_ready;

  crl_formal_release_order u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .time_step_i      (time_step),
      .skew_i           (skew),
      .port_request_i   (port_request),
      .heartbeat_i      (heartbeat),
      .stamp_step_i     (stamp_step),
      .control_request_i(control_request),
      .retire_request_i (retire_request),
      .stop_i           (stop),
      .release_ready_i  (release_ready)
  );

  // Random stimulus
  always @(negedge clk) begin
    time_step       <= 2'($urandom);
    skew            <= (cycle % 4096 == 0) ? 3'($urandom) : skew;
    port_request    <= 2'($urandom);
    heartbeat       <= {$urandom_range(3) == 0, $urandom_range(3) == 0};
    stamp_step      <= 4'($urandom);
    control_request <= ($urandom_range(7) == 0);
    retire_request  <= 1'($urandom_range(1));
    stop            <= ($urandom_range(31) == 0);
    release_ready   <= ($urandom_range(3) != 0);
  end

  // Progress
  always @(posedge clk) begin
    if (rst_n && (u_dut.released && u_dut.release_stamp == u_dut.last_release_stamp_q)) begin
      events <= events + 1;
    end
    if (rst_n && u_dut.u_sequencer.gen_port[0].u_port.u_queue.count_o == 4'd8) begin
      full_cycles <= full_cycles + 1;
    end
  end

  initial begin
    run_cycles();
    if (events == 0) begin
      $error("no tied releases in %0d cycles", Cycles);
    end else begin
      $display("%0d tied releases and %0d cycles with the port 0 queue full in %0d cycles", events,
               full_cycles, Cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
