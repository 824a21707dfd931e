// ============================================================================
// tb_top_targets.svh
// Rate measurements and the op pipeline review cases
// ============================================================================

// ----------------------------------------------------------------------------
// Feed timing helpers
// ----------------------------------------------------------------------------

function real feed_interval(int first, int count);
  return real'(feed_event_cycle[first+count-1] - feed_event_cycle[first]) / real'(count - 1);
endfunction

// Event type of entry i of feed_event_cycle, which counts from the start of
// the run while the scoreboard log restarts at every reset
function int feed_type_at(int index);
  int offset;
  offset = feed_event_cycle.size() - scoreboard.feed_log.size();
  if (index < offset) return -1;
  return int'(scoreboard.feed_log[index-offset][7:0]);
endfunction

// Fraction of the cycles from first to last in which the feed moved a beat
function real feed_busy(longint unsigned first, longint unsigned last);
  int beats;
  beats = 0;
  if (last <= first) return 0.0;
  foreach (feed_beat_cycle[i]) if (feed_beat_cycle[i] >= first && feed_beat_cycle[i] < last) beats++;
  return real'(beats) / real'(last - first);
endfunction

function void print_feed_busy(string label, longint unsigned first, longint unsigned last);
  $display("MEASURED %s_feed_busy %0.3f", label, feed_busy(first, last));
endfunction

// An execute in an uncross, entry i of feed_event_cycle
function bit uncross_execute_at(int index);
  int offset;
  offset = feed_event_cycle.size() - scoreboard.feed_log.size();
  if (index < offset) return 1'b0;
  return feed_type_at(index) inside {FeedExecute, FeedExecReplenish} &&
         scoreboard.feed_log[index-offset][8+FeedBitUncross];
endfunction

function int count_feed(int first, crl_feed_type_e event_type);
  int found;
  found = 0;
  for (int i = first; i < feed_event_cycle.size(); i++) if (feed_type_at(i) == event_type) found++;
  return found;
endfunction

// A session on another port than the given one, taken in turn
function int session_off_port(int port, int turn);
  int candidates[$];
  foreach (traffic_sessions[i])
  if (links[traffic_sessions[i]].port != port) candidates.push_back(traffic_sessions[i]);
  return candidates[turn%candidates.size()];
endfunction

// ----------------------------------------------------------------------------
// Mass cancel rate
// ----------------------------------------------------------------------------

task test_mass_cancel_rate(bit session_scope);
  string label;
  real   interval;
  int    count;
  int    events_before;
  int    deletes;
  label = session_scope ? "mass_cancel_session_cycles_per_order" :
      "mass_cancel_instrument_cycles_per_order";
  quiet_setup();
  count = 240;

  // Session scope: one session on four instruments. Instrument scope: both
  // sides of one instrument, owned by sessions on every port.
  for (int i = 0; i < count; i++) begin
    if (session_scope) begin
      submit(9, limit(3 + i % 4, SideBuy, 2 + (i / 4) % (mid_tick - 4), 1), 0);
    end else begin
      bit side;
      side = i % 2;
      submit(traffic_sessions[i%traffic_sessions.size()], limit(
             3,
             side,
             (side == SideBuy) ? 2 + (i / 2) % (mid_tick - 4) :
             mid_tick + 2 + (i / 2) % (mid_tick - 4),
             1
             ), 0);
    end
  end
  drain(400_000, "the resting orders");

  events_before = feed_event_cycle.size();
  if (session_scope) submit(9, make_mass_cancel(0, 0, AllInstruments), 0);
  else admin(make_admin_mass(3));
  drain(400_000, "the mass cancel");
  deletes = count_feed(events_before, FeedDelete);
  if (deletes != count) begin
    tb_error($sformatf("%s: %0d delete events for %0d orders", label, deletes, count));
    return;
  end
  interval = feed_interval(events_before, count);
  $display("MEASURED %s %0.2f", label, interval);
  if (interval > FillTarget + RateTolerance)
    tb_error($sformatf("%s: %0.2f cycles per order, target %0.2f", label, interval, FillTarget));
endtask

