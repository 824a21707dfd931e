// ============================================================================
// crl_ladder.sv
// Price level entries, occupancy bitmaps and find-first-set
// ============================================================================

module crl_ladder #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Level entries
    input  logic                                     level_req_i,
    input  logic                                     level_we_i,
    input  logic                [  crl_pkg::InstW:0] level_row_i,
    input  logic                [crl_pkg::TickW-1:0] level_tick_i,
    input  crl_pkg::crl_level_t                      level_wdata_i,
    output crl_pkg::crl_level_t                      level_rdata_o,

    // Occupancy bitmap rows
    input  logic                    bitmap_read_i,
    input  logic [crl_pkg::InstW:0] bitmap_read_row_i,
    output logic [Cfg.NumTicks-1:0] bitmap_read_data_o,
    input  logic                    bitmap_write_i,
    input  logic [crl_pkg::InstW:0] bitmap_write_row_i,
    input  logic [Cfg.NumTicks-1:0] bitmap_write_data_i,

    // Find-first-set, one unit per direction
    input  logic                      ffs_low_valid_i,
    input  logic [  Cfg.NumTicks-1:0] ffs_low_bits_i,
    output logic                      ffs_low_valid_o,
    output logic                      ffs_low_found_o,
    output logic [crl_pkg::TickW-1:0] ffs_low_index_o,
    input  logic                      ffs_high_valid_i,
    input  logic [  Cfg.NumTicks-1:0] ffs_high_bits_i,
    output logic                      ffs_high_valid_o,
    output logic                      ffs_high_found_o,
    output logic [crl_pkg::TickW-1:0] ffs_high_index_o
);

  localparam int unsigned NumRows = 2 * Cfg.NumInstruments;
  localparam int unsigned RowBits = $clog2(NumRows);
  localparam int unsigned TickBits = $clog2(Cfg.NumTicks);
  localparam int unsigned NumLevels = NumRows * Cfg.NumTicks;
  localparam int unsigned LevelBits = $clog2(NumLevels);
  localparam int unsigned BookReadLatency = 2;

  typedef logic [RowBits-1:0] row_t;

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  // Only the bitmap rows are cleared. A level entry is read only after its
  // bitmap bit says it holds orders, so stale entries are harmless.
  row_t walk_row_q;
  logic walking_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_row_q  <= '0;
      walking_q   <= 1'b1;
      init_done_o <= 1'b0;
    end else if (walking_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == row_t'(NumRows - 1)) begin
        walking_q   <= 1'b0;
        init_done_o <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Level entries
  // --------------------------------------------------------------------------

  logic [LevelBits-1:0] level_addr;

  assign level_addr = {level_row_i[RowBits-1:0], level_tick_i[TickBits-1:0]};

  crl_ram_1rw #(
      .Depth(NumLevels),
      .Width($bits(crl_pkg::crl_level_t)),
      .ReadLatency(BookReadLatency)
  ) u_level_ram (
      .clk_i  (clk_i),
      .req_i  (level_req_i),
      .we_i   (level_we_i),
      .addr_i (level_addr),
      .wdata_i(level_wdata_i),
      .rdata_o(level_rdata_o)
  );

  // --------------------------------------------------------------------------
  // Bitmap rows
  // --------------------------------------------------------------------------

  logic                    bitmap_req;
  logic                    bitmap_we;
  row_t                    bitmap_addr;
  logic [Cfg.NumTicks-1:0] bitmap_wdata;

  always_comb begin
    if (walking_q) begin
      bitmap_req   = 1'b1;
      bitmap_we    = 1'b1;
      bitmap_addr  = walk_row_q;
      bitmap_wdata = '0;
    end else if (bitmap_write_i) begin
      bitmap_req   = 1'b1;
      bitmap_we    = 1'b1;
      bitmap_addr  = bitmap_write_row_i[RowBits-1:0];
      bitmap_wdata = bitmap_write_data_i;
    end else begin
      bitmap_req   = bitmap_read_i;
      bitmap_we    = 1'b0;
      bitmap_addr  = bitmap_read_row_i[RowBits-1:0];
      bitmap_wdata = bitmap_write_data_i;
    end
  end

  crl_ram_1rw #(
      .Depth(NumRows),
      .Width(Cfg.NumTicks),
      .ReadLatency(BookReadLatency)
  ) u_bitmap_ram (
      .clk_i  (clk_i),
      .req_i  (bitmap_req),
      .we_i   (bitmap_we),
      .addr_i (bitmap_addr),
      .wdata_i(bitmap_wdata),
      .rdata_o(bitmap_read_data_o)
  );

  // --------------------------------------------------------------------------
  // Find-first-set, one per direction
  // --------------------------------------------------------------------------

  logic [TickBits-1:0] low_index;
  logic [TickBits-1:0] high_index;

  crl_ffs #(
      .Width  (Cfg.NumTicks),
      .Highest(1'b0)
  ) u_ffs_lowest (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ffs_low_valid_i),
      .in_bits_i  (ffs_low_bits_i),
      .out_valid_o(ffs_low_valid_o),
      .out_found_o(ffs_low_found_o),
      .out_index_o(low_index)
  );

  crl_ffs #(
      .Width  (Cfg.NumTicks),
      .Highest(1'b1)
  ) u_ffs_highest (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ffs_high_valid_i),
      .in_bits_i  (ffs_high_bits_i),
      .out_valid_o(ffs_high_valid_o),
      .out_found_o(ffs_high_found_o),
      .out_index_o(high_index)
  );

  assign ffs_low_index_o  = crl_pkg::TickW'(low_index);
  assign ffs_high_index_o = crl_pkg::TickW'(high_index);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_bitmap_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bitmap_read_i && bitmap_write_i));

  a_no_access_while_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walking_q |-> !(bitmap_read_i || bitmap_write_i));

  a_level_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      level_req_i |-> 32'(level_row_i) < NumRows && 32'(level_tick_i) < Cfg.NumTicks);

  a_bitmap_read_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bitmap_read_i |-> 32'(bitmap_read_row_i) < NumRows);

  a_bitmap_write_row_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bitmap_write_i |-> 32'(bitmap_write_row_i) < NumRows);
`endif

endmodule
