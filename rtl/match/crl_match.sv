// ============================================================================
// crl_match.sv
// Matching core and op slot sequencing
// ============================================================================

module crl_match #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // Issue from the dispatcher
  input  logic                                  issue_valid_i,
  output logic                                  issue_ready_o,
  input  crl_pkg::crl_issue_t                   issue_i,

  // Completion or park
  output logic                                  finish_valid_o,
  output crl_pkg::crl_finish_t                  finish_o,
  output logic                                  book_idle_o,
  input  logic [crl_pkg::RobW-1:0]              rob_head_i,

  // Results to the reorder buffer
  output logic                                  result_valid_o,
  output crl_pkg::crl_rob_result_t              result_o,
  input  logic                                  result_stall_i,

  // Instrument dynamic state
  output logic                                  dyn_read_o,
  output logic [crl_pkg::InstW-1:0]             dyn_read_index_o,
  input  crl_pkg::crl_inst_dyn_t                dyn_read_data_i,
  output logic                                  dyn_write_o,
  output logic [crl_pkg::InstW-1:0]             dyn_write_index_o,
  output crl_pkg::crl_inst_dyn_t                dyn_write_data_o,

  // Order data
  output logic                                  order_req_o,
  output logic                                  order_we_o,
  output logic [crl_pkg::SlotW-1:0]             order_addr_o,
  output crl_pkg::crl_order_t                   order_wdata_o,
  input  crl_pkg::crl_order_t                   order_rdata_i,

  // Level next links
  output logic                                  next_req_o,
  output logic                                  next_we_o,
  output logic [crl_pkg::SlotW-1:0]             next_addr_o,
  output logic [crl_pkg::SlotW-1:0]             next_wdata_o,
  input  logic [crl_pkg::SlotW-1:0]             next_rdata_i,

  // Level prev links
  output logic                                  prev_req_o,
  output logic                                  prev_we_o,
  output logic [crl_pkg::SlotW-1:0]             prev_addr_o,
  output logic [crl_pkg::SlotW-1:0]             prev_wdata_o,
  input  logic [crl_pkg::SlotW-1:0]             prev_rdata_i,

  // Session list walk for a session mass cancel
  output logic                                  session_head_read_o,
  output logic [crl_pkg::SessionW-1:0]          session_head_index_o,
  input  logic                                  session_head_valid_i,
  input  logic [crl_pkg::SlotW-1:0]             session_head_i,
  output logic                                  session_next_read_o,
  output logic [crl_pkg::SlotW-1:0]             session_next_index_o,
  input  logic                                  session_next_valid_i,
  input  logic [crl_pkg::SlotW-1:0]             session_next_i,

  // Level entries
  output logic                                  level_req_o,
  output logic                                  level_we_o,
  output logic [crl_pkg::InstW:0]               level_row_o,
  output logic [crl_pkg::TickW-1:0]             level_tick_o,
  output crl_pkg::crl_level_t                   level_wdata_o,
  input  crl_pkg::crl_level_t                   level_rdata_i,

  // Occupancy bitmap rows, one per instrument side
  output logic                                  bitmap_read_o,
  output logic [crl_pkg::InstW:0]               bitmap_read_row_o,
  input  logic [Cfg.NumTicks-1:0]               bitmap_read_data_i,
  output logic                                  bitmap_write_o,
  output logic [crl_pkg::InstW:0]               bitmap_write_row_o,
  output logic [Cfg.NumTicks-1:0]               bitmap_write_data_o,

  // Find-first-set
  output logic                                  ffs_valid_o,
  output logic                                  ffs_highest_o,
  output logic [Cfg.NumTicks-1:0]               ffs_bits_o,
  input  logic                                  ffs_valid_i,
  input  logic                                  ffs_found_i,
  input  logic [crl_pkg::TickW-1:0]             ffs_index_i,

  // Auction evaluator
  output logic                                  auction_valid_o,
  output logic                                  auction_totals_o,
  output crl_pkg::crl_auction_ctx_t             auction_ctx_o,
  output logic [crl_pkg::TickW-1:0]             auction_ref_tick_o,
  output logic [1:0]                            auction_tick_valid_o,
  output logic [1:0][crl_pkg::TickW-1:0]        auction_tick_o,
  output logic [1:0][47:0]                      auction_buy_qty_o,
  output logic [1:0][47:0]                      auction_sell_qty_o,
  input  logic                                  auction_valid_i,
  input  crl_pkg::crl_auction_ctx_t             auction_ctx_i,

  output crl_pkg::crl_events_t                  events_o
);

endmodule
