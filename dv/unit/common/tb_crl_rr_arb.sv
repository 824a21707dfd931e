// ============================================================================
// tb_crl_rr_arb.sv
// Random request test of crl_rr_arb
// ============================================================================

module tb_crl_rr_arb;

  localparam int unsigned NumDuts = 4;
  localparam int unsigned Sizes[NumDuts] = '{1, 2, 5, 16};
  localparam int unsigned WatchdogCycles = 200_000;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned iterations = 5000;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_rr_arb: watchdog expired at cycle %0d", cycle);
    end
  end

  // ----------------------------------------------------------------------------
  // One arbiter and pointer model per size
  // ----------------------------------------------------------------------------

  for (genvar dut = 0; dut < NumDuts; dut++) begin : gen_dut
    localparam int unsigned NumReq = Sizes[dut];
    localparam int unsigned IndexBits = (NumReq > 1) ? $clog2(NumReq) : 1;

    logic        [   NumReq-1:0] req;
    logic        [   NumReq-1:0] grant;
    logic        [IndexBits-1:0] grant_index;
    logic                        advance;
    int unsigned                 pointer;
    int unsigned                 expected;

    crl_rr_arb #(
        .NumReq(NumReq)
    ) u_dut (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .req_i        (req),
        .grant_o      (grant),
        .grant_index_o(grant_index),
        .advance_i    (advance)
    );

    always @(negedge clk) begin
      if (!rst_n) begin
        req     <= '0;
        advance <= 1'b0;
      end else begin
        for (int unsigned index = 0; index < NumReq; index++) begin
          req[index] <= ($urandom_range(2) == 0);
        end
        advance <= ($urandom_range(3) != 0);
      end
    end

    // Expected grant: the first requester at or after the pointer, cyclically
    always @(posedge clk) begin
      if (!rst_n) begin
        pointer <= 0;
      end else begin
        expected = NumReq;
        for (int unsigned step = 0; step < NumReq; step++) begin
          if (expected == NumReq && req[(pointer+step)%NumReq]) begin
            expected = (pointer + step) % NumReq;
          end
        end
        if (expected == NumReq) begin
          if (grant !== '0) begin
            $error("arb %0d: grant %b without requests", dut, grant);
            errors++;
          end
        end else if (grant !== (NumReq'(1) << expected) || 32'(grant_index) != expected) begin
          $error("arb %0d: req %b pointer %0d grant %b index %0d, expected %0d", dut, req, pointer,
                 grant, grant_index, expected);
          errors++;
        end
        if (advance && expected != NumReq) begin
          pointer <= (expected + 1) % NumReq;
        end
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
      $fatal(1, "tb_crl_rr_arb: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
