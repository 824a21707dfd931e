// ============================================================================
// crl_match_fill.sv
// Fill, iceberg refill and self-trade arithmetic
// ============================================================================

module crl_match_fill #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic                [ crl_pkg::QtyW-1:0] remaining_i,
    input logic                [ crl_pkg::QtyW-1:0] partial_i,
    input crl_pkg::crl_order_t                      resting_i,
    input crl_pkg::crl_level_t                      level_i,
    input logic                [crl_pkg::SlotW-1:0] next_i,
    input logic                [               1:0] action_i,
    input crl_match_pkg::fill_terms_t               terms_i,
    input crl_match_pkg::level_highs_t              highs_i,

    output crl_pkg::crl_order_t                     row_o,
    output crl_pkg::crl_level_t                     level_o,
    output logic                                    taken_o,
    output logic                                    refill_o,
    output logic                                    resting_done_o,
    output logic                                    level_empty_o
);

  import crl_pkg::*;

  // Actions against the head order
  localparam logic [1:0] ActFill = 2'd0;
  localparam logic [1:0] ActRemove = 2'd1;
  localparam logic [1:0] ActReduce = 2'd2;

  typedef logic [LevelQtyW-1:0] level_qty_t;
  import crl_match_pkg::wide;

  // --------------------------------------------------------------------------
  // Compares on the head order
  // --------------------------------------------------------------------------

  // Every result below is a mux of sums that start together when the order
  // row arrives. Nothing waits for a difference to be tested first, because a
  // subtract, zero test and second add in series do not fit in the cycle.
  logic [QtyW-1:0] visible;
  logic [QtyW-1:0] hidden;
  logic [QtyW-1:0] peak;
  logic            taken;
  logic            peak_below_hidden;
  logic            reduce_in_hidden;
  logic            refill;
  logic            removed;

  assign visible           = resting_i.visible;
  assign hidden            = resting_i.hidden;
  assign peak              = resting_i.peak;
  assign taken             = partial_i >= visible;
  assign peak_below_hidden = peak < hidden;
  assign reduce_in_hidden  = remaining_i < hidden;

  if (Cfg.EnIceberg) begin : gen_refill
    assign refill = (action_i == ActFill) && taken && (hidden != '0);
  end else begin : gen_no_refill
    assign refill = 1'b0;
  end

  assign removed = (action_i == ActRemove) || (action_i == ActFill && taken && !refill);

  assign taken_o        = taken;
  assign refill_o       = refill;
  assign resting_done_o = removed;
  assign level_empty_o  = removed && (level_i.count == LevelCountW'(1));

  // --------------------------------------------------------------------------
  // Sums
  // --------------------------------------------------------------------------

  logic [QtyW-1:0] visible_left;
  logic [QtyW-1:0] reduced_left;
  logic [QtyW-1:0] refill_qty;

  assign visible_left = visible - partial_i;
  assign reduced_left = visible + hidden - remaining_i;
  assign refill_qty   = peak_below_hidden ? peak : hidden;

  // A level total changes by less than 2^33 per op, so each new total adds
  // the order quantities to the low word only and picks the high part from
  // three increments of the old one (a carry-select split).
  localparam int unsigned HighW = LevelQtyW - QtyW;

  typedef logic [QtyW+1:0] low_sum_t;
  typedef logic [HighW-1:0] high_t;

  function automatic level_qty_t join_high(input high_t high, input high_t high_up,
                                           input high_t high_down, input low_sum_t low);
    unique case (low[QtyW+1:QtyW])
      2'b01:   return {high_up, low[QtyW-1:0]};
      2'b11:   return {high_down, low[QtyW-1:0]};
      default: return {high, low[QtyW-1:0]};
    endcase
  endfunction

  high_t      visible_high;
  high_t      visible_high_up;
  high_t      visible_high_down;
  high_t      hidden_high;
  high_t      hidden_high_up;
  high_t      hidden_high_down;
  low_sum_t   visible_low;
  low_sum_t   hidden_low;
  low_sum_t   visible_removed;
  low_sum_t   visible_refill_peak;
  low_sum_t   visible_refill_hidden;
  low_sum_t   visible_reduced;
  low_sum_t   hidden_refill_peak;
  low_sum_t   hidden_removed;

  assign visible_high      = level_i.visible[LevelQtyW-1:QtyW];
  assign visible_high_up   = highs_i.visible_up;
  assign visible_high_down = highs_i.visible_down;
  assign hidden_high       = level_i.hidden[LevelQtyW-1:QtyW];
  assign hidden_high_up    = highs_i.hidden_up;
  assign hidden_high_down  = highs_i.hidden_down;
  assign visible_low       = low_sum_t'(level_i.visible[QtyW-1:0]);
  assign hidden_low        = low_sum_t'(level_i.hidden[QtyW-1:0]);

  assign visible_removed       = visible_low - low_sum_t'(visible);
  assign visible_refill_peak   = low_sum_t'(crl_match_pkg::add3(
      wide(level_i.visible[QtyW-1:0]), ~wide(visible), wide(peak), 1'b1));
  assign visible_refill_hidden = low_sum_t'(crl_match_pkg::add3(
      wide(level_i.visible[QtyW-1:0]), ~wide(visible), wide(hidden), 1'b1));
  assign visible_reduced       = terms_i.visible_remaining + low_sum_t'(hidden);
  assign hidden_refill_peak    = hidden_low - low_sum_t'(peak);
  assign hidden_removed        = hidden_low - low_sum_t'(hidden);

  // The low words are chosen first, so that each total passes one carry
  // select after its sums. An unchanged total is its own low word with no
  // carry.
  low_sum_t visible_new;
  low_sum_t hidden_new;

  always_comb begin
    visible_new = visible_low;
    hidden_new  = hidden_low;
    unique case (action_i)
      ActFill: begin
        if (!taken) begin
          visible_new = terms_i.visible_partial;
        end else if (!refill) begin
          visible_new = visible_removed;
        end else if (peak_below_hidden) begin
          visible_new = visible_refill_peak;
        end else begin
          visible_new = visible_refill_hidden;
        end
        if (refill) begin
          hidden_new = peak_below_hidden ? hidden_refill_peak : hidden_removed;
        end
      end
      ActRemove: begin
        visible_new = visible_removed;
        hidden_new  = hidden_removed;
      end
      ActReduce: begin
        visible_new = reduce_in_hidden ? visible_low : visible_reduced;
        hidden_new  = reduce_in_hidden ? terms_i.hidden_remaining : hidden_removed;
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Resting row
  // --------------------------------------------------------------------------

  always_comb begin
    row_o = resting_i;
    unique case (action_i)
      ActFill: begin
        row_o.visible = refill ? refill_qty : (taken ? '0 : visible_left);
        row_o.hidden  = refill ? hidden - refill_qty : hidden;
        row_o.in_use  = !removed;
      end
      ActRemove: begin
        row_o.in_use = 1'b0;
      end
      ActReduce: begin
        row_o.visible = reduce_in_hidden ? visible : reduced_left;
        row_o.hidden  = reduce_in_hidden ? hidden - remaining_i : '0;
      end
      default: row_o = resting_i;
    endcase
  end

  // --------------------------------------------------------------------------
  // Level entry
  // --------------------------------------------------------------------------

  // A refilled order moves to the tail, so the head advances whenever the
  // order leaves the front of the queue.
  always_comb begin
    level_o         = level_i;
    level_o.visible = join_high(visible_high, visible_high_up, visible_high_down, visible_new);
    level_o.hidden  = join_high(hidden_high, hidden_high_up, hidden_high_down, hidden_new);
    if (removed) begin
      level_o.count = level_i.count - LevelCountW'(1);
    end
    if ((removed || refill) && level_i.count != LevelCountW'(1)) begin
      level_o.head = next_i;
    end
    if (refill && level_i.count != LevelCountW'(1)) begin
      level_o.tail = level_i.head;
    end
  end

endmodule