// Session mass cancel of one instrument whose book is full of other
// sessions' orders, so the walk passes over none of them
task test_mass_cancel_one_inst_rate();
  real interval;
  int  count;
  int  events_before;
  int  deletes;
  quiet_setup();
  count = 120;
  for (int i = 0; i < count; i++) begin
    int tick;
    tick = 2 + i % (mid_tick - 4);
    submit(9, limit(3, SideBuy, tick, 1), 0);
    submit(session_off_port(links[9].port, i), limit(3, SideBuy, tick, 1), 0);
    submit(session_off_port(links[9].port, i + 1), limit(3, SideSell, mid_tick + 1 + i % 8, 1), 0);
    if (i % 4 == 0) submit(9, limit(4, SideBuy, tick, 1), 0);
  end
  drain(400_000, "the resting orders");

  events_before = feed_event_cycle.size();
  submit(9, make_mass_cancel(0, 0, 3), 0);
  drain(400_000, "the mass cancel");
  deletes = count_feed(events_before, FeedDelete);
  if (deletes != count) begin
    tb_error($sformatf(
             "mass cancel of one instrument: %0d delete events for %0d orders", deletes, count));
    return;
  end
  interval = feed_interval(events_before, count);
  $display("MEASURED mass_cancel_one_instrument_cycles_per_order %0.2f", interval);
  if (interval > FillTarget + RateTolerance)
    tb_error(
        $sformatf(
        "mass cancel of one instrument: %0.2f cycles per order, target %0.2f", interval, FillTarget
        ));
endtask

// ----------------------------------------------------------------------------
// Rules settled by the op pipeline review
// ----------------------------------------------------------------------------

task test_review_rules();
  configure();

  // Uncross that uses up the first order of a level and goes on with the next
  admin(make_state(6, StateCall));
  drain();
  submit(1, limit(6, SideBuy, 20, 10));
  submit(3, limit(6, SideBuy, 20, 10));
  submit(0, limit(6, SideSell, 18, 15));
  drain();
  admin(make_ref_price(6, price_at(6, 19)));
  admin(make_state(6, StateContinuous));
  drain();

  // A lone iceberg refilled by a fill, then filled again
  submit(1, make_new_order(0, 0, 5, SideSell, OrdIceberg, TifDay, price_at(5, 20), 30, 10));
  drain();
  submit(0, limit(5, SideBuy, 20, 10));
  drain();
  submit(0, limit(5, SideBuy, 20, 10));
  drain();
  submit(0, limit(5, SideBuy, 20, 15));
  drain();

  // Decrement against an iceberg takes the hidden quantity first
  submit(2, make_new_order(0, 0, 7, SideSell, OrdIceberg, TifDay, price_at(7, 30), 40, 10));
  drain();
  submit(3, limit(7, SideBuy, 30, 25, TifDay, StpDecrement));
  drain();
  submit(0, limit(7, SideBuy, 30, 12));
  drain();

  // FOK in cancel-resting mode that needs another session's hidden
  // quantity behind an own-group order
  submit(3, limit(4, SideSell, 20, 10));
  submit(1, make_new_order(0, 0, 4, SideSell, OrdIceberg, TifDay, price_at(4, 20), 30, 10));
  drain();
  submit(2, make_new_order(
         0, 0, 4, SideBuy, OrdLimit, TifFok, price_at(4, 20), 30, 0, 0, StpCancelResting));
  drain();
  if (scoreboard.model.best_tick(4, SideSell) >= 0)
    tb_error("review rules: the FOK in cancel-resting mode left the far side in the model");
endtask

// ----------------------------------------------------------------------------
// Auction scan and uncross rate
// ----------------------------------------------------------------------------

