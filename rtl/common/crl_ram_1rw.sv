// ============================================================================
// crl_ram_1rw.sv
// Single-port RAM wrapper
// ============================================================================

module crl_ram_1rw #(
    parameter  int unsigned Depth       = 256,
    parameter  int unsigned Width       = 32,
    parameter  int unsigned ReadLatency = 1,
    localparam int unsigned AddrBits    = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

`ifdef SYNTHESIS
  localparam int unsigned MacroThresholdBits = 4096;
  localparam bit UseMacros = (Depth * Width > MacroThresholdBits);
`else
  localparam bit UseMacros = 1'b0;
`endif

  // ----------------------------------------------------------------------------
  // Macro choice
  // ----------------------------------------------------------------------------

  // Deep arrays take the 2048-word macro. Below that the macro depth follows
  // the array, and wide words prefer the 256-bit macros.
  typedef enum int unsigned {
    Macro2048x39,
    Macro256x256,
    Macro256x32,
    Macro128x64,
    Macro64x256
  } macro_e;

  localparam macro_e Macro = (Depth >= 2048) ? Macro2048x39 :
                             (Depth >= 256 && Width >= 128) ? Macro256x256 :
                             (Depth >= 256) ? Macro256x32 :
                             (Depth >= 128) ? Macro128x64 : Macro64x256;

  localparam int unsigned MacroDepth = (Macro == Macro2048x39) ? 2048 :
                                       (Macro == Macro256x256) ? 256 :
                                       (Macro == Macro256x32)  ? 256 :
                                       (Macro == Macro128x64)  ? 128 : 64;

  localparam int unsigned MacroWidth = (Macro == Macro2048x39) ? 39 :
                                       (Macro == Macro256x256) ? 256 :
                                       (Macro == Macro256x32)  ? 32 :
                                       (Macro == Macro128x64)  ? 64 : 256;

  localparam int unsigned MacroAddrBits = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowBits = (Rows > 1) ? $clog2(Rows) : 1;

  // ----------------------------------------------------------------------------
  // Behavioral array
  // ----------------------------------------------------------------------------

  if (!UseMacros) begin : gen_array
    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] array_rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end else begin
          array_rdata_q <= memory_q[addr_i];
        end
      end
    end

    if (ReadLatency == 1) begin : gen_latency_1
      assign rdata_o = array_rdata_q;
    end else begin : gen_latency_2
      logic             read_q;
      logic [Width-1:0] late_rdata_q;

      always_ff @(posedge clk_i) begin
        read_q <= req_i & ~we_i;
        if (read_q) begin
          late_rdata_q <= array_rdata_q;
        end
      end

      assign rdata_o = late_rdata_q;
    end

    // ----------------------------------------------------------------------------
    // Macro tiles
    // ----------------------------------------------------------------------------

  end else begin : gen_macros
    logic [     MacroAddrBits-1:0]            macro_addr;
    logic [           RowBits-1:0]            row;
    logic [Columns*MacroWidth-1:0]            padded_wdata;
    logic [              Rows-1:0][Width-1:0] row_rdata;
    logic                                     read_q;
    logic [           RowBits-1:0]            read_row_q;
    logic [             Width-1:0]            tree_rdata;

    if (AddrBits > MacroAddrBits) begin : gen_split_addr
      assign macro_addr = addr_i[MacroAddrBits-1:0];
      assign row        = RowBits'(addr_i[AddrBits-1:MacroAddrBits]);
    end else begin : gen_short_addr
      assign macro_addr = MacroAddrBits'(addr_i);
      assign row        = '0;
    end

    assign padded_wdata = (Columns * MacroWidth)'(wdata_i);

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic                          enable;
      logic [Columns*MacroWidth-1:0] tile_rdata;

      assign enable               = req_i & (row == RowBits'(row_index));
      assign row_rdata[row_index] = tile_rdata[Width-1:0];

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [MacroWidth-1:0] wdata;
        logic [MacroWidth-1:0] rdata;

        assign wdata = padded_wdata[column*MacroWidth+:MacroWidth];
        assign tile_rdata[column*MacroWidth+:MacroWidth] = rdata;

        if (Macro == Macro2048x39) begin : gen_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (Macro == Macro256x256) begin : gen_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (Macro == Macro256x32) begin : gen_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else if (Macro == Macro128x64) begin : gen_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end else begin : gen_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata),
              .rd_out (rdata)
          );
        end
      end
    end

    always_ff @(posedge clk_i) begin
      read_q <= req_i & ~we_i;
      if (req_i && !we_i) begin
        read_row_q <= row;
      end
    end

    assign tree_rdata = row_rdata[read_row_q];

    // The macro output is only defined after a read, so a register keeps the
    // last read word through idle cycles and writes.
    if (ReadLatency == 1) begin : gen_latency_1
      logic [Width-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        hold_q <= rdata_o;
      end

      assign rdata_o = read_q ? tree_rdata : hold_q;
    end else begin : gen_latency_2
      logic [Width-1:0] late_rdata_q;

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          late_rdata_q <= tree_rdata;
        end
      end

      assign rdata_o = late_rdata_q;
    end
  end

  // ----------------------------------------------------------------------------
  // Assertions
  // ----------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "crl_ram_1rw: Depth must be at least 2");
    assert (ReadLatency == 1 || ReadLatency == 2)
    else $fatal(1, "crl_ram_1rw: ReadLatency must be 1 or 2");
  end

  // The one port carries one read or one write of a known address per cycle
  a_one_request :
  assert property (@(posedge clk_i) req_i |-> !$isunknown({we_i, addr_i}));

  a_addr_range :
  assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth);
`endif

endmodule
