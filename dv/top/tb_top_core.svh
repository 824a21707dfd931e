// ============================================================================
// tb_top_core.svh
// Auction, uncross and mass cancel cases of the core
// ============================================================================

typedef struct {
  int session;
  bit side;
  int tick;
  int quantity;
} tb_book_order_t;

// ----------------------------------------------------------------------------
// Journal and release helpers
// ----------------------------------------------------------------------------

longint unsigned release_log[$];
bit              release_watch;
bit              release_watcher_started;

// Sequencer releases, one entry per release while release_watch is set
task start_release_watcher();
  if (release_watcher_started) return;
  release_watcher_started = 1'b1;
  fork
    begin
      longint unsigned seen;
      seen = release_cycle;
      forever begin
        @(tick);
        if (release_cycle != seen) begin
          seen = release_cycle;
          if (release_watch) release_log.push_back(seen);
        end
      end
    end
  join_none
endtask

function bit journal_entry(int gseq, output tb_jrn_msg_t entry);
  foreach (scoreboard.journal_log[i])
  if (int'(scoreboard.journal_log[i].gseq) == gseq) begin
    entry = scoreboard.journal_log[i];
    return 1'b1;
  end
  return 1'b0;
endfunction

function int count_records(tb_jrn_msg_t entry, crl_res_kind_e kind);
  int found;
  found = 0;
  foreach (entry.results[i]) if (entry.results[i].tag == (JrnResultTag | 8'(kind))) found++;
  return found;
endfunction

// Price and 64-bit volume of the first ResUncross record of a message
function bit uncross_summary(tb_jrn_msg_t entry, output int price, output longint volume);
  foreach (entry.results[i])
  if (entry.results[i].tag == (JrnResultTag | 8'(ResUncross))) begin
    price  = int'(entry.results[i].price);
    volume = longint'({entry.results[i].order_id, entry.results[i].quantity});
    return 1'b1;
  end
  return 1'b0;
endfunction

// What the model's uncross would give on the book as it stands
function void model_uncross(int instrument, output int tick, output int price,
                            output longint volume);
  longint imbalance;
  scoreboard.model.uncross_price(instrument, tick, volume, imbalance);
  price = (tick < 0) ? 0 : scoreboard.model.tick_price(instrument, tick);
endfunction

// ----------------------------------------------------------------------------
// T7: uncross behind a long sweep on another instrument
// ----------------------------------------------------------------------------

// Crossed book in call on the auction instrument, refreshed every round
task fill_crossed_book(int instrument, int round);
  admin(make_state(instrument, StateCall));
  admin(make_ref_price(instrument, price_at(instrument, rng.range(10, 29))));
  drain();
  for (int i = 0; i < 12; i++) begin
    int session;
    int quantity;
    session  = session_off_port(0, round + i);
    quantity = rng.range(1, 30);
    if (cfg.EnIceberg && i % 5 == 4)
      submit(session, make_new_order(
             0, 0, instrument, SideBuy, OrdIceberg, TifDay, price_at(instrument, rng.range(14, 29)),
             quantity * 3, quantity), 0);
    else submit(session, limit(instrument, SideBuy, rng.range(14, 29), quantity), 0);
    submit(session_off_port(0, round + i + 1), limit(
           instrument, SideSell, rng.range(10, 25), rng.range(1, 30)), 0);
  end
  drain();
endtask

task test_uncross_behind_sweep();
  localparam int AuctionInst = 6;
  localparam int SweepInst = 3;
  localparam int Resting = 40;
  int              gaps         [$];
  longint unsigned admin_latency;
  longint unsigned order_latency;
  longint unsigned started;
  int              lead;
  int              retries;
  int              round;
  quiet_setup();
  start_release_watcher();

  // Release latency of the mailbox and of a gateway frame
  release_log.delete();
  release_watch = 1'b1;
  started       = cycle;
  admin(make_ref_price(AuctionInst, price_at(AuctionInst, 20)));
  drain();
  admin_latency = (release_log.size() == 1) ? release_log[0] - started : 0;
  release_log.delete();
  started = cycle;
  submit(0, limit(SweepInst, SideBuy, 2, 1), 0);
  drain();
  order_latency = (release_log.size() == 1) ? release_log[0] - started : 0;
  release_watch = 1'b0;
  if (admin_latency == 0 || order_latency == 0) begin
    tb_error("uncross behind sweep: calibration saw no single release");
    return;
  end
  lead = int'(admin_latency) - int'(order_latency);
  $display("uncross behind sweep: mailbox %0d and gateway %0d cycles to release", admin_latency,
           order_latency);
  admin(make_admin_mass(SweepInst));
  drain();

  // A round whose state change still goes first is run again with the
  // aggressor sent two cycles earlier, because the calibration is only as
  // good as the timestamps of the two frames
  gaps    = '{0, 1, 2, 3, 5, 7, 10, 13, 17, 20, 24, 28, 31, 35, 40};
  retries = 0;
  round   = 0;
  while (round < gaps.size()) begin
    int          aggressor_seq;
    int          aggressor_gseq;
    int          state_gseq;
    int          expected_tick;
    int          expected_price;
    longint      expected_volume;
    int          price;
    longint      volume;
    int          order_wait;
    int          admin_wait;
    tb_jrn_msg_t entry;

    fill_crossed_book(AuctionInst, round);
    for (int i = 0; i < Resting; i++)
      submit(session_off_port(0, i), limit(SweepInst, SideSell, 10 + i % 8, rng.range(1, 5)), 0);
    drain();
    model_uncross(AuctionInst, expected_tick, expected_price, expected_volume);
    if (expected_tick < 0) tb_error($sformatf("uncross behind sweep: round %0d book not crossed",
                                              round));

    // The aggressor is released gaps[round] cycles ahead of the state change
    order_wait = (lead - gaps[round] > 0) ? lead - gaps[round] : 0;
    admin_wait = (gaps[round] - lead > 0) ? gaps[round] - lead : 0;
    aggressor_seq = int'(links[0].next_seq);
    release_log.delete();
    release_watch = 1'b1;
    fork
      begin
        wait_cycles(admin_wait);
        admin(make_state(AuctionInst, StateContinuous));
      end
      begin
        wait_cycles(order_wait);
        submit(0, limit(SweepInst, SideBuy, 17, 5 * Resting), 0);
      end
    join
    drain();
    release_watch = 1'b0;

    // Release order, then the uncross against the model
    aggressor_gseq = journal_gseq(0, aggressor_seq, MsgNewOrder);
    state_gseq     = last_state_change(AuctionInst, StateContinuous);
    if (release_log.size() != 2 || aggressor_gseq < 0 || state_gseq < 0) begin
      tb_error($sformatf("uncross behind sweep: round %0d saw %0d releases", round,
                         release_log.size()));
      break;
    end
    $display("uncross behind sweep: round %0d target gap %0d, released %0d cycles apart, %0s",
             round, gaps[round], int'(release_log[1]) - int'(release_log[0]),
             (state_gseq > aggressor_gseq) ? "uncross behind the sweep" : "uncross first");
    if (!journal_entry(state_gseq, entry) || !uncross_summary(entry, price, volume)) begin
      tb_error($sformatf("uncross behind sweep: round %0d has no ResUncross", round));
      break;
    end
    if (price != expected_price || volume != expected_volume)
      tb_error($sformatf(
               "uncross behind sweep: round %0d uncross at %0d for %0d, model %0d for %0d",
               round,
               price,
               volume,
               expected_price,
               expected_volume
               ));
    if (count_records(entry, ResStep) < 2)
      tb_error($sformatf("uncross behind sweep: round %0d ran %0d scan steps", round,
                         count_records(entry, ResStep)));
    if (scoreboard.model.crossed(AuctionInst) ||
        scoreboard.model.best_tick(SweepInst, SideSell) >= 0)
      tb_error($sformatf("uncross behind sweep: round %0d left a crossed book or resting sells",
                         round));

    admin(make_admin_mass(AuctionInst));
    admin(make_admin_mass(SweepInst));
    drain();

    if (state_gseq > aggressor_gseq) begin
      round++;
    end else if (retries < 4) begin
      retries++;
      lead -= 2;
    end else begin
      tb_error($sformatf(
               "uncross behind sweep: the state change of round %0d stays ahead of the sweep",
               round));
      break;
    end
  end
endtask

// ----------------------------------------------------------------------------
// T11: winner chosen by the sums below and above
// ----------------------------------------------------------------------------

// Worked sweep of the uncross: bids from the best down, then asks from the
// best up, each order in arrival order at its tick
function void worked_fills(int instrument, int tick, longint volume, tb_book_order_t book[$],
                           longint ids[$], ref crl_jrn_result_t expected[$]);
  int price;
  bit sides[2];
  price = price_at(instrument, tick);
  sides = '{SideBuy, SideSell};
  foreach (sides[n]) begin
    bit     side;
    longint left;
    side = sides[n];
    left = volume;
    for (int step = 0; step < int'(cfg.NumTicks) && left > 0; step++) begin
      int at;
      at = (side == SideBuy) ? int'(cfg.NumTicks) - 1 - step : step;
      if ((side == SideBuy && at < tick) || (side == SideSell && at > tick)) break;
      foreach (book[i])
      if (book[i].side == side && book[i].tick == at && left > 0) begin
        longint quantity;
        quantity = (left < longint'(book[i].quantity)) ? left : longint'(book[i].quantity);
        expected.push_back(record_of_kind(ResAuctionFill, ids[i], price, quantity, side));
        left -= quantity;
      end
    end
  end
endfunction

task uncross_case(string name, int instrument, int reference_tick, tb_book_order_t book[$],
                  int worked_tick, longint worked_volume);
  longint          ids          [$];
  int              model_tick;
  int              model_price;
  longint          model_volume;
  int              price;
  crl_jrn_result_t expected     [$];
  admin(make_state(instrument, StateCall));
  admin(make_ref_price(instrument, price_at(instrument, reference_tick)));
  drain();

  // One at a time, so time priority is the listed order
  foreach (book[i]) begin
    submit(book[i].session, limit(instrument, book[i].side, book[i].tick, book[i].quantity));
    drain();
    ids.push_back(need_resting(book[i].session, instrument, book[i].tick));
  end

  // The model must agree with the worked case before the engine is judged
  model_uncross(instrument, model_tick, model_price, model_volume);
  if (model_tick != worked_tick || model_volume != worked_volume)
    tb_error($sformatf("%s: model uncrosses at tick %0d for %0d, worked case tick %0d for %0d",
                       name, model_tick, model_volume, worked_tick, worked_volume));
  price = price_at(instrument, worked_tick);

  publish_indicative();
  expect_records({name, " indicative"}, last_indicative(instrument),
                 '{record_of_kind(ResIndicative, 0, price, worked_volume)});

  admin(make_state(instrument, StateContinuous));
  drain();
  expected.push_back(record_of_kind(ResUncross, 0, model_price, model_volume));
  worked_fills(instrument, worked_tick, worked_volume, book, ids, expected);
  expected.push_back(record_of_kind(ResState));
  expect_records({name, " uncross"}, last_state_change(instrument, StateContinuous), expected);
  if (scoreboard.model.crossed(instrument)) tb_error({name, ": the model's book still crosses"});
endtask

// Ticks 20 to 24 stand for the prices 99 to 103 of the worked books
task test_uncross_four_sums();
  tb_book_order_t book[$];
  quiet_links();
  configure();

  // Volume 100 at 99, 100 and 101 with imbalance 30, 20 and 10
  book = '{
      '{1, SideBuy, 20, 10},
      '{3, SideBuy, 21, 20},
      '{8, SideBuy, 22, 100},
      '{0, SideSell, 20, 100},
      '{7, SideSell, 22, 10}
  };
  uncross_case("four sums", 6, 20, book, 22, 100);

  // Volume 60 at 100 and 101, and imbalance picks 100 over the reference
  book = '{
      '{1, SideBuy, 22, 60},
      '{3, SideBuy, 20, 20},
      '{0, SideSell, 20, 50},
      '{7, SideSell, 21, 10},
      '{9, SideSell, 22, 30}
  };
  uncross_case("imbalance over reference", 7, 22, book, 21, 60);

  // Every tick from 99 to 102 ties, and the reference picks the empty 101
  book = '{'{1, SideBuy, 23, 40}, '{0, SideSell, 20, 40}};
  uncross_case("reference in a gap", 5, 22, book, 22, 40);

  // Every tick from 100 to 103 ties, and the reference picks the ask level
  // at 102
  book = '{
      '{1, SideBuy, 24, 30},
      '{3, SideBuy, 22, 20},
      '{0, SideSell, 21, 30},
      '{7, SideSell, 23, 20}
  };
  uncross_case("reference on a level", 4, 23, book, 23, 30);
endtask

// ----------------------------------------------------------------------------
// T9: admin mass cancel over lone icebergs
// ----------------------------------------------------------------------------

task test_mass_cancel_icebergs_rate();
  real interval;
  int  per_side;
  int  count;
  int  events_before;
  int  deletes;
  quiet_setup();
  per_side = (cfg.NumTicks >= 128) ? 64 : int'(cfg.NumTicks) / 2;
  count    = 2 * per_side;

  // One iceberg per level, visible 10 with 20 hidden, on both sides
  for (int i = 0; i < per_side; i++) begin
    submit(traffic_sessions[(2*i)%traffic_sessions.size()], make_new_order(
           0, 0, 3, SideBuy, OrdIceberg, TifDay, price_at(3, mid_tick - 1 - i), 30, 10), 0);
    submit(traffic_sessions[(2*i+1)%traffic_sessions.size()], make_new_order(
           0, 0, 3, SideSell, OrdIceberg, TifDay, price_at(3, mid_tick + i), 30, 10), 0);
  end
  drain(400_000, "the resting icebergs");

  events_before = feed_event_cycle.size();
  admin(make_admin_mass(3));
  drain(400_000, "the mass cancel");
  deletes = count_feed(events_before, FeedDelete);
  if (deletes != count) begin
    tb_error($sformatf("iceberg mass cancel: %0d delete events for %0d orders", deletes, count));
    return;
  end
  interval = feed_interval(events_before, count);
  $display("MEASURED mass_cancel_iceberg_cycles_per_order %0.2f", interval);
  if (interval > FillTarget + RateTolerance)
    tb_error($sformatf("iceberg mass cancel: %0.2f cycles per order, target %0.2f", interval,
                       FillTarget));
endtask

// ----------------------------------------------------------------------------
// Auction scan and uncross rate, checked
// ----------------------------------------------------------------------------

// One uncross of a book crossed on every tick from 10 up, both sides 5 per
// level. Gives the scan steps, the cycles from the release of the state
// change to FeedUncross, and the feed cycles of the uncross executes of
// each side.
task timed_uncross(int instrument, int levels, output int steps, output longint span,
                   ref longint unsigned buy_executes[$], ref longint unsigned sell_executes[$]);
  int              events_before;
  int              summary;
  longint unsigned earlier;
  longint unsigned released;
  int              waited;
  tb_jrn_msg_t     last;
  admin(make_state(instrument, StateCall));
  drain();
  for (int i = 0; i < levels; i++) begin
    submit(session_off_port(0, i), limit(instrument, SideBuy, 10 + i, 5), 0);
    submit(session_off_port(1, i), limit(instrument, SideSell, 10 + i, 5), 0);
  end
  drain();
  admin(make_ref_price(instrument, price_at(instrument, 10 + levels / 2)));
  drain();

  events_before = feed_event_cycle.size();
  earlier = release_cycle;
  admin(make_state(instrument, StateContinuous));
  waited = 0;
  while (release_cycle == earlier && waited < 20_000) begin
    @(tick);
    waited++;
  end
  released = release_cycle;
  drain(400_000, "the uncross");

  steps = 0;
  if (scoreboard.journal_log.size() != 0) begin
    last = scoreboard.journal_log[$];
    if (last.frame.header.msg_type != MsgTradingState)
      tb_error("auction rate check: the last journaled message is not the state change");
    steps = count_records(last, ResStep);
  end
  summary = -1;
  buy_executes.delete();
  sell_executes.delete();
  for (int i = events_before; i < feed_event_cycle.size(); i++) begin
    if (feed_type_at(i) == int'(FeedUncross) && summary < 0) summary = i;
    if (!uncross_execute_at(i)) continue;
    if (scoreboard.feed_log[i-(feed_event_cycle.size()-scoreboard.feed_log.size())][8+FeedBitSide])
      sell_executes.push_back(feed_event_cycle[i]);
    else buy_executes.push_back(feed_event_cycle[i]);
  end
  span = (summary < 0) ? -1 : longint'(feed_event_cycle[summary] - released);
endtask

// The scenario of top_auction_rate at two book sizes. The requirements give
// no auction rate, so the scan step figure is printed only. The step figure
// is the slope between a book of half the levels and the full one, because
// the release to FeedUncross span also holds the latency of the first op,
// the record op and the formatter. Each side of the uncross is a sweep at
// the uncross price and is held to the sweep rate, measured as the slope
// between the two uncross volumes, so that the fixed switch from the buy
// sweep to the sell sweep drops out. The switch is printed on its own.
task test_auction_rate_check();
  int              levels;
  int              steps         [2];
  longint          span          [2];
  longint          buy_span      [2];
  longint          sell_span     [2];
  longint          switch_cycles [2];
  int              buy_fills     [2];
  int              sell_fills    [2];
  longint unsigned buy_executes  [$];
  longint unsigned sell_executes [$];
  real             per_step;
  real             per_buy_fill;
  real             per_sell_fill;
  quiet_setup();
  levels = (cfg.NumTicks >= 128) ? 48 : 24;
  for (int run = 0; run < 2; run++) begin
    timed_uncross((run == 0) ? 7 : 6, (run == 0) ? levels / 2 : levels, steps[run], span[run],
                  buy_executes, sell_executes);
    buy_fills[run]  = buy_executes.size();
    sell_fills[run] = sell_executes.size();
    if (buy_fills[run] < 2 || sell_fills[run] < 2) begin
      tb_error($sformatf(
               "auction rate check: %0d buy and %0d sell uncross executes with %0d levels",
               buy_fills[run],
               sell_fills[run],
               (run == 0) ? levels / 2 : levels
               ));
      return;
    end
    buy_span[run]      = longint'(buy_executes[$] - buy_executes[0]);
    sell_span[run]     = longint'(sell_executes[$] - sell_executes[0]);
    switch_cycles[run] = longint'(sell_executes[0]) - longint'(buy_executes[$]);
  end
  if (steps[0] == 0 || steps[1] <= steps[0] || span[0] < 0 || span[1] < 0 ||
      buy_fills[1] <= buy_fills[0] || sell_fills[1] <= sell_fills[0]) begin
    tb_error($sformatf(
             "auction rate check: %0d and %0d scan steps, spans %0d and %0d, buy fills %0d and %0d, sell fills %0d and %0d",
             steps[0],
             steps[1],
             span[0],
             span[1],
             buy_fills[0],
             buy_fills[1],
             sell_fills[0],
             sell_fills[1]
             ));
    return;
  end

  // Both sides of every tick of the range are occupied, and a step reads at
  // most four level entries
  if (steps[1] < levels / 2)
    tb_error($sformatf("auction rate check: %0d scan steps over %0d crossed levels", steps[1],
                       levels));

  per_step      = real'(span[1] - span[0]) / real'(steps[1] - steps[0]);
  per_buy_fill  = real'(buy_span[1] - buy_span[0]) / real'(buy_fills[1] - buy_fills[0]);
  per_sell_fill = real'(sell_span[1] - sell_span[0]) / real'(sell_fills[1] - sell_fills[0]);
  $display("MEASURED auction_check_scan_steps %0d and %0d", steps[0], steps[1]);
  $display("MEASURED auction_check_release_to_uncross %0d and %0d", span[0], span[1]);
  $display("MEASURED auction_check_cycles_per_scan_step %0.2f", per_step);
  $display("MEASURED auction_check_uncross_fills buy %0d and %0d, sell %0d and %0d", buy_fills[0],
           buy_fills[1], sell_fills[0], sell_fills[1]);
  $display("MEASURED auction_check_uncross_buy_cycles_per_fill %0.2f", per_buy_fill);
  $display("MEASURED auction_check_uncross_sell_cycles_per_fill %0.2f", per_sell_fill);
  $display("MEASURED auction_check_uncross_switch %0d and %0d", switch_cycles[0],
           switch_cycles[1]);
  if (per_buy_fill > FillTarget + RateTolerance || per_sell_fill > FillTarget + RateTolerance)
    tb_error($sformatf(
             "auction rate check: %0.2f and %0.2f cycles per uncross fill on the buy and sell sides, target %0.2f",
             per_buy_fill,
             per_sell_fill,
             FillTarget
             ));
endtask

// ----------------------------------------------------------------------------
// Random traffic with trading state changes
// ----------------------------------------------------------------------------

// A book leaves call only through the uncross, because a crossed book must
// not rest outside call
function crl_trade_state_e next_state(crl_trade_state_e state);
  int draw;
  draw = int'(rng.below(100));
  case (state)
    StateContinuous: return (draw < 50) ? StateCall : (draw < 75) ? StateHalted : StateClosed;
    StateCall:       return StateContinuous;
    StateHalted:     return (draw < 50) ? StateContinuous : (draw < 80) ? StateCall : StateClosed;
    default:         return (draw < 50) ? StateContinuous : StateCall;
  endcase
endfunction

task test_random_auction(int messages);
  int               auction_insts[$];
  crl_trade_state_e states       [int];
  int               changes;
  int               calls;
  int               uncrosses;
  int               fills;
  void'($value$plusargs("messages=%d", messages));
  configure();
  auction_insts = '{4, 5, 6, 7};
  foreach (auction_insts[i]) begin
    states[auction_insts[i]] = StateContinuous;
    admin(make_ref_price(auction_insts[i], price_at(auction_insts[i], mid_tick)));
  end
  drain();

  backpressure(60, 20, 60, 30);
  write_reg("INDICATIVE", 300);
  changes = 0;
  calls   = 0;
  start_traffic(messages, 8, 4, 1);
  while (traffic_running) begin
    int instrument;
    wait_cycles(rng.range(100, 500));
    if (!traffic_running) break;
    instrument = auction_insts[rng.below(auction_insts.size())];

    // Instrument 2 keeps continuous trading under its band, and only its
    // reference moves
    if (rng.chance(10)) instrument = 2;
    if (instrument == 2 || rng.chance(25)) begin
      int tick;
      tick = mid_tick + rng.range(-6, 6);
      $display("random auction: reference of %0d to tick %0d at cycle %0d", instrument, tick,
               cycle);
      admin(make_ref_price(instrument, price_at(instrument, tick)));
    end else begin
      states[instrument] = next_state(states[instrument]);
      if (states[instrument] == StateCall) calls++;
      $display("random auction: %0d to %s at cycle %0d", instrument, states[instrument].name(),
               cycle);
      admin(make_state(instrument, states[instrument]));
      changes++;
    end
  end

  // Every instrument back to continuous trading, the calls through an uncross
  foreach (states[instrument])
    if (states[instrument] != StateContinuous) begin
      admin(make_state(instrument, StateContinuous));
      changes++;
    end
  drain(400_000, "the random auction traffic");
  write_reg("INDICATIVE", 0);
  drain();
  uncrosses = 0;
  fills     = 0;
  foreach (scoreboard.journal_log[i]) begin
    if (count_records(scoreboard.journal_log[i], ResAuctionFill) != 0) uncrosses++;
    fills += count_records(scoreboard.journal_log[i], ResAuctionFill);
  end
  $display("random auction: %0d trading state changes, %0d calls, %0d uncrosses with %0d fills",
           changes, calls, uncrosses, fills);
  if (uncrosses == 0) tb_error("random auction: no uncross executed anything");

  // Replay of the whole run must regenerate every result
  backpressure(100, 0, 100, 2);
  replay_and_resume(0);
endtask

// ----------------------------------------------------------------------------
// Price band outside continuous trading
// ----------------------------------------------------------------------------

// Instrument 2 has a band of 4 ticks around its reference at mid_tick. In
// call and pre-open a new order rests without the continuous checks, so
// limits 6 ticks away from the reference must rest too.
task test_call_band();
  crl_trade_state_e states[2];
  configure();
  states = '{StateCall, StatePreOpen};
  foreach (states[i]) begin
    admin(make_state(2, states[i]));
    drain();
    submit(1, limit(2, SideBuy, mid_tick - 6, 5));
    submit(7, limit(2, SideSell, mid_tick + 6, 5));
    drain();
    if (find_resting(1, 2, mid_tick - 6) < 0 || find_resting(7, 2, mid_tick + 6) < 0)
      tb_error($sformatf("call band: the model rejected an order outside the band in %s",
                         states[i].name()));
    admin(make_admin_mass(2));
    admin(make_state(2, StateContinuous));
    drain();
  end

  // In continuous trading the same limits are rejected
  submit(1, limit(2, SideBuy, mid_tick - 6, 5));
  drain();
  if (find_resting(1, 2, mid_tick - 6) >= 0)
    tb_error("call band: the model let an order outside the band rest in continuous trading");
endtask

// ----------------------------------------------------------------------------
// Indicative after a book change that retires late
// ----------------------------------------------------------------------------

// A place on the call instrument is sequenced behind a sweep on another
// instrument, so it retires well after its release. The wait before the
// sweep grows by 17 cycles a round, which moves the indicative interval
// across the rounds, so in some rounds control queues an indicative while
// the place is in flight. That
// indicative follows the place in sequence order, and no further indicative
// is due until the book changes again.
task test_indicative_late_retire();
  localparam int AuctionInst = 6;
  localparam int SweepInst = 3;
  localparam int Resting = 30;
  quiet_setup();
  admin(make_state(AuctionInst, StateCall));
  admin(make_ref_price(AuctionInst, price_at(AuctionInst, 20)));
  drain();
  write_reg("INDICATIVE", 200);

  for (int round = 0; round < 12; round++) begin
    for (int i = 0; i < Resting; i++)
      submit(session_off_port(0, i), limit(SweepInst, SideSell, 10 + i % 6, 1), 0);
    drain();

    submit(session_off_port(0, round), limit(AuctionInst, SideBuy, 10 + round, 1), 0);
    wait_cycles(17 * round % 200);
    submit(0, limit(SweepInst, SideBuy, 15, Resting), 0);
    submit(0, limit(AuctionInst, SideSell, 30 - round, 1), 0);
    drain();
    wait_cycles(600);
  end
  write_reg("INDICATIVE", 0);
  drain();
endtask
