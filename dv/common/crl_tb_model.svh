// ============================================================================
// crl_tb_model.svh
// Transaction-level reference model of the engine
// ============================================================================

typedef struct {
  bit          in_use;
  bit          linked;
  int unsigned generation;
  int          instrument;
  bit          side;
  int          tick;
  int          price;
  longint      visible;
  longint      hidden;
  longint      peak;
  int          session;
  int unsigned group;
  crl_stp_e    stp_mode;
  crl_tif_e    tif;
  bit          post_only;
  bit          has_price;
  int          next;
  int          prev;
  int          session_next;
  int          session_prev;
  longint      original;
  longint      filled;
  longint      cancelled;
} tb_order_t;

class crl_tb_model;

  crl_cfg_t         cfg;
  int unsigned      slot_bits;
  int unsigned      gen_mask;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  tb_inst_def_t     inst_def            [];
  crl_trade_state_e inst_state          [];
  bit               ref_valid           [];
  int               ref_tick            [];
  bit               book_changed        [];
  bit               traded              [];
  int               last_trade_price    [];
  tb_session_def_t  session_def         [];
  bit               session_down        [];
  bit               accept_orders;

  tb_order_t        orders              [];
  int               level_head[longint];
  int               level_tail[longint];
  int               session_head        [];
  int               session_tail        [];
  int               high_water;
  int               free_fifo           [$ ];

  // Message being processed
  crl_frame_t       message;
  crl_result_t      results             [$ ];
  bit               conservation_ok;

  function new(crl_cfg_t configuration);
    cfg       = configuration;
    slot_bits = id_slot_w(cfg);
    gen_mask  = (1 << id_gen_w(cfg)) - 1;
    reset();
  endfunction

  function void reset();
    inst_def         = new[cfg.NumInstruments];
    inst_state       = new[cfg.NumInstruments];
    ref_valid        = new[cfg.NumInstruments];
    ref_tick         = new[cfg.NumInstruments];
    book_changed     = new[cfg.NumInstruments];
    traded           = new[cfg.NumInstruments];
    last_trade_price = new[cfg.NumInstruments];
    session_def      = new[cfg.NumSessions];
    session_down     = new[cfg.NumSessions];
    orders           = new[cfg.NumOrders];
    session_head     = new[cfg.NumSessions];
    session_tail     = new[cfg.NumSessions];
    foreach (inst_state[i]) inst_state[i] = StateClosed;
    foreach (session_head[i]) begin
      session_head[i] = -1;
      session_tail[i] = -1;
    end
    level_head.delete();
    level_tail.delete();
    free_fifo.delete();
    high_water      = 0;
    accept_orders   = 1'b1;
    conservation_ok = 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function longint level_key(int instrument, bit side, int tick);
    return (longint'(instrument) * 2 + side) * cfg.NumTicks + tick;
  endfunction

  function int unsigned make_id(int slot);
    return ((orders[slot].generation & gen_mask) << slot_bits) | slot;
  endfunction

  function int tick_price(int instrument, int tick);
    return inst_def[instrument].base_price + tick * int'(inst_def[instrument].tick_size);
  endfunction

  function longint leaves(int slot);
    return orders[slot].visible + orders[slot].hidden;
  endfunction

  function bit band_active(int instrument);
    return cfg.EnPriceBand && inst_def[instrument].band_ticks != 0 && ref_valid[instrument];
  endfunction

  // Converts a price to a tick, or returns a reject reason
  function crl_reason_e price_to_tick(int instrument, int price, output int tick);
    longint difference;
    difference = longint'(price) - longint'(inst_def[instrument].base_price);
    tick       = 0;
    if (difference % longint'(inst_def[instrument].tick_size) != 0) return RsnOffTick;
    if (difference < 0 || difference / inst_def[instrument].tick_size >= cfg.NumTicks)
      return RsnOutsideLadder;
    tick = int'(difference / inst_def[instrument].tick_size);
    return RsnNone;
  endfunction

  function int best_tick(int instrument, bit side);
    if (side == SideBuy) begin
      for (int tick = int'(cfg.NumTicks) - 1; tick >= 0; tick--)
      if (level_head.exists(level_key(instrument, side, tick))) return tick;
    end else begin
      for (int tick = 0; tick < int'(cfg.NumTicks); tick++)
      if (level_head.exists(level_key(instrument, side, tick))) return tick;
    end
    return -1;
  endfunction

  // Slots of one level from head to tail
  function void level_orders(int instrument, bit side, int tick, ref int slots[$]);
    longint key;
    int     slot;
    slots.delete();
    key = level_key(instrument, side, tick);
    if (!level_head.exists(key)) return;
    slot = level_head[key];
    while (slot >= 0) begin
      slots.push_back(slot);
      slot = orders[slot].next;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Level and session lists
  // --------------------------------------------------------------------------

  function void level_append(int slot);
    longint key;
    key = level_key(orders[slot].instrument, orders[slot].side, orders[slot].tick);
    orders[slot].next = -1;
    if (!level_head.exists(key)) begin
      orders[slot].prev = -1;
      level_head[key]   = slot;
    end else begin
      orders[slot].prev = level_tail[key];
      orders[level_tail[key]].next = slot;
    end
    level_tail[key] = slot;
  endfunction

  function void level_remove(int slot);
    longint key;
    int     prev;
    int     next;
    key  = level_key(orders[slot].instrument, orders[slot].side, orders[slot].tick);
    prev = orders[slot].prev;
    next = orders[slot].next;
    if (prev >= 0) orders[prev].next = next;
    else level_head[key] = next;
    if (next >= 0) orders[next].prev = prev;
    else level_tail[key] = prev;
    if (level_head[key] < 0) begin
      level_head.delete(key);
      level_tail.delete(key);
    end
    orders[slot].next = -1;
    orders[slot].prev = -1;
  endfunction

  function void session_link(int slot);
    int session;
    session = orders[slot].session;
    orders[slot].session_next = -1;
    orders[slot].session_prev = session_tail[session];
    if (session_tail[session] >= 0) orders[session_tail[session]].session_next = slot;
    else session_head[session] = slot;
    session_tail[session] = slot;
    orders[slot].linked   = 1'b1;
  endfunction

  function void session_unlink(int slot);
    int session;
    if (!orders[slot].linked) return;
    session = orders[slot].session;
    if (orders[slot].session_prev >= 0)
      orders[orders[slot].session_prev].session_next = orders[slot].session_next;
    else session_head[session] = orders[slot].session_next;
    if (orders[slot].session_next >= 0)
      orders[orders[slot].session_next].session_prev = orders[slot].session_prev;
    else session_tail[session] = orders[slot].session_prev;
    orders[slot].linked = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Slot allocation and return
  // --------------------------------------------------------------------------

  function int allocate();
    int slot;
    if (high_water < int'(cfg.NumOrders)) begin
      slot = high_water;
      high_water++;
      orders[slot].generation = 0;
      return slot;
    end
    if (free_fifo.size() != 0) return free_fifo.pop_front();
    return -1;
  endfunction

  // The returned slot carries the next generation, so a stale ID misses
  function void release_slot(int slot);
    if (orders[slot].original != orders[slot].filled + orders[slot].cancelled)
      conservation_ok = 1'b0;
    session_unlink(slot);
    orders[slot].in_use     = 1'b0;
    orders[slot].generation = (orders[slot].generation + 1) & gen_mask;
    free_fifo.push_back(slot);
  endfunction

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------

  function crl_result_t blank(crl_res_kind_e kind, int instrument);
    crl_result_t result;
    result            = '0;
    result.kind       = kind;
    result.instrument = InstW'(instrument);
    return result;
  endfunction

  function void order_fields(ref crl_result_t result, input int slot);
    result.order_id      = make_id(slot);
    result.order_session = SessionW'(orders[slot].session);
    result.price         = orders[slot].has_price ? orders[slot].price : 0;
    result.leaves        = QtyW'(leaves(slot));
    result.display       = QtyW'(orders[slot].visible);
    result.flags.side    = orders[slot].side;
  endfunction

  function void reject(crl_reason_e reason, int unsigned order_id = 0);
    crl_result_t result;
    result               = blank(ResReject, 0);
    result.reason        = reason;
    result.order_id      = order_id;
    result.order_session = SessionW'(message.header.session);
    if (message.header.msg_type inside {MsgNewOrder, MsgCancel, MsgModify, MsgMassCancel})
      result.instrument = InstW'(message.body[15:0]);
    results.push_back(result);
  endfunction

  function void admin_ack();
    results.push_back(blank(ResAdminAck, 0));
  endfunction

  // --------------------------------------------------------------------------
  // Resting order changes
  // --------------------------------------------------------------------------

  function void cancel_resting(int slot, crl_reason_e reason);
    crl_result_t result;
    result = blank(ResCancel, orders[slot].instrument);
    order_fields(result, slot);
    result.reason            = reason;
    result.quantity          = QtyW'(leaves(slot));
    result.leaves            = 0;
    result.flags.was_resting = 1'b1;
    result.pool_op           = PoolUnlinkFree;
    results.push_back(result);
    orders[slot].cancelled += leaves(slot);
    orders[slot].visible = 0;
    orders[slot].hidden  = 0;
    level_remove(slot);
    release_slot(slot);
  endfunction

  function void place(int slot, longint remaining, bit is_modify);
    crl_result_t result;
    orders[slot].in_use = 1'b1;
    orders[slot].visible = (orders[slot].peak != 0 && orders[slot].peak < remaining) ?
                           orders[slot].peak : remaining;
    orders[slot].hidden = remaining - orders[slot].visible;
    level_append(slot);
    if (!is_modify) session_link(slot);
    result = blank(ResPlace, orders[slot].instrument);
    order_fields(result, slot);
    result.quantity = QtyW'(remaining);
    result.pool_op  = is_modify ? PoolNone : PoolLink;
    results.push_back(result);
  endfunction

  // Aggressor remainder that never rests
  function void cancel_aggressor(int slot, longint remaining, crl_reason_e reason);
    crl_result_t result;
    result = blank(ResCancel, orders[slot].instrument);
    order_fields(result, slot);
    result.reason   = reason;
    result.quantity = QtyW'(remaining);
    result.leaves   = 0;
    result.display  = 0;
    result.pool_op  = PoolFree;
    results.push_back(result);
    orders[slot].cancelled += remaining;
    release_slot(slot);
  endfunction

  // --------------------------------------------------------------------------
  // Pre-scan of available quantity
  // --------------------------------------------------------------------------

  // Own-group orders are skipped in cancel-resting mode. In the other modes
  // a level adds its hidden quantity only when no own-group order sits in it,
  // and counting stops at the first own-group order.
  function longint prescan(int slot, int limit, crl_stp_e stp_mode);
    longint available;
    longint level_visible;
    longint level_total;
    bit     stp_on;
    bit     own_found;
    bit     opposite;
    int     slots         [$];
    int     instrument;
    instrument = orders[slot].instrument;
    opposite   = !orders[slot].side;
    stp_on     = cfg.EnStp && stp_mode != StpNone && orders[slot].group != 0;
    available  = 0;
    for (int step = 0; step < int'(cfg.NumTicks); step++) begin
      int tick;
      tick = (opposite == SideSell) ? step : int'(cfg.NumTicks) - 1 - step;
      if (opposite == SideSell && tick > limit) break;
      if (opposite == SideBuy && tick < limit) break;
      level_orders(instrument, opposite, tick, slots);
      level_visible = 0;
      level_total   = 0;
      own_found     = 1'b0;
      foreach (slots[i]) begin
        bit own;
        own = stp_on && orders[slots[i]].group == orders[slot].group;
        if (own && stp_mode == StpCancelResting) continue;
        if (own) begin
          own_found = 1'b1;
          break;
        end
        level_visible += orders[slots[i]].visible;
        level_total += leaves(slots[i]);
      end
      if (own_found) return available + level_visible;
      available += level_total;
    end
    return available;
  endfunction

  // --------------------------------------------------------------------------
  // Matching
  // --------------------------------------------------------------------------

  // Decrement mode: one record carries the reduction of both orders. The
  // aggressor is freed here when it is used up, with no closing cancel.
  function longint decrement(int slot, int head, longint remaining);
    longint      reduction;
    longint      from_hidden;
    longint      shown;
    crl_result_t result;
    shown     = orders[head].visible;
    reduction = (remaining < leaves(head)) ? remaining : leaves(head);
    remaining -= reduction;
    orders[slot].cancelled += reduction;
    orders[head].cancelled += reduction;
    from_hidden = (orders[head].hidden < reduction) ? orders[head].hidden : reduction;
    orders[head].hidden -= from_hidden;
    orders[head].visible -= reduction - from_hidden;

    result = blank((leaves(head) == 0) ? ResCancel : ResReduce, orders[head].instrument);
    order_fields(result, head);
    result.reason            = RsnSelfTrade;
    result.quantity          = QtyW'(reduction);
    result.contra_id         = make_id(slot);
    result.contra_session    = SessionW'(orders[slot].session);
    result.contra_leaves     = QtyW'(remaining);
    result.flags.stp_contra  = 1'b1;
    result.flags.was_resting = 1'b1;
    result.free_contra       = (remaining == 0);
    if (leaves(head) == 0) begin
      result.display = QtyW'(shown);
      result.pool_op = PoolUnlinkFree;
    end
    results.push_back(result);

    if (leaves(head) == 0) begin
      level_remove(head);
      release_slot(head);
    end
    if (remaining == 0) release_slot(slot);
    return remaining;
  endfunction

  // Runs fills for the aggressor in slot and returns what is left, or -1
  // when self-trade prevention ended the aggressor
  function longint match(int slot, longint remaining, int limit, crl_stp_e stp_mode,
                         output bit stopped_by_limit);
    int instrument;
    bit opposite;
    bit stp_on;
    instrument       = orders[slot].instrument;
    opposite         = !orders[slot].side;
    stp_on           = cfg.EnStp && stp_mode != StpNone && orders[slot].group != 0;
    stopped_by_limit = 1'b0;
    while (remaining > 0) begin
      int          tick;
      int          head;
      longint      quantity;
      bit          refill;
      bit          gone;
      crl_result_t result;
      tick = best_tick(instrument, opposite);
      if (tick < 0) break;
      if ((opposite == SideSell && tick > limit) || (opposite == SideBuy && tick < limit)) begin
        stopped_by_limit = 1'b1;
        break;
      end
      head = level_head[level_key(instrument, opposite, tick)];

      // Self-trade prevention
      if (stp_on && orders[head].group == orders[slot].group) begin
        case (stp_mode)
          StpCancelResting: begin
            cancel_resting(head, RsnSelfTrade);
            continue;
          end
          StpCancelAggressor: begin
            cancel_aggressor(slot, remaining, RsnSelfTrade);
            return -1;
          end
          StpCancelBoth: begin
            cancel_resting(head, RsnSelfTrade);
            cancel_aggressor(slot, remaining, RsnSelfTrade);
            return -1;
          end
          default: begin
            remaining = decrement(slot, head, remaining);
            if (remaining == 0) return -1;
            continue;
          end
        endcase
      end

      // Fill against the head of the best level
      quantity = (remaining < orders[head].visible) ? remaining : orders[head].visible;
      orders[head].visible -= quantity;
      orders[head].filled += quantity;
      orders[slot].filled += quantity;
      remaining -= quantity;
      refill = 1'b0;
      if (orders[head].visible == 0 && orders[head].hidden > 0) begin
        longint shown;
        shown = (orders[head].peak < orders[head].hidden) ? orders[head].peak : orders[head].hidden;
        orders[head].hidden -= shown;
        orders[head].visible = shown;
        level_remove(head);
        level_append(head);
        refill = 1'b1;
      end
      gone   = (leaves(head) == 0);
      result = blank(ResFill, instrument);
      order_fields(result, head);
      result.quantity             = QtyW'(quantity);
      result.contra_id            = make_id(slot);
      result.contra_session       = SessionW'(orders[slot].session);
      result.contra_leaves        = QtyW'(remaining);
      result.flags.refill         = refill;
      result.flags.aggressor_done = (remaining == 0);
      result.pool_op              = gone ? PoolUnlinkFree : PoolNone;
      result.free_contra          = (remaining == 0);
      results.push_back(result);
      traded[instrument]           = 1'b1;
      last_trade_price[instrument] = result.price;
      if (gone) begin
        level_remove(head);
        release_slot(head);
      end
      if (remaining == 0) release_slot(slot);
    end
    return remaining;
  endfunction

  // New-order sequence for an order (or a modify's re-entry) in slot
  function void order_sequence(int slot, longint quantity, crl_tif_e tif, bit is_market, bit is_fok,
                               longint min_quantity, crl_stp_e stp_mode, bit is_modify);
    int               instrument;
    int               limit;
    int               opposite_best;
    bit               stopped_by_limit;
    longint           remaining;
    crl_trade_state_e state;
    instrument = orders[slot].instrument;
    state      = inst_state[instrument];

    // Trading state
    if (!is_modify) begin
      if (state inside {StateClosed, StateHalted}) begin
        book_reject(slot, RsnStateForbids);
        return;
      end
      if (state inside {StatePreOpen, StateCall} && (is_market || tif != TifDay)) begin
        book_reject(slot, RsnStateForbids);
        return;
      end
      // A book may cross in call only
      if (state == StatePreOpen) begin
        opposite_best = best_tick(instrument, !orders[slot].side);
        if (opposite_best >= 0 &&
            ((orders[slot].side == SideBuy && opposite_best <= orders[slot].tick) ||
             (orders[slot].side == SideSell && opposite_best >= orders[slot].tick))) begin
          book_reject(slot, RsnStateForbids);
          return;
        end
      end
    end
    if (state != StateContinuous) begin
      place(slot, quantity, is_modify);
      return;
    end

    // Limit, band and post-only
    if (is_market) begin
      if (band_active(instrument)) begin
        limit = (orders[slot].side == SideBuy) ?
                ref_tick[instrument] + int'(inst_def[instrument].band_ticks) :
                ref_tick[instrument] - int'(inst_def[instrument].band_ticks);
        if (limit > int'(cfg.NumTicks) - 1) limit = int'(cfg.NumTicks) - 1;
        if (limit < 0) limit = 0;
      end else begin
        limit = (orders[slot].side == SideBuy) ? int'(cfg.NumTicks) - 1 : 0;
      end
    end else begin
      limit = orders[slot].tick;
      if (!is_modify && band_active(
              instrument
          ) && (limit < ref_tick[instrument] - int'(inst_def[instrument].band_ticks) ||
                limit > ref_tick[instrument] + int'(inst_def[instrument].band_ticks))) begin
        book_reject(slot, RsnPriceBand);
        return;
      end
      opposite_best = best_tick(instrument, !orders[slot].side);
      if (!is_modify && orders[slot].post_only && opposite_best >= 0 &&
          ((orders[slot].side == SideBuy && opposite_best <= limit) ||
           (orders[slot].side == SideSell && opposite_best >= limit))) begin
        book_reject(slot, RsnPostOnlyCross);
        return;
      end
    end

    // Fill-or-kill and minimum quantity
    if (is_fok || min_quantity != 0) begin
      longint needed;
      needed = is_fok ? quantity : min_quantity;
      if (prescan(slot, limit, stp_mode) < needed) begin
        book_reject(slot, is_fok ? RsnFokUnfilled : RsnMinQtyUnmet);
        return;
      end
    end

    // Fills, then the remainder
    remaining = match(slot, quantity, limit, stp_mode, stopped_by_limit);
    if (remaining <= 0) return;
    if (tif == TifDay && !is_market) begin
      place(slot, remaining, is_modify);
    end else if (is_market) begin
      cancel_aggressor(slot, remaining, (band_active(instrument
                       ) && stopped_by_limit) ? RsnBandRemainder : RsnMarketRemainder);
    end else begin
      cancel_aggressor(slot, remaining, RsnIocRemainder);
    end
  endfunction

  function void book_reject(int slot, crl_reason_e reason);
    crl_result_t result;
    result               = blank(ResReject, orders[slot].instrument);
    result.reason        = reason;
    result.order_id      = make_id(slot);
    result.order_session = SessionW'(orders[slot].session);
    result.pool_op       = PoolFree;
    results.push_back(result);
    orders[slot].cancelled = orders[slot].original;
    release_slot(slot);
  endfunction

  // --------------------------------------------------------------------------
  // Messages
  // --------------------------------------------------------------------------

  function void new_order();
    crl_body_new_t         body;
    int                    instrument;
    int                    session;
    int                    tick;
    int                    slot;
    bit                    is_market;
    crl_tif_e              tif;
    bit              [7:0] permissions;
    crl_reason_e           reason;
    longint unsigned       notional;
    longint                price_magnitude;
    body        = crl_body_new_t'(message.body);
    instrument  = int'(body.instrument);
    session     = int'(message.header.session);
    permissions = 8'(session_def[session].permissions);
    is_market   = (body.ord_type == OrdMarket);
    tif         = crl_tif_e'(body.tif);
    if (is_market && tif == TifDay) tif = TifIoc;

    if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined) begin
      reject(RsnBadInstrument);
      return;
    end
    if (!accept_orders) begin
      reject(RsnMarketClosed);
      return;
    end
    if (!permissions[PermTrade] || (is_market && !permissions[PermMarket]) ||
        (body.ord_type == OrdIceberg && !permissions[PermIceberg]) ||
        (body.tif == TifFok && !permissions[PermFok])) begin
      reject(RsnPermission);
      return;
    end
    if (body.ord_type > OrdMinQty || body.tif > TifFok || body.stp_mode > StpDecrement ||
        body.quantity == 0 ||
        (body.ord_type inside {OrdIceberg, OrdMinQty} &&
         (body.aux_qty == 0 || body.aux_qty > body.quantity)) ||
        (body.post_only && (is_market || body.tif != TifDay))) begin
      reject(RsnBadField);
      return;
    end
    if ((body.ord_type == OrdIceberg && !cfg.EnIceberg) ||
        (body.stp_mode != StpNone && !cfg.EnStp)) begin
      reject(RsnUnsupported);
      return;
    end
    tick = 0;
    if (!is_market) begin
      reason = price_to_tick(instrument, int'(body.price), tick);
      if (reason != RsnNone) begin
        reject(reason);
        return;
      end
    end
    if (body.quantity % inst_def[instrument].lot_size != 0 ||
        (body.ord_type inside {OrdIceberg, OrdMinQty} &&
         body.aux_qty % inst_def[instrument].lot_size != 0)) begin
      reject(RsnLotSize);
      return;
    end
    if (body.quantity / inst_def[instrument].lot_size > inst_def[instrument].max_lots) begin
      reject(RsnQtyLimit);
      return;
    end
    if (!is_market) begin
      price_magnitude = longint'($signed(body.price));
      if (price_magnitude < 0) price_magnitude = -price_magnitude;
      notional = longint'(price_magnitude) * longint'(body.quantity);
      if (notional > session_def[session].notional_limit) begin
        reject(RsnNotional);
        return;
      end
    end
    slot = allocate();
    if (slot < 0) begin
      reject(RsnPoolEmpty);
      return;
    end

    orders[slot].in_use     = 1'b0;
    orders[slot].linked     = 1'b0;
    orders[slot].instrument = instrument;
    orders[slot].side       = body.side;
    orders[slot].tick       = tick;
    orders[slot].price      = int'(body.price);
    orders[slot].has_price  = !is_market;
    orders[slot].peak       = (body.ord_type == OrdIceberg) ? longint'(body.aux_qty) : 0;
    orders[slot].visible    = 0;
    orders[slot].hidden     = 0;
    orders[slot].session    = session;
    orders[slot].group      = session_def[session].stp_group;
    orders[slot].stp_mode   = crl_stp_e'(body.stp_mode);
    orders[slot].tif        = tif;
    orders[slot].post_only  = body.post_only;
    orders[slot].original   = body.quantity;
    orders[slot].filled     = 0;
    orders[slot].cancelled  = 0;
    orders[slot].next       = -1;
    orders[slot].prev       = -1;
    order_sequence(slot, body.quantity, tif, is_market, body.tif == TifFok,
                   (body.ord_type == OrdMinQty) ? longint'(body.aux_qty) : 0,
                   crl_stp_e'(body.stp_mode), 1'b0);
  endfunction

  function crl_reason_e named_check(int unsigned order_id, int instrument, int session,
                                    output int slot);
    slot = int'(order_id & ((1 << slot_bits) - 1));
    // A row counts as found only when it is in use on the message's own
    // instrument, so the reason never depends on other instruments' timing.
    if (slot >= int'(cfg.NumOrders) || !orders[slot].in_use ||
        orders[slot].instrument != instrument)
      return RsnUnknownOrder;
    if ((orders[slot].generation & gen_mask) != (order_id >> slot_bits)) return RsnUnknownOrder;
    if (orders[slot].session != session) return RsnUnknownOrder;
    return RsnNone;
  endfunction

  function void cancel();
    crl_body_cancel_t body;
    int               instrument;
    int               slot;
    crl_reason_e      reason;
    body       = crl_body_cancel_t'(message.body);
    instrument = int'(body.instrument);
    if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined) begin
      reject(RsnBadInstrument, body.order_id);
      return;
    end
    reason = named_check(body.order_id, instrument, int'(message.header.session), slot);
    if (reason != RsnNone) begin
      reject(reason, body.order_id);
      return;
    end
    cancel_resting(slot, RsnRequested);
  endfunction

  function void modify();
    crl_body_modify_t body;
    int               instrument;
    int               slot;
    int               tick;
    int               opposite_best;
    crl_reason_e      reason;
    crl_result_t      result;
    crl_trade_state_e state;
    longint           new_quantity;
    body         = crl_body_modify_t'(message.body);
    instrument   = int'(body.instrument);
    new_quantity = body.quantity;

    // Front checks
    if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined) begin
      reject(RsnBadInstrument, body.order_id);
      return;
    end
    if (body.quantity == 0) begin
      reject(RsnBadField, body.order_id);
      return;
    end
    reason = price_to_tick(instrument, int'(body.price), tick);
    if (reason == RsnNone && body.quantity % inst_def[instrument].lot_size != 0)
      reason = RsnLotSize;
    if (reason == RsnNone &&
        body.quantity / inst_def[instrument].lot_size > inst_def[instrument].max_lots)
      reason = RsnQtyLimit;
    if (reason != RsnNone) begin
      reject(reason, body.order_id);
      return;
    end

    // Every check runs before the order is touched
    reason = named_check(body.order_id, instrument, int'(message.header.session), slot);
    state  = inst_state[instrument];
    if (reason == RsnNone && state inside {StateClosed, StateHalted}) reason = RsnStateForbids;
    if (reason == RsnNone && tick == orders[slot].tick && new_quantity <= leaves(slot)) begin
      longint reduction;
      longint from_hidden;
      reduction   = leaves(slot) - new_quantity;
      from_hidden = (orders[slot].hidden < reduction) ? orders[slot].hidden : reduction;
      orders[slot].hidden -= from_hidden;
      orders[slot].visible -= reduction - from_hidden;
      orders[slot].cancelled += reduction;
      result = blank(ResReduce, instrument);
      order_fields(result, slot);
      result.quantity = QtyW'(reduction);
      results.push_back(result);
      return;
    end
    if (reason == RsnNone && state == StateContinuous && band_active(
            instrument
        ) && (tick < ref_tick[instrument] - int'(inst_def[instrument].band_ticks) ||
              tick > ref_tick[instrument] + int'(inst_def[instrument].band_ticks)))
      reason = RsnPriceBand;
    if (reason == RsnNone && state == StateContinuous && orders[slot].post_only) begin
      opposite_best = best_tick(instrument, !orders[slot].side);
      if (opposite_best >= 0 &&
          ((orders[slot].side == SideBuy && opposite_best <= tick) ||
           (orders[slot].side == SideSell && opposite_best >= tick)))
        reason = RsnPostOnlyCross;
    end
    if (reason == RsnNone && state == StatePreOpen) begin
      opposite_best = best_tick(instrument, !orders[slot].side);
      if (opposite_best >= 0 &&
          ((orders[slot].side == SideBuy && opposite_best <= tick) ||
           (orders[slot].side == SideSell && opposite_best >= tick)))
        reason = RsnStateForbids;
    end
    if (reason != RsnNone) begin
      reject(reason, body.order_id);
      return;
    end

    // Unlink, then the new-order sequence at the new price
    result = blank(ResUnlink, instrument);
    order_fields(result, slot);
    result.quantity = QtyW'(orders[slot].visible);
    results.push_back(result);
    level_remove(slot);
    orders[slot].original += new_quantity - leaves(slot);
    orders[slot].visible   = 0;
    orders[slot].hidden    = 0;
    orders[slot].tick      = tick;
    orders[slot].price     = int'(body.price);
    orders[slot].has_price = 1'b1;
    order_sequence(slot, new_quantity, orders[slot].tif, 1'b0, 1'b0, 0, orders[slot].stp_mode,
                   1'b1);
  endfunction

  function void mass_cancel(int session, int instrument, bit all_sessions);
    crl_reason_e reason;
    crl_result_t result;
    int          slots  [$];
    int          count;
    int          slot;
    reason = (message.header.msg_type == MsgMassCancel && message.header.session_seq == 0) ?
             RsnDisconnect : RsnMassCancel;
    // A session's orders go in the order they joined its list, on one
    // instrument or all. An admin mass cancel sweeps buys then sells, ticks
    // upward, each level in queue order.
    if (!all_sessions) begin
      slot = session_head[session];
      while (slot >= 0) begin
        if (instrument < 0 || orders[slot].instrument == instrument) slots.push_back(slot);
        slot = orders[slot].session_next;
      end
    end else begin
      for (int side = 0; side < 2; side++) begin
        for (int tick = 0; tick < int'(cfg.NumTicks); tick++) begin
          int level[$];
          level_orders(instrument, side, tick, level);
          foreach (level[i]) slots.push_back(level[i]);
        end
      end
    end
    count = 0;
    foreach (slots[i]) begin
      cancel_resting(slots[i], reason);
      count++;
    end
    result               = blank(ResMassDone, (instrument < 0) ? 0 : instrument);
    result.order_session = SessionW'(message.header.session);
    result.quantity      = count;
    result.reason        = reason;
    results.push_back(result);
  endfunction

  // Uncross price and volume, with every tick of the crossed range a candidate
  function void uncross_price(int instrument, output int best, output longint volume,
                              output longint imbalance);
    longint buy_at     [];
    longint sell_at    [];
    longint buy_above;
    longint sell_below;
    int     slots      [$ ];
    int     reference;
    buy_at  = new[cfg.NumTicks];
    sell_at = new[cfg.NumTicks];
    for (int tick = 0; tick < int'(cfg.NumTicks); tick++) begin
      level_orders(instrument, SideBuy, tick, slots);
      foreach (slots[i]) buy_at[tick] += leaves(slots[i]);
      level_orders(instrument, SideSell, tick, slots);
      foreach (slots[i]) sell_at[tick] += leaves(slots[i]);
    end
    reference = ref_valid[instrument] ? ref_tick[instrument] : 0;
    best      = -1;
    volume    = 0;
    imbalance = 0;
    for (int tick = 0; tick < int'(cfg.NumTicks); tick++) begin
      longint candidate;
      longint difference;
      buy_above  = 0;
      sell_below = 0;
      for (int t = tick; t < int'(cfg.NumTicks); t++) buy_above += buy_at[t];
      for (int t = 0; t <= tick; t++) sell_below += sell_at[t];
      candidate  = (buy_above < sell_below) ? buy_above : sell_below;
      difference = (buy_above > sell_below) ? buy_above - sell_below : sell_below - buy_above;
      if (candidate == 0) continue;
      if (best < 0 || candidate > volume || (candidate == volume && difference < imbalance) ||
          (candidate == volume && difference == imbalance &&
           ((tick > reference ? tick - reference : reference - tick) <
            (best > reference ? best - reference : reference - best)))) begin
        best      = tick;
        volume    = candidate;
        imbalance = difference;
      end
    end
  endfunction

  // Price, 64-bit volume and imbalance of an indicative or uncross record
  function crl_result_t auction_summary(crl_res_kind_e kind, int instrument, int tick,
                                        longint volume, longint imbalance);
    crl_result_t result;
    result               = blank(kind, instrument);
    result.price         = (tick < 0) ? 0 : tick_price(instrument, tick);
    result.quantity      = volume[31:0];
    result.order_id      = volume[63:32];
    result.leaves        = imbalance[31:0];
    result.contra_leaves = imbalance[63:32];
    return result;
  endfunction

  function void uncross(int instrument);
    int     tick;
    longint volume;
    longint imbalance;
    uncross_price(instrument, tick, volume, imbalance);
    results.push_back(auction_summary(ResUncross, instrument, tick, volume, imbalance));
    if (volume == 0) return;
    auction_sweep(instrument, SideBuy, tick, volume);
    auction_sweep(instrument, SideSell, tick, volume);
  endfunction

  // One side of the uncross, from its best level toward the uncross tick.
  // Each fill takes the visible quantity of the head order, so a refilled
  // iceberg goes to the tail and can fill again while volume is left.
  function void auction_sweep(int instrument, bit side, int tick, longint volume);
    while (volume > 0) begin
      int          best;
      int          head;
      longint      quantity;
      bit          refill;
      bit          gone;
      crl_result_t result;
      best = best_tick(instrument, side);
      if (best < 0 || (side == SideBuy && best < tick) || (side == SideSell && best > tick)) break;
      head     = level_head[level_key(instrument, side, best)];
      quantity = (volume < orders[head].visible) ? volume : orders[head].visible;
      orders[head].visible -= quantity;
      orders[head].filled += quantity;
      volume -= quantity;

      refill = 1'b0;
      if (orders[head].visible == 0 && orders[head].hidden > 0) begin
        longint shown;
        shown = (orders[head].peak < orders[head].hidden) ? orders[head].peak : orders[head].hidden;
        orders[head].hidden -= shown;
        orders[head].visible = shown;
        level_remove(head);
        level_append(head);
        refill = 1'b1;
      end
      gone   = (leaves(head) == 0);

      result = blank(ResAuctionFill, instrument);
      order_fields(result, head);
      result.price        = tick_price(instrument, tick);
      result.quantity     = QtyW'(quantity);
      result.flags.refill = refill;
      result.pool_op      = gone ? PoolUnlinkFree : PoolNone;
      results.push_back(result);
      traded[instrument]           = 1'b1;
      last_trade_price[instrument] = result.price;
      if (gone) begin
        level_remove(head);
        release_slot(head);
      end
    end
  endfunction

  function void trading_state();
    crl_body_state_t  body;
    int               instrument;
    crl_trade_state_e state;
    crl_result_t      result;
    body       = crl_body_state_t'(message.body);
    instrument = int'(body.instrument);
    state      = crl_trade_state_e'(body.state);
    if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined) begin
      reject(RsnBadInstrument);
      return;
    end
    if (body.state > StateHalted) begin
      reject(RsnBadField);
      return;
    end
    if (state == StateCall && !cfg.EnAuction) begin
      reject(RsnUnsupported);
      return;
    end
    if (cfg.EnAuction && inst_state[instrument] == StateCall && state != StateCall)
      uncross(instrument);
    inst_state[instrument] = state;
    result                 = blank(ResState, instrument);
    result.state           = state;
    results.push_back(result);
  endfunction

  function void ref_price();
    crl_body_ref_t body;
    int            instrument;
    int            tick;
    crl_reason_e   reason;
    body       = crl_body_ref_t'(message.body);
    instrument = int'(body.instrument);
    if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined) begin
      reject(RsnBadInstrument);
      return;
    end
    reason = price_to_tick(instrument, int'(body.price), tick);
    if (reason != RsnNone) begin
      reject(reason);
      return;
    end
    ref_valid[instrument] = 1'b1;
    ref_tick[instrument]  = tick;
    results.push_back(blank(ResNone, instrument));
  endfunction

  function void indicative();
    int     instrument;
    int     tick;
    longint volume;
    longint imbalance;
    instrument = int'(message.body[15:0]);
    if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined) begin
      reject(RsnBadInstrument);
      return;
    end
    if (!cfg.EnAuction) begin
      reject(RsnUnsupported);
      return;
    end
    if (inst_state[instrument] != StateCall) begin
      results.push_back(blank(ResNone, instrument));
      return;
    end
    uncross_price(instrument, tick, volume, imbalance);
    results.push_back(auction_summary(ResIndicative, instrument, tick, volume, imbalance));
  endfunction

  // Every older message has retired when a definition is checked, so the
  // slots held are those of resting orders, in any trading state
  function bit holds_slots(int instrument);
    foreach (orders[slot])
      if (orders[slot].in_use && orders[slot].instrument == instrument) return 1'b1;
    return 1'b0;
  endfunction

  function void inst_define();
    crl_body_inst_t body;
    int             instrument;
    body       = crl_body_inst_t'(message.body);
    instrument = int'(body.instrument);
    if (instrument >= int'(cfg.NumInstruments)) begin
      reject(RsnBadInstrument);
      return;
    end
    if (body.enable && (body.tick_size == 0 || body.lot_size == 0)) begin
      reject(RsnBadField);
      return;
    end
    if (holds_slots(instrument)) begin
      reject(RsnBookNotEmpty);
      return;
    end
    admin_ack();
    inst_def[instrument].defined    = body.enable;
    inst_def[instrument].channel    = body.channel;
    inst_def[instrument].base_price = int'(body.base_price);
    inst_def[instrument].tick_size  = body.tick_size;
    inst_def[instrument].lot_size   = body.lot_size;
    inst_def[instrument].band_ticks = cfg.EnPriceBand ? body.band_ticks : 0;
    inst_def[instrument].max_lots   = body.max_lots;
    inst_state[instrument]          = StateClosed;
    ref_valid[instrument]           = 1'b0;
    traded[instrument]              = 1'b0;
    book_changed[instrument]        = 1'b1;
  endfunction

  function void session_define();
    crl_body_session_t body;
    int                session;
    body    = crl_body_session_t'(message.body);
    session = int'(body.session);
    if (session >= int'(cfg.NumSessions)) begin
      reject(RsnBadField);
      return;
    end
    admin_ack();
    session_def[session].defined              = 1'b1;
    session_def[session].enable               = body.enable;
    session_def[session].port                 = body.port;
    session_def[session].permissions          = body.permissions;
    session_def[session].notional_limit       = body.notional_limit;
    session_def[session].stp_group            = body.stp_group;
    session_def[session].throttle_rate        = body.throttle_rate;
    session_def[session].throttle_burst       = body.throttle_burst;
    session_def[session].cancel_on_disconnect = body.cancel_on_disconnect;
    session_down[session]                     = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Entry point
  // --------------------------------------------------------------------------

  // A type byte at or above JrnResultTag would start the input record with a
  // result or header tag, so the doorbell of such a frame is refused
  function bit doorbell_refused(crl_frame_t frame);
    return frame.header.msg_type >= JrnResultTag;
  endfunction

  function void process(crl_frame_t frame);
    crl_body_mass_t mass;
    int             instrument;
    message = frame;
    results.delete();
    mass       = crl_body_mass_t'(frame.body);
    instrument = int'(mass.instrument);
    case (frame.header.msg_type)
      MsgNewOrder:      new_order();
      MsgCancel:        cancel();
      MsgModify:        modify();
      MsgMassCancel: begin
        if (mass.instrument == AllInstruments) mass_cancel(int'(frame.header.session), -1, 1'b0);
        else if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined)
          reject(RsnBadInstrument);
        else mass_cancel(int'(frame.header.session), instrument, 1'b0);
      end
      MsgAdminMassCancel: begin
        if (instrument >= int'(cfg.NumInstruments) || !inst_def[instrument].defined)
          reject(RsnBadInstrument);
        else mass_cancel(int'(frame.header.session), instrument, 1'b1);
      end
      MsgTradingState:  trading_state();
      MsgRefPrice:      ref_price();
      MsgIndicative:    indicative();
      MsgInstDefine:    inst_define();
      MsgSessionDefine: session_define();
      MsgGlobal: begin
        admin_ack();
        accept_orders = frame.body[0];
      end
      MsgSessionDown: begin
        admin_ack();
        if (frame.header.session < cfg.NumSessions) session_down[frame.header.session] = 1'b1;
      end
      default:          reject(RsnMalformed);
    endcase
    results[$].flags.last = 1'b1;

    // Books changed since the last indicative message
    foreach (results[i]) begin
      if (results[i].kind inside {ResPlace, ResFill, ResReduce, ResUnlink, ResAuctionFill} ||
          (results[i].kind == ResCancel && results[i].flags.was_resting))
        book_changed[results[i].instrument] = 1'b1;
    end
    if (frame.header.msg_type == MsgIndicative && results[0].kind == ResIndicative)
      book_changed[instrument] = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Book views
  // --------------------------------------------------------------------------

  // Level contents as "id:visible" pairs, for comparison with the feed book
  function string level_text(int instrument, bit side, int tick);
    int    slots[$];
    string text;
    text = "";
    level_orders(instrument, side, tick, slots);
    foreach (slots[i])
    text = {text, $sformatf(" %0h:%0d", make_id(slots[i]), orders[slots[i]].visible)};
    return text;
  endfunction

  function bit crossed(int instrument);
    int bid;
    int ask;
    bid = best_tick(instrument, SideBuy);
    ask = best_tick(instrument, SideSell);
    return bid >= 0 && ask >= 0 && bid >= ask;
  endfunction

endclass
