// ============================================================================
// crl_fakeram_models.sv
// Simulation models of the ASAP7 fakeram macros
// ============================================================================

// Outputs go unknown wherever the macro leaves them undefined (no read, a
// write, a read of the word being written), so that a wrapper relying on them
// reads random data in simulation.

// ----------------------------------------------------------------------------
// Single-port core
// ----------------------------------------------------------------------------

module crl_fakeram_model #(
    parameter int unsigned Depth    = 256,
    parameter int unsigned Width    = 32,
    parameter int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                clk,
    input  logic                ce_in,
    input  logic                we_in,
    input  logic [AddrBits-1:0] addr_in,
    input  logic [   Width-1:0] wd_in,
    output logic [   Width-1:0] rd_out
);

  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
      rd_out            <= 'x;
    end else if (ce_in) begin
      rd_out <= memory_q[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Register file core
// ----------------------------------------------------------------------------

module crl_fakeregfile_model #(
    parameter int unsigned Depth    = 64,
    parameter int unsigned Width    = 64,
    parameter int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                rclk,
    input  logic                wclk,
    input  logic                ren_in,
    input  logic [AddrBits-1:0] raddr_in,
    output logic [   Width-1:0] rdata_out,
    input  logic                wen_in,
    input  logic [AddrBits-1:0] waddr_in,
    input  logic [   Width-1:0] wdata_in,
    input  logic [   Width-1:0] wmask_in
);

  logic [Width-1:0] memory_q[Depth];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Both clocks are the same net in this design, so the collision check can
  // look at the write port from the read clock.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= memory_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Single-port macros
// ----------------------------------------------------------------------------

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  crl_fakeram_model #(
      .Depth(2048),
      .Width(39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  crl_fakeram_model #(
      .Depth(256),
      .Width(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  crl_fakeram_model #(
      .Depth(256),
      .Width(32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  crl_fakeram_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  crl_fakeram_model #(
      .Depth(64),
      .Width(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

// ----------------------------------------------------------------------------
// Register file macros
// ----------------------------------------------------------------------------

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  crl_fakeregfile_model #(
      .Depth(128),
      .Width(64)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  crl_fakeregfile_model #(
      .Depth(64),
      .Width(64)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  crl_fakeregfile_model #(
      .Depth(32),
      .Width(46)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
