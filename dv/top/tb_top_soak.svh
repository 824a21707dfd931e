// ============================================================================
// tb_top_soak.svh
// Random soak of mixed top-level traffic
// ============================================================================

// ----------------------------------------------------------------------------
// Run settings
// ----------------------------------------------------------------------------

// Weights are per 1,000 steps of the traffic loop
typedef struct {
  int mass;
  int admin_mass;
  int state;
  int reference;
  int down;
  int global;
  int pace;
  int pool;
} soak_weights_t;

soak_weights_t    soak_weight;
int unsigned      soak_messages;
int               soak_instruments;
int               soak_state_instruments  [$];
int               soak_active       [$];
int               soak_rotating     [$];
int               soak_down_mark    [int];
crl_trade_state_e soak_states       [int];
bit               soak_market_closed;
int               soak_closed_step;
bit               soak_journal_chaos;
bit               soak_durable;
bit               soak_done;
bit               soak_stop;
int unsigned      soak_sent;
int unsigned      soak_downs;
int unsigned      soak_journal_stops;
int               soak_define_wait;

function automatic bit soak_test(string name);
  return name inside {"top_soak_mixed", "top_soak_pool", "top_soak_journal", "top_soak_skew",
                      "top_soak_reset_replay", "top_soak_preopen_cross"};
endfunction

function automatic int soak_pick(crl_tb_env env, int choices[$]);
  return choices[env.rng.below(choices.size())];
endfunction

function automatic int soak_instrument(crl_tb_env env);
  return int'(env.rng.below(soak_instruments));
endfunction

// ----------------------------------------------------------------------------
// Orders
// ----------------------------------------------------------------------------

// A resting order of the session as the model holds it, icebergs first when
// asked for. The model trails the engine, so the order may be gone by the
// time the request is sequenced.
function automatic longint soak_resting(crl_tb_env env, int session, bit iceberg,
                                        output int instrument);
  int found[$];
  int slot;
  slot = scoreboard.model.session_head[session];
  for (int i = 0; i < 256 && slot >= 0; i++) begin
    if (scoreboard.model.orders[slot].in_use &&
        (!iceberg || scoreboard.model.orders[slot].peak != 0))
      found.push_back(slot);
    slot = scoreboard.model.orders[slot].session_next;
  end
  instrument = 0;
  if (found.size() == 0) return -1;
  slot       = found[env.rng.below(found.size())];
  instrument = scoreboard.model.orders[slot].instrument;
  return longint'(scoreboard.model.make_id(slot));
endfunction

function automatic crl_stp_e soak_stp(crl_tb_env env, int session);
  if (!env.cfg.EnStp || !(session inside {2, 3})) return StpNone;
  return crl_stp_e'(env.rng.range(StpCancelResting, StpDecrement));
endfunction

