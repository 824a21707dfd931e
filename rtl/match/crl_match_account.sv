// ============================================================================
// crl_match_account.sv
// Progress sums and result record of an op at c9
// ============================================================================

module crl_match_account #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Terms from c8, and the compares and outcome the sums must agree with
    input crl_match_pkg::sum_terms_t terms8_i,
    input logic                      used_up8_i,
    input logic                      cross_spent8_i,
    input crl_pkg::crl_ctx_t         outcome8_i,

    // Op at c9 with its write data, and its context
    input crl_match_pkg::op_t  op9_i,
    input crl_match_pkg::ctx_t ctx9_i,

    // Progress after the op, and its result record
    output logic                 sums_valid_o,
    output crl_pkg::crl_ctx_t    sums_prog_o,
    output logic                 result_valid_o,
    output crl_pkg::crl_result_t result_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  sum_terms_t terms_q;
  logic       used_up_q;

  always_ff @(posedge clk_i) begin
    terms_q   <= terms8_i;
    used_up_q <= used_up8_i;
  end

  // ==========================================================================
  // Sums
  // ==========================================================================

  logic [QtyW-1:0]       remaining;
  logic [QtyW-1:0]       filled;
  logic [QtyW-1:0]       scan_sum;
  logic [QtyW-1:0]       count;
  logic [QtyW+SlotW:0]   cross_left;
  logic [QtyW-1:0]       quantity;
  logic [QtyW-1:0]       leaves;
  logic [QtyW-1:0]       contra_leaves;
  logic [QtyW-1:0]       agg_left;
  logic [QtyW-1:0]       order_leaves;

  crl_match_sums u_sums (
      .op_i           (op9_i),
      .terms_i        (terms_q),
      .remaining_o    (remaining),
      .filled_o       (filled),
      .scan_sum_o     (scan_sum),
      .count_o        (count),
      .cross_left_o   (cross_left),
      .quantity_o     (quantity),
      .leaves_o       (leaves),
      .contra_leaves_o(contra_leaves),
      .agg_left_o     (agg_left),
      .order_leaves_o (order_leaves)
  );

  // The outcome at c8 wrote every other field of the context, so only the
  // sums change here. A sell sweep of an uncross restarts from the full
  // volume, which the outcome set.
  logic cross_switched;

  assign cross_switched = ctx9_i.prog.flags[FlagSideSell] && !op9_i.prog.flags[FlagSideSell];

  always_comb begin
    sums_prog_o = ctx9_i.prog;
    unique case (op9_i.kind)
      OpFill: begin
        sums_prog_o.remaining = remaining;
        sums_prog_o.filled    = filled;
      end
      OpScan: begin
        sums_prog_o.scan_sum = scan_sum;
        sums_prog_o.filled   = filled;
        sums_prog_o.count    = count;
      end
      OpWalk, OpSweep: sums_prog_o.count = count;
      OpCross: begin
        if (!cross_switched) begin
          sums_prog_o.auction.buy_total = cross_left;
        end
      end
      default: ;
    endcase
  end

  assign sums_valid_o = op9_i.valid && (op9_i.kind inside {OpFill, OpScan, OpWalk, OpSweep, OpCross});

  // ==========================================================================
  // Record
  // ==========================================================================

  // The op's row holds the write data by now. The fields a record quotes
  // from it are unchanged by the write, except the quantities, which come
  // back from the terms.
  op_t record_op;

  always_comb begin
    record_op            = op9_i;
    record_op.row.visible = terms_q.visible;
    record_op.row.hidden  = terms_q.hidden;
  end

  crl_match_record #(
      .Cfg(Cfg)
  ) u_record (
      .op_i            (record_op),
      .ctx_i           (ctx9_i),
      .prog_i          (op9_i.prog),
      .fill_display_i  (op9_i.row.visible),
      .fill_refill_i   (terms_q.refill),
      .fill_done_i     (terms_q.done),
      .fill_remaining_i(contra_leaves),
      .fill_quantity_i (quantity),
      .fill_leaves_i   (leaves),
      .agg_left_i      (agg_left),
      .used_up_i       (used_up_q),
      .place_visible_i (op9_i.row.visible),
      .target_leaves_i (order_leaves),
      .reduced_i       (terms_q.reduced),
      .reduce_visible_i(op9_i.row.visible),
      .scan_sum_i      (scan_sum),
      .valid_o         (result_valid_o),
      .result_o        (result_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic     cross_spent_q;
  crl_ctx_t outcome_q;

  always_ff @(posedge clk_i) begin
    cross_spent_q <= cross_spent8_i;
    outcome_q     <= outcome8_i;
  end

  // The c8 flags agree with the sums formed here
  a_fill_used_up :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op9_i.valid && op9_i.kind == OpFill |->
      used_up_q == (op9_i.action == ActAggressor || remaining == '0));

  a_cross_spent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op9_i.valid && op9_i.kind == OpCross |-> cross_spent_q == (cross_left == '0));

  a_scan_reached :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op9_i.valid && op9_i.kind == OpScan |-> terms_q.scan_reached == (scan_sum == op9_i.agg.needed));

  // The context still holds the c8 outcome in every field but the sums
  a_outcome_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sums_valid_o |-> ctx9_i.prog == outcome_q);
`endif

endmodule