// No target is given for the auction, so its figures are printed only
task test_auction_rate();
  int              levels;
  int              events_before;
  int              steps;
  int              fills;
  int              trades        [$];
  int              summary;
  longint unsigned earlier;
  longint unsigned released;
  int              waited;
  quiet_setup();
  levels = (cfg.NumTicks >= 128) ? 48 : 24;
  admin(make_state(6, StateCall));
  drain();
  for (int i = 0; i < levels; i++) begin
    submit(session_off_port(0, i), limit(6, SideBuy, 10 + i, 5), 0);
    submit(session_off_port(1, i), limit(6, SideSell, 10 + i, 5), 0);
  end
  drain();
  admin(make_ref_price(6, price_at(6, 10 + levels / 2)));
  drain();

  events_before = feed_event_cycle.size();
  earlier = release_cycle;
  admin(make_state(6, StateContinuous));
  waited = 0;
  while (release_cycle == earlier && waited < 20_000) begin
    @(tick);
    waited++;
  end
  released = release_cycle;
  drain(400_000, "the uncross");

  steps = 0;
  fills = 0;
  if (scoreboard.journal_log.size() != 0) begin
    tb_jrn_msg_t last;
    last = scoreboard.journal_log[$];
    if (last.frame.header.msg_type != MsgTradingState)
      tb_error("auction rate: the last journaled message is not the state change");
    foreach (last.results[i]) begin
      if (last.results[i].tag == (JrnResultTag | 8'(ResStep))) steps++;
      if (last.results[i].tag == (JrnResultTag | 8'(ResAuctionFill))) fills++;
    end
  end
  summary = -1;
  for (int i = events_before; i < feed_event_cycle.size(); i++) begin
    if (feed_type_at(i) == FeedUncross && summary < 0) summary = i;
    if (uncross_execute_at(i)) trades.push_back(i);
  end
  if (steps == 0 || summary < 0 || trades.size() < 2) begin
    tb_error($sformatf(
             "auction rate: %0d scan steps, %0s uncross summary and %0d uncross executes",
             steps,
             (summary < 0) ? "no" : "an",
             trades.size()
             ));
    return;
  end
  $display("MEASURED auction_scan_steps %0d", steps);
  $display("MEASURED auction_release_to_uncross %0d", feed_event_cycle[summary] - released);
  $display("MEASURED auction_cycles_per_scan_step %0.2f",
           real'(feed_event_cycle[summary] - released) / real'(steps));
  $display("MEASURED auction_uncross_fills %0d", fills);
  $display(
      "MEASURED auction_uncross_cycles_per_fill %0.2f",
      real'(feed_event_cycle[trades[$]] - feed_event_cycle[trades[0]]) / real'(trades.size() - 1));
endtask

// ----------------------------------------------------------------------------
// P1: one fill per message on eight instruments
// ----------------------------------------------------------------------------

task test_review_p1();
  int  rounds;
  int  count;
  int  events_before;
  int  executes;
  real interval;
  quiet_setup();
  rounds = 30;
  count  = 8 * rounds;

  // Each aggressor meets exactly one resting order, owned on another port
  for (int r = 0; r < rounds; r++)
    for (int i = 0; i < 8; i++) begin
      int aggressor;
      aggressor = traffic_sessions[i%traffic_sessions.size()];
      submit(session_off_port(links[aggressor].port, r + i), limit(i, SideSell, mid_tick + 1, lot(i)
             ), 0);
    end
  drain(400_000, "the resting orders");

  events_before = feed_event_cycle.size();
  for (int r = 0; r < rounds; r++)
    for (int i = 0; i < 8; i++)
      submit(traffic_sessions[i%traffic_sessions.size()], limit(i, SideBuy, mid_tick + 1, lot(i)),
             0);
  drain(400_000, "the aggressors");
  executes = count_feed(events_before, FeedExecute);
  if (executes != count) begin
    tb_error($sformatf("review P1: %0d executions for %0d aggressors", executes, count));
    return;
  end
  interval = real'(feed_event_cycle[events_before+count-11] - feed_event_cycle[events_before+10]) /
             real'(count - 21);
  $display("MEASURED review_p1_cycles_per_message %0.2f", interval);
  if (interval > InterleavedTarget + RateTolerance)
    tb_error($sformatf(
             "review P1: %0.2f cycles per message, target %0.2f", interval, InterleavedTarget));
endtask

// ----------------------------------------------------------------------------
// P2: instrument row read after a recent write of the same row
// ----------------------------------------------------------------------------

task test_review_p2();
  configure();

  // Session mass cancel that returns to instrument 3 two ops and one op
  // after emptying its best bid
  submit(1, limit(3, SideBuy, 30, 5));
  submit(1, limit(4, SideBuy, 30, 5));
  submit(1, limit(3, SideBuy, 29, 5));
  submit(1, limit(3, SideBuy, 27, 5));
  submit(1, limit(5, SideSell, 40, 5));
  submit(1, limit(5, SideSell, 41, 5));
  submit(7, limit(3, SideBuy, 28, 5));
  submit(7, limit(5, SideSell, 42, 5));
  drain();
  submit(1, make_mass_cancel(0, 0, AllInstruments));
  drain();
  if (scoreboard.model.best_tick(3, SideBuy) != 28 || scoreboard.model.best_tick(5, SideSell) != 42)
    tb_error("review P2: the model's books after the mass cancel are not the remainder");

  // Sells that must meet the remaining best levels
  submit(0, limit(3, SideSell, 20, 1));
  submit(0, limit(5, SideBuy, 45, 1));
  drain();

  // A parked message resumes as the head while its own last op may still
  // be in flight; the head's length moves the resume point across the op
  for (int k = 1; k <= 8; k++) begin
    for (int i = 0; i < k; i++) submit(session_off_port(0, i), limit(4, SideSell, 10 + i, 1));
    for (int i = 0; i < 3; i++) submit(session_off_port(0, i), limit(3, SideSell, 40 + i, 1));
    submit(session_off_port(0, 3), limit(3, SideSell, 44, 5));
    drain();
    links[0].offset = 0;
    submit(0, limit(4, SideBuy, 10 + k - 1, k), 0);
    submit(0, limit(3, SideBuy, 43, 10), 0);
    submit(0, limit(3, SideBuy, 43, 1), 0);
    drain();
    if (scoreboard.model.best_tick(
            3, SideBuy
        ) != 43 || scoreboard.model.best_tick(
            3, SideSell
        ) != 44)
      tb_error($sformatf(
               "review P2: round %0d left the model's book on 3 at %0d and %0d",
               k,
               scoreboard.model.best_tick(
                   3, SideBuy
               ),
               scoreboard.model.best_tick(
                   3, SideSell
               )
               ));
    admin(make_admin_mass(3));
    admin(make_admin_mass(4));
    drain();
  end
endtask

// ----------------------------------------------------------------------------
// P3: crossing modify filled in full, then a cancel of its old ID
// ----------------------------------------------------------------------------

task test_review_p3();
  longint id;
  int     cancel_seq;
  int     gseq;
  configure();
  for (int round = 0; round < 3; round++) begin
    submit(1, limit(3, SideBuy, 20, 10));
    submit(0, limit(3, SideSell, 22, 10 + 5 * (round == 2)));
    drain();
    id = need_resting(1, 3, 20);

    // The cancel is in flight behind the modify
    links[1].offset = 0;
    submit(1, make_modify(0, 0, 3, 32'(id), price_at(3, 22), 10), 0);
    cancel_seq = int'(links[1].next_seq);
    if (round == 1) submit(1, make_cancel(0, 0, 4, 32'(id)), 0);
    else submit(1, make_cancel(0, 0, 3, 32'(id)), 0);
    drain();
    gseq = journal_gseq(1, cancel_seq, MsgCancel);
    foreach (scoreboard.journal_log[i])
    if (int'(scoreboard.journal_log[i].gseq) == gseq)
      if (scoreboard.journal_log[i].results.size() == 0 ||
            scoreboard.journal_log[i].results[0].reason != RsnUnknownOrder)
        tb_error($sformatf(
                 "review P3: cancel of the filled order (gseq %0d) not RsnUnknownOrder", gseq));

    // Slots handed out next must be distinct, so the filled order's slot
    // went back exactly once
    for (int i = 0; i < 4; i++) submit(7, limit(4 + i % 3, SideBuy, 10 + i, 1));
    drain();
    submit(7, make_mass_cancel(0, 0, AllInstruments));
    submit(0, make_mass_cancel(0, 0, AllInstruments));
    drain();
  end
endtask

// ----------------------------------------------------------------------------
// P4: long mass cancel as the head under journal and feed stalls
// ----------------------------------------------------------------------------

task test_review_p4();
  int              count;
  int              feed_before;
  int              deletes;
  int unsigned     messages_before;
  longint unsigned retired;
  configure();
  count = (cfg.NumOrders >= 1024) ? 500 : cfg.NumOrders / 2;
  for (int i = 0; i < count; i++) begin
    while (port_queue[links[9].port].size() > 6) @(tick);
    submit(9, limit(3 + i % 4, SideBuy, i % (mid_tick - 4), 1));
  end
  drain(600_000, "the resting orders");

  feed_before     = scoreboard.feed_log.size();
  messages_before = scoreboard.messages;
  backpressure(30, 10, 10, 300);
  submit(9, make_mass_cancel(0, 0, AllInstruments));
  for (int i = 0; i < 24; i++)
    submit(session_off_port(links[9].port, i), limit(i % 3, i % 2, mid_tick + ((i % 2) ? 1 : -1), 2
           ));
  drain(2_000_000, "the mass cancel under stalls");
  backpressure(80, 10, 70, 20);

  deletes = 0;
  for (int i = feed_before; i < scoreboard.feed_log.size(); i++)
    if (scoreboard.feed_log[i][7:0] == FeedDelete) deletes++;
  if (deletes != count)
    tb_error($sformatf("review P4: %0d delete events on the feed for %0d orders", deletes, count));
  if (scoreboard.messages != messages_before + 25)
    tb_error(
        $sformatf(
        "review P4: %0d messages journaled, expected %0d", scoreboard.messages - messages_before, 25
        ));
  read_counter("RETIRE_MSG", retired);
  if (retired != longint'(scoreboard.messages))
    tb_error($sformatf(
             "review P4: retire_msg %0d, %0d messages journaled", retired, scoreboard.messages));
endtask
