// ============================================================================
// crl_match.sv
// Matching core and op slot sequencing
// ============================================================================

module crl_match #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue from the dispatcher
    input  logic                issue_valid_i,
    output logic                issue_ready_o,
    input  crl_pkg::crl_issue_t issue_i,

    // Completion or park
    output logic                                     finish_valid_o,
    output crl_pkg::crl_finish_t                     finish_o,
    output logic                                     book_idle_o,
    input  logic                 [crl_pkg::RobW-1:0] rob_head_i,

    // Results to the reorder buffer
    output logic                     result_valid_o,
    output crl_pkg::crl_rob_result_t result_o,
    input  logic                     result_stall_i,

    // Instrument dynamic state
    output logic                                        dyn_read_o,
    output logic                   [crl_pkg::InstW-1:0] dyn_read_index_o,
    input  crl_pkg::crl_inst_dyn_t                      dyn_read_data_i,
    output logic                                        dyn_write_o,
    output logic                   [crl_pkg::InstW-1:0] dyn_write_index_o,
    output crl_pkg::crl_inst_dyn_t                      dyn_write_data_o,

    // Order data
    output logic                                     order_req_o,
    output logic                                     order_we_o,
    output logic                [crl_pkg::SlotW-1:0] order_addr_o,
    output crl_pkg::crl_order_t                      order_wdata_o,
    input  crl_pkg::crl_order_t                      order_rdata_i,

    // Level next links
    output logic                      next_req_o,
    output logic                      next_we_o,
    output logic [crl_pkg::SlotW-1:0] next_addr_o,
    output logic [crl_pkg::SlotW-1:0] next_wdata_o,
    input  logic [crl_pkg::SlotW-1:0] next_rdata_i,

    // Level prev links
    output logic                      prev_req_o,
    output logic                      prev_we_o,
    output logic [crl_pkg::SlotW-1:0] prev_addr_o,
    output logic [crl_pkg::SlotW-1:0] prev_wdata_o,
    input  logic [crl_pkg::SlotW-1:0] prev_rdata_i,

    // Session list walk for a session mass cancel
    output logic                         session_head_read_o,
    output logic [crl_pkg::SessionW-1:0] session_head_index_o,
    input  logic                         session_head_valid_i,
    input  logic [   crl_pkg::SlotW-1:0] session_head_i,
    output logic                         session_next_read_o,
    output logic [   crl_pkg::SlotW-1:0] session_next_index_o,
    input  logic                         session_next_valid_i,
    input  logic [   crl_pkg::SlotW-1:0] session_next_i,

    // Level entries
    output logic                                     level_req_o,
    output logic                                     level_we_o,
    output logic                [  crl_pkg::InstW:0] level_row_o,
    output logic                [crl_pkg::TickW-1:0] level_tick_o,
    output crl_pkg::crl_level_t                      level_wdata_o,
    input  crl_pkg::crl_level_t                      level_rdata_i,

    // Occupancy bitmap rows, one per instrument side
    output logic                    bitmap_read_o,
    output logic [crl_pkg::InstW:0] bitmap_read_row_o,
    input  logic [Cfg.NumTicks-1:0] bitmap_read_data_i,
    output logic                    bitmap_write_o,
    output logic [crl_pkg::InstW:0] bitmap_write_row_o,
    output logic [Cfg.NumTicks-1:0] bitmap_write_data_o,

    // Find-first-set
    output logic                      ffs_valid_o,
    output logic                      ffs_highest_o,
    output logic [  Cfg.NumTicks-1:0] ffs_bits_o,
    input  logic                      ffs_valid_i,
    input  logic                      ffs_found_i,
    input  logic [crl_pkg::TickW-1:0] ffs_index_i,

    // Auction evaluator
    output logic                                                               auction_valid_o,
    output logic                                                               auction_totals_o,
    output crl_pkg::crl_auction_ctx_t                                          auction_ctx_o,
    output logic                      [crl_pkg::TickW-1:0]                     auction_ref_tick_o,
    output logic                      [               1:0]                     auction_tick_valid_o,
    output logic                      [               1:0][crl_pkg::TickW-1:0] auction_tick_o,
    output logic                      [               1:0][              47:0] auction_buy_qty_o,
    output logic                      [               1:0][              47:0] auction_sell_qty_o,
    input  logic                                                               auction_valid_i,
    input  crl_pkg::crl_auction_ctx_t                                          auction_ctx_i,

    output crl_pkg::crl_events_t events_o
);


  import crl_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned GenBits = id_gen_w(Cfg);
  localparam int unsigned TickBits = $clog2(Cfg.NumTicks);
  localparam int unsigned SettleBits = 4;

  localparam logic [TickW-1:0] TopTick = TickW'(Cfg.NumTicks - 1);

  // The pool finishes a retired beat's list update within eight cycles, and
  // a session mass cancel is a barrier, so waiting that long after issue
  // guarantees the walk sees every older message's links.
  localparam logic [SettleBits-1:0] PoolSettleCycles = SettleBits'(8);

  localparam logic [3:0] PhStart = 4'd0;
  localparam logic [3:0] PhMatch = 4'd1;
  localparam logic [3:0] PhScan = 4'd2;
  localparam logic [3:0] PhAucTotals = 4'd3;
  localparam logic [3:0] PhAucEval = 4'd4;
  localparam logic [3:0] PhAucFill = 4'd5;

  // Context flag: the aggressor remainder is owed a self-trade cancel
  localparam int unsigned FlagStpCancel = 0;
  // Context flag: the pre-scan is part way through a level's queue
  localparam int unsigned FlagScanQueue = 1;
  // Context flag: the pre-scan stopped at an own-group order
  localparam int unsigned FlagScanStop = 2;
  // Context flag: the auction totals pass has a cursor tick
  localparam int unsigned FlagAucCursor = 3;

  // Tick sizes are 16 bits wide in the instrument definition, so the
  // uncross price divider needs 16 quotient bits.
  localparam int unsigned TickSizeBits = 16;
  localparam int unsigned DivCountBits = $clog2(TickSizeBits);

  typedef logic [Cfg.NumTicks-1:0] bits_t;

  typedef enum logic [6:0] {
    StIdle,
    StTarget0,
    StTarget1,
    StFetch0,
    StFetch1,
    StFetch2,
    StFetch3,
    StFetch4,
    StCross,
    StFill0,
    StFill1,
    StFill2,
    StFill3,
    StLevelWait,
    StLevelData,
    StRemainder,
    StPlace0,
    StPlace1,
    StPlace2,
    StPlace3,
    StUnlink0,
    StUnlink1,
    StUnlink2,
    StUnlink3,
    StSettle,
    StScanFind,
    StScanLevel,
    StScanData,
    StScanOrder0,
    StScanOrder1,
    StScanEnd,
    StInstRow,
    StInstBits,
    StInstFind,
    StInstLevel,
    StInstOrder0,
    StInstOrder1,
    StWalkHead,
    StWalkHeadData,
    StWalk0,
    StWalk1,
    StMassDone,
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
    StAucFill5,
    StAucFill6,
    StAucFinal,
    StNext
  } state_e;

  typedef enum logic [3:0] {
    OpDone,
    OpFill,
    OpCross,
    OpRemainder,
    OpWalk,
    OpMassDone,
    OpInstOrder,
    OpInstNext,
    OpScanNext,
    OpScanOrder,
    OpScanEnd,
    OpAuction
  } op_e;

  typedef enum logic [1:0] {
    UnlinkCancel,
    UnlinkMove,
    UnlinkReduce,
    UnlinkMass
  } unlink_e;

  typedef enum logic [1:0] {
    StpActNone,
    StpActRemove,
    StpActReduce,
    StpActAggressor
  } stp_action_e;

  typedef struct packed {
    logic [OrderIdW-1:0] id;
    crl_side_e           side;
    logic                market;
    logic                immediate;
    logic                post_only;
    logic                modify;
    logic [GroupW-1:0]   stp_group;
    crl_stp_e            stp_mode;
    logic [SessionW-1:0] session;
    logic [TickW-1:0]    tick;
    logic [PriceW-1:0]   price;
    logic [QtyW-1:0]     peak;
    logic                prescan;
    logic                fok;
    logic [QtyW-1:0]     needed;
  } aggressor_t;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  state_e                           state_q;
  state_e                           state_d;
  crl_book_msg_t                    msg_q;
  crl_ctx_t                         ctx_q;
  logic            [           1:0] ops_q;
  op_e                              next_op_q;
  aggressor_t                       agg_q;
  logic            [     TickW-1:0] limit_q;
  logic                             band_active_q;
  logic                             band_reject_q;
  crl_inst_dyn_t                    dyn_q;
  bits_t                            opp_bits_q;
  bits_t                            own_bits_q;
  logic                             blocked_q;
  stp_action_e                      stp_action_q;
  logic                             stp_both_q;
  logic                             scan_first_q;
  logic                             stp_cancel_q;
  logic            [     TickW-1:0] best_tick_q;
  logic                             crossing_q;
  crl_level_t                       level_q;
  logic            [     TickW-1:0] cur_tick_q;
  logic            [     SlotW-1:0] head_slot_q;
  crl_order_t                       head_q;
  logic            [     SlotW-1:0] next_slot_q;
  logic            [      QtyW-1:0] fill_qty_q;
  logic                             level_empty_q;
  logic                             level_loaded_q;
  logic                             ffs_done_q;
  logic                             ffs_found_q;
  logic            [     TickW-1:0] ffs_tick_q;
  crl_order_t                       target_q;
  unlink_e                          unlink_mode_q;
  crl_level_t                       unlink_level_q;
  logic            [     SlotW-1:0] link_next_q;
  logic            [     SlotW-1:0] link_prev_q;
  logic            [     SlotW-1:0] walk_next_q;
  logic                             walk_next_valid_q;
  logic                             walk_instrument_q;
  crl_side_e                        walk_side_q;
  logic                             walk_first_q;
  logic            [     TickW-1:0] walk_tick_q;
  logic            [          15:0] walk_left_q;
  logic                             walk_level_loaded_q;
  logic            [SettleBits-1:0] settle_q;

  logic                             result_valid_q;
  crl_rob_result_t                  result_q;
  logic                             finish_valid_q;
  crl_finish_t                      finish_q;

  // --------------------------------------------------------------------------
  // Common terms
  // --------------------------------------------------------------------------

  logic            [       InstW:0] opp_row;
  logic            [       InstW:0] own_row;
  logic            [       InstW:0] target_row;
  logic            [     SlotW-1:0] target_slot;
  logic                             target_in_range;
  logic            [     SlotW-1:0] agg_slot;
  logic                             is_head;
  logic                             ffs_have;
  logic                             ffs_have_found;
  logic            [     TickW-1:0] ffs_have_tick;

  logic            [       InstW:0] walk_row;
  logic                             walk_all_sessions;
  crl_reason_e                      mass_reason;

  // An admin mass cancel covers every session; the front marks it with a
  // quantity of one and passes the cancel reason in aux_qty.
  assign walk_row = {msg_q.instrument, walk_side_q};
  assign walk_all_sessions = msg_q.quantity[0];
  assign mass_reason       = (msg_q.aux_qty[7:0] != 8'h00) ? crl_reason_e'(msg_q.aux_qty[7:0]) :
                             RsnMassCancel;

  assign opp_row = {msg_q.instrument, ~agg_q.side};
  assign own_row = {msg_q.instrument, agg_q.side};
  assign target_row = {target_q.instrument, target_q.side};
  assign target_slot = SlotW'(msg_q.order_id[IdSlotBits-1:0]);
  assign target_in_range = 32'(msg_q.order_id[IdSlotBits-1:0]) < Cfg.NumOrders;
  assign agg_slot = SlotW'(agg_q.id[IdSlotBits-1:0]);
  assign is_head = msg_q.rob_index == rob_head_i;

  assign ffs_have = ffs_valid_i || ffs_done_q;
  assign ffs_have_found = ffs_valid_i ? ffs_found_i : ffs_found_q;
  assign ffs_have_tick = ffs_valid_i ? ffs_index_i : ffs_tick_q;

  function automatic logic crosses(input crl_side_e side, input logic [TickW-1:0] tick,
                                   input logic [TickW-1:0] limit);
    return (side == SideBuy) ? (tick <= limit) : (tick >= limit);
  endfunction

  function automatic bits_t tick_bit(input logic [TickW-1:0] tick);
    return bits_t'(1) << tick;
  endfunction

  // Ticks strictly past the given one in the walking direction of the side
  function automatic bits_t beyond(input crl_side_e side, input logic [TickW-1:0] tick);
    bits_t upto;
    upto = (tick_bit(tick) << 1) - bits_t'(1);
    return (side == SideBuy) ? ~upto : (upto >> 1) & ~tick_bit(tick);
  endfunction

  function automatic logic [QtyW-1:0] min_qty(input logic [QtyW-1:0] a, input logic [QtyW-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // --------------------------------------------------------------------------
  // Named-order checks
  // --------------------------------------------------------------------------

  crl_order_t named_row;
  crl_reason_e named_reason;
  logic [QtyW-1:0] named_leaves;

  assign named_row    = order_rdata_i;
  assign named_leaves = named_row.visible + named_row.hidden;

  // A row of another instrument is reported as unknown before the generation
  // is compared, because that instrument's ops are not ordered with this one.
  always_comb begin
    named_reason = RsnNone;
    if (!target_in_range || !named_row.in_use || named_row.instrument != msg_q.instrument) begin
      named_reason = RsnUnknownOrder;
    end else if (named_row.generation != 16'(msg_q.order_id[OrderIdW-1:IdSlotBits])) begin
      named_reason = RsnUnknownOrder;
    end else if (named_row.session != msg_q.session) begin
      named_reason = RsnUnknownOrder;
    end
  end

  // --------------------------------------------------------------------------
  // First-op checks of an order
  // --------------------------------------------------------------------------

  logic [  TickW:0] band_low;
  logic [  TickW:0] band_high;
  logic [TickW-1:0] market_limit;
  logic             band_active;
  logic             band_reject;

  assign band_active = Cfg.EnPriceBand && (msg_q.band_ticks != '0) && dyn_read_data_i.ref_valid;
  assign band_low = {1'b0, dyn_read_data_i.ref_tick} - {1'b0, msg_q.band_ticks};
  assign band_high = {1'b0, dyn_read_data_i.ref_tick} + {1'b0, msg_q.band_ticks};
  assign band_reject = band_active && !agg_q.market &&
                       (({1'b0, agg_q.tick} > band_high) ||
                        (!band_low[TickW] && ({1'b0, agg_q.tick} < band_low)));

  always_comb begin
    if (agg_q.side == SideBuy) begin
      market_limit = (band_active && band_high < {1'b0, TopTick}) ? band_high[TickW-1:0] : TopTick;
    end else begin
      market_limit = (band_active && !band_low[TickW]) ? band_low[TickW-1:0] : '0;
    end
  end

  crl_trade_state_e state_now;
  logic             continuous;
  logic             state_reject;
  logic             post_only_reject;
  logic             crossing_now;

  assign state_now = dyn_q.state;
  assign continuous = state_now == StateContinuous;
  assign crossing_now = ffs_have_found && continuous && crosses(agg_q.side, ffs_have_tick, limit_q);

  always_comb begin
    unique case (state_now)
      StateContinuous: state_reject = 1'b0;
      StatePreOpen, StateCall: state_reject = !agg_q.modify && (agg_q.market || agg_q.immediate);
      default: state_reject = 1'b1;
    endcase
  end

  assign post_only_reject = agg_q.post_only && crossing_now;

  // --------------------------------------------------------------------------
  // Self-trade prevention against the head order
  // --------------------------------------------------------------------------

  stp_action_e            stp_action;
  logic        [QtyW-1:0] head_leaves;
  logic                   stp_hit;

  assign head_leaves = order_rdata_i.visible + order_rdata_i.hidden;
  assign stp_hit     = Cfg.EnStp && (agg_q.stp_mode != StpNone) && (agg_q.stp_group != '0) &&
                       (order_rdata_i.stp_group == agg_q.stp_group);

  always_comb begin
    stp_action = StpActNone;
    if (stp_hit) begin
      unique case (agg_q.stp_mode)
        StpCancelAggressor: stp_action = StpActAggressor;
        StpDecrement: stp_action = (ctx_q.remaining >= head_leaves) ? StpActRemove : StpActReduce;
        default: stp_action = StpActRemove;
      endcase
    end
  end

  // Decrement of a larger resting order keeps its place with a smaller total
  logic       [QtyW-1:0] reduce_left;
  logic       [QtyW-1:0] stp_visible;
  logic       [QtyW-1:0] stp_hidden;
  crl_level_t            stp_level;

  assign reduce_left = head_q.visible + head_q.hidden - ctx_q.remaining;
  assign stp_visible = min_qty(head_q.visible, reduce_left);
  assign stp_hidden  = reduce_left - stp_visible;

  always_comb begin
    stp_level         = level_q;
    stp_level.visible = level_q.visible - 48'(head_q.visible) + 48'(stp_visible);
    stp_level.hidden  = level_q.hidden - 48'(head_q.hidden) + 48'(stp_hidden);
  end

  // --------------------------------------------------------------------------
  // Pre-scan sums
  // --------------------------------------------------------------------------

  // Counting goes order by order when self-trade prevention can apply. In
  // every mode but cancel-resting a level's hidden quantity counts only once
  // the whole level has shown no own-group order, and counting stops at the
  // first own-group order. Sums saturate at the needed quantity.
  logic            scan_by_order;
  logic            scan_own;
  logic            scan_own_stop;
  logic            scan_level_end;
  logic [QtyW-1:0] scan_pending;
  logic [    49:0] scan_level_total;
  logic [    49:0] scan_order_total;
  logic [QtyW-1:0] scan_level_sum;
  logic [QtyW-1:0] scan_order_sum;

  assign scan_by_order = Cfg.EnStp && (agg_q.stp_mode != StpNone) && (agg_q.stp_group != '0);
  assign scan_own = order_rdata_i.stp_group == agg_q.stp_group;
  assign scan_own_stop = scan_own && (agg_q.stp_mode != StpCancelResting);
  assign scan_level_end = ctx_q.count == 32'd1;
  assign scan_pending = ctx_q.filled + (scan_own ? '0 : order_rdata_i.hidden);

  assign scan_level_total = 50'(ctx_q.scan_sum) + 50'(level_rdata_i.visible) +
                            50'(level_rdata_i.hidden);

  always_comb begin
    scan_order_total = 50'(ctx_q.scan_sum);
    if (agg_q.stp_mode == StpCancelResting) begin
      if (!scan_own) begin
        scan_order_total = scan_order_total + 50'(order_rdata_i.visible) +
                           50'(order_rdata_i.hidden);
      end
    end else if (!scan_own) begin
      scan_order_total = scan_order_total + 50'(order_rdata_i.visible) +
                         (scan_level_end ? 50'(scan_pending) : 50'd0);
    end
  end

  assign scan_level_sum = (scan_level_total >= 50'(agg_q.needed)) ? agg_q.needed :
                          scan_level_total[QtyW-1:0];
  assign scan_order_sum = (scan_order_total >= 50'(agg_q.needed)) ? agg_q.needed :
                          scan_order_total[QtyW-1:0];

  // --------------------------------------------------------------------------
  // Fill arithmetic
  // --------------------------------------------------------------------------

  logic       [QtyW-1:0] op_remaining;

  logic       [QtyW-1:0] fill_visible;
  logic       [QtyW-1:0] fill_hidden;
  logic                  fill_refill;
  logic                  fill_resting_done;
  logic                  fill_level_empty;
  logic       [QtyW-1:0] fill_remaining;
  crl_level_t            fill_level;

  // Aggressor quantity after the op: a fill, a decrement, or unchanged
  always_comb begin
    unique case (stp_action_q)
      StpActNone: op_remaining = fill_remaining;
      StpActRemove:
      op_remaining = (agg_q.stp_mode == StpDecrement) ?
                                   ctx_q.remaining - (head_q.visible + head_q.hidden) :
                                   ctx_q.remaining;
      default: op_remaining = '0;
    endcase
  end

  // A decrement that uses up the aggressor keeps its remaining quantity in
  // the context, and the next op cancels that amount so the aggressor still
  // gets a final report.
  logic stp_spent;

  assign stp_spent = (stp_action_q == StpActRemove || stp_action_q == StpActReduce) &&
                     op_remaining == '0;

  crl_match_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .remaining_i   (ctx_q.remaining),
      .resting_i     (head_q),
      .level_i       (level_q),
      .next_i        (next_slot_q),
      .fill_qty_i    (fill_qty_q),
      .remove_i      (stp_action_q == StpActRemove),
      .visible_o     (fill_visible),
      .hidden_o      (fill_hidden),
      .refill_o      (fill_refill),
      .resting_done_o(fill_resting_done),
      .level_empty_o (fill_level_empty),
      .remaining_o   (fill_remaining),
      .level_o       (fill_level)
  );

  // --------------------------------------------------------------------------
  // Unlink and reduce arithmetic
  // --------------------------------------------------------------------------

  logic                   unlink_is_head;
  logic                   unlink_is_tail;
  logic                   unlink_empties;
  crl_level_t             unlink_level;
  logic       [ QtyW-1:0] target_leaves;
  logic       [ QtyW-1:0] reduce_visible;
  logic       [ QtyW-1:0] reduce_hidden;
  logic       [SlotW-1:0] target_slot_of_row;

  assign target_slot_of_row = (unlink_mode_q == UnlinkMass) ? ctx_q.cursor_slot : target_slot;
  assign unlink_is_head = unlink_level_q.head == target_slot_of_row;
  assign unlink_is_tail = unlink_level_q.tail == target_slot_of_row;
  assign unlink_empties = unlink_level_q.count == 16'd1;
  assign target_leaves = target_q.visible + target_q.hidden;
  assign reduce_visible = min_qty(target_q.visible, msg_q.quantity);
  assign reduce_hidden = msg_q.quantity - reduce_visible;

  always_comb begin
    unlink_level = unlink_level_q;
    if (unlink_mode_q == UnlinkReduce) begin
      unlink_level.visible = unlink_level_q.visible - 48'(target_q.visible) + 48'(reduce_visible);
      unlink_level.hidden  = unlink_level_q.hidden - 48'(target_q.hidden) + 48'(reduce_hidden);
    end else begin
      unlink_level.count   = unlink_level_q.count - 16'd1;
      unlink_level.visible = unlink_level_q.visible - 48'(target_q.visible);
      unlink_level.hidden  = unlink_level_q.hidden - 48'(target_q.hidden);
      if (unlink_is_head) begin
        unlink_level.head = link_next_q;
      end
      if (unlink_is_tail) begin
        unlink_level.tail = link_prev_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Place arithmetic
  // --------------------------------------------------------------------------

  logic                  place_exists;
  logic       [QtyW-1:0] place_visible;
  logic       [QtyW-1:0] place_hidden;
  crl_level_t            place_level;
  crl_order_t            place_row;

  assign place_exists = own_bits_q[limit_q[TickBits-1:0]];
  assign place_visible = (agg_q.peak != '0) ? min_qty(
      agg_q.peak, ctx_q.remaining
  ) : ctx_q.remaining;
  assign place_hidden = ctx_q.remaining - place_visible;

  always_comb begin
    place_level = level_q;
    if (place_exists) begin
      place_level.tail    = agg_slot;
      place_level.count   = level_q.count + 16'd1;
      place_level.visible = level_q.visible + 48'(place_visible);
      place_level.hidden  = level_q.hidden + 48'(place_hidden);
    end else begin
      place_level.head    = agg_slot;
      place_level.tail    = agg_slot;
      place_level.count   = 16'd1;
      place_level.visible = 48'(place_visible);
      place_level.hidden  = 48'(place_hidden);
    end

    place_row                          = '0;
    place_row.in_use                   = 1'b1;
    place_row.generation               = 16'(agg_q.id[OrderIdW-1:IdSlotBits]);
    place_row.instrument               = msg_q.instrument;
    place_row.side                     = agg_q.side;
    place_row.tick                     = limit_q;
    place_row.price                    = agg_q.price;
    place_row.visible                  = place_visible;
    place_row.hidden                   = place_hidden;
    place_row.peak                     = agg_q.peak;
    place_row.session                  = agg_q.session;
    place_row.stp_group                = agg_q.stp_group;
    place_row.post_only                = agg_q.post_only;
  end

  // --------------------------------------------------------------------------
  // Aggressor of a new order or a modify
  // --------------------------------------------------------------------------

  aggressor_t new_agg;
  aggressor_t modify_agg;

  always_comb begin
    new_agg = '0;
    new_agg.id = issue_i.msg.order_id;
    new_agg.side = issue_i.msg.side;
    new_agg.market = issue_i.msg.ord_type == OrdMarket;
    new_agg.immediate = issue_i.msg.tif != TifDay;
    new_agg.fok = issue_i.msg.tif == TifFok;
    new_agg.prescan = (issue_i.msg.tif == TifFok) || (issue_i.msg.ord_type == OrdMinQty);
    new_agg.needed = (issue_i.msg.tif == TifFok) ? issue_i.msg.quantity : issue_i.msg.aux_qty;
    new_agg.post_only = issue_i.msg.post_only;
    new_agg.stp_group = issue_i.msg.stp_group;
    new_agg.stp_mode = Cfg.EnStp ? issue_i.msg.stp_mode : StpNone;
    new_agg.session = issue_i.msg.session;
    new_agg.tick = issue_i.msg.tick;
    new_agg.price = issue_i.msg.price;
    new_agg.peak = (Cfg.EnIceberg && issue_i.msg.ord_type == OrdIceberg) ? issue_i.msg.aux_qty : '0;

    modify_agg = '0;
    modify_agg.id = msg_q.order_id;
    modify_agg.side = named_row.side;
    modify_agg.post_only = named_row.post_only;
    modify_agg.modify = 1'b1;
    modify_agg.stp_group = named_row.stp_group;
    modify_agg.session = named_row.session;
    modify_agg.tick = msg_q.tick;
    modify_agg.price = msg_q.price;
    modify_agg.peak = named_row.peak;
  end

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
  crl_level_t                                buy_level_q;
  crl_level_t                                sell_level_q;
  crl_order_t                                buy_order_q;
  crl_order_t                                sell_order_q;
  logic       [       SlotW-1:0]             buy_slot_q;
  logic       [       SlotW-1:0]             sell_slot_q;
  logic       [       SlotW-1:0]             buy_next_q;
  logic       [       SlotW-1:0]             sell_next_q;
  logic       [        QtyW-1:0]             buy_leaves_q;
  logic       [        QtyW-1:0]             sell_leaves_q;
  logic       [        QtyW-1:0]             auction_qty_q;

  logic                                      auction_start;
  logic                                      auction_totals;
  logic                                      auction_crossed;
  logic                                      uncross_open;
  bits_t                                     scan_bits;
  logic                                      scan_first;
  logic       [       TickW-1:0]             scan_cursor;
  bits_t                                     scan_mask;
  logic                                      scan_in_range;
  logic       [       TickW-1:0]             uncross_tick;
  logic       [      PriceW-1:0]             uncross_price;
  logic       [            47:0]             level_leaves;
  logic       [        PriceW:0]             div_step_init;

  assign auction_start = Cfg.EnAuction && dyn_read_data_i.state == StateCall &&
                         (msg_q.kind == BkIndicative ||
                          (msg_q.kind == BkState && msg_q.state == StateContinuous));
  assign auction_totals = ctx_q.phase == PhAucTotals;
  assign auction_crossed = bid_found_q && ask_found_q && ask_tick_q <= bid_tick_q;
  assign uncross_tick = ctx_q.auction.best_tick;
  assign uncross_open = bid_found_q && ask_found_q && bid_tick_q >= uncross_tick &&
                        ask_tick_q <= uncross_tick && ctx_q.auction.best_volume != '0;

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

  // Uncross fill between the best bid head and the best ask head, visible
  // quantity first and then the reserve, with no refill
  logic       [QtyW-1:0] volume_left;
  logic                  buy_first;
  logic                  buy_within;
  logic                  sell_within;
  logic       [QtyW-1:0] buy_from_visible;
  logic       [QtyW-1:0] sell_from_visible;
  logic                  buy_done;
  logic                  sell_done;
  crl_order_t            buy_row;
  crl_order_t            sell_row;
  crl_level_t            buy_level;
  crl_level_t            sell_level;

  // The three compares run side by side to keep one compare per stage
  assign buy_first = buy_leaves_q <= sell_leaves_q;
  assign buy_within = 48'(buy_leaves_q) <= ctx_q.auction.best_volume;
  assign sell_within = 48'(sell_leaves_q) <= ctx_q.auction.best_volume;
  assign volume_left = (buy_first && buy_within) ? buy_leaves_q :
                       (!buy_first && sell_within) ? sell_leaves_q :
                       ctx_q.auction.best_volume[QtyW-1:0];
  assign buy_from_visible = min_qty(buy_order_q.visible, auction_qty_q);
  assign sell_from_visible = min_qty(sell_order_q.visible, auction_qty_q);
  assign buy_done = buy_leaves_q == auction_qty_q;
  assign sell_done = sell_leaves_q == auction_qty_q;

  always_comb begin
    buy_row           = buy_order_q;
    buy_row.visible   = buy_order_q.visible - buy_from_visible;
    buy_row.hidden    = buy_order_q.hidden - (auction_qty_q - buy_from_visible);
    buy_row.in_use    = !buy_done;

    sell_row          = sell_order_q;
    sell_row.visible  = sell_order_q.visible - sell_from_visible;
    sell_row.hidden   = sell_order_q.hidden - (auction_qty_q - sell_from_visible);
    sell_row.in_use   = !sell_done;

    buy_level         = buy_level_q;
    buy_level.visible = buy_level_q.visible - 48'(buy_from_visible);
    buy_level.hidden  = buy_level_q.hidden - 48'(auction_qty_q - buy_from_visible);
    if (buy_done) begin
      buy_level.count = buy_level_q.count - 16'd1;
      buy_level.head  = buy_next_q;
    end

    sell_level         = sell_level_q;
    sell_level.visible = sell_level_q.visible - 48'(sell_from_visible);
    sell_level.hidden  = sell_level_q.hidden - 48'(auction_qty_q - sell_from_visible);
    if (sell_done) begin
      sell_level.count = sell_level_q.count - 16'd1;
      sell_level.head  = sell_next_q;
    end
  end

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
  logic              issue_take;
  logic              level_read_next;
  logic              remainder_rests;
  crl_reason_e       remainder_reason;

  assign issue_ready_o = (state_q == StIdle) && !result_stall_i;
  assign issue_take = issue_valid_i && issue_ready_o;
  assign book_idle_o = (state_q == StIdle) && !finish_valid_q;

  assign remainder_rests = !agg_q.market && !agg_q.immediate && !stp_cancel_q;
  assign remainder_reason = stp_cancel_q ? RsnSelfTrade :
                            !agg_q.market ? RsnIocRemainder :
                            (band_active_q && blocked_q) ? RsnBandRemainder :
                            RsnMarketRemainder;

  function automatic state_e first_state(input op_e op);
    unique case (op)
      OpFill:      return StFill0;
      OpCross:     return StCross;
      OpRemainder: return StRemainder;
      OpWalk:      return StWalk0;
      OpMassDone:  return StMassDone;
      OpInstOrder: return StInstOrder0;
      OpInstNext:  return StInstFind;
      OpScanNext:  return StScanFind;
      OpScanOrder: return StScanOrder0;
      OpScanEnd:   return StScanEnd;
      OpAuction:   return StAucRow0;
      default:     return StIdle;
    endcase
  endfunction

  always_comb begin
    state_d                = state_q;
    result_load            = 1'b0;
    result_d               = '0;
    boundary               = 1'b0;
    boundary_op            = OpDone;
    finish_load            = 1'b0;
    finish_park            = 1'b0;
    level_read_next        = 1'b0;

    dyn_read_o             = 1'b0;
    dyn_read_index_o       = msg_q.instrument;
    dyn_write_o            = 1'b0;
    dyn_write_index_o      = msg_q.instrument;
    dyn_write_data_o       = dyn_q;
    order_req_o            = 1'b0;
    order_we_o             = 1'b0;
    order_addr_o           = head_slot_q;
    order_wdata_o          = head_q;
    next_req_o             = 1'b0;
    next_we_o              = 1'b0;
    next_addr_o            = head_slot_q;
    next_wdata_o           = '0;
    prev_req_o             = 1'b0;
    prev_we_o              = 1'b0;
    prev_addr_o            = head_slot_q;
    prev_wdata_o           = '0;
    session_head_read_o    = 1'b0;
    session_head_index_o   = msg_q.session;
    session_next_read_o    = 1'b0;
    session_next_index_o   = ctx_q.cursor_slot;
    level_req_o            = 1'b0;
    level_we_o             = 1'b0;
    level_row_o            = opp_row;
    level_tick_o           = cur_tick_q;
    level_wdata_o          = fill_level;
    bitmap_read_o          = 1'b0;
    bitmap_read_row_o      = opp_row;
    bitmap_write_o         = 1'b0;
    bitmap_write_row_o     = opp_row;
    bitmap_write_data_o    = opp_bits_q;
    ffs_valid_o            = 1'b0;
    ffs_highest_o          = agg_q.side == SideSell;
    ffs_bits_o             = opp_bits_q & beyond(agg_q.side, cur_tick_q);
    auction_valid_o        = 1'b0;

    result_d.instrument    = msg_q.instrument;
    result_d.state         = dyn_q.state;
    result_d.order_session = msg_q.session;

    unique case (state_q)
      StIdle: begin
        if (issue_take) begin
          unique case (issue_i.msg.kind)
            BkNew:                             state_d = StFetch0;
            BkCancel, BkModify:                state_d = StTarget0;
            BkMassSession:                     state_d = StSettle;
            BkMassInstrument:                  state_d = StInstRow;
            BkState, BkRefPrice, BkIndicative: state_d = StDyn0;
            default:                           state_d = StMassDone;
          endcase
        end
      end

      // ----------------------------------------------------------------------
      // Named order
      // ----------------------------------------------------------------------

      StTarget0: begin
        dyn_read_o   = 1'b1;
        order_req_o  = target_in_range;
        order_addr_o = target_slot;
        state_d      = StTarget1;
      end

      StTarget1: begin
        result_d.kind       = ResReject;
        result_d.order_id   = msg_q.order_id;
        result_d.flags.last = 1'b1;
        if (ctx_q.phase == PhMatch) begin
          state_d = StFetch0;
        end else if (named_reason != RsnNone) begin
          result_d.reason = named_reason;
          result_load     = 1'b1;
          boundary        = 1'b1;
        end else if (msg_q.kind == BkCancel) begin
          state_d = StUnlink0;
        end else if (dyn_read_data_i.state == StateClosed ||
                     dyn_read_data_i.state == StateHalted) begin
          result_d.reason = RsnStateForbids;
          result_load     = 1'b1;
          boundary        = 1'b1;
        end else if (msg_q.tick == named_row.tick && msg_q.quantity <= named_leaves) begin
          state_d = StUnlink0;
        end else begin
          state_d = StFetch0;
        end
      end

      // ----------------------------------------------------------------------
      // Order prologue: instrument state, both bitmap rows, best opposite
      // ----------------------------------------------------------------------

      StFetch0: begin
        dyn_read_o        = 1'b1;
        bitmap_read_o     = 1'b1;
        bitmap_read_row_o = opp_row;
        state_d           = StFetch1;
      end

      StFetch1: begin
        ffs_valid_o       = 1'b1;
        ffs_bits_o        = bitmap_read_data_i;
        bitmap_read_o     = 1'b1;
        bitmap_read_row_o = own_row;
        state_d           = StFetch2;
      end

      StFetch2: begin
        state_d = StFetch3;
      end

      StFetch3: begin
        if (ffs_have) begin
          result_d.kind       = ResReject;
          result_d.order_id   = agg_q.id;
          result_d.flags.last = 1'b1;
          result_d.pool_op    = agg_q.modify ? PoolNone : PoolFree;
          if (ctx_q.phase == PhStart && (state_reject || band_reject_q || post_only_reject)) begin
            result_d.reason = state_reject ? RsnStateForbids :
                              band_reject_q ? RsnPriceBand : RsnPostOnlyCross;
            result_load = 1'b1;
            boundary = 1'b1;
          end else if (ctx_q.phase == PhStart && agg_q.modify) begin
            state_d = StUnlink0;
          end else if (stp_cancel_q) begin
            state_d = StRemainder;
          end else if (ctx_q.phase == PhStart && agg_q.prescan && continuous) begin
            state_d = crossing_now ? StScanFind : StScanEnd;
          end else if (ctx_q.phase == PhScan) begin
            state_d = ctx_q.flags[FlagScanStop]  ? StScanEnd :
                      ctx_q.flags[FlagScanQueue] ? StScanOrder0 : StScanFind;
          end else if (crossing_now) begin
            level_req_o  = 1'b1;
            level_row_o  = opp_row;
            level_tick_o = ffs_have_tick;
            state_d      = StFetch4;
          end else begin
            state_d = StRemainder;
          end
        end
      end

      StFetch4: begin
        state_d = StFill0;
      end

      StCross: begin
        if (crossing_q) begin
          level_req_o  = 1'b1;
          level_row_o  = opp_row;
          level_tick_o = best_tick_q;
          state_d      = StFetch4;
        end else begin
          state_d = StRemainder;
        end
      end

      // ----------------------------------------------------------------------
      // Fill against the head of the best opposite level
      // ----------------------------------------------------------------------

      StFill0: begin
        order_req_o  = 1'b1;
        order_addr_o = head_slot_q;
        next_req_o   = 1'b1;
        next_addr_o  = head_slot_q;
        ffs_valid_o  = 1'b1;
        state_d      = StFill1;
      end

      StFill1: begin
        state_d = (stp_action == StpActAggressor) ? StRemainder : StFill2;
      end

      StFill2: begin
        order_req_o           = 1'b1;
        order_we_o            = 1'b1;
        order_addr_o          = head_slot_q;
        order_wdata_o         = head_q;
        order_wdata_o.visible = fill_visible;
        order_wdata_o.hidden  = fill_hidden;
        order_wdata_o.in_use  = !fill_resting_done;
        if (stp_action_q == StpActReduce) begin
          order_wdata_o.visible = stp_visible;
          order_wdata_o.hidden  = stp_hidden;
          order_wdata_o.in_use  = 1'b1;
        end

        if (fill_refill && level_q.count != 16'd1) begin
          next_req_o   = 1'b1;
          next_we_o    = 1'b1;
          next_addr_o  = level_q.tail;
          next_wdata_o = head_slot_q;
          prev_req_o   = 1'b1;
          prev_we_o    = 1'b1;
          prev_addr_o  = head_slot_q;
          prev_wdata_o = level_q.tail;
        end

        if (stp_action_q == StpActReduce) begin
          level_req_o   = 1'b1;
          level_we_o    = 1'b1;
          level_tick_o  = cur_tick_q;
          level_wdata_o = stp_level;
        end else if (!fill_level_empty) begin
          level_req_o   = 1'b1;
          level_we_o    = 1'b1;
          level_tick_o  = cur_tick_q;
          level_wdata_o = fill_level;
        end else begin
          bitmap_write_o      = 1'b1;
          bitmap_write_data_o = opp_bits_q & ~tick_bit(cur_tick_q);
          if (op_remaining != '0 && !stp_both_q && ffs_valid_i && ffs_found_i && crosses(
                  agg_q.side, ffs_index_i, limit_q
              )) begin
            level_req_o     = 1'b1;
            level_tick_o    = ffs_index_i;
            level_read_next = 1'b1;
          end
        end

        dyn_write_o                   = 1'b1;
        dyn_write_data_o.book_changed = 1'b1;
        dyn_write_data_o.last_price   = head_q.price;

        result_load                   = 1'b1;
        result_d.kind                 = ResFill;
        result_d.order_id             = {head_q.generation[GenBits-1:0], IdSlotBits'(head_slot_q)};
        result_d.order_session        = head_q.session;
        result_d.contra_id            = agg_q.id;
        result_d.contra_session       = agg_q.session;
        result_d.price                = head_q.price;
        result_d.quantity             = fill_qty_q;
        result_d.leaves               = fill_visible + fill_hidden;
        result_d.contra_leaves        = fill_remaining;
        result_d.display              = fill_visible;
        result_d.flags.side           = head_q.side;
        result_d.flags.was_resting    = 1'b1;
        result_d.flags.refill         = fill_refill;
        result_d.flags.aggressor_done = fill_remaining == '0;
        result_d.flags.last           = fill_remaining == '0;
        result_d.pool_op              = fill_resting_done ? PoolUnlinkFree : PoolNone;
        result_d.free_contra          = fill_remaining == '0;

        // Self-trade outcomes replace the fill record
        if (stp_action_q != StpActNone) begin
          result_d.kind                 = (stp_action_q == StpActReduce) ? ResReduce : ResCancel;
          result_d.reason               = RsnSelfTrade;
          result_d.price                = head_q.price;
          result_d.flags.refill         = 1'b0;
          result_d.flags.aggressor_done = 1'b0;
          result_d.flags.last           = 1'b0;
          result_d.free_contra          = 1'b0;
          result_d.contra_id            = '0;
          result_d.contra_session       = '0;
          result_d.contra_leaves        = '0;
          if (stp_action_q == StpActReduce) begin
            result_d.quantity = ctx_q.remaining;
            result_d.leaves   = reduce_left;
            result_d.display  = stp_visible;
            result_d.pool_op  = PoolNone;
          end else begin
            result_d.quantity = head_q.visible + head_q.hidden;
            result_d.leaves   = '0;
            result_d.display  = head_q.visible;
            result_d.pool_op  = PoolUnlinkFree;
          end
        end
        state_d = StFill3;
      end

      StFill3: begin
        // A modified order that fills completely leaves the book here
        if (agg_q.modify && ctx_q.remaining == '0) begin
          order_req_o          = 1'b1;
          order_we_o           = 1'b1;
          order_addr_o         = agg_slot;
          order_wdata_o        = target_q;
          order_wdata_o.in_use = 1'b0;
        end
        if (ctx_q.remaining == '0) begin
          boundary = 1'b1;
        end else if (stp_cancel_q) begin
          boundary    = 1'b1;
          boundary_op = OpRemainder;
        end else if (!level_empty_q || level_loaded_q) begin
          boundary    = 1'b1;
          boundary_op = OpFill;
        end else begin
          state_d = StLevelWait;
        end
      end

      StLevelWait: begin
        if (ffs_have) begin
          if (ffs_have_found && crosses(agg_q.side, ffs_have_tick, limit_q)) begin
            level_req_o  = 1'b1;
            level_tick_o = ffs_have_tick;
            state_d      = StLevelData;
          end else begin
            boundary    = 1'b1;
            boundary_op = OpRemainder;
          end
        end
      end

      StLevelData: begin
        boundary    = 1'b1;
        boundary_op = OpFill;
      end

      // ----------------------------------------------------------------------
      // Remainder: rest it or cancel it
      // ----------------------------------------------------------------------

      StRemainder: begin
        if (remainder_rests) begin
          state_d = StPlace0;
        end else begin
          result_load            = 1'b1;
          result_d.kind          = ResCancel;
          result_d.reason        = remainder_reason;
          result_d.order_id      = agg_q.id;
          result_d.order_session = agg_q.session;
          result_d.price         = agg_q.price;
          result_d.quantity      = ctx_q.remaining;
          result_d.flags.side    = agg_q.side;
          result_d.flags.last    = 1'b1;
          result_d.pool_op       = PoolFree;
          boundary               = 1'b1;
        end
      end

      StPlace0: begin
        level_req_o  = 1'b1;
        level_row_o  = own_row;
        level_tick_o = limit_q;
        state_d      = StPlace1;
      end

      StPlace1: begin
        state_d = StPlace2;
      end

      StPlace2: begin
        order_req_o   = 1'b1;
        order_we_o    = 1'b1;
        order_addr_o  = agg_slot;
        order_wdata_o = place_row;
        if (place_exists) begin
          next_req_o   = 1'b1;
          next_we_o    = 1'b1;
          next_addr_o  = level_q.tail;
          next_wdata_o = agg_slot;
          prev_req_o   = 1'b1;
          prev_we_o    = 1'b1;
          prev_addr_o  = agg_slot;
          prev_wdata_o = level_q.tail;
        end else begin
          bitmap_write_o      = 1'b1;
          bitmap_write_row_o  = own_row;
          bitmap_write_data_o = own_bits_q | tick_bit(limit_q);
        end
        level_req_o                   = 1'b1;
        level_we_o                    = 1'b1;
        level_row_o                   = own_row;
        level_tick_o                  = limit_q;
        level_wdata_o                 = place_level;

        dyn_write_o                   = 1'b1;
        dyn_write_data_o.book_changed = 1'b1;

        result_load                   = 1'b1;
        result_d.kind                 = ResPlace;
        result_d.order_id             = agg_q.id;
        result_d.order_session        = agg_q.session;
        result_d.price                = agg_q.price;
        result_d.leaves               = ctx_q.remaining;
        result_d.display              = place_visible;
        result_d.flags.side           = agg_q.side;
        result_d.flags.last           = 1'b1;
        result_d.pool_op              = agg_q.modify ? PoolNone : PoolLink;
        state_d                       = StPlace3;
      end

      StPlace3: begin
        boundary = 1'b1;
      end

      // ----------------------------------------------------------------------
      // Unlink a named or walked order: cancel, move, reduce
      // ----------------------------------------------------------------------

      StUnlink0: begin
        level_req_o       = 1'b1;
        level_row_o       = target_row;
        level_tick_o      = target_q.tick;
        next_req_o        = 1'b1;
        next_addr_o       = target_slot_of_row;
        prev_req_o        = 1'b1;
        prev_addr_o       = target_slot_of_row;
        bitmap_read_o     = 1'b1;
        bitmap_read_row_o = target_row;
        state_d           = StUnlink1;
      end

      StUnlink1: begin
        state_d = StUnlink2;
      end

      StUnlink2: begin
        order_req_o = 1'b1;
        order_we_o = 1'b1;
        order_addr_o = target_slot_of_row;
        order_wdata_o = target_q;
        level_row_o = target_row;
        level_tick_o = target_q.tick;
        level_wdata_o = unlink_level;
        bitmap_write_row_o = target_row;
        bitmap_write_data_o = own_bits_q & ~tick_bit(target_q.tick);

        result_load = 1'b1;
        result_d.order_id      = (unlink_mode_q == UnlinkMass) ?
                                 {target_q.generation[GenBits-1:0],
                                  IdSlotBits'(ctx_q.cursor_slot)} : msg_q.order_id;
        result_d.instrument = target_q.instrument;
        result_d.order_session = target_q.session;
        result_d.price = target_q.price;
        result_d.flags.side = target_q.side;
        result_d.flags.was_resting = 1'b1;

        if (unlink_mode_q == UnlinkReduce) begin
          order_wdata_o.visible = reduce_visible;
          order_wdata_o.hidden  = reduce_hidden;
          level_req_o           = 1'b1;
          level_we_o            = 1'b1;
          result_d.kind         = ResReduce;
          result_d.quantity     = target_leaves - msg_q.quantity;
          result_d.leaves       = msg_q.quantity;
          result_d.display      = reduce_visible;
          result_d.flags.last   = 1'b1;
        end else begin
          order_req_o = unlink_mode_q != UnlinkMove;
          order_wdata_o.in_use = 1'b0;
          if (unlink_empties) begin
            bitmap_write_o = 1'b1;
          end else begin
            level_req_o = 1'b1;
            level_we_o  = 1'b1;
            if (!unlink_is_head && !unlink_is_tail) begin
              next_req_o   = 1'b1;
              next_we_o    = 1'b1;
              next_addr_o  = link_prev_q;
              next_wdata_o = link_next_q;
              prev_req_o   = 1'b1;
              prev_we_o    = 1'b1;
              prev_addr_o  = link_next_q;
              prev_wdata_o = link_prev_q;
            end
          end
          result_d.quantity = target_leaves;
          result_d.display  = target_q.visible;
          if (unlink_mode_q == UnlinkMove) begin
            result_d.kind = ResUnlink;
          end else begin
            result_d.kind       = ResCancel;
            result_d.reason     = (unlink_mode_q == UnlinkMass) ? mass_reason : RsnRequested;
            result_d.pool_op    = PoolUnlinkFree;
            result_d.flags.last = unlink_mode_q == UnlinkCancel;
          end
        end

        if (unlink_mode_q != UnlinkMass) begin
          dyn_write_o                   = 1'b1;
          dyn_write_data_o.book_changed = 1'b1;
        end
        state_d = StUnlink3;
      end

      StUnlink3: begin
        boundary = 1'b1;
        unique case (unlink_mode_q)
          UnlinkMove: boundary_op = OpCross;
          UnlinkMass: begin
            if (walk_instrument_q) begin
              boundary_op = (walk_left_q != 16'd1) ? OpInstOrder : OpInstNext;
            end else begin
              boundary_op = walk_next_valid_q ? OpWalk : OpMassDone;
            end
          end
          default:    boundary_op = OpDone;
        endcase
      end

      // ----------------------------------------------------------------------
      // Session mass cancel
      // ----------------------------------------------------------------------

      StSettle: begin
        if (settle_q == PoolSettleCycles) begin
          state_d = StWalkHead;
        end
      end

      StWalkHead: begin
        session_head_read_o = 1'b1;
        state_d             = StWalkHeadData;
      end

      StWalkHeadData: begin
        boundary    = 1'b1;
        boundary_op = session_head_valid_i ? OpWalk : OpMassDone;
      end

      StWalk0: begin
        order_req_o          = 1'b1;
        order_addr_o         = ctx_q.cursor_slot;
        session_next_read_o  = 1'b1;
        session_next_index_o = ctx_q.cursor_slot;
        state_d              = StWalk1;
      end

      StWalk1: begin
        state_d = StUnlink0;
      end

      // ----------------------------------------------------------------------
      // Pre-scan of reachable quantity for FOK and minimum quantity
      // ----------------------------------------------------------------------

      StScanFind: begin
        ffs_valid_o = 1'b1;
        ffs_bits_o = scan_first_q ? opp_bits_q : opp_bits_q & beyond(agg_q.side, ctx_q.cursor_tick);
        state_d = StScanLevel;
      end

      StScanLevel: begin
        if (ffs_have) begin
          if (ffs_have_found && crosses(agg_q.side, ffs_have_tick, limit_q)) begin
            level_req_o  = 1'b1;
            level_row_o  = opp_row;
            level_tick_o = ffs_have_tick;
            state_d      = StScanData;
          end else begin
            boundary    = 1'b1;
            boundary_op = OpScanEnd;
          end
        end
      end

      StScanData: begin
        if (scan_by_order) begin
          state_d = StScanOrder0;
        end else begin
          result_load            = 1'b1;
          result_d.kind          = ResStep;
          result_d.order_id      = agg_q.id;
          result_d.order_session = agg_q.session;
          result_d.quantity      = scan_level_sum;
          boundary               = 1'b1;
          boundary_op            = (scan_level_sum == agg_q.needed) ? OpCross : OpScanNext;
        end
      end

      StScanOrder0: begin
        order_req_o  = 1'b1;
        order_addr_o = ctx_q.cursor_slot;
        next_req_o   = 1'b1;
        next_addr_o  = ctx_q.cursor_slot;
        state_d      = StScanOrder1;
      end

      StScanOrder1: begin
        result_load            = 1'b1;
        result_d.kind          = ResStep;
        result_d.order_id      = agg_q.id;
        result_d.order_session = agg_q.session;
        result_d.quantity      = scan_order_sum;
        boundary               = 1'b1;
        if (scan_order_sum == agg_q.needed) begin
          boundary_op = OpCross;
        end else if (scan_own_stop) begin
          boundary_op = OpScanEnd;
        end else if (ctx_q.count != 32'd1) begin
          boundary_op = OpScanOrder;
        end else begin
          boundary_op = OpScanNext;
        end
      end

      StScanEnd: begin
        result_load            = 1'b1;
        result_d.kind          = ResReject;
        result_d.reason        = agg_q.fok ? RsnFokUnfilled : RsnMinQtyUnmet;
        result_d.order_id      = agg_q.id;
        result_d.order_session = agg_q.session;
        result_d.flags.last    = 1'b1;
        result_d.pool_op       = PoolFree;
        boundary               = 1'b1;
      end

      // ----------------------------------------------------------------------
      // Instrument mass cancel: bitmap, then each level queue, buys first
      // ----------------------------------------------------------------------

      StInstRow: begin
        bitmap_read_o     = 1'b1;
        bitmap_read_row_o = walk_row;
        state_d           = StInstBits;
      end

      StInstBits: begin
        state_d = StInstFind;
      end

      StInstFind: begin
        ffs_valid_o   = 1'b1;
        ffs_highest_o = 1'b0;
        ffs_bits_o    = walk_first_q ? own_bits_q : own_bits_q & beyond(SideBuy, walk_tick_q);
        state_d       = StInstLevel;
      end

      StInstLevel: begin
        if (ffs_have) begin
          if (ffs_have_found) begin
            level_req_o  = 1'b1;
            level_row_o  = walk_row;
            level_tick_o = ffs_have_tick;
            state_d      = StInstOrder0;
          end else if (walk_side_q == SideBuy) begin
            state_d = StInstRow;
          end else begin
            boundary    = 1'b1;
            boundary_op = OpMassDone;
          end
        end
      end

      StInstOrder0: begin
        order_req_o  = 1'b1;
        order_addr_o = walk_level_loaded_q ? ctx_q.cursor_slot : level_rdata_i.head;
        next_req_o   = 1'b1;
        next_addr_o  = walk_level_loaded_q ? ctx_q.cursor_slot : level_rdata_i.head;
        state_d      = StInstOrder1;
      end

      StInstOrder1: begin
        if (walk_all_sessions || order_rdata_i.session == msg_q.session) begin
          if (!result_stall_i) begin
            state_d = StUnlink0;
          end
        end else if (walk_left_q != 16'd1) begin
          state_d = StInstOrder0;
        end else begin
          state_d = StInstFind;
        end
      end

      StMassDone: begin
        result_load         = 1'b1;
        result_d.kind       = ResMassDone;
        result_d.quantity   = ctx_q.count;
        result_d.flags.last = 1'b1;
        boundary            = 1'b1;
      end

      // ----------------------------------------------------------------------
      // Trading state and reference price
      // ----------------------------------------------------------------------

      StDyn0: begin
        dyn_read_o = 1'b1;
        state_d    = StDyn1;
      end

      StDyn1: begin
        result_d.flags.last = 1'b1;
        if (auction_start) begin
          state_d = StAucRow0;
        end else if (msg_q.kind == BkIndicative) begin
          result_load   = 1'b1;
          result_d.kind = ResNone;
          boundary      = 1'b1;
        end else begin
          dyn_write_o      = 1'b1;
          dyn_write_data_o = dyn_read_data_i;
          result_load      = 1'b1;
          if (msg_q.kind == BkState) begin
            dyn_write_data_o.state = msg_q.state;
            result_d.kind          = ResState;
            result_d.state         = msg_q.state;
          end else begin
            dyn_write_data_o.ref_valid = 1'b1;
            dyn_write_data_o.ref_tick  = msg_q.tick;
            dyn_write_data_o.ref_price = msg_q.price;
            result_d.kind              = ResAdminAck;
            result_d.price             = msg_q.price;
          end
          boundary = 1'b1;
        end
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
        result_d.flags.last = 1'b1;
        unique case (ctx_q.phase)
          PhAucFill: state_d = uncross_open ? StAucFill0 : StAucFinal;
          PhAucTotals, PhAucEval: state_d = StAucQuery;
          default: begin
            if (auction_crossed) begin
              state_d = StAucQuery;
            end else if (msg_q.kind == BkIndicative) begin
              result_load   = 1'b1;
              result_d.kind = ResIndicative;
              boundary      = 1'b1;
            end else begin
              state_d = StAucFinal;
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
            state_d = StAucFinal;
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
        result_load       = 1'b1;
        result_d.price    = uncross_price;
        result_d.quantity = ctx_q.auction.best_volume[QtyW-1:0];
        result_d.leaves   = ctx_q.auction.best_imbalance[QtyW-1:0];
        result_d.display  = ctx_q.auction.best_imbalance[QtyW-1:0];
        boundary          = 1'b1;
        if (msg_q.kind == BkIndicative) begin
          result_d.kind       = ResIndicative;
          result_d.flags.last = 1'b1;
        end else begin
          result_d.kind = ResStep;
          boundary_op   = OpAuction;
        end
      end

      // ----------------------------------------------------------------------
      // Uncross fill between the best bid and best ask heads
      // ----------------------------------------------------------------------

      StAucFill0: begin
        level_req_o  = 1'b1;
        level_row_o  = {msg_q.instrument, SideBuy};
        level_tick_o = bid_tick_q;
        state_d      = StAucFill1;
      end

      StAucFill1: begin
        level_req_o  = 1'b1;
        level_row_o  = {msg_q.instrument, SideSell};
        level_tick_o = ask_tick_q;
        order_req_o  = 1'b1;
        order_addr_o = level_rdata_i.head;
        next_req_o   = 1'b1;
        next_addr_o  = level_rdata_i.head;
        state_d      = StAucFill2;
      end

      StAucFill2: begin
        order_req_o  = 1'b1;
        order_addr_o = level_rdata_i.head;
        next_req_o   = 1'b1;
        next_addr_o  = level_rdata_i.head;
        state_d      = StAucFill3;
      end

      StAucFill3: begin
        state_d = StAucFill4;
      end

      StAucFill4: begin
        state_d = StAucFill5;
      end

      StAucFill5: begin
        order_req_o   = 1'b1;
        order_we_o    = 1'b1;
        order_addr_o  = buy_slot_q;
        order_wdata_o = buy_row;
        if (buy_done && buy_level_q.count == 16'd1) begin
          bitmap_write_o      = 1'b1;
          bitmap_write_row_o  = {msg_q.instrument, SideBuy};
          bitmap_write_data_o = own_bits_q & ~tick_bit(bid_tick_q);
        end else begin
          level_req_o   = 1'b1;
          level_we_o    = 1'b1;
          level_row_o   = {msg_q.instrument, SideBuy};
          level_tick_o  = bid_tick_q;
          level_wdata_o = buy_level;
        end
        state_d = StAucFill6;
      end

      StAucFill6: begin
        order_req_o   = 1'b1;
        order_we_o    = 1'b1;
        order_addr_o  = sell_slot_q;
        order_wdata_o = sell_row;
        if (sell_done && sell_level_q.count == 16'd1) begin
          bitmap_write_o      = 1'b1;
          bitmap_write_row_o  = {msg_q.instrument, SideSell};
          bitmap_write_data_o = opp_bits_q & ~tick_bit(ask_tick_q);
        end else begin
          level_req_o   = 1'b1;
          level_we_o    = 1'b1;
          level_row_o   = {msg_q.instrument, SideSell};
          level_tick_o  = ask_tick_q;
          level_wdata_o = sell_level;
        end

        result_load             = 1'b1;
        result_d.kind           = ResAuctionFill;
        result_d.order_id       = {buy_order_q.generation[GenBits-1:0], IdSlotBits'(buy_slot_q)};
        result_d.order_session  = buy_order_q.session;
        result_d.contra_id      = {sell_order_q.generation[GenBits-1:0], IdSlotBits'(sell_slot_q)};
        result_d.contra_session = sell_order_q.session;
        result_d.price          = ctx_q.scan_sum;
        result_d.quantity       = auction_qty_q;
        result_d.leaves         = buy_leaves_q - auction_qty_q;
        result_d.contra_leaves  = sell_leaves_q - auction_qty_q;
        result_d.display        = buy_row.visible;
        result_d.flags.side     = SideBuy;
        result_d.pool_op        = buy_done ? PoolUnlinkFree : PoolNone;
        result_d.free_contra    = sell_done;
        boundary                = 1'b1;
        boundary_op             = OpAuction;
      end

      StAucFinal: begin
        dyn_write_o            = 1'b1;
        dyn_write_data_o.state = msg_q.state;
        if (ctx_q.phase == PhAucFill) begin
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
        boundary_op = next_op_q;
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
        state_d = first_state(boundary_op);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------

  assign ops_total = (ops_q == 2'd2) ? 2'd2 : ops_q + 2'(result_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      ops_q          <= '0;
      next_op_q      <= OpDone;
      result_valid_q <= 1'b0;
      finish_valid_q <= 1'b0;
      ffs_done_q     <= 1'b0;
      settle_q       <= '0;
    end else begin
      state_q        <= state_d;
      result_valid_q <= result_load;
      finish_valid_q <= finish_load;

      if (issue_take) begin
        ops_q <= '0;
      end else begin
        ops_q <= ops_total;
      end

      if (boundary) begin
        next_op_q <= boundary_op;
      end

      if (ffs_valid_o) begin
        ffs_done_q <= 1'b0;
      end else if (ffs_valid_i) begin
        ffs_done_q <= 1'b1;
      end

      if (state_q == StSettle) begin
        settle_q <= settle_q + 1'b1;
      end else begin
        settle_q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Op state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      msg_q               <= '0;
      agg_q               <= '0;
      ctx_q               <= '0;
      dyn_q               <= '0;
      stp_cancel_q        <= 1'b0;
      stp_action_q        <= StpActNone;
      stp_both_q          <= 1'b0;
      scan_first_q        <= 1'b0;
      band_active_q       <= 1'b0;
      band_reject_q       <= 1'b0;
      blocked_q           <= 1'b0;
      crossing_q          <= 1'b0;
      level_empty_q       <= 1'b0;
      level_loaded_q      <= 1'b0;
      ffs_found_q         <= 1'b0;
      unlink_mode_q       <= UnlinkCancel;
      walk_instrument_q   <= 1'b0;
      walk_side_q         <= SideBuy;
      walk_first_q        <= 1'b0;
      walk_level_loaded_q <= 1'b0;
      walk_next_valid_q   <= 1'b0;
      walk_next_q         <= '0;
      walk_left_q         <= '0;
      walk_tick_q         <= '0;
      bid_found_q         <= 1'b0;
      ask_found_q         <= 1'b0;
      scan_second_q       <= 1'b0;
      two_points_q        <= 1'b0;
      near_low_q          <= 1'b0;
      div_count_q         <= '0;
    end else begin
      if (result_load && msg_q.kind != BkState && msg_q.kind != BkIndicative) begin
        ctx_q.phase <= PhMatch;
        if (result_d.kind == ResStep && boundary_op != OpCross) begin
          ctx_q.phase <= PhScan;
        end
      end

      if (ffs_valid_i) begin
        ffs_found_q <= ffs_found_i;
      end

      unique case (state_q)
        StIdle: begin
          if (issue_take) begin
            msg_q <= issue_i.msg;
            agg_q <= new_agg;
            if (issue_i.resume) begin
              ctx_q <= issue_i.ctx;
            end else begin
              ctx_q           <= '0;
              ctx_q.phase     <= PhStart;
              ctx_q.remaining <= issue_i.msg.quantity;
            end
            walk_instrument_q   <= issue_i.msg.kind == BkMassInstrument;
            stp_cancel_q        <= issue_i.resume && issue_i.ctx.flags[FlagStpCancel];
            scan_first_q        <= !issue_i.resume;
            walk_side_q         <= SideBuy;
            walk_first_q        <= 1'b1;
            walk_level_loaded_q <= 1'b0;
          end
        end

        StTarget1: begin
          dyn_q <= dyn_read_data_i;
          if (msg_q.kind == BkModify) begin
            agg_q <= modify_agg;
          end
          if (msg_q.kind == BkCancel) begin
            unlink_mode_q <= UnlinkCancel;
          end else if (msg_q.tick == named_row.tick && msg_q.quantity <= named_leaves) begin
            unlink_mode_q <= UnlinkReduce;
          end else begin
            unlink_mode_q <= UnlinkMove;
          end
        end

        StFetch1: begin
          dyn_q         <= dyn_read_data_i;
          band_active_q <= band_active;
          band_reject_q <= band_reject;
        end

        StFetch3: begin
          blocked_q  <= ffs_have_found && !crosses(agg_q.side, ffs_have_tick, limit_q);
          crossing_q <= crossing_now;
        end

        StFill1: begin
          stp_action_q <= stp_action;
          stp_both_q   <= stp_hit && agg_q.stp_mode == StpCancelBoth;
          if (stp_action == StpActAggressor) begin
            stp_cancel_q <= 1'b1;
          end
        end

        StFill2: begin
          if (!stp_spent) begin
            ctx_q.remaining <= op_remaining;
          end
          if (stp_action_q == StpActNone) begin
            ctx_q.filled <= ctx_q.filled + fill_qty_q;
          end
          if (stp_both_q || stp_spent) begin
            stp_cancel_q               <= 1'b1;
            ctx_q.flags[FlagStpCancel] <= 1'b1;
          end
          level_empty_q  <= fill_level_empty;
          level_loaded_q <= level_read_next;
          if (fill_level_empty && ffs_valid_i) begin
            blocked_q <= ffs_found_i && !crosses(agg_q.side, ffs_index_i, limit_q);
          end
        end

        StLevelWait: begin
          blocked_q <= ffs_have_found && !crosses(agg_q.side, ffs_have_tick, limit_q);
        end

        StUnlink2: begin
          if (unlink_mode_q == UnlinkMass) begin
            ctx_q.count <= ctx_q.count + 1'b1;
          end
        end

        StUnlink3: begin
          if (unlink_mode_q == UnlinkMass) begin
            ctx_q.cursor_slot <= walk_next_q;
            walk_left_q       <= walk_left_q - 16'd1;
          end
        end

        StWalkHeadData: begin
          ctx_q.cursor_slot <= session_head_i;
        end

        StScanLevel: begin
          scan_first_q <= 1'b0;
          if (ffs_have) begin
            ctx_q.cursor_tick <= ffs_have_tick;
          end
        end

        StScanData: begin
          ctx_q.scan_sum    <= scan_level_sum;
          ctx_q.cursor_slot <= level_rdata_i.head;
          ctx_q.count       <= 32'(level_rdata_i.count);
          ctx_q.filled      <= '0;
          if (scan_by_order) begin
            ctx_q.flags[FlagScanQueue] <= 1'b1;
            ctx_q.scan_sum             <= ctx_q.scan_sum;
          end
        end

        StScanOrder1: begin
          ctx_q.scan_sum    <= scan_order_sum;
          ctx_q.filled      <= scan_pending;
          ctx_q.cursor_slot <= next_rdata_i;
          ctx_q.count       <= ctx_q.count - 32'd1;
          if (scan_level_end) begin
            ctx_q.flags[FlagScanQueue] <= 1'b0;
          end
          if (scan_own_stop) begin
            ctx_q.flags[FlagScanStop] <= 1'b1;
          end
        end

        StInstLevel: begin
          if (ffs_have) begin
            walk_tick_q         <= ffs_have_tick;
            walk_first_q        <= 1'b0;
            walk_level_loaded_q <= 1'b0;
            if (!ffs_have_found) begin
              walk_side_q  <= SideSell;
              walk_first_q <= 1'b1;
            end
          end
        end

        StInstOrder0: begin
          if (!walk_level_loaded_q) begin
            ctx_q.cursor_slot   <= level_rdata_i.head;
            walk_left_q         <= level_rdata_i.count;
            walk_level_loaded_q <= 1'b1;
          end
        end

        StInstOrder1: begin
          walk_next_q   <= next_rdata_i;
          unlink_mode_q <= UnlinkMass;
          if (!(walk_all_sessions || order_rdata_i.session == msg_q.session)) begin
            ctx_q.cursor_slot <= next_rdata_i;
            walk_left_q       <= walk_left_q - 16'd1;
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

        StAucPriceDone: begin
          if (msg_q.kind == BkState) begin
            ctx_q.phase    <= PhAucFill;
            ctx_q.scan_sum <= uncross_price;
          end
        end

        StAucFill6: begin
          ctx_q.auction.best_volume <= ctx_q.auction.best_volume - 48'(auction_qty_q);
        end

        StWalk1: begin
          walk_next_valid_q <= session_next_valid_i;
          walk_next_q       <= session_next_i;
          unlink_mode_q     <= UnlinkMass;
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

    if (finish_load) begin
      finish_q.rob_index <= msg_q.rob_index;
      finish_q.park      <= finish_park;
      finish_q.ctx       <= ctx_q;
    end

    if (ffs_valid_i) begin
      ffs_tick_q <= ffs_index_i;
    end

    unique case (state_q)
      StTarget1: begin
        target_q <= named_row;
      end

      StFetch1: begin
        opp_bits_q <= bitmap_read_data_i;
        limit_q    <= agg_q.market ? market_limit : agg_q.tick;
      end

      StFetch2: begin
        own_bits_q <= bitmap_read_data_i;
      end

      StFetch3: begin
        best_tick_q <= ffs_have_tick;
        cur_tick_q  <= ffs_have_tick;
      end

      StCross: begin
        cur_tick_q <= best_tick_q;
      end

      StFetch4: begin
        level_q     <= level_rdata_i;
        head_slot_q <= level_rdata_i.head;
      end

      StFill1: begin
        head_q      <= order_rdata_i;
        next_slot_q <= next_rdata_i;
        fill_qty_q  <= min_qty(ctx_q.remaining, order_rdata_i.visible);
        if (stp_action == StpActRemove) begin
          fill_qty_q <= order_rdata_i.visible;
        end else if (stp_action == StpActReduce) begin
          fill_qty_q <= '0;
        end
      end

      StFill2: begin
        if (stp_action_q == StpActReduce) begin
          level_q <= stp_level;
        end else if (fill_level_empty) begin
          opp_bits_q <= opp_bits_q & ~tick_bit(cur_tick_q);
        end else begin
          level_q     <= fill_level;
          head_slot_q <= fill_level.head;
        end
        if (level_read_next) begin
          cur_tick_q <= ffs_index_i;
        end
      end

      StFill3: begin
        if (level_loaded_q) begin
          level_q     <= level_rdata_i;
          head_slot_q <= level_rdata_i.head;
        end
      end

      StLevelWait: begin
        cur_tick_q <= ffs_have_tick;
      end

      StLevelData: begin
        level_q     <= level_rdata_i;
        head_slot_q <= level_rdata_i.head;
      end

      StPlace1: begin
        level_q <= level_rdata_i;
      end

      StUnlink1: begin
        unlink_level_q <= level_rdata_i;
        link_next_q    <= next_rdata_i;
        link_prev_q    <= prev_rdata_i;
        own_bits_q     <= bitmap_read_data_i;
      end

      StUnlink2: begin
        if (unlink_mode_q != UnlinkReduce && unlink_empties) begin
          own_bits_q <= own_bits_q & ~tick_bit(target_q.tick);
        end
      end

      StInstBits: begin
        own_bits_q <= bitmap_read_data_i;
      end

      StInstOrder1: begin
        target_q <= order_rdata_i;
      end

      StWalk1: begin
        target_q <= order_rdata_i;
      end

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
        scan_buy_q[0]  <= own_bits_q[scan_tick_q[0][TickBits-1:0]] ? level_leaves : '0;
        scan_sell_q[0] <= '0;
      end

      StAucSell0: begin
        scan_sell_q[0] <= opp_bits_q[scan_tick_q[0][TickBits-1:0]] ? level_leaves : '0;
      end

      StAucTick1: begin
        scan_tick_q[1] <= ffs_have_tick;
      end

      StAucBuy1: begin
        scan_buy_q[1]  <= own_bits_q[scan_tick_q[1][TickBits-1:0]] ? level_leaves : '0;
        scan_sell_q[1] <= '0;
      end

      StAucSell1: begin
        scan_sell_q[1] <= opp_bits_q[scan_tick_q[1][TickBits-1:0]] ? level_leaves : '0;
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
        buy_level_q <= level_rdata_i;
        buy_slot_q  <= level_rdata_i.head;
      end

      StAucFill2: begin
        sell_level_q <= level_rdata_i;
        sell_slot_q  <= level_rdata_i.head;
        buy_order_q  <= order_rdata_i;
        buy_leaves_q <= order_rdata_i.visible + order_rdata_i.hidden;
        buy_next_q   <= next_rdata_i;
      end

      StAucFill3: begin
        sell_order_q  <= order_rdata_i;
        sell_leaves_q <= order_rdata_i.visible + order_rdata_i.hidden;
        sell_next_q   <= next_rdata_i;
      end

      StAucFill4: begin
        auction_qty_q <= volume_left;
      end

      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign result_valid_o = result_valid_q;
  assign result_o       = result_q;
  assign finish_valid_o = finish_valid_q;
  assign finish_o       = finish_q;

  always_comb begin
    events_o      = '0;
    events_o.fill = result_valid_q && (result_q.result.kind == ResFill);
  end

  assign auction_totals_o     = auction_totals;
  assign auction_ctx_o        = ctx_q.auction;
  assign auction_ref_tick_o   = dyn_q.ref_valid ? dyn_q.ref_tick : '0;
  assign auction_tick_valid_o = {scan_second_q, 1'b1};
  assign auction_tick_o       = scan_tick_q;
  assign auction_buy_qty_o    = scan_buy_q;
  assign auction_sell_qty_o   = scan_sell_q;

  logic unused_inputs;
  assign unused_inputs = ^{msg_q};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_one_result_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |=> !result_valid_o);

  a_issue_only_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_valid_i && issue_ready_o |-> state_q == StIdle);

  a_finish_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_valid_o && !finish_o.park |-> $past(
      result_valid_o, 1
  ) || result_valid_o || $past(
      result_valid_o, 2
  ));

  a_walked_order_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StWalk1 |-> order_rdata_i.in_use);

  a_level_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StFill1 |-> level_q.count != '0);

  a_auction_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      auction_valid_o |-> ##AuctionLatency auction_valid_i);

  a_auction_lookups_paired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q inside {StAucBest1, StAucNear2} |-> ffs_valid_i);

  a_uncross_price_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StAucPriceDone && two_points_q |-> div_rem_q == '0);

  a_uncross_fill_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StAucFill5 |-> auction_qty_q != '0);

  a_bitmap_single_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bitmap_read_o && bitmap_write_o));
`endif

endmodule
