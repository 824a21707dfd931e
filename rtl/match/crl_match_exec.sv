// ============================================================================
// crl_match_exec.sv
// Book write data and outcome of an op at c8
// ============================================================================

module crl_match_exec #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Kind of the op at c7, which is the next op_i
    input crl_match_pkg::op_kind_e kind7_i,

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

    // Inputs of the fill datapath and the compares, for the sums at c9
    output crl_match_pkg::op_t                      account_op_o,
    output logic                [crl_pkg::SlotW-1:0] account_next_o,
    output logic                                    used_up_o,
    output logic                                    cross_spent_o,
    output logic                                    scan_reached_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  function automatic logic searches_row(input op_kind_e kind);
    return kind inside {OpFill, OpSweep, OpScan, OpCross};
  endfunction

  op_t                   op8;
  crl_order_t            row8;
  logic                  stp_hit8;
  logic                  keeps_reserve8;
  logic       [     1:0] action8;

  assign row8 = order_rdata_i;

  // The row select fans out to every field of the row, so it is decoded from
  // the kind at c7 and registered
  logic row_read8_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_read8_q <= 1'b0;
    end else begin
      row_read8_q <= searches_row(kind7_i);
    end
  end

  if (Cfg.EnStp) begin : gen_stp
    assign stp_hit8 = (op_i.agg.stp_mode != StpNone) && (op_i.agg.stp_group != '0) &&
                      (row8.stp_group == op_i.agg.stp_group);
  end else begin : gen_no_stp
    assign stp_hit8 = 1'b0;
  end

  // The decrement compare takes visible + hidden - remaining - 1 as one
  // carry-save sum and reads its sign, so no add comes before the compare
  logic [QtyW+1:0] decrement_excess8;

  assign decrement_excess8 = (QtyW + 2)'(row8.visible) + (QtyW + 2)'(row8.hidden) +
                             ~(QtyW + 2)'(ctx_i.prog.remaining);
  assign keeps_reserve8    = !decrement_excess8[QtyW+1];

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
  // volume from compares on the row, in parallel with the written sums.
  logic [QtyW-1:0]     remaining8;
  logic [QtyW+SlotW:0] cross_left8;
  logic                used_up8;
  logic                cross_spent8;

  assign remaining8   = ctx_i.prog.remaining;
  assign cross_left8  = ctx_i.prog.auction.buy_total;
  assign cross_spent8 = (cross_left8[QtyW+SlotW:QtyW] == '0) &&
                        (cross_left8[QtyW-1:0] <= row8.visible);

  always_comb begin
    unique case (action8)
      ActFill:   used_up8 = remaining8 <= row8.visible;
      ActRemove: used_up8 = (op_i.agg.stp_mode == StpDecrement) ? (decrement_excess8 == '1) :
                                                                  (remaining8 == '0);
      default:   used_up8 = 1'b1;
    endcase
  end

  always_comb begin
    op8 = op_i;
    if (row_read8_q) begin
      op8.row = row8;
    end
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

  // Progress before this op. A first op carries its own from c1.
  crl_ctx_t prog8;

  assign prog8 = op_i.from_head ? op_i.prog : ctx_i.prog;

  op_t                     op_written;
  logic                    unused_result_valid;
  crl_result_t             unused_result;
  logic                    order_write8;
  logic        [SlotW-1:0] order_addr8;
  crl_order_t              order_wdata8;
  logic                    level_write8;
  crl_level_t              level_wdata8;
  logic                    bitmap_write8;
  logic                    scan_reached8;

  crl_match_write #(
      .Cfg(Cfg)
  ) u_write (
      .op_i          (op8),
      .ctx_i         (ctx_i),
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
      .scan_reached_o(scan_reached8),
      .result_valid_o(unused_result_valid),
      .result_o      (unused_result)
  );

  // The progress sums are formed at c9 from registered terms. The outcome
  // here sees the progress before the op and takes its flags from the
  // compares.
  op_t  op_decided;
  logic scan_more8;

  assign scan_more8 = (op_i.at_head ? QtyW'(op_i.level.count) : prog8.count) != QtyW'(1);

  always_comb begin
    op_decided                        = op_written;
    op_decided.prog.remaining         = prog8.remaining;
    op_decided.prog.filled            = prog8.filled;
    op_decided.prog.scan_sum          = prog8.scan_sum;
    op_decided.prog.count             = prog8.count;
    op_decided.prog.auction.buy_total = prog8.auction.buy_total;
  end

  crl_match_outcome u_outcome (
      .op_i          (op_decided),
      .ctx_i         (ctx_i),
      .scan_reached_i(scan_reached8),
      .scan_more_i   (scan_more8),
      .used_up_i     (used_up8),
      .cross_spent_i (cross_spent8),
      .update_prog_o (update_prog_o),
      .update_kind_o (update_kind_o),
      .update_done_o (update_done_o)
  );

  // The account stage recomputes the sums from the same inputs, so it takes
  // the op as it entered the datapath here with its progress before the op
  always_comb begin
    account_op_o           = op8;
    account_op_o.prog      = prog8;
    account_op_o.from_head = 1'b1;
  end

  logic unused_result_fields;
  assign unused_result_fields = ^{unused_result_valid, unused_result};

  assign account_next_o = next_rdata_i;
  assign used_up_o      = used_up8;
  assign cross_spent_o  = cross_spent8;
  assign scan_reached_o = scan_reached8;

  // The order and level fields carry the write data from here on
  always_comb begin
    op_o            = op_decided;
    op_o.row        = order_wdata8;
    op_o.level      = level_wdata8;
    op_o.order_we   = order_write8;
    op_o.order_addr = order_addr8;
    op_o.level_we   = level_write8;
    op_o.bitmap_we  = bitmap_write8;
  end

`ifndef SYNTHESIS
  a_row_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_i.valid |-> row_read8_q == searches_row(op_i.kind));
`endif

endmodule
