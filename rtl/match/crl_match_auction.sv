// ============================================================================
// crl_match_auction.sv
// Auction scan, uncross price and uncross fills
// ============================================================================

module crl_match_auction #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Message handed over by the scheduler once the pipeline is empty
    input  logic                                       start_i,
    input  crl_pkg::crl_book_msg_t                     msg_i,
    input  crl_pkg::crl_ctx_t                          ctx_i,
    input  logic                   [crl_pkg::RobW-1:0] rob_head_i,
    input  logic                                       result_stall_i,
    output logic                                       finish_o,
    output logic                                       park_o,
    output crl_pkg::crl_ctx_t                          ctx_o,

    output logic                     result_valid_o,
    output crl_pkg::crl_rob_result_t result_o,

    output logic                                        dyn_read_o,
    output logic                   [crl_pkg::InstW-1:0] dyn_read_index_o,
    input  crl_pkg::crl_inst_dyn_t                      dyn_read_data_i,
    output logic                                        dyn_write_o,
    output crl_pkg::crl_inst_dyn_t                      dyn_write_data_o,
    output logic                                        top_write_o,
    output crl_match_pkg::top_t                         top_data_o,

    output logic                                     order_req_o,
    output logic                                     order_we_o,
    output logic                [crl_pkg::SlotW-1:0] order_addr_o,
    output crl_pkg::crl_order_t                      order_wdata_o,
    input  crl_pkg::crl_order_t                      order_rdata_i,
    output logic                                     next_req_o,
    output logic                                     next_we_o,
    output logic                [crl_pkg::SlotW-1:0] next_addr_o,
    output logic                [crl_pkg::SlotW-1:0] next_wdata_o,
    input  logic                [crl_pkg::SlotW-1:0] next_rdata_i,
    output logic                                     prev_req_o,
    output logic                                     prev_we_o,
    output logic                [crl_pkg::SlotW-1:0] prev_addr_o,
    output logic                [crl_pkg::SlotW-1:0] prev_wdata_o,

    output logic                                     level_req_o,
    output logic                                     level_we_o,
    output logic                [  crl_pkg::InstW:0] level_row_o,
    output logic                [crl_pkg::TickW-1:0] level_tick_o,
    output crl_pkg::crl_level_t                      level_wdata_o,
    input  crl_pkg::crl_level_t                      level_rdata_i,

    output logic                    bitmap_read_o,
    output logic [crl_pkg::InstW:0] bitmap_read_row_o,
    input  logic [Cfg.NumTicks-1:0] bitmap_read_data_i,
    output logic                    bitmap_write_o,
    output logic [crl_pkg::InstW:0] bitmap_write_row_o,
    output logic [Cfg.NumTicks-1:0] bitmap_write_data_o,

    output logic                      ffs_valid_o,
    output logic                      ffs_highest_o,
    output logic [  Cfg.NumTicks-1:0] ffs_bits_o,
    input  logic                      ffs_valid_i,
    input  logic                      ffs_found_i,
    input  logic [crl_pkg::TickW-1:0] ffs_index_i,

    output logic                                                               auction_valid_o,
    output logic                                                               auction_totals_o,
    output crl_pkg::crl_auction_ctx_t                                          auction_ctx_o,
    output logic                      [crl_pkg::TickW-1:0]                     auction_ref_tick_o,
    output logic                      [               1:0]                     auction_tick_valid_o,
    output logic                      [               1:0][crl_pkg::TickW-1:0] auction_tick_o,
    output logic                      [               1:0][              47:0] auction_buy_qty_o,
    output logic                      [               1:0][              47:0] auction_sell_qty_o,
    input  logic                                                               auction_valid_i,
    input  crl_pkg::crl_auction_ctx_t                                          auction_ctx_i
);

  import crl_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned GenBits = id_gen_w(Cfg);
  localparam int unsigned TickBits = $clog2(Cfg.NumTicks);

  localparam logic [3:0] PhStart = 4'd0;
  localparam logic [3:0] PhAucTotals = 4'd3;
  localparam logic [3:0] PhAucEval = 4'd4;
  localparam logic [3:0] PhAucFill = 4'd5;

  // Context flag: the totals pass has a cursor tick
  localparam int unsigned FlagAucCursor = 3;

  // Tick sizes are 16 bits wide in the instrument definition, so the
  // uncross price divider needs 16 quotient bits.
  localparam int unsigned TickSizeBits = 16;
  localparam int unsigned DivCountBits = $clog2(TickSizeBits);

  typedef logic [Cfg.NumTicks-1:0] bits_t;

  typedef enum logic [5:0] {
    StIdle,
    StDyn0,
    StDyn1,
    StAucRow0,
    StAucRow1,
    StAucRow2,
    StAucBest0,
    StAucBest1,
    StAucDecide,
    StAucQuery,
    StAucTick0,
    StAucBuy0,
    StAucSell0,
    StAucTick1,
    StAucBuy1,
    StAucSell1,
    StAucStep,
    StAucStepWait,
    StAucPrice0,
    StAucNear0,
    StAucNear1,
    StAucNear2,
    StAucPoint0,
    StAucPoint1,
    StAucPoint2,
    StAucPoint3,
    StAucDivide,
    StAucPriceDone,
    StAucFill0,
    StAucFill1,
    StAucFill2,
    StAucFill3,
    StAucFill4,
    StAucNoCross,
    StAucFinal,
    StNext
  } state_e;

  typedef enum logic {
    OpDone,
    OpAuction
  } op_e;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  state_e                    state_q;
  state_e                    state_d;
  crl_book_msg_t             msg_q;
  crl_ctx_t                  ctx_q;
  logic          [      1:0] ops_q;
  crl_inst_dyn_t             dyn_q;
  bits_t                     opp_bits_q;
  bits_t                     own_bits_q;
  logic                      ffs_done_q;
  logic                      ffs_found_q;
  logic          [TickW-1:0] ffs_tick_q;

  logic                      ffs_have;
  logic                      ffs_have_found;
  logic          [TickW-1:0] ffs_have_tick;
  logic                      is_head;

  assign ffs_have       = ffs_valid_i || ffs_done_q;
  assign ffs_have_found = ffs_valid_i ? ffs_found_i : ffs_found_q;
  assign ffs_have_tick  = ffs_valid_i ? ffs_index_i : ffs_tick_q;
  assign is_head        = msg_q.rob_index == rob_head_i;

  function automatic bits_t tick_bit(input logic [TickW-1:0] tick);
    return bits_t'(1) << tick;
  endfunction

  function automatic bits_t beyond(input crl_side_e side, input logic [TickW-1:0] tick);
    bits_t upto;
    upto = (tick_bit(tick) << 1) - bits_t'(1);
    return (side == SideBuy) ? ~upto : (upto >> 1) & ~tick_bit(tick);
  endfunction

  // --------------------------------------------------------------------------
  // Auction scan, uncross price and uncross fills
  // --------------------------------------------------------------------------

  // An auction keeps the bid row in own_bits_q and the ask row in opp_bits_q.
  // Every auction op reads both bitmap rows again, and a resumed message
  // also rereads its instrument row, so a parked scan needs only its context.
  logic                                      bid_found_q;
  logic                                      ask_found_q;
  logic       [       TickW-1:0]             bid_tick_q;
  logic       [       TickW-1:0]             ask_tick_q;
  logic       [             1:0][ TickW-1:0] scan_tick_q;
  logic                                      scan_second_q;
  logic       [             1:0][      47:0] scan_buy_q;
  logic       [             1:0][      47:0] scan_sell_q;
  logic       [             1:0][ TickW-1:0] point_tick_q;
  logic       [             1:0][PriceW-1:0] point_price_q;
  logic                                      two_points_q;
  logic                                      near_low_q;
  logic       [        PriceW:0]             div_rem_q;
  logic       [        PriceW:0]             div_step_q;
  logic       [TickSizeBits-1:0]             div_quot_q;
  logic       [DivCountBits-1:0]             div_count_q;
  crl_level_t                                fill_level_q;
  crl_order_t                                fill_order_q;
  logic       [       SlotW-1:0]             fill_slot_q;
  logic       [       SlotW-1:0]             fill_next_q;
  logic       [        QtyW-1:0]             fill_qty_q;

  logic                                      auction_totals;
  logic                                      auction_crossed;
  bits_t                                     scan_bits;
  logic                                      scan_first;
  logic       [       TickW-1:0]             scan_cursor;
  bits_t                                     scan_mask;
  logic                                      scan_in_range;
  logic       [       TickW-1:0]             uncross_tick;
  logic       [      PriceW-1:0]             uncross_price;
  logic       [            63:0]             uncross_volume;
  logic       [            63:0]             uncross_imbalance;
  logic       [   LevelQtyW-1:0]             level_leaves;
  logic       [        PriceW:0]             div_step_init;

  assign auction_totals = ctx_q.phase == PhAucTotals;
  assign auction_crossed = bid_found_q && ask_found_q && ask_tick_q <= bid_tick_q;
  assign uncross_tick = ctx_q.auction.best_tick;
  assign uncross_volume = 64'(ctx_q.auction.best_volume);
  assign uncross_imbalance = 64'(ctx_q.auction.best_imbalance);

  // The totals pass walks the bids of the crossed range, the evaluation pass
  // the occupied ticks of both sides, each upward from the best ask.
  assign scan_bits = auction_totals ? own_bits_q : own_bits_q | opp_bits_q;
  assign scan_first = auction_totals ? !ctx_q.flags[FlagAucCursor] : !ctx_q.auction.started;
  assign scan_cursor = auction_totals ? ctx_q.cursor_tick : ctx_q.auction.cursor;
  assign scan_mask = scan_first ? beyond(
      SideBuy, ask_tick_q
  ) | tick_bit(
      ask_tick_q
  ) : beyond(
      SideBuy, scan_cursor
  );
  assign scan_in_range = ffs_have_found && ffs_have_tick <= bid_tick_q;
  assign level_leaves = level_rdata_i.visible + level_rdata_i.hidden;

  // A tick inside a gap lies next to an occupied level. Its price is that
  // level's price moved by one tick size, which the divider recovers from the
  // prices of the two levels around the gap.
  assign div_step_init = (PriceW + 1)'(point_tick_q[1] - point_tick_q[0]) << (TickSizeBits - 1);

  always_comb begin
    if (!two_points_q) begin
      uncross_price = point_price_q[0];
    end else if (near_low_q) begin
      uncross_price = point_price_q[0] + PriceW'(div_quot_q);
    end else begin
      uncross_price = point_price_q[1] - PriceW'(div_quot_q);
    end
  end

  // Uncross sweeps: the buys down from the best bid, then the sells up from
  // the best ask, one resting order per op
  crl_side_e                  sweep_side;
  logic       [LevelQtyW-1:0] sweep_left;
  logic                       sweep_open;
  logic       [    TickW-1:0] sweep_tick;
  bits_t                      sweep_bits;
  logic       [     QtyW-1:0] fill_qty;
  crl_order_t                 fill_row;
  crl_level_t                 fill_level;
  logic                       fill_refill;
  logic                       fill_done;
  logic                       fill_empty;
  logic       [     QtyW-1:0] fill_leaves;
  logic       [     QtyW-1:0] fill_remaining;
  logic       [     QtyW-1:0] fill_quantity;

  always_comb begin
    if (ctx_q.auction.buy_above != '0) begin
      sweep_side = SideBuy;
      sweep_left = ctx_q.auction.buy_above;
      sweep_tick = bid_tick_q;
      sweep_bits = own_bits_q;
      sweep_open = bid_found_q && bid_tick_q >= uncross_tick;
    end else begin
      sweep_side = SideSell;
      sweep_left = ctx_q.auction.sell_below;
      sweep_tick = ask_tick_q;
      sweep_bits = opp_bits_q;
      sweep_open = ask_found_q && ask_tick_q <= uncross_tick && sweep_left != '0;
    end
  end

  assign fill_qty = (sweep_left < LevelQtyW'(fill_order_q.visible)) ? QtyW'(sweep_left) :
                    fill_order_q.visible;

  // The fill never exceeds what the sweep has left, so the fill quantity
  // stands in for the remaining quantity of a continuous aggressor.
  crl_match_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .remaining_i   (fill_qty_q),
      .resting_i     (fill_order_q),
      .level_i       (fill_level_q),
      .next_i        (fill_next_q),
      .fill_qty_i    (fill_qty_q),
      .action_i      (crl_match_pkg::ActFill),
      .row_o         (fill_row),
      .level_o       (fill_level),
      .refill_o      (fill_refill),
      .resting_done_o(fill_done),
      .level_empty_o (fill_empty),
      .remaining_o   (fill_remaining),
      .quantity_o    (fill_quantity),
      .leaves_o      (fill_leaves)
  );

  // --------------------------------------------------------------------------
  // Sequencing, RAM requests and results
  // --------------------------------------------------------------------------

  logic        [1:0] ops_total;
  logic              result_load;
  crl_result_t       result_d;
  logic              boundary;
  op_e               boundary_op;
  logic              finish_load;
  logic              finish_park;

  always_comb begin
    state_d                = state_q;
    result_load            = 1'b0;
    result_d               = '0;
    boundary               = 1'b0;
    boundary_op            = OpDone;
    finish_load            = 1'b0;
    finish_park            = 1'b0;

    dyn_read_o             = 1'b0;
    dyn_read_index_o       = msg_q.instrument;
    dyn_write_o            = 1'b0;
    dyn_write_data_o       = dyn_q;
    top_write_o            = 1'b0;
    order_req_o            = 1'b0;
    order_we_o             = 1'b0;
    order_addr_o           = fill_slot_q;
    order_wdata_o          = fill_row;
    next_req_o             = 1'b0;
    next_we_o              = 1'b0;
    next_addr_o            = fill_slot_q;
    next_wdata_o           = fill_slot_q;
    prev_req_o             = 1'b0;
    prev_we_o              = 1'b0;
    prev_addr_o            = fill_slot_q;
    prev_wdata_o           = fill_level_q.tail;
    level_req_o            = 1'b0;
    level_we_o             = 1'b0;
    level_row_o            = {msg_q.instrument, SideBuy};
    level_tick_o           = bid_tick_q;
    level_wdata_o          = fill_level;
    bitmap_read_o          = 1'b0;
    bitmap_read_row_o      = {msg_q.instrument, SideBuy};
    bitmap_write_o         = 1'b0;
    bitmap_write_row_o     = {msg_q.instrument, SideBuy};
    bitmap_write_data_o    = own_bits_q;
    ffs_valid_o            = 1'b0;
    ffs_highest_o          = 1'b0;
    ffs_bits_o             = own_bits_q;
    auction_valid_o        = 1'b0;

    result_d.instrument    = msg_q.instrument;
    result_d.state         = dyn_q.state;
    result_d.order_session = msg_q.session;

    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StDyn0;
        end
      end

      StDyn0: begin
        dyn_read_o = 1'b1;
        state_d    = StDyn1;
      end

      StDyn1: begin
        state_d = StAucRow0;
      end

      // ----------------------------------------------------------------------
      // Auction prologue: both bitmap rows, best bid and best ask
      // ----------------------------------------------------------------------

      StAucRow0: begin
        bitmap_read_o     = 1'b1;
        bitmap_read_row_o = {msg_q.instrument, SideBuy};
        state_d           = StAucRow1;
      end

      StAucRow1: begin
        ffs_valid_o       = 1'b1;
        ffs_highest_o     = 1'b1;
        ffs_bits_o        = bitmap_read_data_i;
        bitmap_read_o     = 1'b1;
        bitmap_read_row_o = {msg_q.instrument, SideSell};
        state_d           = StAucRow2;
      end

      StAucRow2: begin
        ffs_valid_o   = 1'b1;
        ffs_highest_o = 1'b0;
        ffs_bits_o    = bitmap_read_data_i;
        state_d       = StAucBest0;
      end

      // The two lookups return on consecutive cycles
      StAucBest0: begin
        if (ffs_valid_i) begin
          state_d = StAucBest1;
        end
      end

      StAucBest1: begin
        state_d = StAucDecide;
      end

      StAucDecide: begin
        top_write_o         = 1'b1;
        result_d.flags.last = 1'b1;
        unique case (ctx_q.phase)
          PhAucFill: state_d = sweep_open ? StAucFill0 : StAucFinal;
          PhAucTotals, PhAucEval: state_d = StAucQuery;
          default: begin
            if (auction_crossed) begin
              state_d = StAucQuery;
            end else if (msg_q.kind == BkIndicative) begin
              result_load   = 1'b1;
              result_d.kind = ResIndicative;
              boundary      = 1'b1;
            end else begin
              state_d = StAucNoCross;
            end
          end
        endcase
      end

      // ----------------------------------------------------------------------
      // Auction step: up to two ticks of the totals or evaluation pass
      // ----------------------------------------------------------------------

      StAucQuery: begin
        ffs_valid_o   = 1'b1;
        ffs_highest_o = 1'b0;
        ffs_bits_o    = scan_bits & scan_mask;
        state_d       = StAucTick0;
      end

      StAucTick0: begin
        if (ffs_have) begin
          if (scan_in_range) begin
            ffs_valid_o   = 1'b1;
            ffs_highest_o = 1'b0;
            ffs_bits_o    = scan_bits & beyond(SideBuy, ffs_have_tick);
            level_req_o   = 1'b1;
            level_row_o   = {msg_q.instrument, SideBuy};
            level_tick_o  = ffs_have_tick;
            state_d       = StAucBuy0;
          end else if (auction_totals) begin
            state_d = StAucQuery;
          end else begin
            state_d = StAucPrice0;
          end
        end
      end

      StAucBuy0: begin
        if (!auction_totals) begin
          level_req_o  = 1'b1;
          level_row_o  = {msg_q.instrument, SideSell};
          level_tick_o = scan_tick_q[0];
          state_d      = StAucSell0;
        end else begin
          state_d = StAucTick1;
        end
      end

      StAucSell0: begin
        state_d = StAucTick1;
      end

      StAucTick1: begin
        if (ffs_have) begin
          if (scan_in_range) begin
            level_req_o  = 1'b1;
            level_row_o  = {msg_q.instrument, SideBuy};
            level_tick_o = ffs_have_tick;
            state_d      = StAucBuy1;
          end else begin
            state_d = StAucStep;
          end
        end
      end

      StAucBuy1: begin
        if (!auction_totals) begin
          level_req_o  = 1'b1;
          level_row_o  = {msg_q.instrument, SideSell};
          level_tick_o = scan_tick_q[1];
          state_d      = StAucSell1;
        end else begin
          state_d = StAucStep;
        end
      end

      StAucSell1: begin
        state_d = StAucStep;
      end

      StAucStep: begin
        auction_valid_o = 1'b1;
        state_d         = StAucStepWait;
      end

      StAucStepWait: begin
        if (auction_valid_i) begin
          result_load   = 1'b1;
          result_d.kind = ResStep;
          boundary      = 1'b1;
          boundary_op   = OpAuction;
        end
      end

      // ----------------------------------------------------------------------
      // Uncross price: the reference, an occupied level or a gap
      // ----------------------------------------------------------------------

      StAucPrice0: begin
        result_d.flags.last = 1'b1;
        if (!ctx_q.auction.found) begin
          if (msg_q.kind == BkIndicative) begin
            result_load   = 1'b1;
            result_d.kind = ResIndicative;
            boundary      = 1'b1;
          end else begin
            state_d = StAucNoCross;
          end
        end else if (dyn_q.ref_valid && dyn_q.ref_tick == uncross_tick) begin
          state_d = StAucPriceDone;
        end else if (own_bits_q[uncross_tick[TickBits-1:0]] ||
                     opp_bits_q[uncross_tick[TickBits-1:0]]) begin
          state_d = StAucPoint0;
        end else begin
          ffs_valid_o   = 1'b1;
          ffs_highest_o = 1'b1;
          ffs_bits_o    = (own_bits_q | opp_bits_q) & beyond(SideSell, uncross_tick);
          state_d       = StAucNear0;
        end
      end

      StAucNear0: begin
        ffs_valid_o   = 1'b1;
        ffs_highest_o = 1'b0;
        ffs_bits_o    = (own_bits_q | opp_bits_q) & beyond(SideBuy, uncross_tick);
        state_d       = StAucNear1;
      end

      StAucNear1: begin
        if (ffs_valid_i) begin
          state_d = StAucNear2;
        end
      end

      StAucNear2: begin
        state_d = StAucPoint0;
      end

      StAucPoint0: begin
        level_req_o  = 1'b1;
        level_row_o  = {msg_q.instrument, ~own_bits_q[point_tick_q[0][TickBits-1:0]]};
        level_tick_o = point_tick_q[0];
        state_d      = StAucPoint1;
      end

      StAucPoint1: begin
        order_req_o  = 1'b1;
        order_addr_o = level_rdata_i.head;
        if (two_points_q) begin
          level_req_o  = 1'b1;
          level_row_o  = {msg_q.instrument, ~own_bits_q[point_tick_q[1][TickBits-1:0]]};
          level_tick_o = point_tick_q[1];
        end
        state_d = StAucPoint2;
      end

      StAucPoint2: begin
        if (two_points_q) begin
          order_req_o  = 1'b1;
          order_addr_o = level_rdata_i.head;
          state_d      = StAucPoint3;
        end else begin
          state_d = StAucPriceDone;
        end
      end

      StAucPoint3: begin
        state_d = StAucDivide;
      end

      StAucDivide: begin
        if (div_count_q == '1) begin
          state_d = StAucPriceDone;
        end
      end

      StAucPriceDone: begin
        result_load            = 1'b1;
        result_d.price         = uncross_price;
        result_d.quantity      = uncross_volume[31:0];
        result_d.order_id      = uncross_volume[63:32];
        result_d.leaves        = uncross_imbalance[31:0];
        result_d.contra_leaves = uncross_imbalance[63:32];
        boundary               = 1'b1;
        if (msg_q.kind == BkIndicative) begin
          result_d.kind       = ResIndicative;
          result_d.flags.last = 1'b1;
        end else begin
          result_d.kind = ResUncross;
          boundary_op   = OpAuction;
        end
      end

      // ----------------------------------------------------------------------
      // Uncross fill of the head order at the best tick of the sweep side
      // ----------------------------------------------------------------------

      StAucFill0: begin
        level_req_o  = 1'b1;
        level_row_o  = {msg_q.instrument, sweep_side};
        level_tick_o = sweep_tick;
        state_d      = StAucFill1;
      end

      StAucFill1: begin
        order_req_o  = 1'b1;
        order_addr_o = level_rdata_i.head;
        next_req_o   = 1'b1;
        next_addr_o  = level_rdata_i.head;
        state_d      = StAucFill2;
      end

      StAucFill2: begin
        state_d = StAucFill3;
      end

      StAucFill3: begin
        state_d = StAucFill4;
      end

      StAucFill4: begin
        order_req_o = 1'b1;
        order_we_o  = 1'b1;
        if (fill_empty) begin
          bitmap_write_o      = 1'b1;
          bitmap_write_row_o  = {msg_q.instrument, sweep_side};
          bitmap_write_data_o = sweep_bits & ~tick_bit(sweep_tick);
        end else begin
          level_req_o  = 1'b1;
          level_we_o   = 1'b1;
          level_row_o  = {msg_q.instrument, sweep_side};
          level_tick_o = sweep_tick;
        end

        // A refilled iceberg moves behind the tail of its level
        if (fill_refill && fill_level_q.count != LevelCountW'(1)) begin
          next_req_o   = 1'b1;
          next_we_o    = 1'b1;
          next_addr_o  = fill_level_q.tail;
          next_wdata_o = fill_slot_q;
          prev_req_o   = 1'b1;
          prev_we_o    = 1'b1;
          prev_addr_o  = fill_slot_q;
          prev_wdata_o = fill_level_q.tail;
        end

        result_load            = 1'b1;
        result_d.kind          = ResAuctionFill;
        result_d.order_id      = {fill_order_q.generation[GenBits-1:0], IdSlotBits'(fill_slot_q)};
        result_d.order_session = fill_order_q.session;
        result_d.price         = ctx_q.scan_sum;
        result_d.quantity      = fill_qty_q;
        result_d.leaves        = fill_leaves;
        result_d.display       = fill_row.visible;
        result_d.flags.side        = sweep_side;
        result_d.flags.refill      = fill_refill;
        result_d.flags.was_resting = 1'b1;
        result_d.pool_op       = fill_done ? PoolUnlinkFree : PoolNone;
        boundary               = 1'b1;
        boundary_op            = OpAuction;
      end

      // A book that does not cross still gets an all-zero uncross record
      StAucNoCross: begin
        result_load   = 1'b1;
        result_d.kind = ResUncross;
        boundary      = 1'b1;
        boundary_op   = OpAuction;
      end

      StAucFinal: begin
        dyn_write_o            = 1'b1;
        dyn_write_data_o.state = msg_q.state;
        if (ctx_q.phase == PhAucFill && ctx_q.auction.best_volume != '0) begin
          dyn_write_data_o.book_changed = 1'b1;
          dyn_write_data_o.last_price   = ctx_q.scan_sum;
        end
        result_load         = 1'b1;
        result_d.kind       = ResState;
        result_d.state      = msg_q.state;
        result_d.flags.last = 1'b1;
        boundary            = 1'b1;
      end

      StNext: begin
        boundary    = 1'b1;
        boundary_op = OpAuction;
      end

      default: state_d = StIdle;
    endcase

    // Op boundary: finish, park, wait for result room, or start the next op
    if (boundary) begin
      if (boundary_op == OpDone) begin
        finish_load = 1'b1;
        state_d     = StIdle;
      end else if (ops_total == 2'd2 && !is_head) begin
        // A park waits one cycle when this op's context update is still in
        // flight, so the parked context is complete.
        if (result_load) begin
          state_d = StNext;
        end else begin
          finish_load = 1'b1;
          finish_park = 1'b1;
          state_d     = StIdle;
        end
      end else if (result_stall_i || result_load) begin
        state_d = StNext;
      end else begin
        state_d = StAucRow0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------

  assign ops_total = (ops_q == 2'd2) ? 2'd2 : ops_q + 2'(result_load);

  logic            result_valid_q;
  crl_rob_result_t result_q;
  logic            finish_valid_q;
  logic            finish_park_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      ops_q          <= '0;
      result_valid_q <= 1'b0;
      finish_valid_q <= 1'b0;
      finish_park_q  <= 1'b0;
      ffs_done_q     <= 1'b0;
    end else begin
      state_q        <= state_d;
      result_valid_q <= result_load;
      finish_valid_q <= finish_load;
      finish_park_q  <= finish_park;
      ops_q          <= start_i ? 2'd0 : ops_total;

      if (ffs_valid_o) begin
        ffs_done_q <= 1'b0;
      end else if (ffs_valid_i) begin
        ffs_done_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Op state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_q         <= '0;
      ctx_q         <= '0;
      dyn_q         <= '0;
      bid_found_q   <= 1'b0;
      ask_found_q   <= 1'b0;
      scan_second_q <= 1'b0;
      two_points_q  <= 1'b0;
      near_low_q    <= 1'b0;
      div_count_q   <= '0;
      ffs_found_q   <= 1'b0;
    end else begin
      if (ffs_valid_i) begin
        ffs_found_q <= ffs_found_i;
      end

      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            msg_q <= msg_i;
            ctx_q <= ctx_i;
          end
        end

        StDyn1: begin
          dyn_q <= dyn_read_data_i;
        end

        StAucBest0: begin
          if (ffs_valid_i) begin
            bid_found_q <= ffs_found_i;
          end
        end

        StAucBest1: begin
          ask_found_q <= ffs_found_i;
        end

        StAucDecide: begin
          if (ctx_q.phase == PhStart && auction_crossed) begin
            ctx_q.phase <= PhAucTotals;
          end
        end

        StAucTick0: begin
          if (ffs_have && !scan_in_range && auction_totals) begin
            ctx_q.phase <= PhAucEval;
          end
        end

        StAucTick1: begin
          if (ffs_have) begin
            scan_second_q <= scan_in_range;
          end
        end

        StAucStepWait: begin
          if (auction_valid_i) begin
            ctx_q.auction <= auction_ctx_i;
            if (auction_totals) begin
              ctx_q.cursor_tick          <= scan_second_q ? scan_tick_q[1] : scan_tick_q[0];
              ctx_q.flags[FlagAucCursor] <= 1'b1;
            end
          end
        end

        StAucPrice0: begin
          two_points_q <= 1'b0;
        end

        StAucNear2: begin
          two_points_q <= 1'b1;
          near_low_q   <= uncross_tick == point_tick_q[0] + 1'b1;
        end

        StAucPoint3: begin
          div_count_q <= '0;
        end

        StAucDivide: begin
          div_count_q <= div_count_q + 1'b1;
        end

        StAucNoCross: begin
          ctx_q.phase                <= PhAucFill;
          ctx_q.auction.buy_above    <= '0;
          ctx_q.auction.sell_below   <= '0;
          ctx_q.auction.best_volume  <= '0;
        end

        StAucPriceDone: begin
          if (msg_q.kind == BkState) begin
            ctx_q.phase              <= PhAucFill;
            ctx_q.scan_sum           <= uncross_price;
            ctx_q.auction.buy_above  <= ctx_q.auction.best_volume;
            ctx_q.auction.sell_below <= ctx_q.auction.best_volume;
          end
        end

        StAucFill4: begin
          if (sweep_side == SideBuy) begin
            ctx_q.auction.buy_above <= sweep_left - LevelQtyW'(fill_qty_q);
          end else begin
            ctx_q.auction.sell_below <= sweep_left - LevelQtyW'(fill_qty_q);
          end
        end

        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Datapath registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (result_load) begin
      result_q.rob_index <= msg_q.rob_index;
      result_q.result    <= result_d;
    end

    if (ffs_valid_i) begin
      ffs_tick_q <= ffs_index_i;
    end

    unique case (state_q)
      StAucRow1: begin
        own_bits_q <= bitmap_read_data_i;
      end

      StAucRow2: begin
        opp_bits_q <= bitmap_read_data_i;
      end

      StAucBest0: begin
        bid_tick_q <= ffs_index_i;
      end

      StAucBest1: begin
        ask_tick_q <= ffs_index_i;
      end

      StAucTick0: begin
        scan_tick_q[0] <= ffs_have_tick;
      end

      StAucBuy0: begin
        scan_buy_q[0]  <= own_bits_q[scan_tick_q[0][TickBits-1:0]] ? 48'(level_leaves) : '0;
        scan_sell_q[0] <= '0;
      end

      StAucSell0: begin
        scan_sell_q[0] <= opp_bits_q[scan_tick_q[0][TickBits-1:0]] ? 48'(level_leaves) : '0;
      end

      StAucTick1: begin
        scan_tick_q[1] <= ffs_have_tick;
      end

      StAucBuy1: begin
        scan_buy_q[1]  <= own_bits_q[scan_tick_q[1][TickBits-1:0]] ? 48'(level_leaves) : '0;
        scan_sell_q[1] <= '0;
      end

      StAucSell1: begin
        scan_sell_q[1] <= opp_bits_q[scan_tick_q[1][TickBits-1:0]] ? 48'(level_leaves) : '0;
      end

      StAucPrice0: begin
        point_tick_q[0]  <= uncross_tick;
        point_price_q[0] <= dyn_q.ref_price;
      end

      StAucNear1: begin
        point_tick_q[0] <= ffs_index_i;
      end

      StAucNear2: begin
        point_tick_q[1] <= ffs_index_i;
      end

      StAucPoint2: begin
        point_price_q[0] <= order_rdata_i.price;
      end

      StAucPoint3: begin
        point_price_q[1] <= order_rdata_i.price;
        div_rem_q        <= {1'b0, order_rdata_i.price - point_price_q[0]};
        div_step_q       <= div_step_init;
        div_quot_q       <= '0;
      end

      StAucDivide: begin
        if (div_rem_q >= div_step_q) begin
          div_rem_q  <= div_rem_q - div_step_q;
          div_quot_q <= {div_quot_q[TickSizeBits-2:0], 1'b1};
        end else begin
          div_quot_q <= {div_quot_q[TickSizeBits-2:0], 1'b0};
        end
        div_step_q <= div_step_q >> 1;
      end

      StAucFill1: begin
        fill_level_q <= level_rdata_i;
        fill_slot_q  <= level_rdata_i.head;
      end

      StAucFill2: begin
        fill_order_q <= order_rdata_i;
        fill_next_q  <= next_rdata_i;
      end

      StAucFill3: begin
        fill_qty_q <= fill_qty;
      end

      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign result_valid_o = result_valid_q;
  assign result_o = result_q;
  assign finish_o = finish_valid_q;
  assign park_o = finish_park_q;
  assign ctx_o = ctx_q;

  // The best ticks found at every op start keep the book top row current
  assign top_data_o = '{
          bid_valid: bid_found_q,
          bid_tick: bid_tick_q,
          ask_valid: ask_found_q,
          ask_tick: ask_tick_q
      };

  assign auction_totals_o = auction_totals;
  assign auction_ctx_o = ctx_q.auction;
  assign auction_ref_tick_o = dyn_q.ref_valid ? dyn_q.ref_tick : '0;
  assign auction_tick_valid_o = {scan_second_q, 1'b1};
  assign auction_tick_o = scan_tick_q;
  assign auction_buy_qty_o = scan_buy_q;
  assign auction_sell_qty_o = scan_sell_q;

  logic unused_message;
  assign unused_message = ^{msg_q, fill_remaining, fill_quantity};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StIdle);

  a_auction_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      auction_valid_o |-> ##AuctionLatency auction_valid_i);

  a_auction_lookups_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StAucBest1, StAucNear2} |-> ffs_valid_i);

  a_uncross_price_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StAucPriceDone && two_points_q |-> div_rem_q == '0);

  // The evaluator takes 48-bit level totals, which only the large corner can
  // exceed, with more than 65,536 orders of the largest quantity on one level.
  logic scan_level_live;

  always_comb begin
    unique case (state_q)
      StAucBuy0:  scan_level_live = own_bits_q[scan_tick_q[0][TickBits-1:0]];
      StAucSell0: scan_level_live = opp_bits_q[scan_tick_q[0][TickBits-1:0]];
      StAucBuy1:  scan_level_live = own_bits_q[scan_tick_q[1][TickBits-1:0]];
      StAucSell1: scan_level_live = opp_bits_q[scan_tick_q[1][TickBits-1:0]];
      default:    scan_level_live = 1'b0;
    endcase
  end

  a_level_total_fits_evaluator :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_level_live |-> level_leaves == LevelQtyW'(48'(level_leaves)));

  a_uncross_fill_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StAucFill4 |-> fill_qty_q != '0);

  a_uncross_fill_resting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StAucFill3 |-> fill_order_q.in_use && fill_order_q.side == sweep_side &&
                                fill_order_q.visible != '0);

  // The volume lies within the crossed range on both sides, so a sweep with
  // quantity left always finds a head order at or beyond the uncross tick.
  a_uncross_sweep_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StAucDecide && ctx_q.phase == PhAucFill && sweep_left != '0 |-> sweep_open);
`endif

endmodule
