// ============================================================================
// tb_crl_skid.sv
// Random traffic test of crl_skid
// ============================================================================

module tb_crl_skid;

  localparam int unsigned DataBits = 40;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned BurstCycles = 200;

  typedef struct packed {
    logic [7:0]          tag;
    logic [DataBits-9:0] payload;
  } data_t;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned iterations = 4000;
  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic        burst_mode = 1'b0;

  logic        in_valid;
  logic        in_ready;
  data_t       in_data;
  logic        out_valid;
  logic        out_ready;
  data_t       out_data;
  logic        in_taken;
  data_t       model             [$];
  int unsigned popped;
  int unsigned burst_pops;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_skid: watchdog expired at cycle %0d", cycle);
    end
  end

  crl_skid #(
      .T(data_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  // ----------------------------------------------------------------------------
  // Producer and consumer
  // ----------------------------------------------------------------------------

  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      in_data   <= '0;
      out_ready <= 1'b0;
    end else begin
      if (!in_valid || in_taken) begin
        in_valid <= burst_mode || ($urandom_range(3) != 0);
        in_data  <= data_t'({$urandom, $urandom});
      end
      out_ready <= burst_mode || ($urandom_range(2) != 0);
    end
  end

  // ----------------------------------------------------------------------------
  // Model and checks
  // ----------------------------------------------------------------------------

  always @(posedge clk) begin
    in_taken <= in_valid && in_ready;
    if (!rst_n) begin
      model.delete();
      popped     <= 0;
      burst_pops <= 0;
    end else begin
      if (out_valid !== (model.size() != 0) || model.size() > 2) begin
        $error("skid: out_valid %b, model holds %0d", out_valid, model.size());
        errors++;
      end
      if (in_ready !== (model.size() < 2)) begin
        $error("skid: in_ready %b, model holds %0d", in_ready, model.size());
        errors++;
      end
      if (out_valid && model.size() != 0 && out_data !== model[0]) begin
        $error("skid: out_data %h, expected %h", out_data, model[0]);
        errors++;
      end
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
    if (burst_pops < BurstCycles - 3) begin
      $error("skid: %0d pops in %0d full-rate cycles", burst_pops, BurstCycles);
      errors++;
    end

    // Random traffic, a reset in mid-traffic, then random traffic to the end
    repeat (500) @(posedge clk);
    @(negedge clk);
    apply_reset();
    wait (popped >= iterations);
    repeat (10) @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_crl_skid: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