function automatic int soak_clip(crl_tb_env env, int tick);
  if (tick < 0) return 0;
  if (tick >= int'(env.cfg.NumTicks)) return int'(env.cfg.NumTicks) - 1;
  return tick;
endfunction

// Cancel or modify of a resting order, with a stale or foreign ID now and then
function automatic bit soak_named(crl_tb_env env, int session, output crl_frame_t frame);
  longint id;
  int     instrument;
  int     slot;
  int     tick;
  int     quantity;
  id = soak_resting(env, session, env.rng.chance(40), instrument);
  if (id < 0) id = soak_resting(env, session, 1'b0, instrument);
  if (id < 0) return 1'b0;
  slot = int'(id & ((1 << id_slot_w(env.cfg)) - 1));
  if (env.rng.chance(4)) id ^= longint'(1) << id_slot_w(env.cfg);
  if (env.rng.chance(3) && soak_instruments > 1)
    instrument = (instrument + 1) % soak_instruments;

  if (env.rng.chance(45)) begin
    frame = make_cancel(0, 0, instrument, 32'(id));
    return 1'b1;
  end

  // Same price and smaller keeps priority, anything else re-enters
  tick     = scoreboard.model.orders[slot].tick;
  quantity = int'(scoreboard.model.leaves(slot));
  if (env.rng.chance(40) && quantity > env.lot(instrument)) begin
    quantity = env.rng.range(1, quantity / env.lot(instrument)) * env.lot(instrument);
  end else begin
    tick     = soak_clip(env, tick + env.rng.range(-3, 3));
    quantity = env.rng.range(1, 30) * env.lot(instrument);
  end
  frame = make_modify(0, 0, instrument, 32'(id), env.price_at(instrument, tick), quantity);
  return 1'b1;
endfunction

// Resting order far from the touch, which fills the pool
function automatic crl_frame_t soak_far(crl_tb_env env, int instrument, bit side);
  int tick;
  tick = (side == SideBuy) ? env.rng.range(0, env.mid_tick - 5) :
                             env.rng.range(env.mid_tick + 5, int'(env.cfg.NumTicks) - 1);
  return env.limit(instrument, side, tick, env.lot(instrument));
endfunction

function automatic crl_frame_t soak_order(crl_tb_env env, int session);
  crl_frame_t frame;
  crl_stp_e   stp;
  int         instrument;
  int         kind;
  int         tick;
  int         lot;
  int         quantity;
  int         display;
  bit         side;
  instrument = soak_instrument(env);
  lot        = env.lot(instrument);
  side       = env.rng.chance(50);
  stp        = soak_stp(env, session);
  kind       = int'(env.rng.below(100));
  tick = env.mid_tick + ((side == SideBuy) ? env.rng.range(-6, 2) : env.rng.range(-2, 6));

  if (env.rng.below(1000) < soak_weight.pool) return soak_far(env, instrument, side);
  if (kind < 28 && soak_named(env, session, frame)) return frame;

  // Sweeps across several levels
  if (kind < 36) begin
    tick = env.mid_tick + ((side == SideBuy) ? env.rng.range(2, 8) : -env.rng.range(2, 8));
    return env.limit(instrument, side, soak_clip(env, tick), env.rng.range(20, 80) * lot,
                     env.rng.chance(50) ? TifIoc : TifDay, stp);
  end
  if (kind < 40)
    return make_new_order(0, 0, instrument, side, OrdMarket, TifIoc, 0, env.rng.range(1, 40) * lot,
                          0, 0, stp);

  // Fill-or-kill and minimum quantity, own group included
  if (kind < 46) begin
    tick     = env.mid_tick + ((side == SideBuy) ? env.rng.range(0, 4) : -env.rng.range(0, 4));
    quantity = env.rng.range(5, 40) * lot;
    if (env.rng.chance(50))
      return make_new_order(0, 0, instrument, side, OrdLimit, TifFok, env.price_at(instrument, tick),
                            quantity, 0, 0, stp);
    return make_new_order(0, 0, instrument, side, OrdMinQty, TifIoc, env.price_at(instrument, tick),
                          quantity, env.rng.range(1, quantity / lot) * lot, 0, stp);
  end

  // Icebergs, which later sweeps refill and named requests modify
  if (kind < 58 && env.cfg.EnIceberg) begin
    display = env.rng.range(1, 5) * lot;
    return make_new_order(0, 0, instrument, side, OrdIceberg, TifDay, env.price_at(instrument, tick),
                          display * env.rng.range(2, 6), display, 0, stp);
  end
  if (kind < 62)
    return make_new_order(0, 0, instrument, side, OrdLimit, TifDay, env.price_at(instrument, tick),
                          env.rng.range(1, 20) * lot, 0, 1, stp);
  return env.limit(instrument, side, tick, env.rng.range(1, 20) * lot,
                   env.rng.chance(15) ? TifIoc : TifDay, stp);
endfunction

// ----------------------------------------------------------------------------
// Events between the orders
// ----------------------------------------------------------------------------

// A book leaves call only through the uncross, because a crossed book must
// not rest in another state. Pre-open is left out, because orders rest there
// without matching and the book can cross outside call.
function automatic crl_trade_state_e soak_next_state(crl_tb_env env, crl_trade_state_e state);
  int draw;
  bit auction;
  draw    = int'(env.rng.below(100));
  auction = env.cfg.EnAuction;
  case (state)
    StateContinuous:
    return (auction && draw < 40) ? StateCall : (draw < 75) ? StateHalted : StateClosed;
    StateCall:    return StateContinuous;
    StateHalted:
    return (draw < 50) ? StateContinuous : (auction && draw < 80) ? StateCall : StateClosed;
    default:      return (draw < 50 || !auction) ? StateContinuous : StateCall;
  endcase
endfunction

task automatic soak_state_change(crl_tb_env env);
  int instrument;
  if (soak_state_instruments.size() == 0) return;
  instrument = soak_pick(env, soak_state_instruments);
  soak_states[instrument] = soak_next_state(env, soak_states[instrument]);
  $display("soak: instrument %0d to %s at cycle %0d", instrument, soak_states[instrument].name(),
           cycle);
  env.admin(make_state(instrument, soak_states[instrument]));
endtask

task automatic soak_reference(crl_tb_env env);
  int instrument;
  instrument = (soak_instruments > 2 && env.rng.chance(50)) ? 2 : soak_instrument(env);
  env.admin(make_ref_price(instrument,
                           env.price_at(instrument, env.mid_tick + env.rng.range(-6, 6))));
endtask

// The session-down frame is sequenced as a mass cancel or a session-down,
// and the session is defined again once that message is in the journal
function automatic void soak_session_down(crl_tb_env env);
  int candidates[$];
  int session;
  foreach (soak_rotating[i]) begin
    foreach (soak_active[j])
    if (soak_active[j] == soak_rotating[i]) candidates.push_back(soak_rotating[i]);
  end
  if (candidates.size() == 0 || soak_active.size() <= 4) return;
  session = soak_pick(env, candidates);
  foreach (soak_active[j])
  if (soak_active[j] == session) begin
    soak_active.delete(j);
    break;
  end
  soak_down_mark[session] = scoreboard.journal_log.size();
  $display("soak: session %0d down at cycle %0d", session, cycle);
  env.submit(session, make_header(MsgSessionDown, 0, 0));
  soak_downs++;
endfunction

function automatic bit soak_down_journaled(int session);
  for (int i = soak_down_mark[session]; i < scoreboard.journal_log.size(); i++)
  if (int'(scoreboard.journal_log[i].frame.header.session) == session &&
        scoreboard.journal_log[i].frame.header.session_seq == 0 &&
        scoreboard.journal_log[i].frame.header.msg_type inside {MsgMassCancel, MsgSessionDown}) begin
    if (verbose)
      $display("soak: disconnect of session %0d journaled as gseq %0d type %0h", session,
               scoreboard.journal_log[i].gseq, scoreboard.journal_log[i].frame.header.msg_type);
    return 1'b1;
  end
  return 1'b0;
endfunction

// Ingress takes a definition from the retire stream, so the session sends
// again only after the definition is in the journal
task automatic soak_redefine(crl_tb_env env);
  int ready[$];
  foreach (soak_down_mark[session]) if (soak_down_journaled(session)) ready.push_back(session);
  foreach (ready[i]) begin
    int session;
    session = ready[i];
    env.session_table[session].cancel_on_disconnect = env.rng.chance(70);
    env.admin(make_session_define(session, env.session_table[session]));
    while (scoreboard.admin.size() != 0 && !soak_stop) @(tick);
    if (soak_stop) return;
    env.wait_cycles(soak_define_wait);
    $display("soak: session %0d defined again at cycle %0d, gseq %0d, cancel on disconnect %0b",
             session, cycle, scoreboard.last_gseq,
             env.session_table[session].cancel_on_disconnect);
    if (verbose) begin
      soak_show_last(2);
      $display("soak: session %0d clock offset %0d ns, time %0d", session,
               env.links[session].offset, now_ns);
    end
    env.links[session].next_seq = 1;
    soak_down_mark.delete(session);
    soak_active.push_back(session);
  end
endtask

task automatic soak_global(crl_tb_env env, int step);
  if (!soak_market_closed) begin
    env.admin(make_global(0));
    soak_market_closed = 1'b1;
    soak_closed_step   = step;
  end
endtask

task automatic soak_pace(crl_tb_env env);
  env.backpressure(env.rng.range(25, 100), env.rng.range(0, 40), env.rng.range(25, 100),
                   env.rng.range(0, 120));
  if (env.rng.chance(30)) begin
    int port;
    port = int'(env.rng.below(env.cfg.NumPorts));
    port_slow_interval[port] = env.rng.chance(50) ? 0 : env.rng.range(4, 12);
  end
endtask

// ----------------------------------------------------------------------------
// Traffic loop
// ----------------------------------------------------------------------------

// A port that takes nothing for this long is reported with the scoreboard
// state, ahead of the watchdog
localparam int SoakPortWait = 200_000;

task automatic soak_wait_port(crl_tb_env env, int port);
  int waited;
  waited = 0;
  while (port_queue[port].size() > 6 && !soak_stop) begin
    @(tick);
    waited++;
    if (waited == SoakPortWait) begin
      tb_error($sformatf(
               "soak: port %0d took no frame for %0d cycles after %0d messages (%0d journaled, %0d accepted frames and %0d mailbox frames unjournaled)",
               port, SoakPortWait, soak_sent, scoreboard.messages, scoreboard.sequenced.size(),
               scoreboard.admin.size()));
      soak_stop = 1'b1;
    end
  end
endtask

task automatic soak_traffic(crl_tb_env env, int unsigned steps);
  for (int step = 0; step < int'(steps) && !soak_stop; step++) begin
    int draw;
    int session;
    draw = int'(env.rng.below(1000));

    if (draw < soak_weight.mass) begin
      session = soak_pick(env, soak_active);
      soak_wait_port(env, int'(env.links[session].port));
      env.submit(session, make_mass_cancel(0, 0, env.rng.chance(30) ? int'(AllInstruments) :
                                           soak_instrument(env)));
    end else if ((draw -= soak_weight.mass) < soak_weight.admin_mass) begin
      env.admin(make_admin_mass(soak_instrument(env)));
    end else if ((draw -= soak_weight.admin_mass) < soak_weight.state) begin
      soak_state_change(env);
    end else if ((draw -= soak_weight.state) < soak_weight.reference) begin
      soak_reference(env);
    end else if ((draw -= soak_weight.reference) < soak_weight.down) begin
      soak_session_down(env);
    end else if ((draw -= soak_weight.down) < soak_weight.global) begin
      soak_global(env, step);
    end else if ((draw -= soak_weight.global) < soak_weight.pace) begin
      soak_pace(env);
    end else begin
      session = soak_pick(env, soak_active);
      soak_wait_port(env, int'(env.links[session].port));
      if (soak_stop) break;
      env.submit(session, soak_order(env, session));
      if (verbose)
        $display("soak: session %0d seq %0d sent at cycle %0d", session,
                 env.links[session].next_seq - 1, cycle);
    end
    soak_sent++;

    if (soak_market_closed && step - soak_closed_step > 40) begin
      env.admin(make_global(1));
      soak_market_closed = 1'b0;
    end
    if (soak_down_mark.size() != 0 && step % 16 == 0) soak_redefine(env);
    if (step % 1000 == 999)
      $display("soak: %0d steps, %0d journaled, %0d sessions down at cycle %0d", step + 1,
               scoreboard.messages, soak_down_mark.size(), cycle);
    env.wait_cycles(int'(env.rng.below(5)));
  end
endtask

// Every instrument back to continuous trading and the market open
task automatic soak_settle(crl_tb_env env);
  if (soak_market_closed) begin
    env.admin(make_global(1));
    soak_market_closed = 1'b0;
  end
  foreach (soak_states[instrument])
  if (soak_states[instrument] != StateContinuous) begin
    env.admin(make_state(instrument, StateContinuous));
    soak_states[instrument] = StateContinuous;
  end
  while (soak_down_mark.size() != 0 && !soak_stop) begin
    env.wait_cycles(200);
    soak_redefine(env);
  end
endtask

// ----------------------------------------------------------------------------
// Journal and host
// ----------------------------------------------------------------------------

// Error responses on a few coming bursts, a held read pointer, or errors on
// every burst until the writer stops
task automatic soak_journal_episodes(crl_tb_env env);
  while (!soak_done) begin
    env.wait_cycles(env.rng.range(2000, 12000));
    if (soak_done) break;
    case (env.rng.below(3))
      0: begin
        longint unsigned first;
        first = mem_bursts + longint'(env.rng.range(1, 4));
        mem_error_bursts.push_back(first);
        if (env.rng.chance(50)) mem_error_bursts.push_back(first + 3);
      end
      1: begin
        env.hold_read_pointer = 1'b1;
        env.wait_cycles(env.rng.range(2000, 10000));
        env.hold_read_pointer = 1'b0;
      end
      default: begin
        mem_error_always = 1'b1;
        env.wait_cycles(env.rng.range(300, 3000));
        mem_error_always = 1'b0;
      end
    endcase
  end
endtask

// The host resumes a stopped writer once its memory answers again
task automatic soak_resume_journal(crl_tb_env env);
  logic [31:0] status;
  while (!soak_done) begin
    env.wait_cycles(500);
    if (mem_error_always) continue;
    env.read_reg("STATUS", status);
    if (status[1] && !mem_error_always) begin
      soak_journal_stops++;
      env.write_reg("JOURNAL_CTRL", (32'(soak_durable) << 8) | 32'h0000_0204);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Reset and replay in mid-traffic
// ----------------------------------------------------------------------------

// Units of the ring parsed so far, walked from the start: the offset after
// the last message with all its results, and that message's sequence number
function automatic longint unsigned soak_last_whole(output longint unsigned last_gseq);
  longint unsigned next_gseq;
  longint unsigned end_unit;
  int              i;
  next_gseq = 0;
  last_gseq = 0;
  end_unit  = 0;
  i         = 0;
  while (i < scoreboard.ring.log.size()) begin
    bit [127:0] data;
    data = scoreboard.ring.log[i];
    if (data[7:0] == JrnHeaderTag) begin
      if ((i * 16) % 4096 == 4096 - 16) begin
        i++;
        continue;
      end
      if (i + 1 >= scoreboard.ring.log.size()) break;
      next_gseq = scoreboard.ring.log[i+1][63:0];
      i += 2;
    end else if (data[7]) begin
      if (data[23]) begin
        end_unit  = i + 1;
        last_gseq = next_gseq - 1;
      end
      i++;
    end else begin
      next_gseq++;
      i += 2;
    end
  end
  return end_unit * 16;
endfunction

// The ring parser forgets what follows the last whole message, because the
// writer continues there after replay
function automatic void soak_rewind_ring(longint unsigned end_offset, longint unsigned last_gseq);
  longint unsigned units;
  longint unsigned stale[$];
  units = end_offset / 16;
  while (scoreboard.ring.log.size() > units) void'(scoreboard.ring.log.pop_back());
  foreach (scoreboard.ring.ring_units[index]) if (index >= units) stale.push_back(index);
  foreach (scoreboard.ring.unreleased[index]) if (index >= units) stale.push_back(index);
  foreach (stale[i]) begin
    scoreboard.ring.ring_units.delete(stale[i]);
    scoreboard.ring.unit_cycle.delete(stale[i]);
    scoreboard.ring.unreleased.delete(stale[i]);
  end
  scoreboard.ring.position       = end_offset;
  scoreboard.ring.consumed_units = units;
  scoreboard.ring.in_message     = 1'b0;
  scoreboard.ring.next_gseq      = last_gseq + 1;
  scoreboard.ring.host_pointer   = end_offset;
endfunction

// Outputs still owed at the reset are lost, and so are those already seen
// of messages that never reached the journal. Sessions that lose reports
// leave the conservation check.
function automatic void soak_forget_in_flight();
  $display(
      "soak: lost at the reset: %0d accepted frames, %0d mailbox frames, %0d reports and %0d feed events owed, %0d reports and %0d feed events past the journal",
      scoreboard.sequenced.size(), scoreboard.admin.size(), scoreboard.expected_reports.size(),
      scoreboard.expected_feed.size(), scoreboard.observed_reports.size(),
      scoreboard.observed_feed.size());
  foreach (scoreboard.expected_reports[i])
  scoreboard.ledger_gap[int'(scoreboard.expected_reports[i].report.session)] = 1'b1;
  foreach (scoreboard.observed_reports[i])
  scoreboard.ledger_gap[int'(scoreboard.observed_reports[i].report.session)] = 1'b1;
  scoreboard.sequenced.delete();
  scoreboard.admin.delete();
  scoreboard.ingress_rejects.delete();
  scoreboard.expected_reports.delete();
  scoreboard.expected_port.delete();
  scoreboard.observed_reports.delete();
  scoreboard.observed_port.delete();
  scoreboard.expected_feed.delete();
  scoreboard.observed_feed.delete();
endfunction

// The feed book is loaded from the model, because feed events past the
// journal were seen and some of the journaled ones were lost
function automatic void soak_reload_book();
  crl_tb_book book;
  crl_tb_model model;
  book  = scoreboard.book;
  model = scoreboard.model;
  book.book_orders.delete();
  book.head.delete();
  book.tail.delete();
  book.uncross_open.delete();
  book.uncross_filled.delete();
  for (int instrument = 0; instrument < int'(model.cfg.NumInstruments); instrument++) begin
    if (!model.inst_def[instrument].defined) continue;
    book.state[instrument] = model.inst_state[instrument];
    for (int side = 0; side < 2; side++) begin
      for (int tick = 0; tick < int'(model.cfg.NumTicks); tick++) begin
        int slots[$];
        model.level_orders(instrument, side, tick, slots);
        foreach (slots[i]) begin
          longint id;
          id = longint'(model.make_id(slots[i]));
          book.book_orders[id] = '{
              instrument: instrument,
              side: side,
              tick: tick,
              price: model.orders[slots[i]].price,
              visible: model.orders[slots[i]].visible,
              next: -1,
              prev: -1
          };
          book.append(id);
        end
      end
    end
  end
  foreach (scoreboard.feed_channel_seq[channel]) begin
    book.channel_seq[channel]       = scoreboard.feed_channel_seq[channel];
    book.channel_upper[channel]     = scoreboard.feed_channel_upper[channel];
    book.channel_time_last[channel] = 1'b0;
  end
endfunction

// Session state after replay follows the journal alone
function automatic void soak_sessions_from_journal(crl_tb_env env);
  bit down[int];
  soak_down_mark.delete();
  foreach (env.links[session]) env.links[session].next_seq = 1;
  foreach (scoreboard.journal_log[i]) begin
    crl_frame_t frame;
    int         session;
    frame   = scoreboard.journal_log[i].frame;
    session = int'(frame.header.session);
    if (frame.header.msg_type == MsgSessionDefine) begin
      session = int'(frame.body[15:0]);
      env.links[session].next_seq = 1;
      down[session] = 1'b0;
    end else if (frame.header.msg_type < MsgInstDefine && frame.header.session_seq != 0) begin
      env.links[session].next_seq = frame.header.session_seq + 1;
    end else if (frame.header.session_seq == 0 &&
                 frame.header.msg_type inside {MsgMassCancel, MsgSessionDown}) begin
      down[session]           = 1'b1;
      soak_down_mark[session] = i;
    end
  end
  soak_active.delete();
  foreach (env.traffic_sessions[i]) begin
    int session;
    session = env.traffic_sessions[i];
    if (down.exists(session) && down[session]) continue;
    soak_active.push_back(session);
  end
  foreach (down[session]) if (!down[session]) soak_down_mark.delete(session);
  soak_market_closed = !scoreboard.model.accept_orders;
  soak_closed_step   = 0;
  foreach (soak_states[instrument]) soak_states[instrument] = scoreboard.model.inst_state[instrument];
endfunction

task automatic soak_reset_and_replay(crl_tb_env env);
  longint unsigned end_offset;
  longint unsigned last_gseq;
  int unsigned     messages;
  soak_stop = 1'b1;
  mem_error_bursts.delete();
  mem_error_always = 1'b0;
  env.reset_engine_only(20);
  soak_forget_in_flight();
  end_offset = soak_last_whole(last_gseq);
  messages   = scoreboard.messages;
  if (messages != 0 && last_gseq != scoreboard.last_gseq)
    tb_error($sformatf("soak: ring walk ends at gseq %0d, scoreboard at %0d", last_gseq,
                       scoreboard.last_gseq));
  $display("soak: ring parsed to %0h with %0d further units held, last whole message ends at %0h",
           scoreboard.ring.position, scoreboard.ring.ring_units.size(), end_offset);
  soak_rewind_ring(end_offset, scoreboard.last_gseq);
  $display("soak: reset at cycle %0d, replaying %0d messages to ring offset %0h", cycle, messages,
           end_offset);
  env.restore_settings(end_offset);
  env.start_replay(end_offset, 1'b0);
  env.wait_replay(messages, 1'b0);
  env.end_replay();
  env.check_commit_pointer();
  soak_reload_book();
  soak_sessions_from_journal(env);
  soak_stop = 1'b0;
endtask

// ----------------------------------------------------------------------------
// Checks at the end
// ----------------------------------------------------------------------------

// The fill counter takes continuous and auction fills alike, as the model
// counts them
task automatic soak_counters(crl_tb_env env);
  longint unsigned accepted;
  longint unsigned fills;
  longint unsigned auction_fills;
  accepted      = 0;
  fills         = 0;
  auction_fills = 0;
  foreach (scoreboard.count_accept[port]) accepted += scoreboard.count_accept[port];
  foreach (scoreboard.journal_log[i]) begin
    fills += env.count_records(scoreboard.journal_log[i], ResFill);
    auction_fills += env.count_records(scoreboard.journal_log[i], ResAuctionFill);
  end
  $display("soak: %0d continuous and %0d auction fills journaled, %0d fills in the model", fills,
           auction_fills, scoreboard.count_fill);
  env.expect_counter("INGRESS_ACCEPT", accepted);
  env.expect_counter("LATE_FRAME", scoreboard.count_late);
  env.expect_counter("RELEASE_MSG", scoreboard.messages);
  env.expect_counter("RETIRE_MSG", scoreboard.messages);
  env.expect_counter("FRONT_REJECT", scoreboard.count_front_reject);
  env.expect_counter("FILL", scoreboard.count_fill);
  env.expect_counter("FEED_EVENT", scoreboard.feed_log.size());
  env.expect_counter("JOURNAL_RETRY", mem_errors_sent);
  env.expect_counter("REPORT_DROP", scoreboard.expected_report_drop());
endtask

// Late frames by port and pool-empty rejects, from the journal
function automatic void soak_journal_summary(crl_tb_env env);
  int    late[int];
  int    pool_empty;
  string text;
  pool_empty = 0;
  foreach (scoreboard.journal_log[i]) begin
    crl_seq_flags_t flags;
    flags = scoreboard.journal_log[i].frame.header.flags;
    foreach (scoreboard.journal_log[i].results[j])
    if (scoreboard.journal_log[i].results[j].reason == RsnPoolEmpty) pool_empty++;
    if (!flags.late) continue;
    if (!late.exists(int'(flags.port))) late[int'(flags.port)] = 0;
    late[int'(flags.port)]++;
  end
  text = "";
  foreach (late[port]) text = {text, $sformatf(" %0d:%0d", port, late[port])};
  $display("soak: late frames by port (port:count)%s", text);
  $display("soak: %0d orders rejected for an empty pool", pool_empty);
endfunction

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

function automatic void soak_profile(crl_tb_env env, string name);
  soak_weight = '{mass: 12, admin_mass: 3, state: 8, reference: 4, down: 3, global: 1, pace: 2,
                  pool: 0};
  soak_journal_chaos = 1'b0;
  soak_durable       = 1'b0;
  case (name)
    "top_soak_pool": begin
      soak_weight.mass       = 4;
      soak_weight.admin_mass = 1;
      soak_weight.down       = 1;
      soak_weight.pool       = 900;
    end
    "top_soak_journal": begin
      soak_journal_chaos = 1'b1;
      soak_durable       = env.rng.chance(50);
    end
    "top_soak_skew": begin
      soak_weight.down = 6;
    end
    default: ;
  endcase
  void'($value$plusargs("soak_pool=%d", soak_weight.pool));
  void'($value$plusargs("soak_mass=%d", soak_weight.mass));
  void'($value$plusargs("soak_state=%d", soak_weight.state));
  void'($value$plusargs("soak_down=%d", soak_weight.down));
  soak_define_wait = 0;
  void'($value$plusargs("soak_define_wait=%d", soak_define_wait));
endfunction

// Late frames on every port. Session clocks run up to twice the skew window
// behind time and heartbeats up to once, while clocks ahead of time are kept
// near it, because every release waits for the latest of them.
function automatic int soak_skew_links(crl_tb_env env);
  int skew_choices[4] = '{0, 200, 1000, 10_000};
  int skew;
  skew                 = skew_choices[env.rng.below(4)];
  env.offset_max_ns    = (skew < 1000) ? 3000 : 2 * skew;
  env.link_delay_max   = env.rng.range(0, 200);
  foreach (env.links[session]) env.links[session].offset = env.rng.range(-env.offset_max_ns, 200);
  for (int port = 0; port < int'(env.cfg.NumPorts); port++) begin
    port_heartbeat_interval[port] = (skew <= 1000 && env.rng.chance(30)) ? 0 :
                                     env.rng.range(40, 400);
    port_heartbeat_offset[port]   = -env.rng.range(0, env.offset_max_ns / 2);
  end
  $display("soak: skew %0d ns, session clocks within %0d ns, link delays up to %0d cycles", skew,
           env.offset_max_ns, env.link_delay_max);
  return skew;
endfunction

function automatic void soak_sessions(crl_tb_env env);
  soak_instruments = env.single_instrument() ? 1 : 8;
  soak_state_instruments.delete();
  soak_states.delete();
  for (int i = 0; i < soak_instruments; i++) begin
    if (i != 1) soak_state_instruments.push_back(i);
    soak_states[i] = StateContinuous;
  end
  soak_active = env.traffic_sessions;
  soak_rotating.delete();
  foreach (env.traffic_sessions[i])
  if (env.traffic_sessions[i] >= 7) soak_rotating.push_back(env.traffic_sessions[i]);
  soak_down_mark.delete();
  soak_market_closed = 1'b0;
  soak_sent          = 0;
  soak_downs         = 0;
  soak_journal_stops = 0;
  soak_done          = 1'b0;
  soak_stop          = 1'b0;
endfunction

task automatic soak_body(crl_tb_env env, string name);
  int              skew;
  longint unsigned ring_size;
  soak_messages = 3000;
  void'($value$plusargs("messages=%d", soak_messages));
  soak_profile(env, name);
  soak_sessions(env);
  skew      = 2000;
  ring_size = 1 << 20;
  if (name == "top_soak_skew") skew = soak_skew_links(env);
  if (name == "top_soak_journal") ring_size = 4096;
  env.configure(skew, soak_durable, ring_size);
  if (!env.single_instrument()) begin
    foreach (soak_state_instruments[i])
    env.admin(make_ref_price(soak_state_instruments[i],
                             env.price_at(soak_state_instruments[i], env.mid_tick)));
  end
  soak_pace(env);
  if (soak_journal_chaos) begin
    fork
      soak_journal_episodes(env);
      soak_resume_journal(env);
    join_none
  end

  if (name == "top_soak_reset_replay") begin
    soak_traffic(env, soak_messages / 2);
    soak_reset_and_replay(env);
    soak_pace(env);
    soak_traffic(env, soak_messages / 2);
  end else begin
    soak_traffic(env, soak_messages);
  end
  soak_settle(env);
  env.drain(1_000_000, "the end of the soak traffic");
  soak_done = 1'b1;
  env.wait_cycles(600);
  env.backpressure(100, 0, 100, 2);
  for (int port = 0; port < int'(env.cfg.NumPorts); port++) port_slow_interval[port] = 0;
  env.drain(200_000, "the soak checkpoint");
  if (name != "top_soak_reset_replay") soak_counters(env);
  soak_journal_summary(env);
  $display(
      "soak: %0d steps, %0d messages journaled, %0d session-downs, %0d journal stops, %0d bursts answered with SLVERR, %0d late",
      soak_sent, scoreboard.messages, soak_downs, soak_journal_stops, mem_errors_sent,
      scoreboard.count_late);
endtask

// Every journaled message as it arrives, for tracing a failing seed
task automatic soak_trace();
  int shown;
  shown = 0;
  forever begin
    @(tick);
    while (shown < scoreboard.journal_log.size()) begin
      tb_jrn_msg_t    message;
      crl_seq_flags_t flags;
      string          kinds;
      message = scoreboard.journal_log[shown];
      flags   = message.frame.header.flags;
      kinds   = "";
      foreach (message.results[i]) kinds = {kinds, $sformatf(" %0h/%0h", message.results[i].tag[3:0],
                                                             message.results[i].reason)};
      $display("trace: cycle %0d gseq %0d port %0d type %0h session %0d seq %0d body %0h results%s",
               cycle, message.gseq, flags.port, message.frame.header.msg_type,
               message.frame.header.session, message.frame.header.session_seq,
               message.frame.body[47:0], kinds);
      shown++;
    end
  end
endtask

// Last journaled messages with their stamps
function automatic void soak_show_last(int count);
  int first;
  first = scoreboard.journal_log.size() - count;
  if (first < 0) first = 0;
  for (int i = first; i < scoreboard.journal_log.size(); i++)
  $display("soak: gseq %0d type %0h session %0d seq %0d stamp %0d", scoreboard.journal_log[i].gseq,
           scoreboard.journal_log[i].frame.header.msg_type,
           scoreboard.journal_log[i].frame.header.session,
           scoreboard.journal_log[i].frame.header.session_seq,
           scoreboard.journal_log[i].frame.timestamp);
endfunction

// Orders rest without matching in pre-open, so a buy above a sell leaves
// the book crossed there, and it stays crossed in continuous trading
// because only a change from call runs the uncross
task automatic soak_preopen_cross(crl_tb_env env);
  int instrument;
  env.configure();
  instrument = env.on_build(3);
  env.admin(make_state(instrument, StateClosed));
  env.admin(make_state(instrument, StatePreOpen));
  env.drain();
  env.submit(0, env.limit(instrument, SideSell, env.mid_tick, 10));
  env.submit(1, env.limit(instrument, SideBuy, env.mid_tick + 1, 10));
  env.drain();
  env.admin(make_state(instrument, StateContinuous));
  env.drain();
  if (scoreboard.model.crossed(instrument))
    tb_error($sformatf("pre-open: instrument %0d crossed at rest in continuous trading",
                       instrument));
endtask

// Same start and end as crl_tb_env.run, with the soak between
task automatic soak_run(crl_tb_env env, string name, int unsigned seed);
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
  fork
    env.host_pointer_loop();
  join_none
  env.apply_reset();
  if ($test$plusargs("soak_trace")) begin
    fork
      soak_trace();
    join_none
  end
  if (name == "top_soak_preopen_cross") soak_preopen_cross(env);
  else soak_body(env, name);
  env.drain(200_000, "the end of the test");
  scoreboard.finish();
endtask
