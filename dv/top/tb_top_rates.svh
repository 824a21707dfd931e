// ============================================================================
// tb_top_rates.svh
// Op slot use beside an auction scan
// ============================================================================

// ----------------------------------------------------------------------------
// Instruments and traffic
// ----------------------------------------------------------------------------

bit slot_traffic_stop;
bit slot_traffic_running;

// Instruments past the testbench's own sixteen, plain and trading
task define_every_instrument();
  for (int i = inst_count; i < int'(cfg.NumInstruments); i++) begin
    inst_table[i] = '{
        defined: 1,
        channel: i % 4,
        base_price: 1000 + 1000 * i,
        tick_size: 5,
        lot_size: 1,
        band_ticks: 0,
        max_lots: 1000
    };
    admin(make_inst_define(i, inst_table[i]));
    admin(make_state(i, StateContinuous));
  end
  drain(800_000, "the instrument definitions");
endtask

// Sessions without limits, taken port by port so that neighbours in the
// list sit on different ports
function void plain_sessions(output int sessions[$]);
  int plain[$];
  int round;
  bit found;
  plain = '{0, 1, 7, 8, 9, 10, 11, 12};
  sessions.delete();
  round = 0;
  do begin
    found = 1'b0;
    for (int port = 0; port < int'(cfg.NumPorts); port++) begin
      int seen;
      seen = 0;
      foreach (plain[i]) begin
        if (links[plain[i]].port != port) continue;
        if (seen == round) begin
          sessions.push_back(plain[i]);
          found = 1'b1;
        end
        seen++;
      end
    end
    round++;
  end while (found);
endfunction

// Single-op messages on every instrument but one, round-robin. Each
// instrument gets a buy that rests, and one round later a sell that fills
// exactly that buy, so the books stay small and every message is one op.
task single_op_traffic(int skipped_instrument);
  int others  [$];
  int sessions[$];
  int count;
  for (int i = 0; i < int'(cfg.NumInstruments); i++)
  if (i != skipped_instrument) others.push_back(i);
  plain_sessions(sessions);
  count = 0;
  slot_traffic_running = 1'b1;
  while (!slot_traffic_stop) begin
    int instrument;
    int session;
    bit side;
    instrument = others[count%others.size()];
    side       = (count / others.size()) % 2;
    session    = sessions[count%sessions.size()];
    while (port_queue[links[session].port].size() > 4 && !slot_traffic_stop) @(tick);
    if (slot_traffic_stop) break;
    submit(session, limit(instrument, side, mid_tick, lot(instrument)), 0);
    count++;
  end
  slot_traffic_running = 1'b0;
endtask

task start_single_op_traffic(int skipped_instrument);
  slot_traffic_stop = 1'b0;
  fork
    single_op_traffic(skipped_instrument);
  join_none
  wait_cycles(1);
endtask

task stop_single_op_traffic();
  slot_traffic_stop = 1'b1;
  while (slot_traffic_running) @(tick);
endtask

// Op slots used from feed event first to feed event last, given the ops of
// the messages that retired between them
function real slot_use(int ops, int first, int last);
  return 4.0 * real'(ops) / real'(feed_event_cycle[last] - feed_event_cycle[first]);
endfunction

// ----------------------------------------------------------------------------
// Slot use beside an auction scan
// ----------------------------------------------------------------------------

// Indicative requests on a crossed book in call run scans of a few steps,
// back to back, while every other instrument of the build gets single-op
// traffic from plain sessions on several ports. A scan runs only as the
// reorder buffer head, so its younger messages wait to retire behind it.
// The book of four levels gives four steps, whose eight free slots the
// window can fill. A longer book (+scan_levels) shows the window limit.
// Ops are the result records of the journal. The span runs from the FeedIndicative of one scan to that of a
// later one, and each end counts the ops beside its own scan, which cancel
// out in a steady state.
task test_scan_slot_use();
  localparam int ScanInst = 6;
  localparam int Scans = 60;
  localparam int Skipped = 4;
  int              levels;
  int              steps;
  int              pace;
  int              events_before;
  int              first;
  int              last;
  int              ops;
  int              rejects;
  int              scans_seen;
  int              indicative_events[$];
  longint unsigned indicative_gseq   [$];
  real             baseline;
  real             beside;
  tb_jrn_msg_t     entry;

  levels = 4;
  void'($value$plusargs("scan_levels=%d", levels));
  quiet_setup();
  define_every_instrument();

  // Crossed book in call, both sides on every tick of the range
  admin(make_state(ScanInst, StateCall));
  drain();
  for (int i = 0; i < levels; i++) begin
    submit(session_off_port(0, i), limit(ScanInst, SideBuy, 10 + i, 5), 0);
    submit(session_off_port(1, i), limit(ScanInst, SideSell, 10 + i, 5), 0);
  end
  drain();
  admin(make_ref_price(ScanInst, price_at(ScanInst, 10 + levels / 2)));
  drain();

  // One scan alone gives its number of steps
  admin(make_indicative(ScanInst));
  drain();
  entry = scoreboard.journal_log[$];
  steps = count_records(entry, ResStep);
  if (entry.frame.header.msg_type != MsgIndicative || steps == 0) begin
    tb_error($sformatf("scan slot use: the lone indicative gave %0d scan steps", steps));
    return;
  end
  pace = 12 * steps - 40;
  if (pace < 0) pace = 0;

  // Traffic alone
  events_before = feed_event_cycle.size();
  start_single_op_traffic(ScanInst);
  wait_cycles(3000);
  first = -1;
  last  = -1;
  ops   = 0;
  for (int i = events_before; i < feed_event_cycle.size(); i++) begin
    if (!(feed_type_at(i) inside {FeedAdd, FeedExecute})) continue;
    if (first < 0 && i >= events_before + 100) first = i;
    else if (first >= 0) begin
      last = i;
      ops++;
    end
  end
  if (first < 0 || ops < 200) begin
    tb_error($sformatf("scan slot use: %0d ops of traffic alone", ops));
    stop_single_op_traffic();
    drain(400_000, "the traffic");
    return;
  end
  baseline = slot_use(ops, first, last);

  // Scans beside the traffic
  events_before = feed_event_cycle.size();
  for (int k = 0; k < Scans; k++) begin
    admin(make_indicative(ScanInst));
    wait_cycles(pace);
  end
  wait_cycles(600);
  stop_single_op_traffic();
  drain(400_000, "the traffic beside the scans");

  for (int i = events_before; i < feed_event_cycle.size(); i++)
  if (feed_type_at(i) == FeedIndicative) indicative_events.push_back(i);
  foreach (scoreboard.journal_log[i])
  if (scoreboard.journal_log[i].frame.header.msg_type == MsgIndicative)
    indicative_gseq.push_back(scoreboard.journal_log[i].gseq);
  while (indicative_gseq.size() > Scans) void'(indicative_gseq.pop_front());
  if (indicative_events.size() != Scans || indicative_gseq.size() != Scans) begin
    tb_error($sformatf(
             "scan slot use: %0d FeedIndicative events and %0d indicative messages for %0d scans",
             indicative_events.size(),
             indicative_gseq.size(),
             Scans
             ));
    return;
  end

  // Steady state only: the first and last scans are left out
  ops        = 0;
  rejects    = 0;
  scans_seen = Scans - 2 * Skipped - 1;
  foreach (scoreboard.journal_log[i]) begin
    longint unsigned gseq;
    gseq = scoreboard.journal_log[i].gseq;
    if (gseq <= indicative_gseq[Skipped] || gseq > indicative_gseq[Scans-1-Skipped]) continue;
    ops += scoreboard.journal_log[i].results.size();
    rejects += count_records(scoreboard.journal_log[i], ResReject);
  end
  if (rejects != 0) tb_error($sformatf("scan slot use: %0d rejects in the traffic", rejects));
  beside = slot_use(ops, indicative_events[Skipped], indicative_events[Scans-1-Skipped]);

  // Feed events around one scan of the steady state, for the failure report
  if ($test$plusargs("scan_trace"))
    for (int i = indicative_events[Skipped]; i <= indicative_events[Skipped+2]; i++)
      $display("scan trace: cycle %0d event %0h instrument %0d", feed_event_cycle[i],
               feed_type_at(i),
               scoreboard.feed_log[i-(feed_event_cycle.size()-scoreboard.feed_log.size())][31:16]);
  foreach (scoreboard.journal_log[i]) begin
    longint unsigned gseq;
    gseq = scoreboard.journal_log[i].gseq;
    if ($test$plusargs("scan_trace") && gseq >= indicative_gseq[Skipped] &&
        gseq <= indicative_gseq[Skipped+2])
      $display("scan trace: gseq %0d type %0h instrument %0d results %0d", gseq,
               scoreboard.journal_log[i].frame.header.msg_type,
               scoreboard.journal_log[i].frame.body[15:0],
               scoreboard.journal_log[i].results.size());
  end

  $display("MEASURED scan_slot_use_scan_steps %0d", steps);
  $display("MEASURED scan_slot_use_traffic_alone %0.4f", baseline);
  $display("MEASURED scan_slot_use_scans %0d ops %0d cycles %0d", scans_seen, ops,
           feed_event_cycle[indicative_events[Scans-1-Skipped]] -
               feed_event_cycle[indicative_events[Skipped]]);
  $display("MEASURED scan_slot_use_beside_scans %0.4f", beside);
  if (4.0 / beside > InterleavedTarget + RateTolerance)
    tb_error($sformatf(
             "scan slot use: %0.4f of the op slots beside the scans (%0.3f cycles per op), target %0.2f cycles",
             beside,
             4.0 / beside,
             InterleavedTarget
             ));
  if (4.0 / baseline > InterleavedTarget + RateTolerance)
    tb_error($sformatf(
             "scan slot use: %0.4f of the op slots with the traffic alone (%0.3f cycles per op), target %0.2f cycles",
             baseline,
             4.0 / baseline,
             InterleavedTarget
             ));

  // The book leaves call through its uncross
  admin(make_state(ScanInst, StateContinuous));
  drain();
endtask
