// ============================================================================
// tb_top_probe_book.svh
// Probes of trading, auctions and the book
// ============================================================================

bit          probe_stop;
bit          probe_background_on;
bit          probe_background_running;
int unsigned probe_background_sent;

function automatic bit probe_book_test(string name);
  return name inside {"probe_modify_chains", "probe_mass_race", "probe_auction_mix",
                      "probe_band_sweeps", "probe_pool_churn", "probe_admin_edges",
                      "probe_indicative_undefined"};
endfunction

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

// Waits for room in the session's port queue, then sends
task automatic probe_send(crl_tb_env env, int session, crl_frame_t frame);
  int port;
  int waited;
  port   = int'(env.links[session].port);
  waited = 0;
  while (port_queue[port].size() > 6 && !probe_stop) begin
    @(tick);
    waited++;
    if (waited == 100_000) begin
      tb_error($sformatf(
               "probe: port %0d took no frame for %0d cycles (%0d journaled, %0d frames unjournaled)",
               port, waited, scoreboard.messages, scoreboard.sequenced.size()));
      probe_stop = 1'b1;
    end
  end
  if (!probe_stop) env.submit(session, frame, 0);
endtask

function automatic int probe_clip(crl_tb_env env, int tick);
  if (tick < 0) return 0;
  if (tick >= int'(env.cfg.NumTicks)) return int'(env.cfg.NumTicks) - 1;
  return tick;
endfunction

function automatic crl_stp_e probe_stp(crl_tb_env env, int session);
  if (!env.cfg.EnStp || !(session inside {2, 3})) return StpNone;
  return crl_stp_e'(env.rng.range(StpCancelResting, StpDecrement));
endfunction

// Admin frames are stamped when they reach the sequencer and gateway frames
// by their session clocks, so a test that needs its orders behind a state
// change waits until the change is journaled
task automatic probe_admin_wait(crl_tb_env env, crl_frame_t frame);
  env.admin(frame);
  while (scoreboard.admin.size() != 0 && !probe_stop) @(tick);
endtask

// Ladder with negative prices, or one that crosses zero at mid_tick. The
// book is empty and the instrument continuous when this is called.
task automatic probe_negative(crl_tb_env env, int instrument, bit across_zero);
  env.inst_table[instrument].base_price = across_zero ? -env.mid_tick * 5 : -5000;
  env.inst_table[instrument].tick_size  = 5;
  env.admin(make_inst_define(instrument, env.inst_table[instrument]));
  env.admin(make_state(instrument, StateContinuous));
  if (env.inst_table[instrument].band_ticks != 0)
    env.admin(make_ref_price(instrument, env.price_at(instrument, env.mid_tick)));
endtask

// Backpressure on every output, drawn again each round
task automatic probe_pace(crl_tb_env env);
  env.backpressure(env.rng.range(30, 100), env.rng.range(0, 30), env.rng.range(30, 100),
                   env.rng.range(0, 60));
endtask

// Resting orders of a session in the model, on one instrument or on all (-1)
function automatic void probe_resting(int session, int instrument, ref longint ids[$]);
  int slot;
  ids.delete();
  slot = scoreboard.model.session_head[session];
  for (int i = 0; i < 4096 && slot >= 0; i++) begin
    if (scoreboard.model.orders[slot].in_use &&
        (instrument < 0 || scoreboard.model.orders[slot].instrument == instrument))
      ids.push_back(longint'(scoreboard.model.make_id(slot)));
    slot = scoreboard.model.orders[slot].session_next;
  end
endfunction

function automatic int probe_slot(crl_tb_env env, longint id);
  return int'(id & ((longint'(1) << id_slot_w(env.cfg)) - 1));
endfunction

// Resting day order near the touch on its own side, iceberg or post-only now
// and then
function automatic crl_frame_t probe_passive(crl_tb_env env, int session, int instrument,
                                             bit side);
  int tick;
  int lot;
  int quantity;
  int display;
  lot      = env.lot(instrument);
  tick     = env.mid_tick + ((side == SideBuy) ? -env.rng.range(1, 5) : env.rng.range(1, 5));
  quantity = env.rng.range(1, 20) * lot;
  if (env.cfg.EnIceberg && env.rng.chance(30)) begin
    display = env.rng.range(1, 4) * lot;
    return make_new_order(0, 0, instrument, side, OrdIceberg, TifDay, env.price_at(instrument, tick),
                          display * env.rng.range(1, 6), display, 0, probe_stp(env, session));
  end
  return make_new_order(0, 0, instrument, side, OrdLimit, TifDay, env.price_at(instrument, tick),
                        quantity, 0, env.rng.chance(10), probe_stp(env, session));
endfunction

// Order that crosses the touch by a few ticks
function automatic crl_frame_t probe_aggressor(crl_tb_env env, int session, int instrument,
                                               bit side);
  int       tick;
  int       lot;
  int       quantity;
  int       draw;
  crl_stp_e stp;
  lot      = env.lot(instrument);
  tick     = env.mid_tick + ((side == SideBuy) ? env.rng.range(0, 6) : -env.rng.range(0, 6));
  quantity = env.rng.range(5, 60) * lot;
  stp      = probe_stp(env, session);
  draw     = int'(env.rng.below(100));
  if (draw < 15 && instrument != 2)
    return make_new_order(0, 0, instrument, side, OrdMarket, TifIoc, 0, quantity, 0, 0, stp);
  if (draw < 30)
    return make_new_order(0, 0, instrument, side, OrdLimit, TifFok, env.price_at(instrument, tick),
                          quantity, 0, 0, stp);
  if (draw < 40)
    return make_new_order(0, 0, instrument, side, OrdMinQty, env.rng.chance(50) ? TifIoc : TifDay,
                          env.price_at(instrument, tick), quantity,
                          env.rng.range(1, quantity / lot) * lot, 0, stp);
  return env.limit(instrument, side, tick, quantity, env.rng.chance(50) ? TifIoc : TifDay, stp);
