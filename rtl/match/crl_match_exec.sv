// ============================================================================
// crl_match_exec.sv
// Book write data and outcome of an op at c8
// ============================================================================

module crl_match_exec #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Ops at c5 to c7 with their contexts, which are the next op_i
    input crl_match_pkg::ctx_t ctx5_i,
    input crl_match_pkg::op_t  op6_i,
    input crl_match_pkg::ctx_t ctx6_i,
    input crl_match_pkg::op_t  op7_i,
    input crl_match_pkg::ctx_t ctx7_i,

    input crl_match_pkg::op_t                       op_i,
    input crl_match_pkg::ctx_t                      ctx_i,
    input crl_pkg::crl_order_t                      order_rdata_i,
    input logic                [crl_pkg::SlotW-1:0] next_rdata_i,
    input logic                [  Cfg.NumTicks-1:0] bits_i,

    // Op with its write data in the order and level fields
    output crl_match_pkg::op_t                    op_o,
    output logic                 [Cfg.NumTicks-1:0] bitmap_wdata_o,

    // Outcome for the context
    output crl_pkg::crl_ctx_t       update_prog_o,
    output crl_match_pkg::op_kind_e update_kind_o,
    output logic                    update_done_o,

    // Terms of the sums at c9, and the compares they must agree with
    output crl_match_pkg::sum_terms_t terms_o,
    output logic                      used_up_o,
    output logic                      cross_spent_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  function automatic logic searches_row(input op_kind_e kind);
    return kind inside {OpFill, OpSweep, OpScan, OpCross};
  endfunction

  typedef wide_qty_t scan_qty_t;

  localparam int unsigned HighW = LevelQtyW - QtyW;

  typedef logic [QtyW+1:0] low_sum_t;
  typedef logic [HighW-1:0] high_t;
  typedef logic [LevelQtyW-1:0] level_qty_t;

  // Carry-select level total, as in crl_match_write
  function automatic level_qty_t join_high(input high_t high, input low_sum_t low);
    unique case (low[QtyW+1:QtyW])
      2'b01:   return {high + high_t'(1), low[QtyW-1:0]};
      2'b11:   return {high - high_t'(1), low[QtyW-1:0]};
      default: return {high, low[QtyW-1:0]};
    endcase
  endfunction

  // ==========================================================================
  // c5: message quantity
  // ==========================================================================

  // A cancel or reduce names its quantity in the message, which is fixed from
  // the pick on
  logic [QtyW-1:0] quantity_early_q;

  always_ff @(posedge clk_i) begin
    quantity_early_q <= ctx5_i.msg.quantity;
  end

  // ==========================================================================
  // c6: progress, level count and named-op differences
  // ==========================================================================

  // The context read here already holds the c9 sums of the op 4 cycles ahead,
  // which it took at this op's c5. Nothing writes the progress of this
  // context between here and c8. The progress, the level count and the
  // pre-scan choices are registered here so that the c7 arithmetic starts
  // from flops and not from the context select.
  crl_ctx_t        prog6;
  logic            by_order6;
  logic [QtyW-1:0] count6;
  logic            level_end6;
  logic            carried6;

  assign prog6 = op6_i.from_head ? op6_i.prog : ctx6_i.prog;

  if (Cfg.EnStp) begin : gen_by_order
    assign by_order6 = (op6_i.agg.stp_mode != StpNone) && (op6_i.agg.stp_group != '0);
  end else begin : gen_by_level
    assign by_order6 = 1'b0;
  end

  assign count6     = op6_i.at_head ? QtyW'(op6_i.level.count) : prog6.count;
  assign level_end6 = count6 == QtyW'(1);
  assign carried6   = by_order6 && op6_i.agg.stp_mode != StpCancelResting && level_end6 &&
                      !op6_i.at_head;

  // A named op carries its row since c2 and its level entry is final here.
  // The differences that do not need the message quantity are formed here,
  // and c7 adds the quantity to them.
  logic [QtyW-1:0] row_visible6;
  logic [QtyW-1:0] row_hidden6;

  assign row_visible6 = op6_i.row.visible;
  assign row_hidden6  = op6_i.row.hidden;

  crl_ctx_t        prog_early_q;
  logic [QtyW-1:0] quantity_q;
  logic            in_visible_q;
  logic [QtyW-1:0] spill_q;
  low_sum_t        visible_cut_q;
  low_sum_t        hidden_cut_q;
  logic [QtyW-1:0] leaves_q;
  logic            by_order_early_q;
  logic [QtyW-1:0] count_early_q;
  logic            hidden_counts_early_q;
  logic [QtyW-1:0] carried_filled_q;

  always_ff @(posedge clk_i) begin
    prog_early_q          <= prog6;
    quantity_q            <= quantity_early_q;
    in_visible_q          <= quantity_early_q <= row_visible6;
    spill_q               <= quantity_early_q - row_visible6;
    visible_cut_q         <= low_sum_t'(op6_i.level.visible[QtyW-1:0]) - low_sum_t'(row_visible6);
    hidden_cut_q          <= low_sum_t'(op6_i.level.hidden[QtyW-1:0]) - low_sum_t'(row_hidden6);
    leaves_q              <= row_visible6 + row_hidden6;
    by_order_early_q      <= by_order6;
    count_early_q         <= count6;
    hidden_counts_early_q <= op6_i.agg.stp_mode == StpCancelResting || level_end6;
    carried_filled_q      <= carried6 ? prog6.filled : '0;
  end

  // ==========================================================================
  // c7: terms that do not depend on the order row
  // ==========================================================================

  crl_ctx_t         prog7;
  logic             by_order7;
  logic [QtyW-1:0]  count7;
  logic             hidden_counts7;
  logic [QtyW-1:0]  carried_filled7;
  logic [QtyW-1:0]  scan_base7;
  scan_qty_t        scan_slack7;
  scan_qty_t        level_excess7;
  logic             level_high7;

  assign prog7           = prog_early_q;
  assign by_order7       = by_order_early_q;
  assign count7          = count_early_q;
  assign hidden_counts7  = hidden_counts_early_q;
  assign carried_filled7 = carried_filled_q;

  // A pre-scan sum keeps only the low word, because a level total at or
  // above 2^32 always reaches the needed quantity. A scan by level carries
  // nothing to the level end.
  assign scan_base7    = prog7.scan_sum + carried_filled7;
  assign scan_slack7   = wide(op7_i.agg.needed) - wide(prog7.scan_sum) - wide(carried_filled7);
  assign level_excess7 = wide(op7_i.level.visible[QtyW-1:0]) +
                         wide(op7_i.level.hidden[QtyW-1:0]) + wide(prog7.scan_sum) -
                         wide(op7_i.agg.needed);
  assign level_high7   = op7_i.level.visible[LevelQtyW-1:QtyW] != '0 ||
                         op7_i.level.hidden[LevelQtyW-1:QtyW] != '0;

  // Level totals of a fill less the quantity it may take
  logic [QtyW-1:0] partial7;
  fill_terms_t     fill_terms7;

  always_comb begin
    partial7 = prog7.remaining;
    if (op7_i.kind == OpCross) begin
      partial7 = (prog7.auction.buy_total[QtyW+SlotW:QtyW] != '0) ? '1 :
                 prog7.auction.buy_total[QtyW-1:0];
    end
  end

  assign fill_terms7.visible_partial   = low_sum_t'(op7_i.level.visible[QtyW-1:0]) -
                                         low_sum_t'(partial7);
  assign fill_terms7.visible_remaining = low_sum_t'(op7_i.level.visible[QtyW-1:0]) -
                                         low_sum_t'(prog7.remaining);
  assign fill_terms7.hidden_remaining  = low_sum_t'(op7_i.level.hidden[QtyW-1:0]) -
                                         low_sum_t'(prog7.remaining);

  // The high parts that a carry select may take are registered, because
  // synthesis otherwise shares one incrementer between them and places it
  // after the late select
  level_highs_t highs7;

  assign highs7.visible_up   = op7_i.level.visible[LevelQtyW-1:QtyW] + high_t'(1);
  assign highs7.visible_down = op7_i.level.visible[LevelQtyW-1:QtyW] - high_t'(1);
  assign highs7.hidden_up    = op7_i.level.hidden[LevelQtyW-1:QtyW] + high_t'(1);
  assign highs7.hidden_down  = op7_i.level.hidden[LevelQtyW-1:QtyW] - high_t'(1);

  crl_ctx_t        prog_q;
  fill_terms_t     fill_terms_q;
  level_highs_t    highs_q;
  logic            row_read_q;
  logic            by_order_q;
  logic            hidden_counts_q;
  logic [QtyW-1:0] count_q;
  logic [QtyW-1:0] scan_base_q;
  scan_qty_t       scan_slack_q;
  logic            own_reached_q;
  logic            level_reached_q;
  logic            cross_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_read_q <= 1'b0;
    end else begin
      row_read_q <= searches_row(op7_i.kind);
    end
  end

  always_ff @(posedge clk_i) begin
    prog_q          <= prog7;
    fill_terms_q    <= fill_terms7;
    highs_q         <= highs7;
    by_order_q      <= by_order7;
    hidden_counts_q <= hidden_counts7;
    count_q         <= count7;
    scan_base_q     <= scan_base7;
    scan_slack_q    <= scan_slack7;
    own_reached_q   <= prog7.scan_sum >= op7_i.agg.needed;
    level_reached_q <= level_high7 || !level_excess7[QtyW+2];
    cross_high_q    <= prog7.auction.buy_total[QtyW+SlotW:QtyW] != '0;
  end

  // ==========================================================================
  // c7: totals of a named op
  // ==========================================================================

  // A cancel or walk cancel takes the differences of c6. A reduce adds its
  // quantity to the visible total when the new quantity stays visible, and
  // otherwise adds the part above the visible quantity to the hidden total.
  level_qty_t  level_visible7;
  high_t       visible_high7;
  high_t       hidden_high7;
  logic        reduce7;
  named_sums_t named7;
  named_sums_t named_q;

  assign level_visible7 = op7_i.level.visible;
  assign visible_high7  = level_visible7[LevelQtyW-1:QtyW];
  assign hidden_high7   = op7_i.level.hidden[LevelQtyW-1:QtyW];
  assign reduce7        = op7_i.kind == OpNamed && op7_i.named == NamedReduce;

  always_comb begin
    named7.level_visible = join_high(visible_high7, visible_cut_q);
    named7.level_hidden  = join_high(hidden_high7, hidden_cut_q);
    named7.row_visible   = op7_i.row.visible;
    named7.row_hidden    = op7_i.row.hidden;
    named7.reduced       = leaves_q - quantity_q;
    if (reduce7 && in_visible_q) begin
      named7.level_visible = join_high(visible_high7, visible_cut_q + low_sum_t'(quantity_q));
      named7.row_visible   = quantity_q;
      named7.row_hidden    = '0;
    end else if (reduce7) begin
      named7.level_visible = level_visible7;
      named7.level_hidden  = join_high(hidden_high7, hidden_cut_q + low_sum_t'(spill_q));
      named7.row_hidden    = spill_q;
    end
  end

  always_ff @(posedge clk_i) begin
    named_q <= named7;
  end

  // ==========================================================================
  // c8: compares on the order row
  // ==========================================================================

  op_t                   op8;
  crl_order_t            row8;
  logic                  stp_hit8;
  logic                  keeps_reserve8;
  logic       [     1:0] action8;
  logic       [QtyW-1:0] remaining8;

  assign row8       = order_rdata_i;
  assign remaining8 = prog_q.remaining;

  if (Cfg.EnStp) begin : gen_stp
    assign stp_hit8 = (op_i.agg.stp_mode != StpNone) && (op_i.agg.stp_group != '0) &&
                      (row8.stp_group == op_i.agg.stp_group);
  end else begin : gen_no_stp
    assign stp_hit8 = 1'b0;
  end

  // The decrement compare takes visible + hidden - remaining - 1 as one
  // carry-save sum and reads its sign, so no add comes before the compare
  wide_qty_t decrement_excess8;

  assign decrement_excess8 = wide(row8.visible) + wide(row8.hidden) + ~wide(remaining8);
  assign keeps_reserve8    = !decrement_excess8[QtyW+2];

  // A decrement uses up the aggressor when visible + hidden equals the
  // remaining quantity. The test x + y == z is made without a carry chain,
  // as x ^ y ^ z == ((x & y) | ((x | y) & ~z)) << 1.
  logic [QtyW+1:0] decrement_x8;
  logic [QtyW+1:0] decrement_y8;
  logic [QtyW+1:0] decrement_z8;
  logic            decrement_equal8;

  assign decrement_x8     = (QtyW + 2)'(row8.visible);
  assign decrement_y8     = (QtyW + 2)'(row8.hidden);
  assign decrement_z8     = (QtyW + 2)'(remaining8);
  assign decrement_equal8 = (decrement_x8 ^ decrement_y8 ^ decrement_z8) ==
                            (((decrement_x8 & decrement_y8) |
                              ((decrement_x8 | decrement_y8) & ~decrement_z8)) << 1);

  always_comb begin
    action8 = ActFill;
    if (stp_hit8) begin
      unique case (op_i.agg.stp_mode)
        StpCancelAggressor: action8 = ActAggressor;
        StpDecrement: action8 = keeps_reserve8 ? ActReduce : ActRemove;
        default: action8 = ActRemove;
      endcase
    end
  end

  // The outcome learns whether the op used up the aggressor or the uncross
  // volume from compares on the row, in parallel with the sums at c9
  logic used_up8;
  logic cross_spent8;

  assign cross_spent8 = !cross_high_q && (prog_q.auction.buy_total[QtyW-1:0] <= row8.visible);

  always_comb begin
    unique case (action8)
      ActFill:   used_up8 = remaining8 <= row8.visible;
      ActRemove: used_up8 = (op_i.agg.stp_mode == StpDecrement) ? decrement_equal8 :
                                                                  (remaining8 == '0);
      default:   used_up8 = 1'b1;
    endcase
  end

  // The op keeps the row it carries. The write takes the read row beside it
  // and selects after its arithmetic.
  always_comb begin
    op8 = op_i;
    op8.action   = action8;
    op8.stp_both = stp_hit8 && op_i.agg.stp_mode == StpCancelBoth;
    if (op_i.kind == OpCross) begin
      op8.action   = ActFill;
      op8.stp_both = 1'b0;
    end
    op8.own = (op_i.kind == OpSweep) ?
              (ctx_i.msg.quantity[0] || row8.session == ctx_i.msg.session) :
              (row8.stp_group == op_i.agg.stp_group);
  end

  // A pre-scan by order adds the row to the slack formed at c7, and an
  // own-group order adds nothing. A scan by level was decided at c7.
  scan_qty_t scan_excess8;
  logic      scan_reached8;

  assign scan_excess8 = wide(row8.visible) + (hidden_counts_q ? wide(row8.hidden) : '0) -
                        scan_slack_q;

  always_comb begin
    if (!by_order_q) begin
      scan_reached8 = level_reached_q;
    end else if (op8.own) begin
      scan_reached8 = own_reached_q;
    end else begin
      scan_reached8 = !scan_excess8[QtyW+2];
    end
  end

  // ==========================================================================
  // c8: write data and outcome
  // ==========================================================================

  op_t                    op_written;
  logic                   order_write8;
  logic       [SlotW-1:0] order_addr8;
  crl_order_t             order_wdata8;
  logic                   level_write8;
  crl_level_t             level_wdata8;
  logic                   bitmap_write8;
  logic                   fill_taken8;
  logic                   fill_refill8;
  logic                   fill_done8;

  crl_match_write #(
      .Cfg(Cfg)
  ) u_write (
      .op_i          (op8),
      .prog_i        (prog_q),
      .named_i       (named_q),
      .fill_terms_i  (fill_terms_q),
      .highs_i       (highs_q),
      .head_row_i    (row8),
      .next_i        (next_rdata_i),
      .bits_i        (bits_i),
      .op_o          (op_written),
      .order_write_o (order_write8),
      .order_addr_o  (order_addr8),
      .order_wdata_o (order_wdata8),
      .level_write_o (level_write8),
      .level_wdata_o (level_wdata8),
      .bitmap_write_o(bitmap_write8),
      .bitmap_wdata_o(bitmap_wdata_o),
      .fill_taken_o  (fill_taken8),
      .fill_refill_o (fill_refill8),
      .fill_done_o   (fill_done8)
  );

  logic scan_more8;

  assign scan_more8 = count_q != QtyW'(1);

  crl_match_outcome u_outcome (
      .op_i          (op_written),
      .ctx_i         (ctx_i),
      .scan_reached_i(scan_reached8),
      .scan_more_i   (scan_more8),
      .used_up_i     (used_up8),
      .cross_spent_i (cross_spent8),
      .update_prog_o (update_prog_o),
      .update_kind_o (update_kind_o),
      .update_done_o (update_done_o)
  );

  // The pre-scan sum of c9 takes its three terms as one carry-save row, so
  // that c9 is left with a single carry chain
  logic [QtyW-1:0] scan_base8;
  logic [QtyW-1:0] scan_visible8;
  logic [QtyW-1:0] scan_hidden8;

  always_comb begin
    scan_base8    = scan_base_q;
    scan_visible8 = '0;
    scan_hidden8  = '0;
    if (by_order_q) begin
      if (op8.own) begin
        scan_base8 = prog_q.scan_sum;
      end else begin
        scan_visible8 = row8.visible;
        scan_hidden8  = hidden_counts_q ? row8.hidden : '0;
      end
    end else begin
      scan_visible8 = op_i.level.visible[QtyW-1:0];
      scan_hidden8  = op_i.level.hidden[QtyW-1:0];
    end
  end

  // Terms of the c9 sums
  always_comb begin
    terms_o              = '0;
    terms_o.visible      = row_read_q ? row8.visible : op_i.row.visible;
    terms_o.hidden       = row_read_q ? row8.hidden : op_i.row.hidden;
    terms_o.taken        = fill_taken8;
    terms_o.refill       = fill_refill8;
    terms_o.done         = fill_done8;
    terms_o.scan_reached = scan_reached8;
    terms_o.scan_count   = count_q;
    terms_o.reduced      = named_q.reduced;
    terms_o.scan_save    = scan_base8 ^ scan_visible8 ^ scan_hidden8;
    terms_o.scan_carry   = ((scan_base8 & scan_visible8) | (scan_base8 & scan_hidden8) |
                            (scan_visible8 & scan_hidden8)) << 1;
  end

  logic unused_fields;
  assign unused_fields = ^{ctx5_i, op6_i, ctx6_i, op7_i, ctx7_i};

  assign used_up_o     = used_up8;
  assign cross_spent_o = cross_spent8;

  // The order and level fields carry the write data from here on
  always_comb begin
    op_o            = op_written;
    op_o.row        = order_wdata8;
    op_o.level      = level_wdata8;
    op_o.order_we   = order_write8;
    op_o.order_addr = order_addr8;
    op_o.level_we   = level_write8;
    op_o.bitmap_we  = bitmap_write8;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_row_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid |-> row_read_q == searches_row(op_i.kind));

  // The progress registered at c6 is still the context's at c7 and c8
  a_prog_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op7_i.valid |-> prog_early_q == (op7_i.from_head ? op7_i.prog : ctx7_i.prog));

  a_count_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op7_i.valid |-> count7 == (op7_i.at_head ? QtyW'(op7_i.level.count) : prog7.count));

  a_quantity_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op7_i.valid |-> quantity_q == ctx7_i.msg.quantity);

  a_fill_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid && op_i.kind inside {OpFill, OpCross} |->
      fill_terms_q.visible_remaining == low_sum_t'(op_i.level.visible[QtyW-1:0]) -
                                        low_sum_t'(prog_q.remaining) &&
      fill_terms_q.hidden_remaining == low_sum_t'(op_i.level.hidden[QtyW-1:0]) -
                                       low_sum_t'(prog_q.remaining));

  a_highs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid |->
      highs_q.visible_up == op_i.level.visible[LevelQtyW-1:QtyW] + high_t'(1) &&
      highs_q.visible_down == op_i.level.visible[LevelQtyW-1:QtyW] - high_t'(1) &&
      highs_q.hidden_up == op_i.level.hidden[LevelQtyW-1:QtyW] + high_t'(1) &&
      highs_q.hidden_down == op_i.level.hidden[LevelQtyW-1:QtyW] - high_t'(1));

  a_prog_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid && !op_i.from_head |-> prog_q == ctx_i.prog);

  a_prog_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid && op_i.from_head |-> prog_q == op_i.prog);
`endif

endmodule
