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
  int unsigned      events;

  // Channel state: sequence number, upper half of the time, and whether the
  // last event was a FeedTime
  int unsigned      channel_seq[int];
  logic [31:0]      channel_upper[int];
  bit               channel_time_last[int];

  // Open uncross of an instrument: price and volume from FeedUncross, and
  // the executes seen so far on each side
  bit               uncross_open[int];
  int               uncross_price[int];
  longint           uncross_volume[int];
  longint           uncross_filled[int][2];

  function new(crl_tb_model reference);
    model = reference;
  endfunction

  function void reset();
    book_orders.delete();
    head.delete();
    tail.delete();
    state.delete();
    channel_seq.delete();
    channel_upper.delete();
    channel_time_last.delete();
    uncross_open.delete();
    uncross_price.delete();
    uncross_volume.delete();
    uncross_filled.delete();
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

  // Fills must hit the head of the best level of the order's side
  function void check_priority(longint id, string what);
    tb_feed_order_t entry;
    entry = book_orders[id];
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

  // --------------------------------------------------------------------------
  // Channel sequence and time
  // --------------------------------------------------------------------------

  // Checks the channel's sequence number and the time rule, and gives the
  // event's full time
  function logic [63:0] channel_time(tb_feed_t feed, int unsigned channel);
    logic [63:0] full_time;
    if (!channel_seq.exists(channel)) channel_seq[channel] = 0;
    channel_seq[channel]++;
    if (feed.channel_seq != channel_seq[channel])
      tb_error($sformatf(
               "feed: channel %0d sequence %0d, expected %0d",
               channel,
               feed.channel_seq,
               channel_seq[channel]
               ));

    if (feed.event_type == FeedTime) begin
      if (channel_time_last.exists(channel) && channel_time_last[channel])
        tb_error($sformatf("feed: two FeedTime events in a row on channel %0d", channel));
      else if (channel_upper.exists(channel) && channel_upper[channel] == feed.time_offset)
        tb_error($sformatf(
                 "feed: FeedTime on channel %0d repeats the upper half %0h", channel, feed.time_offset
                 ));
      channel_upper[channel]     = feed.time_offset;
      channel_time_last[channel] = 1'b1;
      return {feed.time_offset, 32'h0};
    end

    channel_time_last[channel] = 1'b0;
    if (!channel_upper.exists(channel)) begin
      tb_error($sformatf(
               "feed: type %0h event on channel %0d before any FeedTime", feed.event_type, channel));
      return {32'h0, feed.time_offset};
    end
    full_time = {channel_upper[channel], feed.time_offset};
    return full_time;
  endfunction

  // --------------------------------------------------------------------------
  // Uncross
  // --------------------------------------------------------------------------

  // Each side of an uncross executes exactly the volume
  function void close_uncross(int instrument);
    if (!uncross_open.exists(instrument) || !uncross_open[instrument]) return;
    uncross_open[instrument] = 1'b0;
    for (int side = 0; side < 2; side++)
      if (uncross_filled[instrument][side] != uncross_volume[instrument])
        tb_error($sformatf(
                 "feed book: uncross of instrument %0d executed %0d on side %0d, volume %0d",
                 instrument,
                 uncross_filled[instrument][side],
                 side,
                 uncross_volume[instrument]
                 ));
  endfunction

  function void uncross_execute(longint id, longint quantity);
    tb_feed_order_t entry;
    entry = book_orders[id];
    if (!uncross_open.exists(entry.instrument) || !uncross_open[entry.instrument]) begin
      tb_error($sformatf("feed book: uncross execute of %0h without a FeedUncross", id));
      return;
    end
    if ((entry.side == SideBuy && entry.price < uncross_price[entry.instrument]) ||
        (entry.side == SideSell && entry.price > uncross_price[entry.instrument]))
      tb_error($sformatf(
               "feed book: uncross execute of %0h resting at %0d, uncross price %0d",
               id,
               entry.price,
               uncross_price[entry.instrument]
               ));
    uncross_filled[entry.instrument][entry.side] += quantity;
  endfunction

  // --------------------------------------------------------------------------
  // Book changes
  // --------------------------------------------------------------------------

  // Applies one event and returns its full time
  function logic [63:0] consume(tb_feed_t feed, int unsigned tdest);
    longint      id;
    int          instrument;
    int          tick;
    int          channel;
    logic [63:0] full_time;
    crl_reason_e reason;
    events++;
    full_time = channel_time(feed, tdest);
    if (feed.event_type == FeedTime) return full_time;

    id         = longint'(feed.order_id);
    instrument = int'(feed.instrument);
    if (instrument >= int'(model.cfg.NumInstruments)) begin
      tb_error($sformatf("feed: instrument %0d out of range", instrument));
      return full_time;
    end
    // A definition's FeedState can arrive before the model has taken the
    // definition in, and the scoreboard checks the tdest of every event
    channel = int'(model.inst_def[instrument].channel);
    if (tdest != channel && feed.event_type != FeedState)
      tb_error($sformatf(
               "feed: tdest %0d for instrument %0d on channel %0d", tdest, instrument, channel));
    if (!(feed.event_type inside {FeedExecute, FeedExecReplenish}) ||
        !feed.flags[FeedBitUncross])
      close_uncross(instrument);

    case (feed.event_type)
      FeedAdd: begin
        int opposite;
        if (book_orders.exists(id)) begin
          tb_error($sformatf("feed book: add of order %0h already in the book", id));
          return full_time;
        end
        reason = model.price_to_tick(instrument, int'(feed.first_value), tick);
        if (reason != RsnNone) begin
          tb_error($sformatf("feed book: add at price %0d outside the ladder", feed.first_value));
          return full_time;
        end
        book_orders[id] = '{
            instrument: instrument,
            side: feed.flags[FeedBitSide],
            tick: tick,
            price: int'(feed.first_value),
            visible: feed.second_value,
            next: -1,
            prev: -1
        };
        append(id);
        opposite = best(instrument, !feed.flags[FeedBitSide]);
        if (opposite >= 0 && (!state.exists(
                instrument
            ) || state[instrument] != StateCall) &&
                ((feed.flags[FeedBitSide] == SideBuy && opposite <= tick) ||
                 (feed.flags[FeedBitSide] == SideSell && opposite >= tick)))
          tb_error($sformatf(
                   "feed book: instrument %0d crossed at rest after add of %0h", instrument, id));
      end
      FeedExecute, FeedExecReplenish: begin
        longint quantity;
        if (!known(id, "execute")) return full_time;
        quantity = longint'(feed.first_value);
        check_priority(id, "execute");
        if (feed.flags[FeedBitSide] != book_orders[id].side)
          tb_error($sformatf("feed book: execute of %0h with the other side's flag", id));
        if (feed.flags[FeedBitUncross]) uncross_execute(id, quantity);
        if (quantity == 0 || quantity > book_orders[id].visible)
          tb_error($sformatf(
                   "feed book: execute of %0d against visible %0d of %0h",
                   quantity,
                   book_orders[id].visible,
                   id
                   ));
        book_orders[id].visible -= quantity;
        if (feed.event_type == FeedExecute) begin
          if (longint'(feed.second_value) != book_orders[id].visible)
            tb_error($sformatf(
                     "feed book: execute of %0h shows %0d left, book has %0d",
                     id,
                     feed.second_value,
                     book_orders[id].visible
                     ));
          if (book_orders[id].visible <= 0) remove(id);
        end else begin
          if (book_orders[id].visible != 0)
            tb_error(
                $sformatf(
                "feed book: replenish of %0h with %0d still visible", id, book_orders[id].visible));
          if (feed.second_value == 0)
            tb_error($sformatf("feed book: replenish of %0h to zero visible", id));
          book_orders[id].visible = feed.second_value;
          unlink(id);
          append(id);
        end
      end
      FeedDelete: begin
        if (known(id, "delete")) begin
          if (longint'(feed.first_value) != book_orders[id].visible)
            tb_error($sformatf(
                     "feed book: delete of %0h removes %0d, book has %0d visible",
                     id,
                     feed.first_value,
                     book_orders[id].visible
                     ));
          remove(id);
        end
      end
      FeedReduce: begin
        if (known(id, "reduce")) begin
          if (longint'(feed.second_value) > book_orders[id].visible)
            tb_error($sformatf(
                     "feed book: reduce of %0h to %0d visible from %0d",
                     id,
                     feed.second_value,
                     book_orders[id].visible
                     ));
          book_orders[id].visible = feed.second_value;
          if (feed.second_value == 0) remove(id);
        end
      end
      FeedUncross: begin
        uncross_open[instrument]      = 1'b1;
        uncross_price[instrument]     = int'(feed.order_id);
        uncross_volume[instrument]    = longint'({feed.second_value, feed.first_value});
        uncross_filled[instrument][0] = 0;
        uncross_filled[instrument][1] = 0;
      end
      FeedState:      state[instrument] = crl_trade_state_e'(feed.order_id[2:0]);
      FeedIndicative: ;
      default:        ;
    endcase
    return full_time;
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
