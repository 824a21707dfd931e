// ============================================================================
// crl_match_scan.sv
// Auction scan step datapath and uncross price pick
// ============================================================================

module crl_match_scan #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Step, c3 (after the last drop point)
    input logic                                            step_valid_i,  // c3, step kept
    input logic                                            totals_i,      // c3, totals pass
    input logic [               crl_pkg::TickW-1:0]        low_tick_i,    // c3, low tick
    input logic [               crl_pkg::TickW-1:0]        high_tick_i,   // c3, equals low for two entries
    input logic                                            ref_valid_i,   // c3, dynamic row
    input logic [               crl_pkg::TickW-1:0]        ref_tick_i,    // c3, dynamic row
    input logic [              crl_pkg::PriceW-1:0]        base_price_i,  // c3, book message
    input logic [                             15:0]        tick_size_i,   // c3, book message

    // Level entries, c5 and c6 (low tick), c8 and c11 (high tick)
    input logic                                            entry_valid_i,    // c5, c6, c8, c11
    input crl_pkg::crl_side_e                              entry_side_i,     // with entry_valid_i
    input logic [crl_pkg::QtyW+crl_pkg::SlotW:0]           entry_visible_i,  // with entry_valid_i
    input logic [crl_pkg::QtyW+crl_pkg::SlotW:0]           entry_hidden_i,   // with entry_valid_i

    // Running context and the next ticks of the walks
    input crl_pkg::crl_auction_ctx_t                       ctx_i,        // c8, as the previous step left it
    input logic                      [crl_pkg::TickW-1:0]  next_low_i,   // c10, low unit result
    input logic                      [crl_pkg::TickW-1:0]  next_high_i,  // c10, high unit result

    // Updated context and the best so far, c14
    output logic                                           step_valid_o,  // c14
    output crl_pkg::crl_auction_ctx_t                      ctx_o,         // c14
    output logic                      [crl_pkg::PriceW-1:0] price_o,      // c14, best tick price
    output logic                      [               63:0] volume_o,     // c14, best volume
    output logic                      [               63:0] imbalance_o   // c14, best imbalance
);

  import crl_pkg::*;

  logic unused_inputs;
  assign unused_inputs = ^{step_valid_i, totals_i, low_tick_i, high_tick_i, ref_valid_i, ref_tick_i,
                           base_price_i, tick_size_i, entry_valid_i, entry_side_i, entry_visible_i,
                           entry_hidden_i, next_low_i, next_high_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_o <= 1'b0;
    end else begin
      step_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    ctx_o <= ctx_i;
  end

  assign price_o     = '0;
  assign volume_o    = '0;
  assign imbalance_o = '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_tick_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_valid_i |-> 32'(low_tick_i) < Cfg.NumTicks && 32'(high_tick_i) < Cfg.NumTicks);
`endif

endmodule
