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

// Indicative requests on the scan instrument, one every pace cycles after
// the doorbell, beside the running traffic. The span runs from the
// FeedIndicative of one scan to that of a later one, the first and last
// scans left out. Ops are the result records of the messages sequenced in
// the span. Each end of the span counts the ops beside its own scan, so
// the two ends cancel in a steady state.
task scans_beside_traffic(string label, int instrument, int scans, int pace, output real fraction);
  localparam int Skipped = 4;
  int              events_before;
  int              journal_before;
  int              ops;
  int              rejects;
  int              seen;
  int              indicative_events[$];
  longint unsigned indicative_gseq   [$];
  fraction       = 0.0;
  events_before  = feed_event_cycle.size();
  journal_before = scoreboard.journal_log.size();
  for (int k = 0; k < scans; k++) begin
    admin(make_indicative(instrument));
    wait_cycles(pace);
  end

  // Requests back to back queue up behind the instrument, so wait for all
  seen = events_before;
  for (int waited = 0; waited < 50_000 && indicative_events.size() < scans; waited++) begin
    @(tick);
    for (; seen < feed_event_cycle.size(); seen++)
    if (feed_type_at(seen) == FeedIndicative) indicative_events.push_back(seen);
  end
  wait_cycles(600);
  for (int i = journal_before; i < scoreboard.journal_log.size(); i++)
  if (scoreboard.journal_log[i].frame.header.msg_type == MsgIndicative)
    indicative_gseq.push_back(scoreboard.journal_log[i].gseq);
  if (indicative_events.size() != scans || indicative_gseq.size() != scans) begin
    tb_error($sformatf(
             "scan slot use, %s: %0d FeedIndicative events and %0d indicative messages for %0d scans",
             label,
             indicative_events.size(),
             indicative_gseq.size(),
             scans
             ));
    return;
  end

  ops     = 0;
  rejects = 0;
  for (int i = journal_before; i < scoreboard.journal_log.size(); i++) begin
    longint unsigned gseq;
    gseq = scoreboard.journal_log[i].gseq;
    if (gseq <= indicative_gseq[Skipped] || gseq > indicative_gseq[scans-1-Skipped]) continue;
    ops += scoreboard.journal_log[i].results.size();
    rejects += count_records(scoreboard.journal_log[i], ResReject);
  end
  if (rejects != 0)
    tb_error($sformatf("scan slot use, %s: %0d rejects in the traffic", label, rejects));
  fraction = slot_use(ops, indicative_events[Skipped], indicative_events[scans-1-Skipped]);
  $display("MEASURED scan_slot_use_%s_span %0d scans, %0d ops, %0d cycles", label,
           scans - 1 - 2 * Skipped, ops,
           feed_event_cycle[indicative_events[scans-1-Skipped]] -
               feed_event_cycle[indicative_events[Skipped]]);
  $display("MEASURED scan_slot_use_%s %0.4f", label, fraction);

  // Feed events and messages around one scan of the steady state
  if ($test$plusargs("scan_trace")) begin
    for (int i = indicative_events[Skipped]; i <= indicative_events[Skipped+2]; i++)
      $display("scan trace: cycle %0d event %0h instrument %0d", feed_event_cycle[i],
               feed_type_at(i),
               scoreboard.feed_log[i-(feed_event_cycle.size()-scoreboard.feed_log.size())][31:16]);
    for (int i = journal_before; i < scoreboard.journal_log.size(); i++)
    if (scoreboard.journal_log[i].gseq >= indicative_gseq[Skipped] &&
          scoreboard.journal_log[i].gseq <= indicative_gseq[Skipped+2])
      $display("scan trace: gseq %0d type %0h instrument %0d results %0d",
               scoreboard.journal_log[i].gseq, scoreboard.journal_log[i].frame.header.msg_type,
               scoreboard.journal_log[i].frame.body[15:0],
               scoreboard.journal_log[i].results.size());
  end
endtask

// Indicative requests on a crossed book in call run scans of four steps
// beside single-op traffic on every other instrument of the build, from
// plain sessions on several ports. A scan runs only as the reorder buffer
// head, and its younger messages wait behind it to retire. Apart, each
// scan finds the window open, and its eight free slots must go to the
// traffic, so the slot use must stay that of the traffic alone. Back to
// back, the next request waits in the window for the instrument, and the
// completed messages behind each scan fill the window, so that figure is
// printed only.
task test_scan_slot_use();
  localparam int ScanInst = 6;
  int          levels;
  int          steps;
  int          events_before;
  int          first;
  int          last;
  int          ops;
  real         alone;
  real         apart;
  real         back_to_back;
  tb_jrn_msg_t entry;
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
  $display("MEASURED scan_slot_use_scan_steps %0d", steps);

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
  alone = slot_use(ops, first, last);
  $display("MEASURED scan_slot_use_traffic_alone %0.4f", alone);

  // Scans apart, then back to back
  scans_beside_traffic("apart", ScanInst, 40, 12 * steps + 120, apart);
  scans_beside_traffic("back_to_back", ScanInst, 40, 0, back_to_back);
  stop_single_op_traffic();
  drain(400_000, "the traffic beside the scans");

  if (4.0 / alone > InterleavedTarget + RateTolerance)
    tb_error($sformatf(
             "scan slot use: %0.4f of the op slots with the traffic alone (%0.3f cycles per op), target %0.2f",
             alone,
             4.0 / alone,
             InterleavedTarget
             ));
  if (4.0 / apart > InterleavedTarget + RateTolerance)
    tb_error($sformatf(
             "scan slot use: %0.4f of the op slots beside scans apart (%0.3f cycles per op), target %0.2f",
             apart,
             4.0 / apart,
             InterleavedTarget
             ));

  // The book leaves call through its uncross
  admin(make_state(ScanInst, StateContinuous));
  drain();
endtask
