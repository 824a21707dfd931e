// ============================================================================
// crl_tb_book.svh
// Feed consumer that rebuilds every book
// ============================================================================

typedef struct {
  int     instrument;
  bit     side;
  int     tick;
  int     price;
  longint visible;
  longint next;
  longint prev;
} tb_feed_order_t;

class crl_tb_book;

  crl_tb_model      model;
  crl_tb_scoreboard owner;
  tb_feed_order_t   book_orders[longint];
  longint           head[longint];
  longint           tail[longint];
  crl_trade_state_e state[int];
  int unsigned      channel_seq[int];
  int unsigned      events;

  function new(crl_tb_model reference);
    model = reference;
  endfunction

  function void reset();
    book_orders.delete();
    head.delete();
    tail.delete();
    state.delete();
    channel_seq.delete();
    events = 0;
  endfunction

  function longint key(int instrument, bit side, int tick);
    return model.level_key(instrument, side, tick);
  endfunction

  function int best(int instrument, bit side);
    if (side == SideBuy) begin
      for (int tick = int'(model.cfg.NumTicks) - 1; tick >= 0; tick--)
      if (head.exists(key(instrument, side, tick))) return tick;
    end else begin
      for (int tick = 0; tick < int'(model.cfg.NumTicks); tick++)
      if (head.exists(key(instrument, side, tick))) return tick;
    end
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // Level queues
  // --------------------------------------------------------------------------

  function void append(longint id);
    longint level;
    level = key(book_orders[id].instrument, book_orders[id].side, book_orders[id].tick);
    book_orders[id].next = -1;
    if (!head.exists(level)) begin
      book_orders[id].prev = -1;
      head[level] = id;
    end else begin
      book_orders[id].prev = tail[level];
      book_orders[tail[level]].next = id;
    end
    tail[level] = id;
  endfunction

  function void unlink(longint id);
    longint level;
    longint prev;
    longint next;
    level = key(book_orders[id].instrument, book_orders[id].side, book_orders[id].tick);
    prev  = book_orders[id].prev;
    next  = book_orders[id].next;
    if (prev >= 0) book_orders[prev].next = next;
    else head[level] = next;
    if (next >= 0) book_orders[next].prev = prev;
    else tail[level] = prev;
    if (head[level] < 0) begin
      head.delete(level);
      tail.delete(level);
    end
  endfunction

  function void remove(longint id);
    unlink(id);
    book_orders.delete(id);
  endfunction

  // --------------------------------------------------------------------------
  // Checks on the engine's own events
  // --------------------------------------------------------------------------

  function bit known(longint id, string what);
    if (book_orders.exists(id)) return 1'b1;
    tb_error($sformatf("feed book: %s names order %0h that is not in the book", what, id));
    return 1'b0;
  endfunction

  // Fills must hit the head of the best level at the resting price
  function void check_priority(longint id, int price, string what);
    tb_feed_order_t entry;
    entry = book_orders[id];
    if (price != entry.price)
      tb_error($sformatf(
               "feed book: %s of %0h at price %0d, resting price %0d", what, id, price, entry.price
               ));
    if (best(entry.instrument, entry.side) != entry.tick)
      tb_error($sformatf(
               "feed book: %s of %0h at tick %0d, best level is tick %0d",
               what,
               id,
               entry.tick,
               best(
                   entry.instrument, entry.side
               )
               ));
    else if (head[key(entry.instrument, entry.side, entry.tick)] != id)
      tb_error($sformatf("feed book: %s of %0h, which is not the head of its level", what, id));
  endfunction

  function void consume(crl_feed_t feed, int unsigned tdest);
    longint      id;
    int          instrument;
    int          tick;
    int          channel;
    crl_reason_e reason;
    events++;
    id         = longint'(feed.order_id);
    instrument = int'(feed.instrument);
    if (instrument >= int'(model.cfg.NumInstruments)) begin
      tb_error($sformatf("feed: instrument %0d out of range", instrument));
      return;
    end

    // Channel and sequence number
    channel = int'(model.inst_def[instrument].channel);
    if (tdest != channel)
      tb_error($sformatf(
               "feed: tdest %0d for instrument %0d on channel %0d", tdest, instrument, channel));
    if (!channel_seq.exists(channel)) channel_seq[channel] = 0;
    channel_seq[channel]++;
    if (feed.channel_seq != channel_seq[channel])
      tb_error($sformatf(
               "feed: channel %0d sequence %0d, expected %0d",
               channel,
               feed.channel_seq,
               channel_seq[channel]
               ));

    case (feed.event_type)
      FeedAdd: begin
        int opposite;
        if (book_orders.exists(id)) begin
          tb_error($sformatf("feed book: add of order %0h already in the book", id));
          return;
        end
        reason = model.price_to_tick(instrument, int'(feed.price), tick);
        if (reason != RsnNone) begin
          tb_error($sformatf("feed book: add at price %0d outside the ladder", feed.price));
          return;
        end
        book_orders[id] = '{
            instrument: instrument,
            side: feed.flags[FeedFlagSide],
            tick: tick,
            price: int'(feed.price),
            visible: feed.quantity,
            next: -1,
            prev: -1
        };
        append(id);
        opposite = best(instrument, !feed.flags[FeedFlagSide]);
        if (opposite >= 0 && (!state.exists(
                instrument
            ) || state[instrument] != StateCall) &&
                ((feed.flags[FeedFlagSide] == SideBuy && opposite <= tick) ||
                 (feed.flags[FeedFlagSide] == SideSell && opposite >= tick)))
          tb_error($sformatf(
                   "feed book: instrument %0d crossed at rest after add of %0h", instrument, id));
      end
      FeedExecute, FeedExecReplenish: begin
        if (!known(id, "execute")) return;
        check_priority(id, int'(feed.price), "execute");
        if (feed.quantity > book_orders[id].visible)
          tb_error($sformatf(
                   "feed book: execute of %0d above visible %0d of %0h",
                   feed.quantity,
                   book_orders[id].visible,
                   id
                   ));
        book_orders[id].visible -= feed.quantity;
        if (feed.event_type == FeedExecute) begin
          if (feed.aux != book_orders[id].visible)
            tb_error($sformatf(
                     "feed book: execute of %0h shows %0d left, book has %0d",
                     id,
                     feed.aux,
                     book_orders[id].visible
                     ));
          if (book_orders[id].visible <= 0) remove(id);
        end else begin
          if (book_orders[id].visible != 0)
            tb_error(
                $sformatf(
                "feed book: replenish of %0h with %0d still visible", id, book_orders[id].visible));
          book_orders[id].visible = feed.aux;
          unlink(id);
          append(id);
        end
      end
      FeedDelete: begin
        if (known(id, "delete")) remove(id);
      end
      FeedReduce: begin
        if (known(id, "reduce")) begin
          book_orders[id].visible = feed.aux;
          if (feed.aux == 0) remove(id);
        end
      end
      FeedUncross: begin
        longint sell;
        sell = longint'(feed.aux);
        if (known(id, "auction trade") && known(sell, "auction trade")) begin
          book_orders[id].visible -= feed.quantity;
          book_orders[sell].visible -= feed.quantity;
          if (book_orders[id].visible <= 0) remove(id);
          if (book_orders[sell].visible <= 0) remove(sell);
        end
      end
      FeedState:      state[instrument] = crl_trade_state_e'(feed.aux[2:0]);
      FeedIndicative: ;
      default:        tb_error($sformatf("feed: unknown event type %0h", feed.event_type));
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Comparison with the model
  // --------------------------------------------------------------------------

  function string level_text(int instrument, bit side, int tick);
    longint id;
    string  text;
    text = "";
    if (!head.exists(key(instrument, side, tick))) return text;
    id = head[key(instrument, side, tick)];
    while (id >= 0) begin
      text = {text, $sformatf(" %0h:%0d", id, book_orders[id].visible)};
      id   = book_orders[id].next;
    end
    return text;
  endfunction

  // Quiet checkpoint: the feed book against the model, then through the
  // owner against the engine's RAMs and the engine's reports
  function int compare_model();
    int mismatches;
    mismatches = compare_with_model();
    if (owner != null) mismatches += owner.check_engine_books();
    return mismatches;
  endfunction

  function int compare_with_model();
    int mismatches;
    mismatches = 0;
    for (int instrument = 0; instrument < int'(model.cfg.NumInstruments); instrument++) begin
      for (int side = 0; side < 2; side++) begin
        for (int tick = 0; tick < int'(model.cfg.NumTicks); tick++) begin
          string seen;
          string expected;
          seen     = level_text(instrument, side, tick);
          expected = model.level_text(instrument, side, tick);
          if (seen != expected) begin
            mismatches++;
            if (mismatches <= 8)
              tb_error($sformatf(
                       "book %0d side %0d tick %0d: feed has [%s], model has [%s]",
                       instrument,
                       side,
                       tick,
                       seen,
                       expected
                       ));
          end
        end
      end
      if (model.inst_state[instrument] != StateCall && model.crossed(instrument))
        tb_error($sformatf("model book %0d crossed at rest outside call", instrument));
    end
    return mismatches;
  endfunction

endclass
