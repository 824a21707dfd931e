// ============================================================================
// crl_ram_1r1w.sv
// One-read one-write RAM wrapper
// ============================================================================

module crl_ram_1r1w #(
    parameter  int unsigned Depth       = 64,
    parameter  int unsigned Width       = 32,
    parameter  int unsigned ReadLatency = 1,
    localparam int unsigned AddrBits    = $clog2(Depth)
) (
    input  logic                clk_i,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i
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

  // The fakeram macros have one port, and two copies of one would still need
  // a read and a write on the same copy in one cycle. The register file
  // macros have separate read and write ports, so they are used instead.
  typedef enum int unsigned {
    Regfile128x64,
    Regfile64x64,
    Regfile32x46
  } macro_e;

  localparam macro_e Macro = (Depth >= 128) ? Regfile128x64 :
                             (Depth >= 64) ? Regfile64x64 : Regfile32x46;

  localparam int unsigned MacroDepth = (Macro == Regfile128x64) ? 128 :
                                       (Macro == Regfile64x64)  ? 64 : 32;

  localparam int unsigned MacroWidth = (Macro == Regfile32x46) ? 46 : 64;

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
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        array_rdata_q <= memory_q[raddr_i];
      end
    end

    if (ReadLatency == 1) begin : gen_latency_1
      assign rdata_o = array_rdata_q;
    end else begin : gen_latency_2
      logic             read_q;
      logic [Width-1:0] late_rdata_q;

      always_ff @(posedge clk_i) begin
        read_q <= re_i;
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
    // Writes reach the macros one cycle late through a write buffer. A read
    // of the buffered address takes the buffer instead, so the result never
    // depends on what the macro returns for a read of the word being written,
    // and a same-cycle read still sees the old data.
    logic                                     buffer_valid_q;
    logic [          AddrBits-1:0]            buffer_addr_q;
    logic [             Width-1:0]            buffer_data_q;
    logic                                     bypass_q;
    logic [             Width-1:0]            bypass_data_q;
    logic                                     read_q;
    logic [           RowBits-1:0]            read_row_q;
    logic [             Width-1:0]            read_word;
    logic [     MacroAddrBits-1:0]            read_macro_addr;
    logic [     MacroAddrBits-1:0]            write_macro_addr;
    logic [           RowBits-1:0]            read_row;
    logic [           RowBits-1:0]            write_row;
    logic [Columns*MacroWidth-1:0]            padded_wdata;
    logic [              Rows-1:0][Width-1:0] row_rdata;

    always_ff @(posedge clk_i) begin
      buffer_valid_q <= we_i;
      buffer_addr_q  <= waddr_i;
      buffer_data_q  <= wdata_i;
      read_q         <= re_i;
      if (re_i) begin
        read_row_q    <= read_row;
        bypass_q      <= buffer_valid_q & (buffer_addr_q == raddr_i);
        bypass_data_q <= buffer_data_q;
      end
    end

    if (AddrBits > MacroAddrBits) begin : gen_split_addr
      assign read_macro_addr  = raddr_i[MacroAddrBits-1:0];
      assign write_macro_addr = buffer_addr_q[MacroAddrBits-1:0];
      assign read_row         = RowBits'(raddr_i[AddrBits-1:MacroAddrBits]);
      assign write_row        = RowBits'(buffer_addr_q[AddrBits-1:MacroAddrBits]);
    end else begin : gen_short_addr
      assign read_macro_addr  = MacroAddrBits'(raddr_i);
      assign write_macro_addr = MacroAddrBits'(buffer_addr_q);
      assign read_row         = '0;
      assign write_row        = '0;
    end

    assign padded_wdata = (Columns * MacroWidth)'(buffer_data_q);

    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic                          read_enable;
      logic                          write_enable;
      logic [Columns*MacroWidth-1:0] tile_rdata;

      assign read_enable          = re_i & (read_row == RowBits'(row_index));
      assign write_enable         = buffer_valid_q & (write_row == RowBits'(row_index));
      assign row_rdata[row_index] = tile_rdata[Width-1:0];

      for (genvar column = 0; column < Columns; column++) begin : gen_column
        logic [MacroWidth-1:0] wdata;
        logic [MacroWidth-1:0] rdata;

        assign wdata = padded_wdata[column*MacroWidth+:MacroWidth];
        assign tile_rdata[column*MacroWidth+:MacroWidth] = rdata;

        if (Macro == Regfile128x64) begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_macro_addr),
              .rdata_out(rdata),
              .wen_in   (write_enable),
              .waddr_in (write_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end else if (Macro == Regfile64x64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_macro_addr),
              .rdata_out(rdata),
              .wen_in   (write_enable),
              .waddr_in (write_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end else begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (read_macro_addr),
              .rdata_out(rdata),
              .wen_in   (write_enable),
              .waddr_in (write_macro_addr),
              .wdata_in (wdata),
              .wmask_in ('1)
          );
        end
      end
    end

    assign read_word = bypass_q ? bypass_data_q : row_rdata[read_row_q];

    // The macro output is only defined after a read, so a register keeps the
    // last read word through idle cycles.
    if (ReadLatency == 1) begin : gen_latency_1
      logic [Width-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        hold_q <= rdata_o;
      end

      assign rdata_o = read_q ? read_word : hold_q;
    end else begin : gen_latency_2
      logic [Width-1:0] late_rdata_q;

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          late_rdata_q <= read_word;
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
    else $fatal(1, "crl_ram_1r1w: Depth must be at least 2");
    assert (ReadLatency == 1 || ReadLatency == 2)
    else $fatal(1, "crl_ram_1r1w: ReadLatency must be 1 or 2");
  end

  // Each port carries at most one request of a known address per cycle
  a_one_read :
  assert property (@(posedge clk_i) re_i |-> !$isunknown(raddr_i));

  a_one_write :
  assert property (@(posedge clk_i) we_i |-> !$isunknown({waddr_i, wdata_i}));

  a_raddr_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth);

  a_waddr_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth);
`endif

endmodule
