// ============================================================================
// tb_crl_ffs.sv
// Random pattern test of crl_ffs at several widths
// ============================================================================

module tb_crl_ffs;

  localparam int unsigned NumDuts = 7;
  localparam int unsigned Widths[NumDuts] = '{64, 128, 512, 512, 1024, 2048, 2048};
  localparam bit Highests[NumDuts] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1};
  localparam int unsigned MaxWidth = 2048;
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
      $fatal(1, "tb_crl_ffs: watchdog expired at cycle %0d", cycle);
    end
  end

  // ----------------------------------------------------------------------------
  // Patterns
  // ----------------------------------------------------------------------------

  // Mix of empty, single-bit, sparse, dense and full vectors
  function automatic logic [MaxWidth-1:0] random_pattern(int unsigned width);
    logic [MaxWidth-1:0] bits;
    bits = '0;
    case ($urandom_range(
        5
    ))
      0: bits = '0;
      1: bits[$urandom_range(width-1)] = 1'b1;
      2: begin
        for (int unsigned count = $urandom_range(4, 1); count > 0; count--) begin
          bits[$urandom_range(width-1)] = 1'b1;
        end
      end
      3: begin
        for (int unsigned word = 0; word < MaxWidth / 32; word++) begin
          bits[word*32+:32] = $urandom;
        end
      end
      4: bits = '1;
      default: begin
        bits[$urandom_range(width-1)] = 1'b1;
        bits[$urandom_range(width-1)] = 1'b1;
      end
    endcase
    return bits;
  endfunction

  // ----------------------------------------------------------------------------
  // One search and delay model per configuration
  // ----------------------------------------------------------------------------

  for (genvar dut = 0; dut < NumDuts; dut++) begin : gen_dut
    localparam int unsigned Width = Widths[dut];
    localparam bit Highest = Highests[dut];
    localparam int unsigned IndexBits = $clog2(Width);
    localparam int unsigned Latency = crl_pkg::ffs_latency(Width);

    typedef struct packed {
      logic                 valid;
      logic                 found;
      logic [IndexBits-1:0] index;
    } result_t;

    logic                    in_valid;
    logic    [    Width-1:0] in_bits;
    logic                    out_valid;
    logic                    out_found;
    logic    [IndexBits-1:0] out_index;
    result_t                 expected_q[Latency];
    result_t                 expected;

    crl_ffs #(
        .Width  (Width),
        .Highest(Highest)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_bits_i  (in_bits),
        .out_valid_o(out_valid),
        .out_found_o(out_found),
        .out_index_o(out_index)
    );

    always @(negedge clk) begin
      if (!rst_n) begin
        in_valid <= 1'b0;
      end else begin
        in_valid <= ($urandom_range(7) != 0);
      end
      in_bits <= random_pattern(Width) [Width-1:0];
    end

    always @(posedge clk) begin
      expected = '0;
      expected.valid = in_valid;
      for (int unsigned index = 0; index < Width; index++) begin
        int unsigned position;
        position = Highest ? Width - 1 - index : index;
        if (!expected.found && in_bits[position]) begin
          expected.found = 1'b1;
          expected.index = IndexBits'(position);
        end
      end

      if (!rst_n) begin
        for (int unsigned stage = 0; stage < Latency; stage++) begin
          expected_q[stage] <= '0;
        end
      end else begin
        if (out_valid !== expected_q[Latency-1].valid) begin
          $error("ffs %0d: out_valid %b, expected %b", dut, out_valid, expected_q[Latency-1].valid);
          errors++;
        end else if (out_valid && (out_found !== expected_q[Latency-1].found
                     || (out_found && out_index !== expected_q[Latency-1].index))) begin
          $error("ffs %0d: found %b index %0d, expected found %b index %0d", dut, out_found,
                 out_index, expected_q[Latency-1].found, expected_q[Latency-1].index);
          errors++;
        end
        expected_q[0] <= expected;
        for (int unsigned stage = 1; stage < Latency; stage++) begin
          expected_q[stage] <= expected_q[stage-1];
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
      $fatal(1, "tb_crl_ffs: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
