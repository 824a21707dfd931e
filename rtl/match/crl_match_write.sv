// ============================================================================
// crl_match_write.sv
// Book write data of an op at c8
// ============================================================================

module crl_match_write #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input crl_match_pkg::op_t                       op_i,
    input crl_pkg::crl_ctx_t                        prog_i,
    input crl_match_pkg::named_sums_t               named_i,
    input crl_match_pkg::fill_terms_t               fill_terms_i,
    input crl_match_pkg::level_highs_t              highs_i,
    input crl_pkg::crl_order_t                      head_row_i,
    input logic                [crl_pkg::SlotW-1:0] next_i,
    input logic                [  Cfg.NumTicks-1:0] bits_i,

    output crl_match_pkg::op_t                        op_o,
    output logic                                      order_write_o,
    output logic                 [crl_pkg::SlotW-1:0] order_addr_o,
    output crl_pkg::crl_order_t                       order_wdata_o,
    output logic                                      level_write_o,
    output crl_pkg::crl_level_t                       level_wdata_o,
    output logic                                      bitmap_write_o,
    output logic                 [  Cfg.NumTicks-1:0] bitmap_wdata_o,
    output logic                                      fill_taken_o,
    output logic                                      fill_refill_o,
    output logic                                      fill_done_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);

  typedef logic [Cfg.NumTicks-1:0] bits_t;

  function automatic bits_t tick_bit(input logic [TickW-1:0] tick);
    return bits_t'(1) << tick;
  endfunction

  localparam logic [OrderIdW-1:0] SlotMask = OrderIdW'((64'd1 << IdSlotBits) - 64'd1);

  function automatic logic [SlotW-1:0] slot_of(input logic [OrderIdW-1:0] id);
    return SlotW'(id & SlotMask);
  endfunction


  op_t              op6;
  logic [SlotW-1:0] next6;

  assign op6   = op_i;
  assign next6 = next_i;

  crl_ctx_t prog6;

  assign prog6 = prog_i;

  // A fill that leaves visible quantity behind takes the remaining quantity,
  // and an uncross fill the rest of its volume, saturated to the order width
  logic [QtyW-1:0] fill_partial;

  always_comb begin
    fill_partial = prog6.remaining;
    if (op6.kind == OpCross) begin
      fill_partial = (prog6.auction.buy_total[QtyW+SlotW:QtyW] != '0) ? '1 :
                     prog6.auction.buy_total[QtyW-1:0];
    end
  end

  // Fill arithmetic. Only ops that read the head row at c6 fill, so the row
  // comes straight from the order data port and not through the row select.
  crl_order_t            fill_row;
  crl_level_t            fill_level;
  logic                  fill_taken;
  logic                  fill_refill;
  logic                  fill_done;
  logic                  fill_empty;

  crl_match_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .remaining_i   (prog6.remaining),
      .partial_i     (fill_partial),
      .resting_i     (head_row_i),
      .level_i       (op6.level),
      .next_i        (next6),
      .action_i      (op6.action),
      .terms_i       (fill_terms_i),
      .highs_i       (highs_i),
      .row_o         (fill_row),
      .level_o       (fill_level),
      .taken_o       (fill_taken),
      .refill_o      (fill_refill),
      .resting_done_o(fill_done),
      .level_empty_o (fill_empty)
  );

  // Unlink of a named, walked or swept order. A named op carries its row and
  // brings its sums from c7. A swept order is the row read at c6, which
  // arrives only now, so only the sweep subtracts here.
  logic                   unlink_is_head;
  logic                   unlink_is_tail;
  logic                   unlink_empties;
  logic                   reduce6;
  crl_level_t             unlink_level;
  logic       [SlotW-1:0] unlink_next;

  assign reduce6        = op6.kind == OpNamed && op6.named == NamedReduce;
  assign unlink_is_head = op6.level.head == op6.slot;
  assign unlink_is_tail = op6.level.tail == op6.slot;
  assign unlink_empties = op6.level.count == LevelCountW'(1);
  assign unlink_next    = (op6.kind == OpSweep) ? next6 : op6.next_slot;

  // The previous order of a swept one is the last order the sweep skipped in
  // the same level, which the context keeps in scan_sum.
  logic [SlotW-1:0] sweep_prev;
  assign sweep_prev = SlotW'(prog6.scan_sum);

  // Level totals add a change below 2^33 to the low word and take the high
  // part from three increments of the old one, a carry-select split that
  // keeps a 51-bit carry chain out of the cycle.
  localparam int unsigned HighW = LevelQtyW - QtyW;

  typedef logic [QtyW+1:0] low_sum_t;
  typedef logic [HighW-1:0] high_t;

  typedef struct packed {
    high_t same;
    high_t up;
    high_t down;
  } highs_t;

  function automatic logic [LevelQtyW-1:0] join_high(input highs_t high, input low_sum_t low);
    unique case (low[QtyW+1:QtyW])
      2'b01:   return {high.up, low[QtyW-1:0]};
      2'b11:   return {high.down, low[QtyW-1:0]};
      default: return {high.same, low[QtyW-1:0]};
    endcase
  endfunction

  highs_t   visible_high6;
  highs_t   hidden_high6;
  low_sum_t visible_low6;
  low_sum_t hidden_low6;

  assign visible_high6.same = op6.level.visible[LevelQtyW-1:QtyW];
  assign visible_high6.up   = highs_i.visible_up;
  assign visible_high6.down = highs_i.visible_down;
  assign hidden_high6.same  = op6.level.hidden[LevelQtyW-1:QtyW];
  assign hidden_high6.up    = highs_i.hidden_up;
  assign hidden_high6.down  = highs_i.hidden_down;
  assign visible_low6       = low_sum_t'(op6.level.visible[QtyW-1:0]);
  assign hidden_low6        = low_sum_t'(op6.level.hidden[QtyW-1:0]);

  logic [LevelQtyW-1:0] swept_visible;
  logic [LevelQtyW-1:0] swept_hidden;

  assign swept_visible = join_high(visible_high6, visible_low6 - low_sum_t'(head_row_i.visible));
  assign swept_hidden  = join_high(hidden_high6, hidden_low6 - low_sum_t'(head_row_i.hidden));

  always_comb begin
    unlink_level         = op6.level;
    unlink_level.visible = (op6.kind == OpSweep) ? swept_visible : named_i.level_visible;
    unlink_level.hidden  = (op6.kind == OpSweep) ? swept_hidden : named_i.level_hidden;
    if (!reduce6) begin
      unlink_level.count = op6.level.count - LevelCountW'(1);
      if (unlink_is_head) begin
        unlink_level.head = unlink_next;
      end
      if (unlink_is_tail) begin
        unlink_level.tail = (op6.kind == OpSweep) ? sweep_prev : op6.prev_slot;
      end
    end
  end

  // Place arithmetic
  logic       [ QtyW-1:0] place_visible;
  logic       [ QtyW-1:0] place_hidden;
  crl_level_t             place_level;
  crl_order_t             place_row;
  logic       [SlotW-1:0] agg_slot6;

  logic                   place_split;

  assign agg_slot6     = slot_of(op6.agg.id);
  assign place_split   = (op6.agg.peak != '0) && (op6.agg.peak < prog6.remaining);
  assign place_visible = place_split ? op6.agg.peak : prog6.remaining;
  assign place_hidden  = place_split ? prog6.remaining - op6.agg.peak : '0;

  always_comb begin
    place_level = op6.level;
    if (op6.exists) begin
      place_level.tail    = agg_slot6;
      place_level.count   = op6.level.count + LevelCountW'(1);
      if (place_split) begin
        place_level.visible = join_high(visible_high6, visible_low6 + low_sum_t'(op6.agg.peak));
        place_level.hidden  = join_high(hidden_high6, hidden_low6 + low_sum_t'(prog6.remaining) -
                                        low_sum_t'(op6.agg.peak));
      end else begin
        place_level.visible = join_high(visible_high6, visible_low6 +
                                        low_sum_t'(prog6.remaining));
      end
    end else begin
      place_level.head    = agg_slot6;
      place_level.tail    = agg_slot6;
      place_level.count   = LevelCountW'(1);
      place_level.visible = LevelQtyW'(place_visible);
      place_level.hidden  = LevelQtyW'(place_hidden);
    end

    place_row            = '0;
    place_row.in_use     = 1'b1;
    place_row.generation = 16'(op6.agg.id[OrderIdW-1:IdSlotBits]);
    place_row.instrument = op6.instrument;
    place_row.side       = op6.agg.side;
    place_row.tick       = op6.tick;
    place_row.price      = op6.agg.price;
    place_row.visible    = place_visible;
    place_row.hidden     = place_hidden;
    place_row.peak       = op6.agg.peak;
    place_row.session    = op6.agg.session;
    place_row.stp_group  = op6.agg.stp_group;
    place_row.stp_mode   = op6.agg.stp_mode;
    place_row.post_only  = op6.agg.post_only;
    place_row.tif        = op6.agg.tif;
  end

  // An own-group order ends a pre-scan by order unless it is skipped
  logic scan_stops;

  if (Cfg.EnStp) begin : gen_scan_stop
    assign scan_stops = op6.own && op6.agg.stp_mode != StpNone && op6.agg.stp_group != '0 &&
                        op6.agg.stp_mode != StpCancelResting;
  end else begin : gen_no_scan_stop
    assign scan_stops = 1'b0;
  end

  // Which writes the op makes
  logic order_write6;
  logic level_write6;
  logic bitmap_write6;
  logic removes6;
  logic emptied6;

  always_comb begin
    order_write6  = 1'b0;
    level_write6  = 1'b0;
    bitmap_write6 = 1'b0;
    removes6      = 1'b0;
    emptied6      = 1'b0;
    if (op6.valid) begin
      unique case (op6.kind)
        OpFill, OpCross: begin
          order_write6  = op6.action != ActAggressor;
          removes6      = fill_done;
          emptied6      = fill_empty;
          level_write6  = op6.action != ActAggressor && !fill_empty;
          bitmap_write6 = fill_empty;
        end
        OpPlace: begin
          order_write6  = 1'b1;
          level_write6  = 1'b1;
          bitmap_write6 = !op6.exists;
        end
        OpNamed, OpWalk: begin
          order_write6  = 1'b1;
          removes6      = op6.named != NamedReduce;
          emptied6      = removes6 && unlink_empties;
          level_write6  = !emptied6;
          bitmap_write6 = emptied6;
        end
        OpSweep: begin
          if (!op6.find && op6.own) begin
            order_write6  = 1'b1;
            removes6      = 1'b1;
            emptied6      = unlink_empties;
            level_write6  = !unlink_empties;
            bitmap_write6 = unlink_empties;
          end
        end
        default: ;
      endcase
    end
  end

  // Order, level and bitmap writes
  always_comb begin
    order_wdata_o = fill_row;
    level_wdata_o = fill_level;
    unique case (op6.kind)
      OpPlace: begin
        order_wdata_o = place_row;
        level_wdata_o = place_level;
      end
      OpNamed, OpWalk, OpSweep: begin
        order_wdata_o = (op6.kind == OpSweep) ? head_row_i : op6.row;
        level_wdata_o = unlink_level;
        if (reduce6) begin
          order_wdata_o.visible = named_i.row_visible;
          order_wdata_o.hidden  = named_i.row_hidden;
        end else begin
          order_wdata_o.in_use = 1'b0;
        end
      end
      default: ;
    endcase
    bitmap_wdata_o = (op6.kind == OpPlace) ? bits_i | tick_bit(op6.tick) :
        bits_i & ~tick_bit(op6.tick);
  end

  // Links, instrument row enables and flags of the progress
  logic [SlotW-1:0] link_tail6;

  assign link_tail6 = op6.level.tail;

  always_comb begin
    op_o           = op_i;
    op_o.emptied   = emptied6;
    op_o.next_slot = (op6.kind inside {OpFill, OpSweep, OpScan, OpCross}) ? next6 : op6.next_slot;
    op_o.prog      = prog6;
    op_o.trade     = (op6.kind == OpFill && op6.action == ActFill) || op6.kind == OpCross;
    op_o.next_we   = 1'b0;
    op_o.prev_we   = 1'b0;
    op_o.top_we    = 1'b0;
    op_o.dyn_we    = 1'b0;

    // Link writes at c9
    unique case (op6.kind)
      OpFill, OpCross: begin
        if (fill_refill && op6.level.count != LevelCountW'(1)) begin
          op_o.next_we   = 1'b1;
          op_o.next_addr = link_tail6;
          op_o.next_data = op6.slot;
          op_o.prev_we   = 1'b1;
          op_o.prev_addr = op6.slot;
          op_o.prev_data = link_tail6;
        end
      end
      OpPlace: begin
        if (op6.exists) begin
          op_o.next_we   = 1'b1;
          op_o.next_addr = link_tail6;
          op_o.next_data = agg_slot6;
          op_o.prev_we   = 1'b1;
          op_o.prev_addr = agg_slot6;
          op_o.prev_data = link_tail6;
        end
      end
      OpNamed, OpWalk, OpSweep: begin
        if (removes6 && !unlink_empties && !unlink_is_head && !unlink_is_tail) begin
          op_o.next_we   = 1'b1;
          op_o.next_addr = (op6.kind == OpSweep) ? sweep_prev : op6.prev_slot;
          op_o.next_data = unlink_next;
          op_o.prev_we   = 1'b1;
          op_o.prev_addr = unlink_next;
          op_o.prev_data = (op6.kind == OpSweep) ? sweep_prev : op6.prev_slot;
        end
      end
      default: ;
    endcase

    // Instrument rows at c10
    op_o.top_we = op6.valid && (order_write6 || level_write6 || bitmap_write6);
    op_o.dyn_we = op6.valid && ((op6.kind == OpDyn && !op6.to_auction) ||
                                 (order_write6 || level_write6 || bitmap_write6));

    // Progress flags. The sums follow at c9.
    if (op6.kind == OpFill && op6.stp_both) begin
      op_o.prog.flags[FlagStpCancel] = 1'b1;
    end
    if (op6.kind == OpScan && scan_stops) begin
      op_o.prog.flags[FlagScanStop] = 1'b1;
    end
  end


  logic unused_fields;
  assign unused_fields  = ^{op6, named_i.reduced};

  assign order_write_o  = order_write6;
  assign order_addr_o   = (op6.kind == OpPlace) ? agg_slot6 : op6.slot;
  assign level_write_o  = level_write6;
  assign bitmap_write_o = bitmap_write6;
  assign fill_taken_o   = fill_taken;
  assign fill_refill_o  = fill_refill;
  assign fill_done_o    = fill_done;

endmodule
