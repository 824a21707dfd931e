// ============================================================================
// crl_match_sums.sv
// Progress sums and record quantities at c9
// ============================================================================

module crl_match_sums (
    // Op at c9, with its progress before the op
    input crl_match_pkg::op_t       op_i,
    input crl_match_pkg::sum_terms_t terms_i,

    // Progress after the op
    output logic [crl_pkg::QtyW-1:0]         remaining_o,
    output logic [crl_pkg::QtyW-1:0]         filled_o,
    output logic [crl_pkg::QtyW-1:0]         scan_sum_o,
    output logic [crl_pkg::QtyW-1:0]         count_o,
    output logic [crl_pkg::QtyW+crl_pkg::SlotW:0] cross_left_o,

    // Quantities of the result record
    output logic [crl_pkg::QtyW-1:0] quantity_o,
    output logic [crl_pkg::QtyW-1:0] leaves_o,
    output logic [crl_pkg::QtyW-1:0] contra_leaves_o,
    output logic [crl_pkg::QtyW-1:0] agg_left_o,
    output logic [crl_pkg::QtyW-1:0] order_leaves_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  crl_ctx_t        prog;
  logic [QtyW-1:0] visible;
  logic [QtyW-1:0] hidden;
  logic [QtyW-1:0] remaining;
  logic [QtyW-1:0] partial;
  logic [QtyW-1:0] leaves;

  assign prog      = op_i.prog;
  assign visible   = terms_i.visible;
  assign hidden    = terms_i.hidden;
  assign remaining = prog.remaining;
  assign leaves    = visible + hidden;

  // An uncross fill takes the rest of its volume, saturated to the order width
  always_comb begin
    partial = remaining;
    if (op_i.kind == OpCross) begin
      partial = (prog.auction.buy_total[QtyW+SlotW:QtyW] != '0) ? '1 :
                prog.auction.buy_total[QtyW-1:0];
    end
  end

  // ==========================================================================
  // Fill quantities
  // ==========================================================================

  // Differences of the order's whole quantity are written as one three-term
  // sum each, so that synthesis forms them without two carry chains in series

  logic [QtyW-1:0] fill_remaining;

  always_comb begin
    unique case (op_i.action)
      ActFill: begin
        fill_remaining = terms_i.taken ? remaining - visible : '0;
        quantity_o     = terms_i.taken ? visible : partial;
        leaves_o       = terms_i.taken ? hidden : visible + hidden - partial;
      end
      ActRemove: begin
        fill_remaining = remaining;
        quantity_o     = leaves;
        leaves_o       = '0;
      end
      ActReduce: begin
        fill_remaining = '0;
        quantity_o     = remaining;
        leaves_o       = visible + hidden - remaining;
      end
      default: begin
        fill_remaining = '0;
        quantity_o     = remaining;
        leaves_o       = leaves;
      end
    endcase
  end

  // A decrement that removes the resting order also reduces the aggressor
  always_comb begin
    agg_left_o = fill_remaining;
    if (op_i.action == ActRemove && op_i.agg.stp_mode == StpDecrement) begin
      agg_left_o = remaining - visible - hidden;
    end
  end

  assign contra_leaves_o = fill_remaining;
  assign order_leaves_o  = leaves;

  // ==========================================================================
  // Progress
  // ==========================================================================

  logic [QtyW-1:0] scan_total;

  assign scan_total = terms_i.scan_save + terms_i.scan_carry;

  // The hidden quantity carried to the level end saturates, because the
  // hidden orders of one level can hold more than 2^32 and any carried sum
  // of 2^32 - 1 or more already reaches the needed quantity.
  logic [QtyW:0]   carried_sum;
  logic [QtyW-1:0] carried_hidden;

  assign carried_sum    = (QtyW + 1)'(op_i.at_head ? '0 : prog.filled) +
                          (QtyW + 1)'(op_i.own ? '0 : hidden);
  assign carried_hidden = carried_sum[QtyW] ? '1 : carried_sum[QtyW-1:0];

  always_comb begin
    remaining_o  = prog.remaining;
    filled_o     = prog.filled;
    scan_sum_o   = prog.scan_sum;
    count_o      = prog.count;
    cross_left_o = prog.auction.buy_total;

    unique case (op_i.kind)
      OpFill: begin
        remaining_o = agg_left_o;
        if (op_i.action == ActFill) begin
          filled_o = prog.filled + (terms_i.taken ? visible : partial);
        end
      end
      OpScan: begin
        scan_sum_o = terms_i.scan_reached ? op_i.agg.needed : scan_total;
        filled_o   = carried_hidden;
        count_o    = terms_i.scan_count - QtyW'(1);
      end
      OpCross: begin
        cross_left_o = terms_i.taken ? prog.auction.buy_total - (QtyW + SlotW + 1)'(visible) : '0;
      end
      OpWalk: begin
        count_o = prog.count + QtyW'(1);
      end
      OpSweep: begin
        if (!op_i.find && op_i.own) begin
          count_o = prog.count + QtyW'(1);
        end
      end
      default: ;
    endcase
  end

  logic unused_fields;
  assign unused_fields = ^{op_i, prog, terms_i.refill, terms_i.done, terms_i.reduced};

endmodule
