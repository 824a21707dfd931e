// ============================================================================
// crl_match_top.sv
// Best bid and best ask tick of every instrument
// ============================================================================

module crl_match_top #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    input  logic                                     read_i,
    input  logic                [crl_pkg::InstW-1:0] read_index_i,
    output crl_match_pkg::top_t                      read_data_o,

    input logic                                     write_i,
    input logic                [crl_pkg::InstW-1:0] write_index_i,
    input crl_match_pkg::top_t                      write_data_i
);

  localparam int unsigned Rows = (Cfg.NumInstruments < 2) ? 2 : Cfg.NumInstruments;
  localparam int unsigned RowBits = $clog2(Rows);

  typedef logic [RowBits-1:0] row_t;

  // --------------------------------------------------------------------------
  // Reset walk
  // --------------------------------------------------------------------------

  // The ladder clears every bitmap row at reset, so every side starts empty.
  row_t walk_row_q;
  logic walking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_row_q  <= '0;
      walking_q   <= 1'b1;
      init_done_o <= 1'b0;
    end else if (walking_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == row_t'(Rows - 1)) begin
        walking_q   <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  logic                we;
  row_t                waddr;
  crl_match_pkg::top_t wdata;

  always_comb begin
    if (walking_q) begin
      we    = 1'b1;
      waddr = walk_row_q;
      wdata = '0;
    end else begin
      we    = write_i;
      waddr = row_t'(write_index_i);
      wdata = write_data_i;
    end
  end

  crl_ram_1r1w #(
      .Depth(Rows),
      .Width($bits(crl_match_pkg::top_t))
  ) u_top_ram (
      .clk_i  (clk_i),
      .re_i   (read_i),
      .raddr_i(row_t'(read_index_i)),
      .rdata_o(read_data_o),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
  );

  logic unused_index_bits;
  assign unused_index_bits = ^{read_index_i, write_index_i};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_access_while_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_q |-> !(read_i || write_i));

  a_read_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_i |-> 32'(read_index_i) < Cfg.NumInstruments);

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i |-> 32'(write_index_i) < Cfg.NumInstruments);
`endif

endmodule