endfunction

// ----------------------------------------------------------------------------
// Summary
// ----------------------------------------------------------------------------

function automatic int probe_count(crl_res_kind_e kind, int reason = -1);
  int found;
  found = 0;
  foreach (scoreboard.journal_log[i])
  foreach (scoreboard.journal_log[i].results[j])
  if (scoreboard.journal_log[i].results[j].tag == (JrnResultTag | 8'(kind)) &&
        (reason < 0 || scoreboard.journal_log[i].results[j].reason == 8'(reason)))
    found++;
  return found;
endfunction

function automatic int probe_count_type(crl_msg_type_e msg_type);
  int found;
  found = 0;
  foreach (scoreboard.journal_log[i])
  if (scoreboard.journal_log[i].frame.header.msg_type == msg_type) found++;
  return found;
endfunction

// Uncrosses that executed a volume
function automatic int probe_uncrosses();
  int found;
  found = 0;
  foreach (scoreboard.journal_log[i])
  foreach (scoreboard.journal_log[i].results[j])
  if (scoreboard.journal_log[i].results[j].tag == (JrnResultTag | 8'(ResUncross)) &&
        scoreboard.journal_log[i].results[j].quantity != 0)
    found++;
  return found;
endfunction

function automatic void probe_summary(string name);
  $display("%s: %0d messages, %0d fills, %0d refills of icebergs", name, scoreboard.messages,
           probe_count(ResFill), probe_refills());
  $display("%s: %0d modifies (%0d re-entered, %0d reduced in place), %0d cancels requested",
           name, probe_count_type(MsgModify), probe_count(ResUnlink), probe_count(
           ResReduce, RsnNone), probe_count(ResCancel, RsnRequested));
  $display("%s: %0d mass cancels, %0d orders cancelled by them, %0d self-trade cancels or reductions",
           name, probe_count(ResMassDone), probe_count(ResCancel, RsnMassCancel),
           probe_count(ResCancel, RsnSelfTrade) + probe_count(ResReduce, RsnSelfTrade));
  $display("%s: %0d uncrosses with volume, %0d auction fills, %0d indicatives, %0d state changes",
           name, probe_uncrosses(), probe_count(ResAuctionFill), probe_count(ResIndicative),
           probe_count(ResState));
  $display(
      "%s: rejects %0d unknown order, %0d state, %0d band, %0d FOK, %0d min quantity, %0d post-only, %0d pool empty",
      name, probe_count(ResReject, RsnUnknownOrder), probe_count(ResReject, RsnStateForbids),
      probe_count(ResReject, RsnPriceBand), probe_count(ResReject, RsnFokUnfilled), probe_count(
      ResReject, RsnMinQtyUnmet), probe_count(ResReject, RsnPostOnlyCross), probe_count(
      ResReject, RsnPoolEmpty));
  $display("%s: remainders %0d IOC, %0d market, %0d stopped at the band edge", name, probe_count(
           ResCancel, RsnIocRemainder), probe_count(ResCancel, RsnMarketRemainder), probe_count(
           ResCancel, RsnBandRemainder));
endfunction

function automatic int probe_refills();
  int found;
  found = 0;
  foreach (scoreboard.journal_log[i])
  foreach (scoreboard.journal_log[i].results[j]) begin
    crl_res_flags_t flags;
    flags = crl_res_flags_t'(scoreboard.journal_log[i].results[j].flags);
    if (flags.refill) found++;
  end
  return found;
endfunction

// ----------------------------------------------------------------------------
// Background traffic on continuous instruments
// ----------------------------------------------------------------------------

task automatic probe_background(crl_tb_env env, int instruments[$], int sessions[$]);
  probe_background_on = 1'b1;
  probe_background_running = 1'b1;
  fork
    begin
      int sent;
      sent = 0;
      while (probe_background_on && !probe_stop) begin
        int session;
        int instrument;
        bit side;
        session    = sessions[env.rng.below(sessions.size())];
        instrument = instruments[env.rng.below(instruments.size())];
        side       = env.rng.chance(50);
        if (env.rng.chance(55)) probe_send(env, session, probe_passive(env, session, instrument, side));
        else probe_send(env, session, probe_aggressor(env, session, instrument, side));
        probe_background_sent++;
        sent++;

        // Resting orders are cleared now and then, so the pool keeps room.
        // The mailbox belongs to the main thread, so these are session mass
        // cancels.
        if (sent % 40 == 0) probe_send(env, session, make_mass_cancel(0, 0, int'(AllInstruments)));
        env.wait_cycles(env.rng.range(4, 40));
      end
      probe_background_running = 1'b0;
    end
  join_none
endtask

// Stops the background traffic, drains, and starts it again
task automatic probe_quiet_drain(crl_tb_env env, int instruments[$], int sessions[$],
                                 string what);
  probe_background_on = 1'b0;
  while (probe_background_running) @(tick);
  env.drain(400_000, what);
  probe_background(env, instruments, sessions);
endtask

// ----------------------------------------------------------------------------
// Modify chains
// ----------------------------------------------------------------------------

// A modify keeps the order ID, so a chain of modifies of one order can be
// sent back to back while the model still trails. Each link moves the price
// or the quantity up or down, sometimes through the opposite touch, and
// aggressors, cancels and misdirected requests of the same orders are mixed
// in. Instrument 2 has a band around its reference, and the prices of
// instrument 3 run from below zero to above it.
task automatic probe_modify_chains(crl_tb_env env);
  int owners     [$] = '{1, 2, 3, 7};
  int hitters    [$] = '{0, 8, 9};
  int instruments[$] = '{0, 2, 3};
  int rounds;
  int calls;
  rounds = 150;
  void'($value$plusargs("rounds=%d", rounds));
  calls = 0;
  env.configure();
  probe_negative(env, 3, 1'b1);
  env.drain();
  for (int round = 0; round < rounds && !probe_stop; round++) begin
    longint targets [$];
    int     chain_tick[$];
    int     chain_inst[$];
    int     chain_owner[$];
    int     call_inst;
    probe_pace(env);

    // Resting orders of the owners
    foreach (owners[i]) begin
      for (int k = 0; k < 3; k++) begin
        int instrument;
        instrument = instruments[env.rng.below(instruments.size())];
        if (k == 2 && env.rng.chance(50))
          probe_send(env, owners[i], probe_aggressor(env, owners[i], instrument, env.rng.chance(
                     50)));
        else
          probe_send(env, owners[i], probe_passive(env, owners[i], instrument, env.rng.chance(50)));
      end
    end
    env.drain();

    foreach (owners[i]) begin
      longint ids[$];
      probe_resting(owners[i], -1, ids);
      foreach (ids[j]) begin
        int slot;
        if (j >= 4) break;
        slot = probe_slot(env, ids[j]);
        targets.push_back(ids[j]);
        chain_tick.push_back(scoreboard.model.orders[slot].tick);
        chain_inst.push_back(scoreboard.model.orders[slot].instrument);
        chain_owner.push_back(owners[i]);
      end
    end

    // A third of the rounds take one instrument through a call period while
    // the chains run
    call_inst = -1;
    if (env.cfg.EnAuction && round % 3 == 1) begin
      call_inst = env.rng.chance(50) ? 0 : 3;
      probe_admin_wait(env, make_state(call_inst, StateCall));
      calls++;
    end

    // Chains, interleaved across the targets
    for (int step = 0; step < 6 && !probe_stop; step++) begin
      foreach (targets[t]) begin
        int         instrument;
        int         owner;
        int         draw;
        int         quantity;
        int         tick;
        crl_frame_t frame;
        instrument = chain_inst[t];
        owner      = chain_owner[t];
        draw       = int'(env.rng.below(100));
        quantity   = env.rng.range(1, 25) * env.lot(instrument);
        if (draw < 55) begin
          // Price up or down, or quantity alone
          tick = env.rng.chance(35) ? chain_tick[t] : probe_clip(env, chain_tick[t] +
                                                                  env.rng.range(-3, 3));
          if (instrument == 2 && env.rng.chance(10)) tick = env.mid_tick + 6;
          chain_tick[t] = tick;
          frame = make_modify(0, 0, instrument, 32'(targets[t]), env.price_at(instrument, tick),
                              quantity);
          probe_send(env, owner, frame);
        end else if (draw < 62) begin
          probe_send(env, owner, make_cancel(0, 0, instrument, 32'(targets[t])));
        end else if (draw < 66) begin
          // Wrong instrument or wrong session
          if (env.rng.chance(50))
            probe_send(env, owner, make_modify(0, 0, (instrument + 1) % 4, 32'(targets[t]),
                                               env.price_at((instrument + 1) % 4, chain_tick[t]),
                                               env.lot((instrument + 1) % 4)));
          else
            probe_send(env, hitters[env.rng.below(hitters.size())], make_modify(
                       0, 0, instrument, 32'(targets[t]), env.price_at(instrument, chain_tick[t]),
                       quantity));
        end else begin
          int hitter;
          hitter = hitters[env.rng.below(hitters.size())];
          probe_send(env, hitter, probe_aggressor(env, hitter, instrument, env.rng.chance(50)));
        end
      end
    end

    if (call_inst >= 0) env.admin(make_state(call_inst, StateContinuous));
    env.drain();
    if (round % 6 == 5) begin
      foreach (instruments[i]) env.admin(make_admin_mass(instruments[i]));
      env.drain();
    end
  end
  $display("modify chains: %0d rounds, %0d call periods", rounds, calls);
endtask

// ----------------------------------------------------------------------------
// Mass cancels racing with fills and modifies
// ----------------------------------------------------------------------------

// Owners keep orders on every instrument while hitters take them and the
// owners modify them. Session mass cancels of one instrument or of all, and
// admin mass cancels, are sent among them without waiting, so each one meets
// fills, modifies and new orders of the same orders in flight.
task automatic probe_mass_race(crl_tb_env env);
  int owners [$] = '{1, 2, 3, 7, 8};
  int hitters[$] = '{0, 9, 10, 11, 12};
  int rounds;
  int instruments;
  int session_mass;
  int admin_mass;
  rounds = 150;
  void'($value$plusargs("rounds=%d", rounds));
  instruments  = env.single_instrument() ? 1 : 8;
  session_mass = 0;
  admin_mass   = 0;
  env.configure();
  for (int round = 0; round < rounds && !probe_stop; round++) begin
    probe_pace(env);
    foreach (owners[i]) begin
      for (int k = 0; k < 6; k++) begin
        int instrument;
        instrument = int'(env.rng.below(instruments));
        probe_send(env, owners[i], probe_passive(env, owners[i], instrument, env.rng.chance(50)));
      end
    end
    env.wait_cycles(env.rng.range(0, 300));

    for (int n = 0; n < 60 && !probe_stop; n++) begin
      int     owner;
      int     instrument;
      int     draw;
      longint ids[$];
      owner      = owners[env.rng.below(owners.size())];
      instrument = int'(env.rng.below(instruments));
      draw       = int'(env.rng.below(100));
      if (draw < 25) begin
        int hitter;
        hitter = hitters[env.rng.below(hitters.size())];
        probe_send(env, hitter, probe_aggressor(env, hitter, instrument, env.rng.chance(50)));
      end else if (draw < 50) begin
        probe_resting(owner, -1, ids);
        if (ids.size() != 0) begin
          longint id;
          int     slot;
          int     tick;
          id         = ids[env.rng.below(ids.size())];
          slot       = probe_slot(env, id);
          instrument = scoreboard.model.orders[slot].instrument;
          tick       = probe_clip(env, scoreboard.model.orders[slot].tick + env.rng.range(-2, 2));
          if (env.rng.chance(30)) probe_send(env, owner, make_cancel(0, 0, instrument, 32'(id)));
          else
            probe_send(env, owner, make_modify(0, 0, instrument, 32'(id), env.price_at(
                       instrument, tick), env.rng.range(1, 25) * env.lot(instrument)));
        end
      end else if (draw < 70) begin
        probe_send(env, owner, probe_passive(env, owner, instrument, env.rng.chance(50)));
      end else if (draw < 78) begin
        probe_send(env, owner, probe_aggressor(env, owner, instrument, env.rng.chance(50)));
      end else if (draw < 86) begin
        probe_send(env, owner, make_mass_cancel(0, 0, int'(AllInstruments)));
        session_mass++;
      end else if (draw < 95) begin
        probe_send(env, owner, make_mass_cancel(0, 0, instrument));
        session_mass++;
      end else begin
        env.admin(make_admin_mass(instrument));
        admin_mass++;
      end
      if (env.rng.chance(30)) env.wait_cycles(env.rng.range(1, 8));
    end
    if (round % 4 == 3) env.drain();
  end
  $display("mass race: %0d rounds, %0d session and %0d admin mass cancels sent", rounds,
           session_mass, admin_mass);
endtask

// ----------------------------------------------------------------------------
// Auctions beside continuous trading
// ----------------------------------------------------------------------------

// Instruments 4 to 7 go through call periods while instruments 0, 1 and 3
// trade continuously in the same op slots. A call book is crossed by limits,
// icebergs and orders of the self-trade group, moved by modifies and
// cancels, and left for continuous, halted, closed or pre-open, or told to
// enter call again, with the exit sent right behind the last orders.
// Instrument 7 never gets a reference price. Instrument 4 has negative
// prices only, and the ladder of instrument 5 crosses zero at mid_tick.
// With +replay the run is replayed from the journal at the end, outputs on.
task automatic probe_auction_mix(crl_tb_env env);
  int               auction_insts[$] = '{4, 5, 6, 7};
  int               traders      [$] = '{1, 2, 3, 7, 8, 9};
  crl_trade_state_e exits        [$];
  int               rounds;
  int               recalls;
  int               wide_rounds;
  int               mass_cancels;
  rounds = 150;
  void'($value$plusargs("rounds=%d", rounds));
  recalls      = 0;
  wide_rounds  = 0;
  mass_cancels = 0;
  env.configure();
  probe_negative(env, 4, 1'b0);
  probe_negative(env, 5, 1'b1);
  for (int i = 0; i < 3; i++)
  env.admin(make_ref_price(auction_insts[i], env.price_at(auction_insts[i], env.mid_tick +
                                                                            env.rng.range(-4, 4))));
  env.drain();
  env.write_reg("INDICATIVE", 150);
  probe_background_sent = 0;
  probe_background(env, '{0, 1, 3}, '{0, 10, 11, 12});

  for (int round = 0; round < rounds && !probe_stop; round++) begin
    int               instrument;
    crl_trade_state_e exit_state;
    longint           ids         [$];
    bit               wide;
    probe_pace(env);
    instrument = auction_insts[env.rng.below(auction_insts.size())];
    wide       = env.rng.chance(25);

    // Into call, through pre-open now and then
    if (env.rng.chance(30)) begin
      probe_admin_wait(env, make_state(instrument, StatePreOpen));
      for (int k = 0; k < 4; k++) begin
        int trader;
        trader = traders[env.rng.below(traders.size())];
        probe_send(env, trader, probe_passive(env, trader, instrument, env.rng.chance(50)));
      end
    end
    probe_admin_wait(env, make_state(instrument, StateCall));
    if (wide) wide_rounds++;

    // Crossed call book
    for (int k = 0; k < 16 && !probe_stop; k++) begin
      int trader;
      bit side;
      trader = traders[env.rng.below(traders.size())];
      side   = env.rng.chance(50);
      if (k >= 6 && env.rng.chance(35)) begin
        probe_resting(trader, instrument, ids);
        if (ids.size() != 0) begin
          longint id;
          int     slot;
          id   = ids[env.rng.below(ids.size())];
          slot = probe_slot(env, id);
          if (env.rng.chance(25)) probe_send(env, trader, make_cancel(0, 0, instrument, 32'(id)));
          else
            probe_send(env, trader, make_modify(0, 0, instrument, 32'(id), env.price_at(
                       instrument, probe_clip(env, scoreboard.model.orders[slot].tick +
                                              env.rng.range(-4, 4))), env.rng.range(1, 30)));
          continue;
        end
      end
      if (wide) begin
        // Random ticks over the whole ladder, the first two at its ends
        int tick;
        if (k < 2) tick = (side == SideBuy) ? int'(env.cfg.NumTicks) - 1 : 0;
        else tick = int'(env.rng.below(env.cfg.NumTicks));
        if (env.cfg.EnIceberg && env.rng.chance(30))
          probe_send(env, trader, make_new_order(0, 0, instrument, side, OrdIceberg, TifDay,
                                                 env.price_at(instrument, tick), env.rng.range(
                                                 2, 8) * 5, 5, 0, probe_stp(env, trader)));
        else
          probe_send(env, trader, env.limit(instrument, side, tick, env.rng.range(1, 40), TifDay,
                                            probe_stp(env, trader)));
      end else if (env.rng.chance(4)) begin
        probe_send(env, trader, make_mass_cancel(0, 0, env.rng.chance(50) ? int'(AllInstruments) :
                                                 instrument));
        mass_cancels++;
      end else if (env.rng.chance(15)) begin
        probe_send(env, trader, probe_aggressor(env, trader, instrument, side));
      end else begin
        probe_send(env, trader, probe_passive(env, trader, instrument, !side));
      end
      if (env.rng.chance(20)) env.wait_cycles(env.rng.range(20, 200));
    end
    if (instrument != 7 && env.rng.chance(30))
      env.admin(make_ref_price(instrument, env.price_at(instrument, env.mid_tick +
                                                        env.rng.range(-6, 6))));
    if (env.rng.chance(15)) begin
      env.admin(make_state(instrument, StateCall));
      recalls++;
    end

    // Out of call right behind the orders, then orders that meet the new state
    case (env.rng.below(8))
      0, 1, 2, 3: exit_state = StateContinuous;
      4:          exit_state = StateHalted;
      5:          exit_state = StateClosed;
      default:    exit_state = StatePreOpen;
    endcase
    exits.push_back(exit_state);
    env.admin(make_state(instrument, exit_state));
    for (int k = 0; k < 3; k++) begin
      int trader;
      trader = traders[env.rng.below(traders.size())];
      probe_send(env, trader, probe_aggressor(env, trader, instrument, env.rng.chance(50)));
    end
    if (exit_state != StateContinuous) env.admin(make_state(instrument, StateContinuous));
    if (round % 4 == 3) begin
      probe_quiet_drain(env, '{0, 1, 3}, '{0, 10, 11, 12}, "the auction rounds");
      foreach (auction_insts[i])
      if (scoreboard.model.crossed(auction_insts[i]))
        tb_error($sformatf("auction mix: the model's book of %0d crosses outside call",
                           auction_insts[i]));
    end
  end
  probe_background_on = 1'b0;
  while (probe_background_running) @(tick);
  env.drain(400_000, "the auction rounds");
  env.write_reg("INDICATIVE", 0);
  env.drain();

  // Replay of the whole run must give every result and output again
  if ($test$plusargs("replay")) begin
    env.backpressure(100, 0, 100, 2);
    env.replay_and_resume(1'b1);
  end
  $display(
      "auction mix: %0d rounds, %0d over the whole ladder, %0d calls told to enter call again, %0d session mass cancels in call, %0d background orders",
      rounds, wide_rounds, recalls, mass_cancels, probe_background_sent);
  foreach (exits[i]) if (verbose) $display("auction mix: round %0d left call to %s", i, exits[i].name());
endtask

// ----------------------------------------------------------------------------
// Sweeps, bands and fill-or-kill
// ----------------------------------------------------------------------------

// Quantity that an order of the given side can reach up to its limit tick,
// visible and hidden, in the model as it stands
function automatic longint probe_reachable(crl_tb_env env, int instrument, bit side, int limit);
  longint total;
  int     slots[$];
  total = 0;
  for (int tick = 0; tick < int'(env.cfg.NumTicks); tick++) begin
    if ((side == SideBuy && tick > limit) || (side == SideSell && tick < limit)) continue;
    scoreboard.model.level_orders(instrument, !side, tick, slots);
    foreach (slots[i]) total += scoreboard.model.leaves(slots[i]);
  end
  return total;
endfunction

// Instruments 3 to 7 get a band of 1 to 8 ticks and a reference that moves
// across the whole ladder, up to its ends, so the band edge falls inside,
// at and beyond the window. The far side is stacked with limits and icebergs
// out to the window edge, and an aggressor of each kind meets it: market
// orders stopped by the band or by the ladder end, IOC limits beyond the
// band, FOK orders for exactly the reachable quantity and one lot more, and
// sweeping limits. The reference also moves between two aggressors in flight.
// The ladder of instrument 6 crosses zero at mid_tick.
task automatic probe_band_sweeps(crl_tb_env env);
  int band_insts[$] = '{3, 4, 5, 6, 7};
  int makers    [$] = '{1, 2, 3, 7, 8};
  int takers    [$] = '{0, 9, 10};
  int rounds;
  int last_tick;
  rounds    = 200;
  last_tick = int'(env.cfg.NumTicks) - 1;
  void'($value$plusargs("rounds=%d", rounds));
  env.configure();
  foreach (band_insts[i]) begin
    env.inst_table[band_insts[i]].band_ticks = env.rng.range(1, 8);
    if (band_insts[i] == 6) env.inst_table[6].base_price = -env.mid_tick * 5;
    env.admin(make_inst_define(band_insts[i], env.inst_table[band_insts[i]]));
    env.admin(make_state(band_insts[i], StateContinuous));
    env.admin(make_ref_price(band_insts[i], env.price_at(band_insts[i], env.mid_tick)));
  end
  env.drain();

  for (int round = 0; round < rounds && !probe_stop; round++) begin
    int     instrument;
    int     reference;
    int     band;
    int     far_tick;
    bit     side;
    int     taker;
    longint reachable;
    int     limit;
    probe_pace(env);
    instrument = band_insts[env.rng.below(band_insts.size())];
    band       = int'(env.inst_table[instrument].band_ticks);
    side       = env.rng.chance(50);
    case (env.rng.below(4))
      0:       reference = (side == SideBuy) ? last_tick - env.rng.range(0, band) :
                                                env.rng.range(0, band);
      1:       reference = (side == SideBuy) ? last_tick - band - env.rng.range(1, 3) :
                                                band + env.rng.range(1, 3);
      default: reference = env.rng.range(band, last_tick - band);
    endcase
    // Far side from the reference out to the window edge in the taker's
    // direction. It is stacked in pre-open, where no band applies, so it
    // reaches past the band edge.
    if (env.rng.chance(50)) env.admin(make_admin_mass(instrument));
    probe_admin_wait(env, make_state(instrument, StatePreOpen));
    far_tick = (side == SideBuy) ? last_tick : 0;
    for (int k = 0; k < 10; k++) begin
      int maker;
      int tick;
      maker = makers[env.rng.below(makers.size())];
      if (k < 2) tick = far_tick;
      else tick = probe_clip(env, reference + ((side == SideBuy) ? 1 : -1) * env.rng.range(0,
                                                                                         band + 3));
      if (env.cfg.EnIceberg && env.rng.chance(35))
        probe_send(env, maker, make_new_order(0, 0, instrument, !side, OrdIceberg, TifDay,
                                              env.price_at(instrument, tick), env.rng.range(
                                              4, 12) * 3, 3));
      else probe_send(env, maker, env.limit(instrument, !side, tick, env.rng.range(1, 15)));
    end
    env.drain();
    env.admin(make_state(instrument, StateContinuous));
    env.admin(make_ref_price(instrument, env.price_at(instrument, reference)));
    env.drain();

    // One aggressor, or two with a reference move between them
    limit = (side == SideBuy) ? probe_clip(env, reference + band) :
                                probe_clip(env, reference - band);
    taker = takers[env.rng.below(takers.size())];
    case (env.rng.below(6))
      0: begin
        probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdMarket, TifIoc, 0,
                                              env.rng.range(20, 200)));
      end
      1: begin
        reachable = probe_reachable(env, instrument, side, limit);
        if (reachable > 0) begin
          probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdLimit, TifFok,
                                                env.price_at(instrument, limit), reachable + 1));
          probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdLimit, TifFok,
                                                env.price_at(instrument, limit), reachable));
        end
      end
      2: begin
        reachable = probe_reachable(env, instrument, side, limit);
        if (reachable > 0) begin
          probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdMarket, TifFok, 0,
                                                reachable + 1));
          probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdMarket, TifFok, 0,
                                                reachable));
        end
      end
      3: begin
        probe_send(env, taker, env.limit(instrument, side, probe_clip(env, reference + ((side ==
                                                                                   SideBuy) ? 1 :
                                                                                  -1) * (band +
                                                                                        1)), 40,
                                         TifIoc));
        probe_send(env, taker, env.limit(instrument, side, limit, env.rng.range(10, 120)));
      end
      4: begin
        probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdMarket, TifIoc, 0,
                                              env.rng.range(5, 30)));
        env.admin(make_ref_price(instrument, env.price_at(instrument, probe_clip(
                                 env, reference + env.rng.range(-band, band)))));
        probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdMarket, TifIoc, 0,
                                              env.rng.range(20, 200)));
      end
      default: begin
        probe_send(env, taker, make_new_order(0, 0, instrument, side, OrdMinQty, TifIoc,
                                              env.price_at(instrument, limit), env.rng.range(
                                              10, 80), env.rng.range(1, 10)));
      end
    endcase
  end
  env.drain();
  $display("band sweeps: %0d rounds on %0d instruments", rounds, band_insts.size());
endtask

// ----------------------------------------------------------------------------
// Pool exhaustion and recovery
// ----------------------------------------------------------------------------

// The pool is filled to a few slots short of full with orders far from the
// touch, then traffic of new orders, sweeps, cancels, modifies and mass
// cancels runs on every instrument, so new orders meet an empty pool again
// and again while slots come back from the fills and cancels in flight.
task automatic probe_pool_churn(crl_tb_env env);
  int sessions[$] = '{0, 1, 2, 3, 7, 8, 9, 10, 11, 12};
  int instruments;
  int messages;
  int spare;
  instruments = env.single_instrument() ? 1 : 8;
  messages    = 6000;
  spare       = 12;
  void'($value$plusargs("messages=%d", messages));
  env.configure();

  for (int i = 0; i < int'(env.cfg.NumOrders) - spare && !probe_stop; i++) begin
    int session;
    int instrument;
    bit side;
    int tick;
    session    = sessions[i % sessions.size()];
    instrument = i % instruments;
    side       = (i / instruments) % 2;
    tick = (side == SideBuy) ? env.rng.range(0, env.mid_tick - 8) :
                               env.rng.range(env.mid_tick + 8, int'(env.cfg.NumTicks) - 1);
    probe_send(env, session, env.limit(instrument, side, tick, env.lot(instrument)));
  end
  env.drain(600_000, "the pool to fill");
  $display("pool churn: %0d orders rest before the churn", int'(env.cfg.NumOrders) - spare);

  for (int n = 0; n < messages && !probe_stop; n++) begin
    int     session;
    int     instrument;
    int     draw;
    longint ids[$];
    session    = sessions[env.rng.below(sessions.size())];
    instrument = int'(env.rng.below(instruments));
    draw       = int'(env.rng.below(100));
    if (draw < 60) begin
      probe_send(env, session, probe_passive(env, session, instrument, env.rng.chance(50)));
    end else if (draw < 80) begin
      probe_send(env, session, probe_aggressor(env, session, instrument, env.rng.chance(50)));
    end else if (draw < 81) begin
      // Sweep into the far orders, which returns many slots in one message
      bit side;
      side = env.rng.chance(50);
      probe_send(env, session, env.limit(instrument, side, (side == SideBuy) ?
                                         int'(env.cfg.NumTicks) - 1 : 0, env.rng.range(
                                         5, 20) * env.lot(instrument), TifIoc));
    end else if (draw < 99) begin
      probe_resting(session, -1, ids);
      if (ids.size() != 0) begin
        longint id;
        int     slot;
        id         = ids[env.rng.below(ids.size())];
        slot       = probe_slot(env, id);
        instrument = scoreboard.model.orders[slot].instrument;
        if (env.rng.chance(40)) probe_send(env, session, make_cancel(0, 0, instrument, 32'(id)));
        else
          probe_send(env, session, make_modify(0, 0, instrument, 32'(id), env.price_at(
                     instrument, probe_clip(env, scoreboard.model.orders[slot].tick +
                                            env.rng.range(-2, 2))), env.rng.range(1, 30) *
                     env.lot(instrument)));
      end
    end else begin
      probe_send(env, session, make_mass_cancel(0, 0, instrument));
    end
    if (env.rng.chance(20)) env.wait_cycles(env.rng.range(1, 6));
  end
endtask

// ----------------------------------------------------------------------------
// Reference prices and admin requests at their limits
// ----------------------------------------------------------------------------

function automatic crl_frame_t probe_indicative(int instrument);
  crl_frame_t     frame;
  crl_body_mass_t body;
  frame           = make_header(MsgIndicative, 0, 0);
  body            = '0;
  body.instrument = 16'(instrument);
  frame.body      = body;
  return frame;
endfunction

// Sequence number of the last journaled message of a type, or -1
function automatic int probe_last_of(crl_msg_type_e msg_type);
  for (int i = scoreboard.journal_log.size() - 1; i >= 0; i--)
  if (scoreboard.journal_log[i].frame.header.msg_type == msg_type)
    return int'(scoreboard.journal_log[i].gseq);
  return -1;
endfunction

// Reference prices that must be rejected: off the tick grid, below the
// base, past the last tick and negative
function automatic int probe_bad_price(crl_tb_env env, int instrument, int kind);
  case (kind)
    0:       return env.price_at(instrument, 30) + 2;
    1:       return env.price_at(instrument, 0) - int'(env.inst_table[instrument].tick_size);
    2:       return env.price_at(instrument, int'(env.cfg.NumTicks));
    default: return -env.price_at(instrument, 1);
  endcase
endfunction

// Instrument 3 gets a band of 3 ticks and no reference, so the band waits
// for the first valid reference. Reference prices off the tick grid, below
// the base, past the last tick and negative are each rejected and leave the
// reference as it was, which orders at the band edge then show. Invalid
// trading states, requests for a removed instrument, an admin mass cancel
// for every instrument, and indicative requests from the mailbox in and
// out of call follow.
task automatic probe_admin_edges(crl_tb_env env);
  int last_tick;
  int rejects;
  last_tick = int'(env.cfg.NumTicks) - 1;
  env.configure();

  // Band without a reference
  env.inst_table[3].band_ticks = 3;
  env.admin(make_inst_define(3, env.inst_table[3]));
  env.admin(make_state(3, StateContinuous));
  env.drain();
  env.submit(1, env.limit(3, SideSell, last_tick, 10));
  env.submit(7, make_new_order(0, 0, 3, SideSell, OrdIceberg, TifDay, env.price_at(3, 2), 12, 4));
  env.submit(0, env.limit(3, SideBuy, 0, 10));
  env.drain();
  env.submit(8, make_new_order(0, 0, 3, SideBuy, OrdMarket, TifIoc, 0, 25));
  env.drain();

  // Rejected references keep the previous one, first none and then the
  // last tick
  for (int kind = 0; kind < 4; kind++) begin
    env.admin(make_ref_price(3, probe_bad_price(env, 3, kind)));
    env.submit(1, env.limit(3, SideSell, last_tick - 10, 5));
  end
  env.admin(make_ref_price(3, env.price_at(3, last_tick)));
  for (int kind = 0; kind < 4; kind++) begin
    env.admin(make_ref_price(3, probe_bad_price(env, 3, kind)));
    env.submit(1, env.limit(3, SideSell, last_tick - 3, 5));
    env.submit(7, env.limit(3, SideSell, last_tick - 4, 5));
  end
  env.drain();
  env.submit(0, make_new_order(0, 0, 3, SideBuy, OrdMarket, TifDay, 0, 200));
  env.submit(0, make_new_order(0, 0, 3, SideSell, OrdMarket, TifFok, 0, 5));
  env.drain();

  // Reference at tick 0, so the sell market is limited at the ladder end
  env.admin(make_ref_price(3, env.price_at(3, 0)));
  env.submit(1, env.limit(3, SideBuy, 0, 7));
  env.submit(7, env.limit(3, SideBuy, 2, 7));
  env.submit(0, make_new_order(0, 0, 3, SideSell, OrdMarket, TifIoc, 0, 30));
  env.drain();

  // Trading states above halted, and states for the instrument in turn
  for (int state = 5; state < 8; state++) begin
    env.admin(make_state(3, crl_trade_state_e'(state)));
    env.submit(0, env.limit(3, SideBuy, 1, 3));
  end
  env.drain();

  // A removed instrument
  env.admin(make_admin_mass(7));
  env.drain();
  env.inst_table[7].defined = 1'b0;
  env.admin(make_inst_define(7, env.inst_table[7]));
  env.admin(make_state(7, StateCall));
  env.admin(make_ref_price(7, env.price_at(7, env.mid_tick)));
  env.admin(make_admin_mass(7));
  env.submit(0, env.limit(7, SideBuy, env.mid_tick, 5));
  env.submit(0, make_cancel(0, 0, 7, 0));
  env.submit(0, make_mass_cancel(0, 0, 7));
  env.admin(make_admin_mass(int'(AllInstruments)));
  env.drain();
  env.inst_table[7].defined = 1'b1;
  env.admin(make_inst_define(7, env.inst_table[7]));
  env.admin(make_state(7, StateContinuous));
  env.drain();

  // Indicative requests from the mailbox, out of call and in call
  env.admin(probe_indicative(5));
  env.admin(make_state(5, StateCall));
  env.admin(probe_indicative(5));
  env.submit(1, env.limit(5, SideBuy, env.mid_tick + 2, 10));
  env.submit(7, env.limit(5, SideSell, env.mid_tick - 2, 6));
  env.drain();
  env.admin(probe_indicative(5));
  env.admin(make_state(5, StateHalted));
  env.admin(probe_indicative(5));
  env.admin(make_state(5, StateContinuous));
  env.drain();

  rejects = 0;
  foreach (scoreboard.journal_log[i])
  if (scoreboard.journal_log[i].frame.header.flags[5:0] == 6'(env.cfg.NumPorts) &&
        scoreboard.journal_log[i].results.size() != 0 &&
        scoreboard.journal_log[i].results[0].tag == (JrnResultTag | 8'(ResReject)))
    rejects++;
  $display("admin edges: %0d admin messages rejected, last indicative gseq %0d", rejects,
           probe_last_of(MsgIndicative));
endtask


// An indicative request for a removed instrument and for one past the last.
// The model ends it with ResNone, as for any instrument outside call, while
// a state change, reference or admin mass cancel for the same instrument is
// rejected with RsnBadInstrument.
task automatic probe_indicative_undefined(crl_tb_env env);
  env.configure();
  env.inst_table[7].defined = 1'b0;
  env.admin(make_inst_define(7, env.inst_table[7]));
  env.admin(make_state(7, StateCall));
  env.admin(probe_indicative(7));
  env.admin(probe_indicative(int'(env.cfg.NumInstruments)));
  env.drain();
  env.inst_table[7].defined = 1'b1;
  env.admin(make_inst_define(7, env.inst_table[7]));
  env.admin(make_state(7, StateContinuous));
  env.drain();
  $display("indicative undefined: %0d indicative requests journaled", probe_count_type(
           MsgIndicative));
endtask

// ----------------------------------------------------------------------------
// Run
// ----------------------------------------------------------------------------

// Same start and end as crl_tb_env.run, with the probe between
task automatic probe_book_run(crl_tb_env env, string name, int unsigned seed);
  env.seed               = seed;
  env.rng                = new(longint'(seed));
  env.skew_ns            = 2000;
  env.offset_max_ns      = 400;
  env.link_delay_max     = 40;
  env.heartbeat_interval = 40;
  env.port_timeout       = 1_000_000;
  env.build_tables();
  env.randomize_links();
  for (int port = 0; port < int'(NumPorts); port++) begin
    port_heartbeat_interval[port] = env.heartbeat_interval;
    port_heartbeat_offset[port]   = 0;
    port_slow_interval[port]      = 0;
  end
  env.backpressure(80, 10, 70, 20);
  probe_stop = 1'b0;
  fork
    env.host_pointer_loop();
  join_none
  env.apply_reset();
  if (env.cfg.NumTicks < 64 || env.cfg.NumInstruments < 8)
    $fatal(1, "test %s needs at least 8 instruments and 64 ticks", name);
  case (name)
    "probe_modify_chains": probe_modify_chains(env);
    "probe_mass_race":     probe_mass_race(env);
    "probe_auction_mix":   probe_auction_mix(env);
    "probe_band_sweeps":   probe_band_sweeps(env);
    "probe_pool_churn":    probe_pool_churn(env);
    "probe_admin_edges":   probe_admin_edges(env);
    "probe_indicative_undefined": probe_indicative_undefined(env);
    default:               $fatal(1, "unknown test %s", name);
  endcase
  env.backpressure(100, 0, 100, 2);
  env.drain(400_000, "the end of the test");
  check_report_drop(env, "probe_book");
  scoreboard.finish();
  probe_summary(name);
endtask
