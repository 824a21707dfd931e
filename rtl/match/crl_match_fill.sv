// ============================================================================
// crl_match_fill.sv
// Fill arithmetic against one resting order
// ============================================================================

module crl_match_fill #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic                [ crl_pkg::QtyW-1:0] remaining_i,
    input crl_pkg::crl_order_t                      resting_i,
    input crl_pkg::crl_level_t                      level_i,
    input logic                [crl_pkg::SlotW-1:0] next_i,
    input logic                [ crl_pkg::QtyW-1:0] fill_qty_i,
    input logic                                     remove_i,

    output logic                [crl_pkg::QtyW-1:0] visible_o,
    output logic                [crl_pkg::QtyW-1:0] hidden_o,
    output logic                                    refill_o,
    output logic                                    resting_done_o,
    output logic                                    level_empty_o,
    output logic                [crl_pkg::QtyW-1:0] remaining_o,
    output crl_pkg::crl_level_t                     level_o
);

  import crl_pkg::*;

  logic [QtyW-1:0] visible_left;
  logic [QtyW-1:0] refill_qty;
  logic            refill;

  logic            unused_row;
  assign unused_row = ^resting_i;

  assign visible_left = resting_i.visible - fill_qty_i;
  assign refill = Cfg.EnIceberg && !remove_i && (visible_left == '0) && (resting_i.hidden != '0);
  assign refill_qty = (resting_i.peak < resting_i.hidden) ? resting_i.peak : resting_i.hidden;

  assign refill_o = refill;
  assign visible_o = refill ? refill_qty : visible_left;
  assign hidden_o = remove_i ? '0 : refill ? resting_i.hidden - refill_qty : resting_i.hidden;
  assign resting_done_o = (visible_left == '0) && !refill;
  assign level_empty_o = resting_done_o && (level_i.count == 16'd1);
  assign remaining_o = remaining_i - fill_qty_i;

  // A removed order leaves with its hidden part; the caller passes its whole
  // visible quantity as the fill.

  // Level totals, head and tail. A refilled order moves to the tail, so the
  // head advances whenever the order leaves the front of the queue.
  always_comb begin
    level_o = level_i;
    level_o.visible = level_i.visible - 48'(fill_qty_i) + (refill ? 48'(refill_qty) : 48'd0);
    level_o.hidden  = level_i.hidden - (refill ? 48'(refill_qty) : 48'd0) -
                      (remove_i ? 48'(resting_i.hidden) : 48'd0);
    if (resting_done_o) begin
      level_o.count = level_i.count - 16'd1;
    end
    if ((resting_done_o || refill) && level_i.count != 16'd1) begin
      level_o.head = next_i;
    end
    if (refill && level_i.count != 16'd1) begin
      level_o.tail = level_i.head;
    end
  end

endmodule
