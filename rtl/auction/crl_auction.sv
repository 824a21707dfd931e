// ============================================================================
// crl_auction.sv
// Uncross price evaluation over scanned levels
// ============================================================================

module crl_auction #(
  parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  input  logic                              step_valid_i,
  input  logic                              totals_i,
  input  crl_pkg::crl_auction_ctx_t         ctx_i,
  input  logic [crl_pkg::TickW-1:0]         ref_tick_i,
  input  logic [1:0]                        tick_valid_i,
  input  logic [1:0][crl_pkg::TickW-1:0]    tick_i,
  input  logic [1:0][47:0]                  buy_qty_i,
  input  logic [1:0][47:0]                  sell_qty_i,

  output logic                              step_valid_o,
  output crl_pkg::crl_auction_ctx_t         ctx_o
);

endmodule
