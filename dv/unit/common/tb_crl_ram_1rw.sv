// ============================================================================
// tb_crl_ram_1rw.sv
// Random access test of crl_ram_1rw shapes
// ============================================================================

module tb_crl_ram_1rw;

  localparam int unsigned NumDuts = 6;
  localparam int unsigned Depths[NumDuts] = '{4096, 512, 300, 128, 64, 32};
  localparam int unsigned Widths[NumDuts] = '{100, 300, 40, 64, 100, 32};
  localparam int unsigned MaxWidth = 320;
  localparam int unsigned HotAddresses = 8;
  localparam int unsigned WatchdogCycles = 400_000;

  logic                      clk = 1'b0;
  int unsigned               seed = 1;
  int unsigned               iterations = 20000;
  int unsigned               cycle = 0;
  int unsigned               errors = 0;
  logic        [NumDuts-1:0] done               [1:2];

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_ram_1rw: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic logic [MaxWidth-1:0] random_word();
    logic [MaxWidth-1:0] word;
    for (int unsigned part = 0; part < MaxWidth / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
    return word;
  endfunction

  // ----------------------------------------------------------------------------
  // One RAM, driver and model per shape
  // ----------------------------------------------------------------------------

  for (genvar latency = 1; latency <= 2; latency++) begin : gen_latency
    for (genvar dut = 0; dut < NumDuts; dut++) begin : gen_dut
      localparam int unsigned Depth = Depths[dut];
      localparam int unsigned Width = Widths[dut];
      localparam int unsigned AddrBits = $clog2(Depth);

      typedef logic [Width-1:0] word_t;

      logic                       req = 1'b0;
      logic                       we = 1'b0;
      logic        [AddrBits-1:0] addr;
      word_t                      wdata;
      word_t                      rdata;
      word_t                      model                [Depth];
      word_t                      expected;
      logic                       have_read = 1'b0;
      logic                       delayed_valid = 1'b0;
      word_t                      delayed;
      int unsigned                fill = 0;
      int unsigned                accesses = 0;

      crl_ram_1rw #(
          .Depth      (Depth),
          .Width      (Width),
          .ReadLatency(latency)
      ) u_dut (
          .clk_i  (clk),
          .req_i  (req),
          .we_i   (we),
          .addr_i (addr),
          .wdata_i(wdata),
          .rdata_o(rdata)
      );

      // Fill every word first, then mix reads, writes and idle cycles
      always @(negedge clk) begin
        wdata <= random_word() [Width-1:0];
        if (fill < Depth) begin
          req  <= 1'b1;
          we   <= 1'b1;
          addr <= AddrBits'(fill);
          fill <= fill + 1;
        end else begin
          req <= ($urandom_range(3) != 0);
          we  <= ($urandom_range(1) == 0);
          if ($urandom_range(1) == 0) begin
            addr <= AddrBits'($urandom_range(HotAddresses - 1));
          end else begin
            addr <= AddrBits'($urandom_range(Depth - 1));
          end
        end
      end

      // A read's word is due latency cycles after its request and then
      // holds until the next read's word is due.
      always @(posedge clk) begin
        if (have_read && rdata !== expected) begin
          $error("ram_1rw %0d latency %0d: rdata %h, expected %h", dut, latency, rdata, expected);
          errors++;
        end
        if (latency == 1 && req && !we) begin
          expected  <= model[addr];
          have_read <= 1'b1;
        end
        if (latency == 2 && delayed_valid) begin
          expected  <= delayed;
          have_read <= 1'b1;
        end
        delayed_valid <= req && !we;
        delayed       <= model[addr];
        if (req && we) begin
          model[addr] = wdata;
        end
        if (fill >= Depth && req) begin
          accesses <= accesses + 1;
        end
      end

      assign done[latency][dut] = (accesses >= iterations);
    end
  end

  // ----------------------------------------------------------------------------
  // Sequence
  // ----------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("iterations=%d", iterations));
    void'($urandom(seed));

    wait (&done[1] && &done[2]);
    repeat (4) @(posedge clk);

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_crl_ram_1rw: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
