// ============================================================================
// tb_crl_ram_1r1w.sv
// Random access test of crl_ram_1r1w shapes
// ============================================================================

module tb_crl_ram_1r1w;

  localparam int unsigned NumDuts = 5;
  localparam int unsigned Depths[NumDuts] = '{512, 100, 16, 64, 32};
  localparam int unsigned Widths[NumDuts] = '{40, 70, 300, 65, 32};
  localparam int unsigned MaxWidth = 320;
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
      $fatal(1, "tb_crl_ram_1r1w: watchdog expired at cycle %0d", cycle);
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

      logic                       re = 1'b0;
      logic        [AddrBits-1:0] raddr;
      word_t                      rdata;
      logic                       we = 1'b0;
      logic        [AddrBits-1:0] waddr;
      word_t                      wdata;
      word_t                      model                [Depth];
      word_t                      expected;
      logic                       have_read = 1'b0;
      logic                       delayed_valid = 1'b0;
      word_t                      delayed;
      int unsigned                fill = 0;
      int unsigned                reads = 0;

      crl_ram_1r1w #(
          .Depth      (Depth),
          .Width      (Width),
          .ReadLatency(latency)
      ) u_dut (
          .clk_i  (clk),
          .re_i   (re),
          .raddr_i(raddr),
          .rdata_o(rdata),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata)
      );

      // After the fill, reads often hit the word written in the same cycle or
      // in the cycle before, which are the cases the macro mapping bypasses.
      // Writes often hit the word read in the cycle before, which a two-cycle
      // read must not return.
      always @(negedge clk) begin
        wdata <= random_word() [Width-1:0];
        if (fill < Depth) begin
          re    <= 1'b0;
          we    <= 1'b1;
          waddr <= AddrBits'(fill);
          fill  <= fill + 1;
        end else begin
          logic [AddrBits-1:0] next_waddr;
          next_waddr = ($urandom_range(3) == 0) ? raddr : AddrBits'($urandom_range(Depth - 1));
          we    <= ($urandom_range(2) != 0);
          re    <= ($urandom_range(3) != 0);
          waddr <= next_waddr;
          case ($urandom_range(
              3
          ))
            0: raddr <= next_waddr;
            1: raddr <= waddr;
            default: raddr <= AddrBits'($urandom_range(Depth - 1));
          endcase
        end
      end

      // A read's word is due latency cycles after its request and then
      // holds until the next read's word is due.
      always @(posedge clk) begin
        if (have_read && rdata !== expected) begin
          $error("ram_1r1w %0d latency %0d: rdata %h, expected %h", dut, latency, rdata, expected);
          errors++;
        end
        if (latency == 1 && re) begin
          expected  <= model[raddr];
          have_read <= 1'b1;
        end
        if (latency == 2 && delayed_valid) begin
          expected  <= delayed;
          have_read <= 1'b1;
        end
        if (re) begin
          reads <= reads + 1;
        end
        delayed_valid <= re;
        delayed       <= model[raddr];
        if (we) begin
          model[waddr] = wdata;
        end
      end

      assign done[latency][dut] = (reads >= iterations);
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
      $fatal(1, "tb_crl_ram_1r1w: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
