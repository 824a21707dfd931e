// ============================================================================
// crl_ladder.sv
// Price level entries, occupancy bitmaps and find-first-set
// ============================================================================

module crl_ladder #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  output logic                          init_done_o,

  // Level entries
  input  logic                          level_req_i,
  input  logic                          level_we_i,
  input  logic [crl_pkg::InstW:0]       level_row_i,
  input  logic [crl_pkg::TickW-1:0]     level_tick_i,
  input  crl_pkg::crl_level_t           level_wdata_i,
  output crl_pkg::crl_level_t           level_rdata_o,

  // Occupancy bitmap rows
  input  logic                          bitmap_read_i,
  input  logic [crl_pkg::InstW:0]       bitmap_read_row_i,
  output logic [Cfg.NumTicks-1:0]       bitmap_read_data_o,
  input  logic                          bitmap_write_i,
  input  logic [crl_pkg::InstW:0]       bitmap_write_row_i,
  input  logic [Cfg.NumTicks-1:0]       bitmap_write_data_i,

  // Find-first-set
  input  logic                          ffs_valid_i,
  input  logic                          ffs_highest_i,
  input  logic [Cfg.NumTicks-1:0]       ffs_bits_i,
  output logic                          ffs_valid_o,
  output logic                          ffs_found_o,
  output logic [crl_pkg::TickW-1:0]     ffs_index_o
);

endmodule
