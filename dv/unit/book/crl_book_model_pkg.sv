// ============================================================================
// crl_book_model_pkg.sv
// Transaction-level book model for the book unit testbench
// ============================================================================

package crl_book_model_pkg;

  import crl_pkg::*;

  typedef struct {
    int unsigned id;
    int unsigned inst;
    bit          side;
    int unsigned tick;
    int unsigned price;
    int unsigned visible;
    int unsigned hidden;
    int unsigned peak;
    int unsigned session;
    int unsigned group;
    crl_stp_e    stp_mode;
    bit          post_only;
  } order_s;

  // ==========================================================================
  // Book model
  // ==========================================================================

  class crl_book_model;

    int unsigned      num_orders;
    int unsigned      num_ticks;
    int unsigned      num_instruments;
    int unsigned      id_slot_bits;
    int unsigned      gen_bits;
    bit               en_iceberg;
    bit               en_price_band;
    bit               en_stp;
    bit               en_auction;
    int unsigned      price_base;
    int unsigned      price_step;

    order_s           orders[int unsigned];
    int unsigned      levels[int unsigned]           [$];
    int unsigned      sessions[int unsigned]         [$];
    crl_trade_state_e state[int unsigned];
    bit               ref_valid[int unsigned];
    int unsigned      ref_tick[int unsigned];
    int unsigned      last_price[int unsigned];
    bit               book_changed[int unsigned];
    int unsigned      high_water;
    int unsigned      free_ids                   [$];
    int unsigned      scan_floor;

    function new(int unsigned orders_count, int unsigned ticks, int unsigned instruments,
                 int unsigned slot_bits, bit iceberg, bit price_band, bit stp, bit auction,
                 int unsigned base, int unsigned step);
      num_orders      = orders_count;
      num_ticks       = ticks;
      num_instruments = instruments;
      id_slot_bits    = slot_bits;
      gen_bits        = OrderIdW - slot_bits;
      en_iceberg      = iceberg;
      en_price_band   = price_band;
      en_stp          = stp;
      en_auction      = auction;
      price_base      = base;
      price_step      = step;
      high_water      = 0;
      scan_floor      = 0;
      for (int unsigned inst = 0; inst < instruments; inst++) begin
        state[inst]        = StateClosed;
        ref_valid[inst]    = 1'b0;
        ref_tick[inst]     = 0;
        last_price[inst]   = 0;
        book_changed[inst] = 1'b0;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Identifiers and slots
    // ------------------------------------------------------------------------

    function int unsigned slot_of(int unsigned id);
      return id & ((1 << id_slot_bits) - 1);
    endfunction

    function int unsigned gen_of(int unsigned id);
      return id >> id_slot_bits;
    endfunction

    function bit alloc(output int unsigned id);
      if (high_water < num_orders) begin
        id = high_water;
        high_water++;
        return 1'b1;
      end
      if (free_ids.size() != 0) begin
        id = free_ids.pop_front();
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function void release_slot(int unsigned id);
      int unsigned next_gen;
      next_gen = (gen_of(id) + 1) % (1 << gen_bits);
      free_ids.push_back((next_gen << id_slot_bits) | slot_of(id));
    endfunction

    function int unsigned level_key(int unsigned inst, bit side, int unsigned tick);
      return (inst * 2 + side) * num_ticks + tick;
    endfunction

    function bit level_empty(int unsigned key);
      if (!levels.exists(key)) return 1'b1;
      return levels[key].size() == 0;
    endfunction

    // Best level on a side: lowest ask, highest bid
    function bit best(int unsigned inst, bit side, output int unsigned tick);
      for (int unsigned step = 0; step < num_ticks; step++) begin
        int unsigned candidate;
        candidate = (side == SideSell) ? step : num_ticks - 1 - step;
        if (!level_empty(level_key(inst, side, candidate))) begin
          tick = candidate;
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function bit crosses(bit side, int unsigned tick, int unsigned limit);
      return (side == SideBuy) ? (tick <= limit) : (tick >= limit);
    endfunction

    function void remove_from_level(int unsigned slot);
      int unsigned key;
      key = level_key(orders[slot].inst, orders[slot].side, orders[slot].tick);
      foreach (levels[key][index]) begin
        if (levels[key][index] == slot) begin
          levels[key].delete(index);
          return;
        end
      end
      $fatal(1, "model: slot %0d missing from its level", slot);
    endfunction

    function void remove_from_session(int unsigned slot);
      int unsigned session;
      session = orders[slot].session;
      foreach (sessions[session][index]) begin
        if (sessions[session][index] == slot) begin
          sessions[session].delete(index);
          return;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Results
    // ------------------------------------------------------------------------

    function crl_result_t blank(int unsigned inst);
      crl_result_t result;
      result            = '0;
      result.instrument = InstW'(inst);
      return result;
    endfunction

    function crl_result_t reject(crl_book_msg_t msg, crl_reason_e reason, bit free_slot);
      crl_result_t result;
      result               = blank(msg.instrument);
      result.kind          = ResReject;
      result.reason        = reason;
      result.order_id      = msg.order_id;
      result.order_session = msg.session;
      result.flags.last    = 1'b1;
      result.pool_op       = free_slot ? PoolFree : PoolNone;
      if (free_slot) release_slot(msg.order_id);
      return result;
    endfunction

    // ------------------------------------------------------------------------
    // Matching of an aggressor, then its remainder
    // ------------------------------------------------------------------------

    // A modified order is on its session list and leaves it with its slot
    function void end_aggressor(order_s agg, bit modify);
      if (modify) begin
        remove_from_session(slot_of(agg.id));
        orders.delete(slot_of(agg.id));
      end
      release_slot(agg.id);
    endfunction

    function void self_cancel_aggressor(order_s agg, int unsigned remaining, bit modify,
                                        ref crl_result_t results[$]);
      crl_result_t result;
      result               = blank(agg.inst);
      result.kind          = ResCancel;
      result.reason        = RsnSelfTrade;
      result.order_id      = agg.id;
      result.order_session = agg.session;
      result.price         = agg.price;
      result.quantity      = remaining;
      result.flags.side    = agg.side;
      result.flags.last    = 1'b1;
      result.pool_op       = PoolFree;
      results.push_back(result);
      end_aggressor(agg, modify);
    endfunction

    function void match_and_rest(crl_book_msg_t msg, order_s agg, int unsigned quantity, bit market,
                                 bit immediate, bit modify, int unsigned limit, bit band_active,
                                 ref crl_result_t results[$]);
      int unsigned remaining;
      bit          stopped_at_limit;
      int unsigned opp_tick;
      bit          opp_side;

      remaining        = quantity;
      stopped_at_limit = 1'b0;
      opp_side         = !agg.side;

      while (remaining != 0 && state[agg.inst] == StateContinuous) begin
        int unsigned key;
        int unsigned slot;
        int unsigned fill;
        bit          refill;
        bit          done;
        crl_result_t result;

        if (!best(agg.inst, opp_side, opp_tick)) break;
        if (!crosses(agg.side, opp_tick, limit)) begin
          stopped_at_limit = 1'b1;
          break;
        end
        key  = level_key(agg.inst, opp_side, opp_tick);
        slot = levels[key][0];

        // Self-trade prevention
        if (en_stp && agg.stp_mode != StpNone && agg.group != 0 &&
            orders[slot].group == agg.group) begin
          int unsigned leaves;
          leaves = orders[slot].visible + orders[slot].hidden;
          if (agg.stp_mode == StpCancelAggressor) begin
            self_cancel_aggressor(agg, remaining, modify, results);
            return;
          end

          result                   = blank(agg.inst);
          result.reason            = RsnSelfTrade;
          result.order_id          = orders[slot].id;
          result.order_session     = orders[slot].session;
          result.price             = orders[slot].price;
          result.flags.side        = opp_side;
          result.flags.was_resting = 1'b1;
          book_changed[agg.inst]   = 1'b1;

          // Decrement reports the reduction to both sides in one record
          if (agg.stp_mode == StpDecrement) begin
            int unsigned reduction;
            reduction = (remaining < leaves) ? remaining : leaves;
            remaining -= reduction;
            result.quantity         = reduction;
            result.leaves           = leaves - reduction;
            result.contra_id        = agg.id;
            result.contra_session   = agg.session;
            result.contra_leaves    = remaining;
            result.flags.stp_contra = 1'b1;
            result.flags.last       = remaining == 0;
            result.free_contra      = remaining == 0;
            // The hidden part goes first, so the order keeps its display and
            // its place, and a decrement never refills
            if (reduction < leaves) begin
              orders[slot].visible = (orders[slot].visible < leaves - reduction) ?
                  orders[slot].visible : leaves - reduction;
              orders[slot].hidden = leaves - reduction - orders[slot].visible;
              result.kind = ResReduce;
              result.display = orders[slot].visible;
            end else begin
              result.kind    = ResCancel;
              result.display = orders[slot].visible;
              result.pool_op = PoolUnlinkFree;
              void'(levels[key].pop_front());
              remove_from_session(slot);
              release_slot(orders[slot].id);
              orders.delete(slot);
            end
            results.push_back(result);
            if (remaining == 0) begin
              end_aggressor(agg, modify);
              return;
            end
            continue;
          end

          // Cancel resting, or cancel both
          result.kind     = ResCancel;
          result.quantity = leaves;
          result.display  = orders[slot].visible;
          result.pool_op  = PoolUnlinkFree;
          void'(levels[key].pop_front());
          remove_from_session(slot);
          release_slot(orders[slot].id);
          orders.delete(slot);
          results.push_back(result);
          if (agg.stp_mode == StpCancelBoth) begin
            self_cancel_aggressor(agg, remaining, modify, results);
            return;
          end
          continue;
        end

        fill = (remaining < orders[slot].visible) ? remaining : orders[slot].visible;
        orders[slot].visible -= fill;
        remaining -= fill;
        refill = en_iceberg && orders[slot].visible == 0 && orders[slot].hidden != 0;
        done   = orders[slot].visible == 0 && !refill;
        if (refill) begin
          int unsigned amount;
          amount = (orders[slot].peak < orders[slot].hidden) ? orders[slot].peak :
                   orders[slot].hidden;
          orders[slot].visible = amount;
          orders[slot].hidden -= amount;
          void'(levels[key].pop_front());
          levels[key].push_back(slot);
        end

        result                      = blank(agg.inst);
        result.kind                 = ResFill;
        result.order_id             = orders[slot].id;
        result.order_session        = orders[slot].session;
        result.contra_id            = agg.id;
        result.contra_session       = agg.session;
        result.price                = orders[slot].price;
        result.quantity             = fill;
        result.leaves               = orders[slot].visible + orders[slot].hidden;
        result.contra_leaves        = remaining;
        result.display              = orders[slot].visible;
        result.flags.side           = opp_side;
        result.flags.was_resting    = 1'b1;
        result.flags.refill         = refill;
        result.flags.aggressor_done = remaining == 0;
        result.flags.last           = remaining == 0;
        result.pool_op              = done ? PoolUnlinkFree : PoolNone;
        result.free_contra          = remaining == 0;
        results.push_back(result);
        last_price[agg.inst]   = orders[slot].price;
        book_changed[agg.inst] = 1'b1;

        if (done) begin
          void'(levels[key].pop_front());
          remove_from_session(slot);
          release_slot(orders[slot].id);
          orders.delete(slot);
        end
        if (remaining == 0) end_aggressor(agg, modify);
      end

      if (remaining == 0) return;

      if (market || immediate) begin
        crl_result_t result;
        result = blank(agg.inst);
        result.kind = ResCancel;
        result.reason        = !market ? RsnIocRemainder :
                               (band_active && stopped_at_limit) ? RsnBandRemainder :
                               RsnMarketRemainder;
        result.order_id = agg.id;
        result.order_session = agg.session;
        result.price = agg.price;
        result.quantity = remaining;
        result.flags.side = agg.side;
        result.flags.last = 1'b1;
        result.pool_op = PoolFree;
        results.push_back(result);
        release_slot(agg.id);
      end else begin
        crl_result_t result;
        int unsigned slot;
        slot         = slot_of(agg.id);
        agg.tick     = limit;
        agg.visible  = (agg.peak != 0 && agg.peak < remaining) ? agg.peak : remaining;
        agg.hidden   = remaining - agg.visible;
        orders[slot] = agg;
        levels[level_key(agg.inst, agg.side, limit)].push_back(slot);
        if (!modify) sessions[agg.session].push_back(slot);
        book_changed[agg.inst] = 1'b1;

        result                 = blank(agg.inst);
        result.kind            = ResPlace;
        result.order_id        = agg.id;
        result.order_session   = agg.session;
        result.price           = agg.price;
        result.leaves          = remaining;
        result.display         = agg.visible;
        result.flags.side      = agg.side;
        result.flags.last      = 1'b1;
        result.pool_op         = modify ? PoolNone : PoolLink;
        results.push_back(result);
      end
    endfunction

    // Band limits of an instrument; returns whether a band applies
    function bit band(crl_book_msg_t msg, output int low, output int high);
      low  = int'(ref_tick[msg.instrument]) - int'(msg.band_ticks);
      high = int'(ref_tick[msg.instrument]) + int'(msg.band_ticks);
      return en_price_band && msg.band_ticks != 0 && ref_valid[msg.instrument];
    endfunction

    // ------------------------------------------------------------------------
    // One sequenced message
    // ------------------------------------------------------------------------

    function void process(crl_book_msg_t msg, ref crl_result_t results[$]);
      results.delete();
      scan_floor = 0;
      unique case (msg.kind)
        BkNew:              process_new(msg, results);
        BkCancel, BkModify: process_named(msg, results);
        BkMassSession:      process_mass(msg, results);
        BkMassInstrument:   process_mass_instrument(msg, results);
        BkIndicative:       indicative(msg, results);
        BkState: begin
          crl_result_t result;
          if (en_auction && state[msg.instrument] == StateCall && msg.state != StateCall) begin
            uncross(msg, results);
          end
          state[msg.instrument] = msg.state;
          result                = blank(msg.instrument);
          result.kind           = ResState;
          result.state          = msg.state;
          result.flags.last     = 1'b1;
          results.push_back(result);
        end
        BkRefPrice: begin
          crl_result_t result;
          ref_valid[msg.instrument] = 1'b1;
          ref_tick[msg.instrument]  = msg.tick;
          result                    = blank(msg.instrument);
          result.kind               = ResAdminAck;
          result.price              = msg.price;
          result.flags.last         = 1'b1;
          results.push_back(result);
        end
        default:            $fatal(1, "model: message kind %0d not modelled", msg.kind);
      endcase
    endfunction

    function void process_new(crl_book_msg_t msg, ref crl_result_t results[$]);
      crl_trade_state_e st;
      bit               market;
      bit               immediate;
      bit               band_active;
      int               low;
      int               high;
      int unsigned      limit;
      int unsigned      best_tick;
      bit               crossing;
      order_s           agg;

      st          = state[msg.instrument];
      market      = msg.ord_type == OrdMarket;
      immediate   = msg.tif != TifDay;
      band_active = band(msg, low, high) && st == StateContinuous;

      if (st == StateClosed || st == StateHalted ||
          ((st == StatePreOpen || st == StateCall) && (market || immediate))) begin
        results.push_back(reject(msg, RsnStateForbids, 1'b1));
        return;
      end
      if (band_active && !market && (int'(msg.tick) < low || int'(msg.tick) > high)) begin
        results.push_back(reject(msg, RsnPriceBand, 1'b1));
        return;
      end

      if (market) begin
        if (msg.side == SideBuy) begin
          limit = (band_active && high < int'(num_ticks - 1)) ? high : num_ticks - 1;
        end else begin
          limit = (band_active && low > 0) ? low : 0;
        end
      end else begin
        limit = msg.tick;
      end

      crossing = st == StateContinuous && best(msg.instrument, !msg.side, best_tick) &&
          crosses(msg.side, best_tick, limit);
      if (msg.post_only && crossing) begin
        results.push_back(reject(msg, RsnPostOnlyCross, 1'b1));
        return;
      end
      // Pre-open takes no order that would cross, because no uncross follows it
      if (st == StatePreOpen && best(msg.instrument, !msg.side, best_tick) &&
          crosses(msg.side, best_tick, limit)) begin
        results.push_back(reject(msg, RsnStateForbids, 1'b1));
        return;
      end

      agg.id        = msg.order_id;
      agg.inst      = msg.instrument;
      agg.side      = msg.side;
      agg.tick      = limit;
      agg.price     = msg.price;
      agg.peak      = (en_iceberg && msg.ord_type == OrdIceberg) ? msg.aux_qty : 0;
      agg.session   = msg.session;
      agg.group     = msg.stp_group;
      agg.stp_mode  = crl_stp_e'(msg.stp_mode);
      agg.post_only = msg.post_only;

      if (st == StateContinuous && (msg.tif == TifFok || msg.ord_type == OrdMinQty)) begin
        if (!prescan(msg, limit, crossing, results)) begin
          results.push_back(reject(msg, (msg.tif == TifFok) ? RsnFokUnfilled : RsnMinQtyUnmet, 1'b1
                            ));
          return;
        end
      end
      match_and_rest(msg, agg, msg.quantity, market, immediate, 1'b0, limit, band_active, results);
    endfunction

    // Count the quantity reachable up to the limit, one step record per level,
    // or per order when self-trade prevention applies. Returns enough or not.
    function bit prescan(crl_book_msg_t msg, int unsigned limit, bit crossing,
                         ref crl_result_t results[$]);
      longint unsigned needed;
      longint unsigned sum;
      bit              by_order;
      bit              stop;
      bit              opp_side;

      needed   = (msg.tif == TifFok) ? msg.quantity : msg.aux_qty;
      by_order = en_stp && msg.stp_mode != StpNone && msg.stp_group != 0;
      opp_side = !msg.side;
      sum      = 0;
      stop     = 1'b0;
      if (!crossing) return 1'b0;

      for (int unsigned step = 0; step < num_ticks && !stop && sum < needed; step++) begin
        int unsigned tick;
        int unsigned key;
        tick = (opp_side == SideSell) ? step : num_ticks - 1 - step;
        if (!crosses(msg.side, tick, limit)) break;
        key = level_key(msg.instrument, opp_side, tick);
        if (level_empty(key)) continue;
        if (!by_order) begin
          foreach (levels[key][index]) begin
            sum += orders[levels[key][index]].visible + orders[levels[key][index]].hidden;
          end
          if (sum > needed) sum = needed;
          results.push_back(step_result(msg, sum));
        end else begin
          longint unsigned pending;
          pending = 0;
          foreach (levels[key][index]) begin
            order_s o;
            bit     own;
            o   = orders[levels[key][index]];
            own = o.group == msg.stp_group;
            if (msg.stp_mode == StpCancelResting) begin
              if (!own) sum += o.visible + o.hidden;
            end else if (own) begin
              stop = 1'b1;
            end else begin
              sum += o.visible;
              pending += o.hidden;
              if (index == levels[key].size() - 1) sum += pending;
            end
            if (sum > needed) sum = needed;
            results.push_back(step_result(msg, sum));
            if (stop || sum >= needed) break;
          end
        end
      end
      return sum >= needed;
    endfunction

    function crl_result_t step_result(crl_book_msg_t msg, longint unsigned sum);
      crl_result_t result;
      result               = blank(msg.instrument);
      result.kind          = ResStep;
      result.order_id      = msg.order_id;
      result.order_session = msg.session;
      result.quantity      = sum;
      return result;
    endfunction

    // Slot in range, in use, same instrument, generation and session
    function bit named_matches(crl_book_msg_t msg);
      int unsigned slot;
      slot = slot_of(msg.order_id);
      if (slot >= num_orders || !orders.exists(slot)) return 1'b0;
      return orders[slot].inst == msg.instrument && orders[slot].id == msg.order_id &&
          orders[slot].session == msg.session;
    endfunction

    function void process_named(crl_book_msg_t msg, ref crl_result_t results[$]);
      int unsigned slot;
      crl_result_t result;
      order_s      target;
      int unsigned leaves;

      // Every failed check gives the one reason and no field of the row
      if (!named_matches(msg)) begin
        results.push_back(reject(msg, RsnUnknownOrder, 1'b0));
        return;
      end
      slot                     = slot_of(msg.order_id);

      target                   = orders[slot];
      leaves                   = target.visible + target.hidden;

      result                   = blank(msg.instrument);
      result.order_id          = msg.order_id;
      result.order_session     = target.session;
      result.price             = target.price;
      result.flags.side        = target.side;
      result.flags.was_resting = 1'b1;

      if (msg.kind == BkCancel) begin
        result.kind       = ResCancel;
        result.reason     = RsnRequested;
        result.quantity   = leaves;
        result.display    = target.visible;
        result.flags.last = 1'b1;
        result.pool_op    = PoolUnlinkFree;
        results.push_back(result);
        remove_from_level(slot);
        remove_from_session(slot);
        release_slot(target.id);
        orders.delete(slot);
        book_changed[msg.instrument] = 1'b1;
        return;
      end

      // Modify
      if (state[msg.instrument] == StateClosed || state[msg.instrument] == StateHalted) begin
        results.push_back(reject(msg, RsnStateForbids, 1'b0));
        return;
      end

      if (msg.tick == target.tick && msg.quantity <= leaves) begin
        int unsigned new_visible;
        new_visible          = (target.visible < msg.quantity) ? target.visible : msg.quantity;
        orders[slot].visible = new_visible;
        orders[slot].hidden  = msg.quantity - new_visible;
        result.kind          = ResReduce;
        result.quantity      = leaves - msg.quantity;
        result.leaves        = msg.quantity;
        result.display       = new_visible;
        result.flags.last    = 1'b1;
        results.push_back(result);
        book_changed[msg.instrument] = 1'b1;
        return;
      end

      begin
        bit          band_active;
        int          low;
        int          high;
        int unsigned best_tick;
        bit          crossing;
        band_active = band(msg, low, high) && state[msg.instrument] == StateContinuous;
        if (band_active && (int'(msg.tick) < low || int'(msg.tick) > high)) begin
          results.push_back(reject(msg, RsnPriceBand, 1'b0));
          return;
        end
        crossing = state[msg.instrument] == StateContinuous && best(
            msg.instrument, !target.side, best_tick) && crosses(target.side, best_tick, msg.tick);
        if (target.post_only && crossing) begin
          results.push_back(reject(msg, RsnPostOnlyCross, 1'b0));
          return;
        end
        if (state[msg.instrument] == StatePreOpen && best(msg.instrument, !target.side, best_tick) &&
            crosses(target.side, best_tick, msg.tick)) begin
          results.push_back(reject(msg, RsnStateForbids, 1'b0));
          return;
        end

        result.kind     = ResUnlink;
        result.quantity = leaves;
        result.display  = target.visible;
        results.push_back(result);
        remove_from_level(slot);
        book_changed[msg.instrument] = 1'b1;

        target.price = msg.price;
        match_and_rest(msg, target, msg.quantity, 1'b0, 1'b0, 1'b1, msg.tick, band_active, results);
      end
    endfunction

    function crl_reason_e mass_reason(crl_book_msg_t msg);
      return (msg.aux_qty[7:0] != 0) ? crl_reason_e'(msg.aux_qty[7:0]) : RsnMassCancel;
    endfunction

    function crl_result_t mass_cancel_one(crl_book_msg_t msg, int unsigned slot);
      crl_result_t result;
      order_s      target;
      target                   = orders[slot];
      result                   = blank(target.inst);
      result.kind              = ResCancel;
      result.reason            = mass_reason(msg);
      result.order_id          = target.id;
      result.order_session     = target.session;
      result.price             = target.price;
      result.quantity          = target.visible + target.hidden;
      result.display           = target.visible;
      result.flags.side        = target.side;
      result.flags.was_resting = 1'b1;
      result.pool_op           = PoolUnlinkFree;
      remove_from_level(slot);
      remove_from_session(slot);
      release_slot(target.id);
      orders.delete(slot);
      book_changed[target.inst] = 1'b1;
      return result;
    endfunction

    function crl_result_t mass_done(crl_book_msg_t msg, int unsigned count);
      crl_result_t result;
      result               = blank(msg.instrument);
      result.kind          = ResMassDone;
      result.order_session = msg.session;
      result.quantity      = count;
      result.flags.last    = 1'b1;
      return result;
    endfunction

    // Every session on one instrument: buys then sells, ticks upward, each
    // level in queue order. One session on one instrument: its session list
    // in link order.
    function void process_mass_instrument(crl_book_msg_t msg, ref crl_result_t results[$]);
      int unsigned targets[$];
      if (msg.quantity[0]) begin
        for (int side = 0; side < 2; side++) begin
          for (int unsigned tick = 0; tick < num_ticks; tick++) begin
            int unsigned key;
            key = level_key(msg.instrument, side, tick);
            if (!level_empty(key)) targets = {targets, levels[key]};
          end
        end
      end else if (sessions.exists(msg.session)) begin
        foreach (sessions[msg.session][index]) begin
          if (orders[sessions[msg.session][index]].inst == msg.instrument) begin
            targets.push_back(sessions[msg.session][index]);
          end
        end
      end
      foreach (targets[index]) results.push_back(mass_cancel_one(msg, targets[index]));
      results.push_back(mass_done(msg, targets.size()));
    endfunction

    function void process_mass(crl_book_msg_t msg, ref crl_result_t results[$]);
      int unsigned targets[$];
      if (sessions.exists(msg.session)) targets = sessions[msg.session];
      foreach (targets[index]) results.push_back(mass_cancel_one(msg, targets[index]));
      results.push_back(mass_done(msg, targets.size()));
    endfunction

    // ------------------------------------------------------------------------
    // Auction
    // ------------------------------------------------------------------------

    function longint unsigned level_leaves(int unsigned inst, bit side, int unsigned tick);
      longint unsigned sum;
      int unsigned     key;
      sum = 0;
      key = level_key(inst, side, tick);
      if (levels.exists(key)) begin
        foreach (levels[key][index]) begin
          sum += orders[levels[key][index]].visible + orders[levels[key][index]].hidden;
        end
      end
      return sum;
    endfunction

    // Crossed range from the best ask up to the best bid
    function bit crossed_range(int unsigned inst, output int unsigned low,
                               output int unsigned high);
      if (!best(inst, SideSell, low) || !best(inst, SideBuy, high)) return 1'b0;
      return low <= high;
    endfunction

    // Uncross tick by brute force over every tick: largest executable volume,
    // then smallest imbalance, then nearest the reference, lower on a tie
    function bit uncross_tick(int unsigned inst, output int unsigned tick,
                              output longint unsigned volume, output longint unsigned imbalance);
      int unsigned reference;
      bit          found;
      reference = ref_valid[inst] ? ref_tick[inst] : 0;
      found     = 1'b0;
      volume    = 0;
      imbalance = 0;
      tick      = 0;
      for (int unsigned price = 0; price < num_ticks; price++) begin
        longint unsigned buy_above;
        longint unsigned sell_below;
        longint unsigned executed;
        longint unsigned surplus;
        int unsigned     distance;
        int unsigned     best_distance;
        buy_above  = 0;
        sell_below = 0;
        for (int unsigned other = price; other < num_ticks; other++) begin
          buy_above += level_leaves(inst, SideBuy, other);
        end
        for (int unsigned other = 0; other <= price; other++) begin
          sell_below += level_leaves(inst, SideSell, other);
        end
        executed      = (buy_above < sell_below) ? buy_above : sell_below;
        surplus       = (buy_above > sell_below) ? buy_above - sell_below : sell_below - buy_above;
        distance      = (price > reference) ? price - reference : reference - price;
        best_distance = (tick > reference) ? tick - reference : reference - tick;
        if (executed == 0) continue;
        if (!found || executed > volume || (executed == volume && surplus < imbalance) ||
            (executed == volume && surplus == imbalance && distance < best_distance)) begin
          found     = 1'b1;
          tick      = price;
          volume    = executed;
          imbalance = surplus;
        end
      end
      return found;
    endfunction

    // The scan records are left to the testbench, because their number
    // depends on the schedule. Each op reads at most four level entries, so
    // the scan takes at least a quarter of the occupied entries in the range.
    function void scan_steps(int unsigned inst, int unsigned low, int unsigned high);
      int unsigned entries;
      entries = 0;
      for (int unsigned tick = low; tick <= high; tick++) begin
        if (!level_empty(level_key(inst, SideBuy, tick))) entries++;
        if (!level_empty(level_key(inst, SideSell, tick))) entries++;
      end
      scan_floor = (entries + 3) / 4;
    endfunction

    // Volume and imbalance are 64 bits wide, split over two fields each
    function crl_result_t auction_result(crl_res_kind_e kind, int unsigned inst, int unsigned tick,
                                         longint unsigned volume, longint unsigned imbalance);
      crl_result_t result;
      result               = blank(inst);
      result.kind          = kind;
      result.price         = price_base + tick * price_step;
      result.quantity      = volume[31:0];
      result.order_id      = volume[63:32];
      result.leaves        = imbalance[31:0];
      result.contra_leaves = imbalance[63:32];
      return result;
    endfunction

    function void indicative(crl_book_msg_t msg, ref crl_result_t results[$]);
      crl_result_t     result;
      int unsigned     low;
      int unsigned     high;
      int unsigned     tick;
      longint unsigned volume;
      longint unsigned imbalance;
      result = blank(msg.instrument);
      if (!en_auction || state[msg.instrument] != StateCall) begin
        result.kind = ResNone;
      end else if (!crossed_range(msg.instrument, low, high)) begin
        result.kind = ResIndicative;
      end else if (!uncross_tick(msg.instrument, tick, volume, imbalance)) begin
        result.kind = ResIndicative;
      end else begin
        scan_steps(msg.instrument, low, high);
        result = auction_result(ResIndicative, msg.instrument, tick, volume, imbalance);
      end
      result.flags.last = 1'b1;
      results.push_back(result);
    endfunction

    function void leave_book(int unsigned slot);
      remove_from_level(slot);
      remove_from_session(slot);
      release_slot(orders[slot].id);
      orders.delete(slot);
    endfunction

    // One side at the uncross price from its best level inward, in
    // price-time priority, one record per resting order taken
    function void auction_sweep(int unsigned inst, bit side, int unsigned tick,
                                ref longint unsigned left, ref crl_result_t results[$]);
      while (left != 0) begin
        int unsigned level_tick;
        int unsigned key;
        int unsigned slot;
        int unsigned fill;
        bit          refill;
        bit          done;
        crl_result_t result;

        if (!best(inst, side, level_tick)) break;
        if ((side == SideBuy) ? level_tick < tick : level_tick > tick) break;
        key  = level_key(inst, side, level_tick);
        slot = levels[key][0];

        fill = (left < longint'(orders[slot].visible)) ? int'(left) : orders[slot].visible;
        orders[slot].visible -= fill;
        left -= fill;
        refill = en_iceberg && orders[slot].visible == 0 && orders[slot].hidden != 0;
        done   = orders[slot].visible == 0 && !refill;
        if (refill) begin
          int unsigned amount;
          amount = (orders[slot].peak < orders[slot].hidden) ? orders[slot].peak :
                   orders[slot].hidden;
          orders[slot].visible = amount;
          orders[slot].hidden -= amount;
          void'(levels[key].pop_front());
          levels[key].push_back(slot);
        end

        result                   = blank(inst);
        result.kind              = ResAuctionFill;
        result.order_id          = orders[slot].id;
        result.order_session     = orders[slot].session;
        result.price             = price_base + tick * price_step;
        result.quantity          = fill;
        result.leaves            = orders[slot].visible + orders[slot].hidden;
        result.display           = orders[slot].visible;
        result.flags.side        = side;
        result.flags.refill      = refill;
        result.flags.was_resting = 1'b1;
        result.pool_op           = done ? PoolUnlinkFree : PoolNone;
        results.push_back(result);
        last_price[inst]   = price_base + tick * price_step;
        book_changed[inst] = 1'b1;
        if (done) leave_book(slot);
      end
    endfunction

    // The volume is executed twice, once down the bids and once up the asks
    function void uncross(crl_book_msg_t msg, ref crl_result_t results[$]);
      int unsigned     inst;
      int unsigned     low;
      int unsigned     high;
      int unsigned     tick;
      longint unsigned volume;
      longint unsigned imbalance;
      longint unsigned left;
      crl_result_t     result;
      inst = msg.instrument;
      // A book that does not cross still gets its uncross record, all zero
      if (!crossed_range(inst, low, high) || !uncross_tick(inst, tick, volume, imbalance)) begin
        result      = blank(inst);
        result.kind = ResUncross;
        results.push_back(result);
        return;
      end
      scan_steps(inst, low, high);
      results.push_back(auction_result(ResUncross, inst, tick, volume, imbalance));
      left = volume;
      auction_sweep(inst, SideBuy, tick, left, results);
      if (left != 0) $fatal(1, "model: bids short of the uncross volume by %0d", left);
      left = volume;
      auction_sweep(inst, SideSell, tick, left, results);
      if (left != 0) $fatal(1, "model: asks short of the uncross volume by %0d", left);
    endfunction

    // ------------------------------------------------------------------------
    // Queries for stimulus
    // ------------------------------------------------------------------------

    function bit pick_live(int unsigned inst, int unsigned pick, output order_s order);
      int unsigned seen;
      seen = 0;
      foreach (orders[slot]) begin
        if (orders[slot].inst == inst) begin
          if (seen == pick) begin
            order = orders[slot];
            return 1'b1;
          end
          seen++;
        end
      end
      return 1'b0;
    endfunction

    function int unsigned live_count(int unsigned inst);
      int unsigned count;
      count = 0;
      foreach (orders[slot]) if (orders[slot].inst == inst) count++;
      return count;
    endfunction

  endclass

  // ==========================================================================
  // Message builders
  // ==========================================================================

  class crl_book_messages;

    bit          stp_random;
    int unsigned band_instrument;
    int unsigned band_width;
    int unsigned price_base;
    int unsigned price_step;

    function new(int unsigned base, int unsigned step);
      stp_random      = 1'b1;
      band_instrument = 2;
      band_width      = 5;
      price_base      = base;
      price_step      = step;
    endfunction

    function int unsigned band_of(int unsigned inst);
      return (inst == band_instrument) ? band_width : 0;
    endfunction

    function int unsigned price_of(int unsigned tick);
      return price_base + tick * price_step;
    endfunction

    function crl_book_msg_t new_order(
        int unsigned inst, int unsigned session, bit side, int unsigned tick, int unsigned quantity,
        crl_ord_type_e ord_type, crl_tif_e tif, bit post_only, int unsigned aux);
      crl_book_msg_t msg;
      msg            = '0;
      msg.kind       = BkNew;
      msg.instrument = InstW'(inst);
      msg.session    = SessionW'(session);
      msg.stp_group  = GroupW'(session / 2 + 1);
      msg.stp_mode   = (stp_random && $urandom_range(1)) ? crl_stp_e'($urandom_range(4)) : StpNone;
      msg.side       = crl_side_e'(side);
      msg.ord_type   = ord_type;
      msg.tif        = tif;
      msg.post_only  = post_only;
      msg.tick       = (ord_type == OrdMarket) ? '0 : TickW'(tick);
      msg.price      = (ord_type == OrdMarket) ? '0 : price_of(tick);
      msg.quantity   = quantity;
      msg.aux_qty    = aux;
      msg.band_ticks = TickW'(band_of(inst));
      return msg;
    endfunction

    function crl_book_msg_t named(crl_book_kind_e kind, int unsigned inst, int unsigned session,
                                  int unsigned id, int unsigned tick, int unsigned quantity);
      crl_book_msg_t msg;
      msg            = '0;
      msg.kind       = kind;
      msg.instrument = InstW'(inst);
      msg.session    = SessionW'(session);
      msg.order_id   = id;
      msg.tick       = TickW'(tick);
      msg.price      = price_of(tick);
      msg.quantity   = quantity;
      msg.band_ticks = TickW'(band_of(inst));
      return msg;
    endfunction

    function crl_book_msg_t state_msg(int unsigned inst, crl_trade_state_e state);
      crl_book_msg_t msg;
      msg            = '0;
      msg.kind       = BkState;
      msg.instrument = InstW'(inst);
      msg.state      = state;
      return msg;
    endfunction

    function crl_book_msg_t indicative_msg(int unsigned inst);
      crl_book_msg_t msg;
      msg            = '0;
      msg.kind       = BkIndicative;
      msg.instrument = InstW'(inst);
      return msg;
    endfunction

    function crl_book_msg_t ref_msg(int unsigned inst, int unsigned tick);
      crl_book_msg_t msg;
      msg            = '0;
      msg.kind       = BkRefPrice;
      msg.instrument = InstW'(inst);
      msg.tick       = TickW'(tick);
      msg.price      = price_of(tick);
      return msg;
    endfunction

    function crl_book_msg_t mass_msg(int unsigned session, bit disconnect);
      crl_book_msg_t msg;
      msg         = '0;
      msg.kind    = BkMassSession;
      msg.barrier = 1'b1;
      msg.session = SessionW'(session);
      msg.aux_qty = QtyW'(disconnect ? RsnDisconnect : RsnMassCancel);
      return msg;
    endfunction

    function crl_book_msg_t mass_inst_msg(int unsigned inst, int unsigned session,
                                          bit all_sessions);
      crl_book_msg_t msg;
      msg            = '0;
      msg.kind       = BkMassInstrument;
      msg.barrier    = 1'b1;
      msg.instrument = InstW'(inst);
      msg.session    = SessionW'(session);
      msg.quantity   = QtyW'(all_sessions);
      msg.aux_qty    = QtyW'(RsnMassCancel);
      return msg;
    endfunction

  endclass

endpackage
