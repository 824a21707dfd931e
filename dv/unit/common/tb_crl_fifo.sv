// ============================================================================
// tb_crl_fifo.sv
// Random traffic test of crl_fifo at several depths
// ============================================================================

module tb_crl_fifo #(
    parameter int unsigned NumDuts           = 4,
    parameter int unsigned Depths  [NumDuts] = '{1, 2, 3, 8},
    parameter int unsigned DataBits          = 24
);

  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned BurstCycles = 200;

  localparam int unsigned RandomWords = (DataBits + 31) / 32;

  typedef logic [DataBits-1:0] data_t;

  function automatic data_t random_data();
    logic [RandomWords*32-1:0] bits;
    for (int unsigned word = 0; word < RandomWords; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return data_t'(bits);
  endfunction

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  int unsigned               seed = 1;
  int unsigned               iterations = 4000;
  int unsigned               cycle = 0;
  int unsigned               errors = 0;
  logic                      burst_mode = 1'b0;
  logic                      flush_enable = 1'b0;
  logic        [NumDuts-1:0] done;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_fifo: watchdog expired at cycle %0d", cycle);
    end
  end

  // ----------------------------------------------------------------------------
  // One producer, consumer and model per depth
  // ----------------------------------------------------------------------------

  for (genvar dut = 0; dut < NumDuts; dut++) begin : gen_dut
    localparam int unsigned Depth = Depths[dut];
    localparam int unsigned CountBits = $clog2(Depth + 1);

    logic                        flush;
    logic                        in_valid;
    logic                        in_ready;
    data_t                       in_data;
    logic                        out_valid;
    logic                        out_ready;
    data_t                       out_data;
    logic        [CountBits-1:0] count;
    data_t                       model      [$];
    int unsigned                 popped;
    int unsigned                 burst_pops;
    logic                        in_taken;

    crl_fifo #(
        .T    (data_t),
        .Depth(Depth)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    // Stimulus changes on the falling edge; checks run on the rising edge.
    always @(negedge clk) begin
      if (!rst_n) begin
        in_valid  <= 1'b0;
        in_data   <= '0;
        out_ready <= 1'b0;
        flush     <= 1'b0;
      end else begin
        if (!in_valid || in_taken) begin
          in_valid <= burst_mode || ($urandom_range(3) != 0);
          in_data  <= random_data();
        end
        out_ready <= burst_mode || ($urandom_range(2) != 0);
        flush     <= flush_enable && ($urandom_range(199) == 0);
      end
    end

    always @(posedge clk) begin
      in_taken <= in_valid && in_ready;
      if (!rst_n) begin
        model.delete();
        popped     <= 0;
        burst_pops <= 0;
      end else begin
        if (in_ready !== (model.size() != Depth) || out_valid !== (model.size() != 0)
            || 32'(count) != model.size()) begin
          $error("fifo %0d: ready %b valid %b count %0d, model holds %0d", dut, in_ready,
                 out_valid, count, model.size());
          errors++;
        end
        if (out_valid && model.size() != 0 && out_data !== model[0]) begin
          $error("fifo %0d: out_data %h, expected %h", dut, out_data, model[0]);
          errors++;
        end
        if (flush) begin
          model.delete();
        end else begin
          if (out_valid && out_ready) begin
            void'(model.pop_front());
            popped <= popped + 1;
            if (burst_mode) burst_pops <= burst_pops + 1;
          end
          if (in_valid && in_ready) begin
            model.push_back(in_data);
          end
        end
      end
    end

    assign done[dut] = (popped >= iterations);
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

    // Full rate with both sides always ready
    burst_mode = 1'b1;
    repeat (BurstCycles) @(posedge clk);
    burst_mode = 1'b0;
    #0;
    for (int unsigned dut = 0; dut < NumDuts; dut++) begin
      int unsigned pops;
      int unsigned minimum;
      case (dut)
        0: pops = gen_dut[0].burst_pops;
        1: pops = gen_dut[1].burst_pops;
        2: pops = gen_dut[2].burst_pops;
        default: pops = gen_dut[3].burst_pops;
      endcase
      minimum = (Depths[dut] == 1) ? BurstCycles / 2 - 2 : BurstCycles - 3;
      if (pops < minimum) begin
        $error("fifo %0d: %0d pops in %0d full-rate cycles", dut, pops, BurstCycles);
        errors++;
      end
    end

    // Random traffic, then a reset in mid-traffic, then random traffic with flushes
    repeat (500) @(posedge clk);
    @(negedge clk);
    apply_reset();
    flush_enable = 1'b1;
    wait (&done);
    repeat (10) @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_crl_fifo: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
