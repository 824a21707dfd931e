// ============================================================================
// crl_match_account.sv
// Progress sums and result record of an op at c9
// ============================================================================

module crl_match_account #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Op as it entered the fill datapath at c8, its compares and its outcome
    input crl_match_pkg::op_t                       op8_i,
    input logic                [crl_pkg::SlotW-1:0] next8_i,
    input logic                                     used_up8_i,
    input logic                                     cross_spent8_i,
    input logic                                     scan_reached8_i,
    input crl_pkg::crl_ctx_t                        outcome8_i,

    // Context of the op at c9
    input crl_match_pkg::ctx_t ctx9_i,

    // Progress after the op, and its result record
    output logic                 sums_valid_o,
    output crl_pkg::crl_ctx_t    sums_prog_o,
    output logic                 result_valid_o,
    output crl_pkg::crl_result_t result_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  // ==========================================================================
  // c8 terms
  // ==========================================================================

  logic             valid_q;
  op_t              op_q;
  logic [SlotW-1:0] next_q;
  logic             used_up_q;
  logic             cross_spent_q;
  logic             scan_reached_q;
  crl_ctx_t         outcome_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= op8_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    op_q           <= op8_i;
    next_q         <= next8_i;
    used_up_q      <= used_up8_i;
    cross_spent_q  <= cross_spent8_i;
    scan_reached_q <= scan_reached8_i;
    outcome_q      <= outcome8_i;
  end

  // ==========================================================================
  // Sums and record
  // ==========================================================================

  op_t                    op9;
  op_t                    counted;
  logic                   unused_order_write;
  logic       [SlotW-1:0] unused_order_addr;
  crl_order_t             unused_order_wdata;
  logic                   unused_level_write;
  crl_level_t             unused_level_wdata;
  logic                   unused_bitmap_write;
  logic [Cfg.NumTicks-1:0] unused_bitmap_wdata;
  logic                   unused_scan_reached;

  always_comb begin
    op9       = op_q;
    op9.valid = valid_q;
  end

  crl_match_write #(
      .Cfg(Cfg)
  ) u_write (
      .op_i          (op9),
      .ctx_i         (ctx9_i),
      .next_i        (next_q),
      .bits_i        ('0),
      .op_o          (counted),
      .order_write_o (unused_order_write),
      .order_addr_o  (unused_order_addr),
      .order_wdata_o (unused_order_wdata),
      .level_write_o (unused_level_write),
      .level_wdata_o (unused_level_wdata),
      .bitmap_write_o(unused_bitmap_write),
      .bitmap_wdata_o(unused_bitmap_wdata),
      .scan_reached_o(unused_scan_reached),
      .result_valid_o(result_valid_o),
      .result_o      (result_o)
  );

  // The outcome at c8 wrote every field but these sums. A sell sweep of an
  // uncross restarts from the full volume, which the outcome set.
  logic cross_switched;

  assign cross_switched = outcome_q.flags[FlagSideSell] && !op9.prog.flags[FlagSideSell];

  always_comb begin
    sums_prog_o = outcome_q;
    unique case (op9.kind)
      OpFill: begin
        sums_prog_o.remaining = counted.prog.remaining;
        sums_prog_o.filled    = counted.prog.filled;
      end
      OpScan: begin
        sums_prog_o.scan_sum = counted.prog.scan_sum;
        sums_prog_o.filled   = counted.prog.filled;
        sums_prog_o.count    = counted.prog.count;
      end
      OpWalk, OpSweep: sums_prog_o.count = counted.prog.count;
      OpCross: begin
        if (!cross_switched) begin
          sums_prog_o.auction.buy_total = counted.prog.auction.buy_total;
        end
      end
      default: ;
    endcase
  end

  assign sums_valid_o = valid_q && (op9.kind inside {OpFill, OpScan, OpWalk, OpSweep, OpCross});

  logic unused_fields;
  assign unused_fields = ^{counted, unused_order_write, unused_order_addr, unused_order_wdata,
                           unused_level_write, unused_level_wdata, unused_bitmap_write,
                           unused_bitmap_wdata, unused_scan_reached};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The c8 flags agree with the sums formed here
  a_fill_used_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && op9.kind == OpFill |->
      used_up_q == (op9.action == ActAggressor || counted.prog.remaining == '0));

  a_cross_spent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && op9.kind == OpCross |->
      cross_spent_q == (counted.prog.auction.buy_total == '0));

  a_scan_reached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && op9.kind == OpScan |->
      scan_reached_q == (counted.prog.scan_sum == op9.agg.needed));
`endif

endmodule
