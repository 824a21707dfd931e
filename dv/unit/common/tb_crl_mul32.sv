// ============================================================================
// tb_crl_mul32.sv
// Random operand test of crl_mul32
// ============================================================================

module tb_crl_mul32;

  localparam int unsigned Latency = crl_pkg::MulLatency;
  localparam int unsigned WatchdogCycles = 200_000;

  typedef struct packed {
    logic        valid;
    logic [63:0] product;
  } result_t;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  int unsigned        seed = 1;
  int unsigned        iterations = 10000;
  int unsigned        cycle = 0;
  int unsigned        errors = 0;

  logic               in_valid;
  logic        [31:0] a;
  logic        [31:0] b;
  logic               out_valid;
  logic        [63:0] product;
  result_t            expected_q         [Latency];

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_mul32: watchdog expired at cycle %0d", cycle);
    end
  end

  crl_mul32 u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .a_i        (a),
      .b_i        (b),
      .out_valid_o(out_valid),
      .product_o  (product)
  );

  // ----------------------------------------------------------------------------
  // Operands
  // ----------------------------------------------------------------------------

  function automatic logic [31:0] random_operand();
    case ($urandom_range(
        6
    ))
      0: return '0;
      1: return '1;
      2: return 32'($urandom_range(65535));
      3: return {16'($urandom_range(65535)), 16'hffff};
      4: return 32'hff << (8 * $urandom_range(3));
      default: return $urandom;
    endcase
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= ($urandom_range(4) != 0);
    end
    a <= random_operand();
    b <= random_operand();
  end

  // ----------------------------------------------------------------------------
  // Delay model and checks
  // ----------------------------------------------------------------------------

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < Latency; stage++) begin
        expected_q[stage] <= '0;
      end
    end else begin
      if (out_valid !== expected_q[Latency-1].valid) begin
        $error("mul32: out_valid %b, expected %b", out_valid, expected_q[Latency-1].valid);
        errors++;
      end else if (out_valid && product !== expected_q[Latency-1].product) begin
        $error("mul32: product %h, expected %h", product, expected_q[Latency-1].product);
        errors++;
      end
      expected_q[0] <= '{valid: in_valid, product: 64'(a) * 64'(b)};
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        expected_q[stage] <= expected_q[stage-1];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("iterations=%d", iterations));
    void'($urandom(seed));

    apply_reset();
    repeat (iterations / 2) @(posedge clk);
    @(negedge clk);
    apply_reset();
    repeat (iterations / 2) @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_crl_mul32: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
