// ============================================================================
// tb_crl_formal_link_port.sv
// Random run of the next-link port proof wrapper
// ============================================================================

module tb_crl_formal_link_port;

  `include "crl_formal_random_run.svh"

  int unsigned checked_reads = 0;
  int unsigned held_cycles = 0;

  logic request;
  logic write;
  logic [3:0] address;
  logic [3:0] data;

  crl_formal_link_port u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .request_i(request),
      .write_i  (write),
      .address_i(address),
      .data_i   (data)
  );

  // Random stimulus, with the address and data moving on idle cycles too
  always @(negedge clk) begin
    request <= 1'($urandom_range(1));
    write   <= ($urandom_range(2) == 0);
    address <= 4'($urandom);
    data    <= 4'($urandom);
  end

  // Progress
  always @(posedge clk) begin
    if (rst_n && u_dut.read_q[1] && u_dut.known_q[1]) begin
      checked_reads <= checked_reads + 1;
    end
    if (rst_n && u_dut.started_q && !u_dut.read_q[1]) begin
      held_cycles <= held_cycles + 1;
    end
  end

  initial begin
    run_cycles();
    if (checked_reads == 0 || held_cycles == 0) begin
      $error("%0d reads checked and %0d cycles held in %0d cycles", checked_reads, held_cycles,
             Cycles);
    end else begin
      $display("%0d reads checked and %0d cycles held in %0d cycles", checked_reads, held_cycles,
               Cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
