// ============================================================================
// crl_match_fill.sv
// Fill, iceberg refill and self-trade arithmetic
// ============================================================================

module crl_match_fill #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic                [ crl_pkg::QtyW-1:0] remaining_i,
    input crl_pkg::crl_order_t                      resting_i,
    input crl_pkg::crl_level_t                      level_i,
    input logic                [crl_pkg::SlotW-1:0] next_i,
    input logic                [ crl_pkg::QtyW-1:0] fill_qty_i,
    input logic                [               1:0] action_i,

    output crl_pkg::crl_order_t                     row_o,
    output crl_pkg::crl_level_t                     level_o,
    output logic                                    refill_o,
    output logic                                    resting_done_o,
    output logic                                    level_empty_o,
    output logic                [crl_pkg::QtyW-1:0] remaining_o,
    output logic                [crl_pkg::QtyW-1:0] quantity_o,
    output logic                [crl_pkg::QtyW-1:0] leaves_o
);

  import crl_pkg::*;

  // Actions against the head order
  localparam logic [1:0] ActFill = 2'd0;
  localparam logic [1:0] ActRemove = 2'd1;
  localparam logic [1:0] ActReduce = 2'd2;

  logic [QtyW-1:0] leaves;
  logic [QtyW-1:0] visible_left;
  logic [QtyW-1:0] refill_qty;
  logic            refill;
  logic [QtyW-1:0] reduce_left;
  logic [QtyW-1:0] reduce_visible;
  logic            removed;

  assign leaves       = resting_i.visible + resting_i.hidden;
  assign visible_left = resting_i.visible - fill_qty_i;
  assign refill_qty   = (resting_i.peak < resting_i.hidden) ? resting_i.peak : resting_i.hidden;

  if (Cfg.EnIceberg) begin : gen_refill
    assign refill = (action_i == ActFill) && (visible_left == '0) && (resting_i.hidden != '0);
  end else begin : gen_no_refill
    assign refill = 1'b0;
  end

  assign reduce_left = leaves - remaining_i;
  assign reduce_visible = (resting_i.visible < reduce_left) ? resting_i.visible : reduce_left;
  assign removed        = (action_i == ActRemove) || (action_i == ActFill && visible_left == '0 &&
                                                      !refill);

  assign refill_o = refill;
  assign resting_done_o = removed;
  assign level_empty_o = removed && (level_i.count == LevelCountW'(1));

  // --------------------------------------------------------------------------
  // Quantities
  // --------------------------------------------------------------------------

  always_comb begin
    unique case (action_i)
      ActFill: begin
        remaining_o = remaining_i - fill_qty_i;
        quantity_o  = fill_qty_i;
        leaves_o    = refill ? leaves - fill_qty_i : visible_left + resting_i.hidden;
      end
      ActRemove: begin
        remaining_o = remaining_i;
        quantity_o  = leaves;
        leaves_o    = '0;
      end
      ActReduce: begin
        remaining_o = '0;
        quantity_o  = remaining_i;
        leaves_o    = reduce_left;
      end
      default: begin
        remaining_o = '0;
        quantity_o  = remaining_i;
        leaves_o    = leaves;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Resting row
  // --------------------------------------------------------------------------

  always_comb begin
    row_o = resting_i;
    unique case (action_i)
      ActFill: begin
        row_o.visible = refill ? refill_qty : visible_left;
        row_o.hidden  = refill ? resting_i.hidden - refill_qty : resting_i.hidden;
        row_o.in_use  = !removed;
      end
      ActRemove: begin
        row_o.in_use = 1'b0;
      end
      ActReduce: begin
        row_o.visible = reduce_visible;
        row_o.hidden  = reduce_left - reduce_visible;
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
    level_o = level_i;
    unique case (action_i)
      ActFill: begin
        level_o.visible = level_i.visible - LevelQtyW'(fill_qty_i) +
                          (refill ? LevelQtyW'(refill_qty) : '0);
        level_o.hidden = level_i.hidden - (refill ? LevelQtyW'(refill_qty) : '0);
      end
      ActRemove: begin
        level_o.visible = level_i.visible - LevelQtyW'(resting_i.visible);
        level_o.hidden  = level_i.hidden - LevelQtyW'(resting_i.hidden);
      end
      ActReduce: begin
        level_o.visible = level_i.visible - LevelQtyW'(resting_i.visible) +
                          LevelQtyW'(reduce_visible);
        level_o.hidden = level_i.hidden - LevelQtyW'(resting_i.hidden) +
                         LevelQtyW'(reduce_left - reduce_visible);
      end
      default: level_o = level_i;
    endcase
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
