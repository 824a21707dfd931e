// ============================================================================
// tb_top_probe_link.svh
// Probes of sessions, the journal and the ports
// ============================================================================

function automatic bit probe_link_test(string name);
  return name inside {"probe_link_throttle", "probe_link_idle_cod", "probe_link_idle_heartbeat",
                      "probe_link_port_return", "probe_link_relogon_walk", "probe_link_ring_lag",
                      "probe_link_skew_writes", "probe_link_mailbox_full",
                      "probe_link_replay_sessions", "probe_link_port_burst",
                      "probe_link_cod_flood"};
endfunction

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

// Waits for a condition polled by the caller, with a bound of its own so that
// a hang is reported before the watchdog
function automatic bit link_overdue(longint unsigned start, int limit, string what);
  if (cycle - start <= longint'(limit)) return 1'b0;
  tb_error($sformatf("%s: still waiting after %0d cycles", what, limit));
  return 1'b1;
endfunction

// Defines a session from the table and waits until the definition is
// journaled, so that ingress has applied it
task automatic link_define(crl_tb_env env, int session);
  longint unsigned start;
  env.admin(make_session_define(session, env.session_table[session]));
  start = cycle;
  while (scoreboard.admin.size() != 0 && !link_overdue(
      start, 100_000, "session definition"
  ))
    @(tick);
  env.links[session].next_seq = 1;
endtask

// The token bucket refills on multiples of 1,024 ns, so timed frames are sent
// well inside a refill period
task automatic link_period(longint unsigned period);
  if (now_ns / 1024 > period)
    tb_error($sformatf("throttle: period %0d already passed at %0d ns", period, now_ns));
  while (now_ns / 1024 < period || now_ns % 1024 < 300) @(tick);
endtask

function automatic longint unsigned link_next_period();
  return (now_ns % 1024 < 300) ? now_ns / 1024 : now_ns / 1024 + 1;
endfunction

// Frames of one session back to back, of which the first are given tokens
function automatic void link_burst(crl_tb_env env, int session, int frames, int granted);
  for (int i = 0; i < frames; i++) begin
    crl_frame_t frame;
    frame = env.limit(0, i % 2, 5, 1);
    if (i < granted) env.submit(session, frame, 0);
    else env.submit_reject(session, frame, RsnThrottled);
  end
endfunction

// Disconnect messages of a session journaled from the given index on
function automatic int link_disconnects(int first, int session, crl_msg_type_e msg_type);
  int found;
  found = 0;
  for (int i = first; i < scoreboard.journal_log.size(); i++)
  if (int'(scoreboard.journal_log[i].frame.header.session) == session &&
        scoreboard.journal_log[i].frame.header.session_seq == 0 &&
        scoreboard.journal_log[i].frame.header.msg_type == msg_type)
    found++;
  return found;
endfunction

function automatic int link_resting(int session);
  int count;
  count = 0;
  foreach (scoreboard.model.orders[slot])
  if (scoreboard.model.orders[slot].in_use && scoreboard.model.orders[slot].session == session)
    count++;
  return count;
endfunction

// A frame of a session that ingress must reject with no report, because its
// port has failed
function automatic void link_silent_reject(crl_tb_env env, int session, crl_reason_e reason);
  crl_frame_t frame;
  frame                    = env.limit(3, SideBuy, 4, 1);
  frame.header.session     = 16'(session);
  frame.header.session_seq = env.links[session].next_seq;
  port_queue[env.links[session].port].push_back(make_item(frame, ExpSilent, reason, 0, 0));
endfunction

function automatic string link_counter_name(int index);
  case (index)
    0:       return "INGRESS_ACCEPT";
    1:       return "INGRESS_REJECT";
    2:       return "INGRESS_DUPLICATE";
    3:       return "INGRESS_THROTTLED";
    4:       return "HEARTBEAT";
    5:       return "LATE_FRAME";
    6:       return "RELEASE_MSG";
    7:       return "FRONT_REJECT";
    8:       return "FILL";
    9:       return "RETIRE_MSG";
    10:      return "REPORT_DROP";
    11:      return "FEED_EVENT";
    12:      return "JOURNAL_RETRY";
    default: return "REPLAY_MISMATCH";
  endcase
endfunction

// Counters against the scoreboard's counts, read with heartbeats stopped so
// that they hold still
task automatic link_check_counters(crl_tb_env env);
  for (int port = 0; port < int'(env.cfg.NumPorts); port++) port_heartbeat_interval[port] = 0;
  env.wait_cycles(200);
  env.drain(100_000, "outputs before the counters");
  for (int index = 0; index < 14; index++) begin
    longint          expected;
    longint unsigned value;
    if (index == 12) continue;
    expected = scoreboard.expected_counter(index);
    env.read_counter(link_counter_name(index), value);
    $display("probe_link: counter %-18s %0d, expected %0d", link_counter_name(index), value,
             expected);
    if (value != longint'(expected))
      tb_error($sformatf(
               "counter %s reads %0d, expected %0d", link_counter_name(index), value, expected));
  end
endtask

// ----------------------------------------------------------------------------
// Token buckets
// ----------------------------------------------------------------------------

// Session 4 on port 0. Tokens come back by the rate at every multiple of
// 1,024 ns, never above the burst, and a definition fills the bucket.
task automatic link_throttle_case(crl_tb_env env, int burst, int rate);
  env.session_table[4].throttle_burst = burst;
  env.session_table[4].throttle_rate  = rate;
  link_define(env, 4);
  env.wait_cycles(600);
  $display("probe_link: session 4 defined with burst %0d, rate %0d at cycle %0d", burst, rate,
           cycle);
endtask

task automatic probe_link_throttle(crl_tb_env env);
  longint unsigned period;
  crl_frame_t      frame;
  env.configure();

  // Burst 4, one token per period
  link_throttle_case(env, 4, 1);
  period = link_next_period();
  link_period(period);
  link_burst(env, 4, 6, 4);
  link_period(period + 2);
  link_burst(env, 4, 3, 2);

  // A duplicate and a gap meet an empty bucket
  frame = env.limit(0, SideBuy, 6, 1);
  frame.header.session = 4;
  frame.header.session_seq = env.links[4].next_seq - 1;
  port_queue[0].push_back(make_item(frame, ExpSilent, RsnNone, 0, 0));
  frame = env.limit(0, SideBuy, 6, 1);
  frame.header.session_seq = env.links[4].next_seq + 2;
  env.submit_reject(4, frame, RsnSeqGap, -1, 1);
  link_period(period + 3);
  link_burst(env, 4, 2, 1);

  // Eleven periods later the bucket holds its burst again
  link_period(period + 14);
  link_burst(env, 4, 5, 4);
  env.drain(100_000, "the first bucket");

  // Rate times periods passes 16 bits
  link_throttle_case(env, 3, 16'h8000);
  period = link_next_period();
  link_period(period);
  link_burst(env, 4, 4, 3);
  link_period(period + 2);
  link_burst(env, 4, 4, 3);
  link_period(period + 3);
  link_burst(env, 4, 4, 3);
  env.drain(100_000, "the wide rate");

  // A bucket of size 0 grants nothing, and rate 0 turns the throttle off
  link_throttle_case(env, 0, 5);
  link_period(link_next_period());
  link_burst(env, 4, 2, 0);
  env.drain(100_000, "the empty bucket");
  link_throttle_case(env, 0, 0);
  link_period(link_next_period());
  link_burst(env, 4, 12, 12);
  env.drain(100_000, "the unthrottled session");

  // A definition refills an empty bucket
  link_throttle_case(env, 2, 1);
  period = link_next_period();
  link_period(period);
  link_burst(env, 4, 3, 2);
  link_throttle_case(env, 2, 1);
  link_period(link_next_period());
  link_burst(env, 4, 3, 2);
  env.drain(100_000, "the refilled bucket");
  $display("probe_link: %0d frames throttled", scoreboard.count_throttled);
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Idle bound
// ----------------------------------------------------------------------------

// Last gateway message of a port in the journal, and whether it was raised
function automatic logic [63:0] link_last_stamp(int port, output bit late);
  late = 1'b0;
  for (int i = scoreboard.journal_log.size() - 1; i >= 0; i--) begin
    crl_seq_flags_t flags;
    flags = scoreboard.journal_log[i].frame.header.flags;
    if (int'(flags.port) == port && scoreboard.journal_log[i].frame.header.session_seq != 0) begin
      late = flags.late;
      return scoreboard.journal_log[i].frame.timestamp;
    end
  end
  return '0;
endfunction

// Every disconnect of a round, with its stamp against the port's last frame
function automatic void link_check_round(string round, int first, int mass[$], int down[$],
                                         int none[$], bit check_stamp, logic [63:0] last_stamp,
                                         int mass_each = 1);
  foreach (mass[i]) begin
    if (link_disconnects(
            first, mass[i], MsgMassCancel
        ) != mass_each || link_disconnects(
            first, mass[i], MsgSessionDown
        ) != 0)
      tb_error($sformatf(
               "%s: session %0d has %0d disconnect mass cancels, expected %0d",
               round,
               mass[i],
               link_disconnects(
                   first, mass[i], MsgMassCancel
               ),
               mass_each
               ));
  end
  foreach (down[i]) begin
    if (link_disconnects(
            first, down[i], MsgSessionDown
        ) != 1 || link_disconnects(
            first, down[i], MsgMassCancel
        ) != 0)
      tb_error($sformatf(
               "%s: session %0d has %0d session-down messages, expected 1",
               round,
               down[i],
               link_disconnects(
                   first, down[i], MsgSessionDown
               )
               ));
  end
  foreach (none[i]) begin
    if (link_disconnects(
            first, none[i], MsgSessionDown
        ) + link_disconnects(
            first, none[i], MsgMassCancel
        ) != 0)
      tb_error($sformatf("%s: session %0d was disconnected", round, none[i]));
  end
  for (int i = first; i < scoreboard.journal_log.size(); i++) begin
    crl_seq_flags_t flags;
    tb_jrn_msg_t    message;
    message = scoreboard.journal_log[i];
    flags   = message.frame.header.flags;
    if (message.frame.header.session_seq != 0 ||
        !(message.frame.header.msg_type inside {MsgMassCancel, MsgSessionDown}))
      continue;
    $display("probe_link: %s disconnect of session %0d type %0h gseq %0d at %0d, late %0b", round,
             message.frame.header.session, message.frame.header.msg_type, message.gseq,
             message.frame.timestamp, flags.late);
    if (check_stamp && (message.frame.timestamp < last_stamp ||
                        (!flags.late && message.frame.timestamp != last_stamp)))
      tb_error($sformatf(
               "%s: disconnect gseq %0d stamped %0d with late %0b, port's last frame %0d",
               round,
               message.gseq,
               message.frame.timestamp,
               flags.late,
               last_stamp
               ));
  end
endfunction

// Walk placement limits in cycles, and the time source's step in ns. The
// idle check visits one port per cycle, at least three in turn, so a walk
// started by the idle bound has that many cycles more before its first
// session.
localparam int unsigned LinkWalkFirst = 24;
localparam int unsigned LinkIdleFirst = 21 + ((NumPorts > 3) ? NumPorts : 3);
localparam int unsigned LinkWalkStep = 6;
localparam int unsigned LinkRoomReleases = 3;
localparam int unsigned LinkCycleNs = 2;

// Every disconnect that an idle lapse of the port makes, against the time
// the walk may take. An idle port's disconnect is raised to its watermark,
// time_i minus RegSkew, so its stamp plus the skew is when it was placed. A
// walk held by a full queue counts from the release that freed it, whose
// time is at most the stamp of the gateway message journaled before the
// disconnect plus the skew.
function automatic void link_check_walk_time(string round, int first, int port, int order[$],
                                             int bound, int skew);
  for (int i = first; i < scoreboard.journal_log.size(); i++) begin
    crl_seq_flags_t        flags;
    tb_jrn_msg_t           message;
    int                    session;
    int                    position [$];
    bit                    received;
    logic           [63:0] placed;
    logic           [63:0] lapse;
    logic           [63:0] freed;
    logic           [63:0] start;
    logic           [63:0] limit;
    message = scoreboard.journal_log[i];
    flags   = message.frame.header.flags;
    if (message.frame.header.session_seq != 0 || int'(flags.port) != port ||
        !(message.frame.header.msg_type inside {MsgMassCancel, MsgSessionDown}))
      continue;
    session  = int'(message.frame.header.session);
    position = order.find_first_index(x) with (x == session);
    if (position.size() == 0) begin
      tb_error($sformatf("%s: session %0d is not in port %0d's list", round, session, port));
      continue;
    end

    // A bound inside the skew window leaves the stamp at the port's last
    // frame, which does not show when the disconnect was placed
    if (!flags.late) begin
      if (bound > skew)
        tb_error($sformatf(
                 "%s: disconnect gseq %0d was not raised, so the time it was placed is unknown",
                 round,
                 message.gseq
                 ));
      else
        $display(
            "probe_link: %s disconnect of session %0d not timed, because a bound of %0d ns inside a skew window of %0d ns leaves its stamp unraised",
            round,
            session,
            bound,
            skew
        );
      continue;
    end
    placed = message.frame.timestamp + 64'(skew);

    // Lapse from the port's last receipt before the disconnect
    received = 1'b0;
    lapse    = '0;
    foreach (scoreboard.port_log[port][j]) begin
      if (scoreboard.port_log[port][j].time_ns >= placed) break;
      lapse    = scoreboard.port_log[port][j].time_ns + 64'(bound);
      received = 1'b1;
    end
    if (!received) begin
      tb_error($sformatf(
               "%s: nothing received on port %0d before gseq %0d", round, port, message.gseq));
      continue;
    end

    // Latest release that can have freed a full queue
    freed = '0;
    for (int j = i - 1; j >= first; j--) begin
      crl_seq_flags_t earlier;
      earlier = scoreboard.journal_log[j].frame.header.flags;
      if (scoreboard.journal_log[j].frame.header.session_seq != 0 &&
          int'(earlier.port) < int'(NumPorts)) begin
        freed = scoreboard.journal_log[j].frame.timestamp + 64'(skew);
        break;
      end
    end

    start = (freed > lapse) ? freed : lapse;
    limit = start + 64'((LinkIdleFirst + LinkWalkStep * position[0]) * LinkCycleNs);
    $display(
        "probe_link: %s disconnect of session %0d, list position %0d, placed %0d ns after the lapse and %0d ns after the walk could start, limit %0d ns",
        round, session, position[0], longint'(placed) - longint'(lapse),
        longint'(placed) - longint'(start), limit - start);
    if (placed > limit)
      tb_error($sformatf(
               "%s: disconnect gseq %0d of session %0d placed at %0d ns, %0d ns after the walk could start, limit %0d ns",
               round,
               message.gseq,
               session,
               placed,
               placed - start,
               limit - start
               ));
  end
endfunction

// Session 14 on port 0 sends a frame every 1,500 cycles, so that port 0 is
// never idle whatever the engine makes of heartbeats
bit link_keepalive;

task automatic link_keep_port_zero(crl_tb_env env);
  link_keepalive = 1'b1;
  fork
    while (link_keepalive) begin
      env.submit(14, env.limit(6, SideBuy, 1, 1), 0);
      env.wait_cycles(1500);
    end
  join_none
  env.wait_cycles(20);
endtask

// Port 1 sends no heartbeats, so the idle bound disconnects the sessions
// bound to it while port 0 fills their orders. Session 12 is moved to port 1
// and session 11 away from it, sessions 7 and 9 have no cancel-on-disconnect
// and session 13 is disabled.
task automatic probe_link_idle_cod(crl_tb_env env);
  int                     cancelled  [$] = '{1, 3, 5, 12};
  int                     aggressors [$] = '{0, 2, 8, 10, 14, 11};
  int                     first;
  bit                     late;
  logic            [63:0] last_stamp;
  longint unsigned        quiet_from;

  // Requests during the initialization walk are refused
  env.write_reg("COD_REQUEST", 32'd1, 1);
  env.configure();
  env.session_table[7].cancel_on_disconnect = 1'b0;
  env.session_table[9].cancel_on_disconnect = 1'b0;
  env.session_table[12].port                = 1;
  env.links[12].port                        = 1;
  env.session_table[11].port                = 0;
  env.links[11].port                        = 0;
  link_define(env, 11);
  link_define(env, 7);
  link_define(env, 9);
  link_define(env, 12);
  scoreboard.disconnect_expected[1] = 1'b1;

  // Resting sells on port 1, then buys from port 0 around the time the bound
  // runs out
  link_keep_port_zero(env);
  env.write_reg("IDLE_BOUND", 32'd8000);
  $display("probe_link: idle bound of 8000 ns set at cycle %0d", cycle);
  first = scoreboard.journal_log.size();
  for (int i = 0; i < 16; i++)
    env.submit(cancelled[i%4], env.limit(3 + i % 2, SideSell, 20 + i / 2, 4), 0);
  for (int i = 0; i < 8; i++)
    env.submit((i % 2 == 0) ? 7 : 9, env.limit(5, SideSell, 40 + i / 2, 10), 0);
  while (port_queue[1].size() != 0 || port_busy[1]) @(tick);
  quiet_from = port_accept_cycle[1];
  while (cycle < quiet_from + 2600) @(tick);
  for (int i = 0; i < 60; i++) begin
    int session;
    session = aggressors[i%aggressors.size()];
    if (i % 6 == 5) env.submit(session, env.limit(5, SideBuy, 43, 3), 0);
    else env.submit(session, env.limit(3 + i % 2, SideBuy, 27, 1), 0);
    env.wait_cycles(30);
  end
  env.drain(200_000, "the first idle round");
  last_stamp = link_last_stamp(1, late);
  if (late) $display("probe_link: port 1's last frame was raised, its stamp is not compared");
  link_check_round("idle round 1", first, cancelled, '{7, 9}, '{0, 2, 8, 10, 11, 13, 14}, !late,
                   last_stamp);

  // Session 12 was defined last, so it ends port 1's list
  link_check_walk_time("idle round 1", first, 1, '{1, 3, 5, 7, 9, 12}, 8000, env.skew_ns);
  foreach (cancelled[i])
    if (link_resting(cancelled[i]) != 0)
      tb_error($sformatf("idle round 1: session %0d still rests orders", cancelled[i]));
  if (link_resting(7) + link_resting(9) == 0)
    tb_error("idle round 1: the orders of sessions 7 and 9 are gone");

  // Disabled sessions are refused, the moved session still trades, and a
  // second lapse finds nobody left to disconnect
  first = scoreboard.journal_log.size();
  env.submit_reject(1, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  env.submit_reject(7, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  env.submit_reject(12, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  env.submit_reject(13, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  env.submit(11, env.limit(3, SideBuy, 4, 1));
  env.wait_cycles(6000);
  env.drain(100_000, "the refused frames");
  for (int session = 0; session < env.session_count; session++)
    if (link_disconnects(
            first, session, MsgMassCancel
        ) + link_disconnects(
            first, session, MsgSessionDown
        ) != 0)
      tb_error($sformatf("idle round 1: session %0d disconnected again", session));
  if (link_resting(11) == 0) tb_error("idle round 1: the order of session 11 is missing");

  // Logon again, with session 12 back on port 0
  env.session_table[12].port = 0;
  env.links[12].port         = 0;
  link_define(env, 1);
  link_define(env, 7);
  link_define(env, 12);
  first = scoreboard.journal_log.size();
  for (int i = 0; i < 4; i++) env.submit((i < 2) ? 1 : 7, env.limit(6, SideSell, 30 + i, 2), 0);
  env.submit(12, env.limit(6, SideBuy, 31, 3), 0);
  env.wait_cycles(6000);
  env.drain(100_000, "the second idle round");
  last_stamp = link_last_stamp(1, late);
  if (late) $display("probe_link: port 1's last frame was raised, its stamp is not compared");
  link_check_round("idle round 2", first, '{1}, '{7}, '{0, 2, 3, 5, 8, 9, 10, 11, 12, 13, 14},
                   !late, last_stamp);

  // Sessions 3, 5 and 9 stay in port 1's list while disabled
  link_check_walk_time("idle round 2", first, 1, '{1, 3, 5, 7, 9}, 8000, env.skew_ns);
  if (link_resting(1) != 0) tb_error("idle round 2: session 1 still rests orders");

  env.write_reg("IDLE_BOUND", 32'd0);
  link_keepalive = 1'b0;
  link_check_counters(env);
endtask

// Both ports send heartbeats only, which must keep them in service under the
// idle bound. Port 1 then stops, and only its sessions are disconnected.
task automatic probe_link_idle_heartbeat(crl_tb_env env);
  int first;
  int bound;
  int nobody[$];
  bound = 8000;
  void'($value$plusargs("idle_bound=%d", bound));
  env.configure();
  scoreboard.disconnect_expected[1] = 1'b1;
  env.submit(0, env.limit(3, SideBuy, 10, 1), 0);
  env.submit(1, env.limit(3, SideBuy, 11, 1), 0);
  env.drain(100_000, "the first frames");
  first = scoreboard.journal_log.size();
  env.write_reg("IDLE_BOUND", 32'(bound));
  $display("probe_link: idle bound of %0d ns set at cycle %0d, heartbeats every %0d cycles", bound,
           cycle, port_heartbeat_interval[0]);
  env.wait_cycles(12_000);
  env.drain(100_000, "heartbeats under the idle bound");
  link_check_round("heartbeats", first, nobody, nobody,
                   '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14}, 1'b0, '0);

  // Port 1 falls silent
  port_heartbeat_interval[1] = 0;
  first = scoreboard.journal_log.size();
  $display("probe_link: port 1 heartbeats stopped at cycle %0d", cycle);
  env.wait_cycles(8000);
  env.drain(100_000, "the silent port");
  link_check_round("silent port 1", first, '{1, 3, 5, 7, 9, 11}, nobody,
                   '{0, 2, 4, 6, 8, 10, 12, 13, 14}, 1'b0, '0);
  link_check_walk_time("silent port 1", first, 1, '{1, 3, 5, 7, 9, 11}, bound, env.skew_ns);
  if (link_resting(0) != 1) tb_error("silent port 1: the order of session 0 is gone");
  if (link_resting(1) != 0) tb_error("silent port 1: the order of session 1 still rests");
  env.write_reg("IDLE_BOUND", 32'd0);
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Failed port returned to service
// ----------------------------------------------------------------------------

// Port 1 takes a beat every 400 cycles until the output timeout fails it,
// while port 0 keeps filling port 1's orders. The port is then returned to
// service and its sessions log on again.
task automatic probe_link_port_return(crl_tb_env env);
  int                     port_one       [$] = '{1, 3, 7, 12};
  int                     port_zero      [$] = '{0, 2, 8, 10};
  int                     first;
  longint unsigned        failed_reports;
  longint unsigned        start;
  longint unsigned        earlier;
  logic            [31:0] data;

  env.port_timeout = 2000;
  env.configure();
  env.write_reg("IRQ_ENABLE", 32'h4);

  // Session 12 moves to port 1 and session 11 away from it, and session 9
  // has no cancel-on-disconnect
  env.session_table[12].port                = 1;
  env.links[12].port                        = 1;
  env.session_table[11].port                = 0;
  env.links[11].port                        = 0;
  env.session_table[9].cancel_on_disconnect = 1'b0;
  link_define(env, 12);
  link_define(env, 11);
  link_define(env, 9);
  for (int i = 0; i < 24; i++) env.submit(port_one[i%4], env.limit(4, SideSell, 30 + i / 3, 8), 0);
  for (int i = 0; i < 8; i++) env.submit(port_one[i%4], env.limit(5, SideBuy, 10 + i, 2), 0);
  for (int i = 0; i < 4; i++) begin
    env.submit(9, env.limit(5, SideBuy, 2 + i, 2), 0);
    env.submit(11, env.limit(5, SideBuy, 2 + i, 2), 0);
  end
  env.drain(100_000, "the resting orders");
  first                             = scoreboard.journal_log.size();

  // Fills pile up on the slow port
  scoreboard.port_failed[1]         = 1'b1;
  scoreboard.disconnect_expected[1] = 1'b1;
  env.backpressure(60, 10, 50, 40);
  port_slow_interval[1] = 400;
  for (int i = 0; i < 30; i++) begin
    env.submit(port_zero[i%4], env.limit(4, SideBuy, 30 + i / 4, 3));
    env.wait_cycles(40);
  end
  start = cycle;
  do begin
    env.read_reg("PORT_FAILED", data);
    env.wait_cycles(10);
  end while (!data[1] && !link_overdue(
      start, 200_000, "port failure"
  ));
  failed_reports = port_reports[1];
  $display("probe_link: port 1 failed at cycle %0d after %0d reports", cycle, failed_reports);
  env.expect_status_bit("IRQ_STATUS", 2, 1'b1, 10);
  if (!host_irq) tb_error("port return: irq_o low with the port-failed interrupt enabled");

  // Port 0 goes on against port 1's orders while they are cancelled
  for (int i = 0; i < 20; i++) begin
    env.submit(port_zero[i%4], env.limit(4, SideBuy, 34 + i % 4, 2));
    env.wait_cycles(20);
  end
  start = cycle;
  while (link_disconnects(
      0, 1, MsgMassCancel
  ) == 0 && !link_overdue(
      start, 100_000, "disconnect"
  ))
    @(tick);
  link_silent_reject(env, 1, RsnSessionDisabled);
  env.drain(200_000, "traffic beside the failed port");
  port_slow_interval[1] = 0;
  env.backpressure(100, 0, 100, 2);
  env.wait_cycles(3000);
  env.drain(100_000, "the end of the failed port's wire");
  if (port_reports[1] > failed_reports + 1)
    tb_error($sformatf(
             "port return: %0d reports sent on the failed port", port_reports[1] - failed_reports));
  link_check_round("failed port", first, '{1, 3, 5, 7, 12}, '{9}, '{0, 2, 4, 6, 8, 10, 11, 13, 14},
                   1'b0, '0);
  foreach (port_one[i])
    if (link_resting(port_one[i]) != 0)
      tb_error($sformatf("port return: session %0d still rests orders", port_one[i]));
  if (link_resting(9) != 4 || link_resting(11) != 4)
    tb_error($sformatf(
             "port return: sessions 9 and 11 rest %0d and %0d orders, expected 4 each",
             link_resting(
                 9
             ),
             link_resting(
                 11
             )
             ));

  // Discarded reports are counted, the silent reject among them
  $display("probe_link: %0d reports discarded for port 1", scoreboard.expected_report_drop());
  link_check_counters(env);
  for (int port = 0; port < int'(env.cfg.NumPorts); port++)
    port_heartbeat_interval[port] = env.heartbeat_interval;

  // Back in service
  env.write_reg("PORT_FAILED", 32'h2);
  env.expect_status_bit("PORT_FAILED", 1, 1'b0, 2);
  scoreboard.port_returned(1);
  env.write_reg("IRQ_STATUS", 32'h4);
  env.wait_cycles(4);
  if (host_irq) tb_error("port return: irq_o high after the port-failed status was cleared");
  link_define(env, 1);
  link_define(env, 3);
  earlier = port_reports[1];
  for (int i = 0; i < 10; i++) begin
    env.submit((i % 2 == 0) ? 1 : 3, env.limit(6, SideSell, 20 + i, 2));
    env.submit(0, env.limit(6, SideBuy, 20 + i, 1));
  end
  env.drain(100_000, "traffic after the return");
  $display("probe_link: %0d reports on port 1 after its return", port_reports[1] - earlier);
  if (port_reports[1] < earlier + 10)
    tb_error($sformatf(
             "port return: %0d reports on port 1 after its return, expected 10 or more",
             port_reports[1] - earlier
             ));
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Logon again during a disconnect walk
// ----------------------------------------------------------------------------

// Feed event of the given type for one of the given orders, from the index on
function automatic bit link_feed_seen(int first, crl_feed_type_e event_type, bit [31:0] ids[$]);
  for (int i = first; i < scoreboard.feed_log.size(); i++) begin
    tb_feed_t feed;
    feed = tb_feed_t'(scoreboard.feed_log[i][255:0]);
    if (feed.event_type == event_type) foreach (ids[j]) if (feed.order_id == ids[j]) return 1'b1;
  end
  return 1'b0;
endfunction

// Session 8 holds 120 orders. A cancel-on-disconnect request starts its walk
// with every output slowed down and port 1 sweeping the same orders, and the
// session is defined again and trades while the walk runs.
task automatic probe_link_relogon_walk(crl_tb_env env);
  bit              [31:0] ids          [$];
  int                     first;
  int                     feed_mark;
  longint unsigned        start;
  longint unsigned        define_cycle;

  env.configure();
  env.session_table[10].cancel_on_disconnect = 1'b0;
  link_define(env, 10);
  for (int i = 0; i < 120; i++) begin
    while (port_queue[0].size() > 6) @(tick);
    env.submit(8, env.limit(3 + i % 4, SideBuy, 2 + i / 8, 2), 0);
  end
  for (int i = 0; i < 10; i++) env.submit(10, env.limit(7, SideBuy, 10 + i, 3), 0);
  env.drain(200_000, "the resting orders");
  foreach (scoreboard.model.orders[slot])
    if (scoreboard.model.orders[slot].in_use && scoreboard.model.orders[slot].session == 8)
      ids.push_back(scoreboard.model.make_id(slot));
  scoreboard.disconnect_expected[0] = 1'b1;
  first = scoreboard.journal_log.size();
  feed_mark = scoreboard.feed_log.size();

  // Sweeps, then the request once they fill, then the new definition
  env.backpressure(35, 10, 35, 120);
  for (int i = 0; i < 16; i++)
    env.submit(1 + 2 * (i % 2), env.limit(3 + i % 2, SideSell, 2, 4), 60);
  start = cycle;
  while (!link_feed_seen(
      feed_mark, FeedExecute, ids
  ) && !link_overdue(
      start, 50_000, "the sweeps"
  ))
    @(tick);
  env.write_reg("COD_REQUEST", 32'd8);
  $display("probe_link: request for session 8 written at cycle %0d", cycle);
  while (!link_feed_seen(
      feed_mark, FeedDelete, ids
  ) && !link_overdue(
      start, 50_000, "the disconnect walk"
  ))
    @(tick);
  env.admin(make_session_define(8, env.session_table[8]));
  define_cycle = cycle;
  while (scoreboard.admin.size() != 0 && !link_overdue(
      start, 200_000, "the new definition"
  ))
    @(tick);
  $display("probe_link: walk under way, definition written at cycle %0d, journaled at %0d",
           define_cycle, cycle);
  env.links[8].next_seq = 1;

  // The new session trades, then disconnects while port 1 sweeps it
  for (int i = 0; i < 10; i++) env.submit(8, env.limit(5, SideBuy, 3 + i % 5, 2), 0);
  env.wait_cycles(400);
  env.submit(1, env.limit(5, SideSell, 3, 9), 0);
  env.submit(8, make_header(MsgSessionDown, 0, 0), 0);
  env.submit(3, env.limit(5, SideSell, 3, 4), 0);
  env.drain(300_000, "the disconnects of session 8");

  // Requests for a session without cancel-on-disconnect and a disabled one
  env.write_reg("COD_REQUEST", 32'd10);
  start = cycle;
  while (link_disconnects(
      first, 10, MsgSessionDown
  ) == 0 && !link_overdue(
      start, 100_000, "the session-down of session 10"
  ))
    @(tick);
  env.write_reg("COD_REQUEST", 32'd13);
  env.wait_cycles(3000);
  env.drain(100_000, "the last requests");
  link_check_round("walk", first, '{8}, '{10}, '{0, 1, 2, 3, 11, 12, 13, 14}, 1'b0, '0, 2);
  if (link_resting(8) != 0) tb_error("walk: session 8 still rests orders");
  if (link_resting(10) != 10) tb_error("walk: session 10 lost orders on its session-down");
  env.submit_reject(8, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  env.submit_reject(10, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  env.backpressure(100, 0, 100, 2);
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Journal ring
// ----------------------------------------------------------------------------

bit link_host_running;
longint unsigned link_host_pointer;
int unsigned link_host_polls;
int unsigned link_host_full;

// The host reads at most 256 bytes every 200 cycles, so an 8 KB ring is full
// most of the time and the writer stalls at every place in a page
task automatic link_slow_host(crl_tb_env env);
  link_host_running = 1'b1;
  link_host_pointer = 0;
  link_host_polls   = 0;
  link_host_full    = 0;
  fork
    while (link_host_running) begin
      longint unsigned ahead;
      env.wait_cycles(200);
      ahead = (scoreboard.ring.position + scoreboard.ring.ring_size - link_host_pointer) %
              scoreboard.ring.ring_size;
      link_host_polls++;
      if (ahead >= scoreboard.ring.ring_size - 256) link_host_full++;
      if (ahead == 0) continue;
      if (ahead > 256) ahead = 256;
      link_host_pointer = (link_host_pointer + ahead) % scoreboard.ring.ring_size;
      env.write_reg("HOST_READ_PTR", 32'(link_host_pointer));
      scoreboard.ring.host_pointer_written(link_host_pointer);
    end
  join_none
endtask

// Durable output through an 8 KB ring, with the host behind, error responses
// and every output slowed down
task automatic probe_link_ring_lag(crl_tb_env env);
  longint unsigned        retries;
  logic            [31:0] data;
  env.configure(2000, 1, 8192);
  env.hold_read_pointer = 1'b1;
  link_slow_host(env);
  env.backpressure(40, 20, 40, 60);
  mem_error_bursts = '{
      mem_bursts + 5,
      mem_bursts + 6,
      mem_bursts + 31,
      mem_bursts + 77,
      mem_bursts + 140
  };
  env.random_traffic(1500, env.inst_count, 3, 1);
  env.drain(400_000, "traffic through the small ring");
  env.backpressure(100, 0, 100, 2);
  env.drain(100_000, "the host pointer");
  $display(
      "probe_link: %0d ring units parsed, %0d laps, %0d SLVERR responses, ring near full at %0d of %0d host polls",
      scoreboard.ring.consumed_units, scoreboard.ring.consumed_units * 16 / 8192, mem_errors_sent,
      link_host_full, link_host_polls);
  if (scoreboard.ring.consumed_units * 16 < 4 * 8192)
    tb_error("ring lag: the journal went round the ring fewer than four times");
  if (mem_errors_sent != 5)
    tb_error($sformatf("ring lag: %0d error responses sent, expected 5", mem_errors_sent));
  env.wait_cycles(1000);
  env.read_reg("WRITE_PTR", data);
  if (data != 32'(scoreboard.ring.position))
    tb_error($sformatf(
             "ring lag: write pointer %0h, ring parsed to %0h", data, scoreboard.ring.position));
  env.read_reg("COMMIT_PTR", data);
  if (data != 32'(scoreboard.ring.position))
    tb_error($sformatf(
             "ring lag: commit pointer %0h, ring parsed to %0h", data, scoreboard.ring.position));
  env.read_reg("STATUS", data);
  if (data != 32'h1) tb_error($sformatf("ring lag: status %08h", data));
  env.read_counter("JOURNAL_RETRY", retries);
  if (retries != mem_errors_sent)
    tb_error($sformatf(
             "ring lag: journal_retry %0d after %0d error responses", retries, mem_errors_sent));
  link_host_running = 1'b0;
  env.wait_cycles(200);
  env.hold_read_pointer = 1'b0;
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Register writes during traffic
// ----------------------------------------------------------------------------

// The skew window is rewritten every few hundred cycles while session clocks
// run up to 3 us apart, so frames are raised, held and released under every
// window
task automatic probe_link_skew_writes(crl_tb_env env);
  int          choices[5] = '{0, 150, 2000, 10_000, 30_000};
  int          skew;
  int          writes;
  logic [31:0] data;
  env.offset_max_ns  = 3000;
  env.link_delay_max = 40;
  env.randomize_links();
  for (int port = 0; port < int'(env.cfg.NumPorts); port++)
    port_heartbeat_offset[port] = -env.rng.range(0, 1500);
  env.configure();
  env.backpressure(70, 10, 70, 20);
  env.start_traffic(1500, env.inst_count, 2, 1);
  writes = 0;
  while (env.traffic_running) begin
    env.wait_cycles(env.rng.range(300, 800));
    skew = choices[env.rng.below(5)];
    env.write_reg("SKEW", 32'(skew));
    writes++;
  end
  env.drain(400_000, "traffic under changing skew");
  env.read_reg("SKEW", data);
  if (data != 32'((skew > 10_000) ? 10_000 : skew))
    tb_error($sformatf("skew writes: SKEW reads %0d after a write of %0d", data, skew));
  $display("probe_link: %0d skew writes, %0d late entries, %0d messages", writes,
           scoreboard.count_late, scoreboard.messages);
  if (scoreboard.count_late == 0) tb_error("skew writes: no frame was raised");
  link_check_counters(env);
endtask

// The journal stops, so the control port holds every mailbox frame until the
// mailbox is full and a doorbell is refused. The writer then resumes.
task automatic probe_link_mailbox_full(crl_tb_env env);
  crl_frame_t        frame;
  logic       [31:0] data;
  int                queued;
  env.configure(2000, 0, 1 << 20, 1);
  env.backpressure(80, 10, 80, 20);
  env.start_traffic(600, env.inst_count, 4, 1);
  env.wait_cycles(500);
  mem_error_always = 1'b1;
  env.expect_status_bit("STATUS", 1, 1'b1, 5000);
  $display("probe_link: journal stopped at cycle %0d", cycle);

  // Doorbells until the mailbox reads full
  queued = 0;
  do begin
    env.read_reg("MAILBOX_CTRL", data);
    if (data[1]) break;
    env.admin(make_ref_price(2, env.price_at(2, env.mid_tick - 4 + queued % 8)));
    queued++;
  end while (queued < 40);
  if (!data[1]) tb_error($sformatf("mailbox: not full after %0d frames", queued));
  env.read_reg("STATUS", data);
  if (!data[4]) tb_error($sformatf("mailbox: STATUS %08h without the mailbox-full bit", data));

  // Refused doorbell, whose frame must never be sequenced
  frame = make_ref_price(2, env.price_at(2, env.mid_tick + 6));
  frame.header.session = 16'(env.admin_session);
  for (int word = 0; word < 8; word++) env.write_reg("MAILBOX_DATA0", frame[32*word+:32], 0, word);
  env.write_reg("MAILBOX_CTRL", 32'h1, 1);
  $display("probe_link: mailbox full after %0d frames, doorbell refused at cycle %0d", queued,
           cycle);

  // Resume
  mem_error_always = 1'b0;
  env.write_reg("JOURNAL_CTRL", 32'h0000_0201);
  env.wait_traffic();
  env.drain(300_000, "outputs after the resume");
  env.expect_status_bit("STATUS", 1, 1'b0, 100);
  env.expect_status_bit("MAILBOX_CTRL", 1, 1'b0, 100);
  env.expect_status_bit("IRQ_STATUS", 1, 1'b1, 2);
  env.write_reg("IRQ_STATUS", 32'h2);
  env.expect_status_bit("IRQ_STATUS", 1, 1'b0, 2);
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Session state after replay
// ----------------------------------------------------------------------------

// Ports moved by definitions, disconnects made by requests and a session
// defined again after its disconnect must all come back from the journal
task automatic probe_link_replay_sessions(crl_tb_env env);
  crl_frame_t frame;
  env.configure();
  env.session_table[12].port                = 1;
  env.links[12].port                        = 1;
  env.session_table[11].port                = 0;
  env.links[11].port                        = 0;
  env.session_table[9].cancel_on_disconnect = 1'b0;
  link_define(env, 12);
  link_define(env, 11);
  link_define(env, 9);
  env.backpressure(70, 20, 60, 30);
  env.random_traffic(200, env.inst_count, 3, 1);
  for (int i = 0; i < 4; i++) begin
    env.submit(7, env.limit(3, SideBuy, 5 + i, 2));
    env.submit(9, env.limit(3, SideBuy, 5 + i, 2));
  end
  env.drain(200_000, "the traffic before the disconnects");

  // Requests for 7 and 9, a session-down and a new logon of 10
  scoreboard.disconnect_expected[1] = 1'b1;
  env.write_reg("COD_REQUEST", 32'd7);
  env.drain(100_000, "the disconnect of session 7");
  env.write_reg("COD_REQUEST", 32'd9);
  env.drain(100_000, "the disconnect of session 9");
  scoreboard.disconnect_expected[1] = 1'b0;
  env.traffic_sessions = '{0, 1, 2, 3, 8, 10, 11, 12};
  env.submit(10, make_header(MsgSessionDown, 0, 0));
  env.drain(100_000, "the session-down of session 10");
  link_define(env, 10);
  for (int i = 0; i < 3; i++) env.submit(10, env.limit(4, SideSell, 40 + i, 1));
  env.backpressure(100, 0, 100, 2);
  env.drain(100_000, "the new logon of session 10");
  $display("probe_link: %0d messages journaled before the reset", scoreboard.messages);

  env.replay_and_resume(1'b0);

  // Ingress state from the journal
  env.submit_reject(7, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  env.submit_reject(9, env.limit(3, SideBuy, 4, 1), RsnSessionDisabled);
  frame = env.limit(4, SideSell, 40, 1);
  frame.header.session = 10;
  frame.header.session_seq = env.links[10].next_seq - 1;
  port_queue[env.links[10].port].push_back(make_item(frame, ExpSilent, RsnNone, 0, 0));
  env.submit(10, env.limit(4, SideSell, 44, 1));
  env.submit(12, env.limit(5, SideBuy, 6, 1));
  env.submit_reject(12, env.limit(5, SideBuy, 6, 1), RsnWrongPort, 0);
  env.submit(11, env.limit(5, SideBuy, 7, 1));
  env.submit_reject(11, env.limit(5, SideBuy, 7, 1), RsnWrongPort, 1);
  frame = env.limit(5, SideBuy, 8, 1);
  frame.header.session_seq = env.links[0].next_seq + 1;
  env.submit_reject(0, frame, RsnSeqGap, -1, 1);
  env.drain(100_000, "the first frames after replay");

  // Session 4 has a fresh bucket of two tokens
  link_period(link_next_period());
  link_burst(env, 4, 3, 2);
  env.drain(100_000, "the bucket after replay");
  env.backpressure(70, 20, 60, 30);
  env.random_traffic(200, env.inst_count, 3, 1);
endtask

// ----------------------------------------------------------------------------
// Bursts on every port
// ----------------------------------------------------------------------------

// Every port sends ten frames at once, which is more than its queue holds.
// Even rounds carry one future stamp, so the ports tie and the frames that
// wait for queue room enter late. Odd rounds are stamped in the past and are
// all raised. Heartbeats run 5 us behind, so with a skew of 0 the watermarks
// follow time alone.
task automatic probe_link_port_burst(crl_tb_env env);
  int ties;
  int first;
  env.configure(0);
  for (int port = 0; port < int'(NumPorts); port++) port_heartbeat_offset[port] = -5000;
  env.backpressure(60, 10, 60, 20);
  for (int round = 0; round < 12; round++) begin
    logic [63:0] stamp;
    int          late;
    env.wait_cycles(4000);
    stamp = (round % 2 == 0) ? now_ns + 64'd3000 : now_ns - 64'd1500;
    first = scoreboard.journal_log.size();
    for (int port = 0; port < int'(NumPorts); port++) begin
      int session;
      session = env.session_on_port(port);
      for (int i = 0; i < 10; i++) begin
        bit side;
        side = (port + i + round) % 2;
        env.submit_at(session, env.limit(
                      3 + (port + round) % 8,
                      side,
                      env.mid_tick + (side == SideBuy ? 0 : 1) - i % 2,
                      1 + i % 3
                      ), stamp);
      end
    end
    env.drain(200_000, "a burst on every port");
    ties = 0;
    late = 0;
    for (int i = first; i < scoreboard.journal_log.size(); i++) begin
      crl_seq_flags_t flags;
      flags = scoreboard.journal_log[i].frame.header.flags;
      if (flags.late) late++;
      else if (scoreboard.journal_log[i].frame.timestamp == stamp) ties++;
    end
    $display("probe_link: burst round %0d, %0d frames at one stamp, %0d raised", round, ties, late);
    if (scoreboard.journal_log.size() - first != 10 * int'(NumPorts))
      tb_error($sformatf(
               "burst round %0d: %0d messages journaled, expected %0d",
               round,
               scoreboard.journal_log.size() - first,
               10 * NumPorts
               ));
    if (round % 2 == 0 && ties < 8 * int'(NumPorts))
      tb_error($sformatf("burst round %0d: only %0d frames tied", round, ties));
    if (round % 2 == 1 && late != 10 * int'(NumPorts))
      tb_error($sformatf("burst round %0d: %0d frames raised, expected all", round, late));
  end
  env.backpressure(100, 0, 100, 2);
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Disconnects under a flood
// ----------------------------------------------------------------------------

// Placements and releases are read inside the engine, because no port shows
// when a message enters or leaves a port queue, and the stamp of a requested
// disconnect is not raised
longint unsigned link_placed_cycle [int];
longint unsigned link_release_cycle[NumPorts][$];

always @(posedge clk) begin
  if (rst_n) begin
    if (u_dut.u_engine.u_ingress.entry_valid && !u_dut.u_engine.u_ingress.entry.heartbeat &&
        u_dut.u_engine.u_ingress.entry.frame.header.session_seq == 0 &&
        u_dut.u_engine.u_ingress.entry.frame.header.msg_type inside {MsgMassCancel, MsgSessionDown})
      link_placed_cycle[int'(u_dut.u_engine.u_ingress.entry.frame.header.session)] = cycle;
    if (u_dut.u_engine.release_valid && u_dut.u_engine.release_ready) begin
      crl_seq_flags_t flags;
      flags = u_dut.u_engine.release_msg.frame.header.flags;
      if (int'(flags.port) < int'(NumPorts) &&
          u_dut.u_engine.release_msg.frame.header.session_seq != 0)
        link_release_cycle[flags.port].push_back(cycle);
    end
  end
end

// Enabled sessions of a port that have no special setting
function automatic void link_port_sessions(crl_tb_env env, int port, ref int sessions[$]);
  sessions.delete();
  for (int session = 0; session < env.session_count; session++)
  if (env.links[session].port == port && env.session_table[session].enable &&
        !(session inside {1, 4, 5, 6, 10, 13}))
    sessions.push_back(session);
endfunction

// Resting orders on instrument 0 alone hold the engine to one message every
// 16 cycles, so the flooded ports keep their queues full throughout
function automatic void link_flood(crl_tb_env env, int ports[$], int frames);
  foreach (ports[j]) begin
    int sessions[$];
    link_port_sessions(env, ports[j], sessions);
    for (int i = 0; i < frames; i++) begin
      if (ports[j] % 2 == 0)
        env.submit(sessions[i%sessions.size()], env.limit(0, SideBuy, 2 + i % 3, 1), 0);
      else env.submit(sessions[i%sessions.size()], env.limit(0, SideSell, 50 + i % 3, 1), 0);
    end
  end
endfunction

function automatic bit link_listed(int list[$], int session);
  foreach (list[i]) if (list[i] == session) return 1'b1;
  return 1'b0;
endfunction

function automatic void link_flood_held(int ports[$], string what);
  foreach (ports[j])
  if (port_queue[ports[j]].size() == 0)
    tb_error($sformatf("%s: the flood of port %0d ended too early", what, ports[j]));
endfunction

// A walk of the port's list starts at the given cycle. The session at
// position n is placed within first + 6n cycles of the start. When the
// port's own queue is full, it may instead be placed within 30 cycles of the
// port's third release after the previous placement, because up to two
// frames the port had received go ahead of it.
function automatic void link_check_flood(string what, longint unsigned start, int first, int port,
                                         int order[$], int silent[$], bit full);
  longint unsigned previous;
  previous = start;
  foreach (order[n]) begin
    longint unsigned limit;
    longint unsigned room;
    int              after [$];
    limit = start + first + LinkWalkStep * n;
    if (link_listed(silent, order[n])) begin
      if (link_placed_cycle.exists(order[n]))
        tb_error($sformatf("%s: session %0d was disconnected again", what, order[n]));
      continue;
    end
    if (!link_placed_cycle.exists(order[n])) begin
      tb_error($sformatf("%s: no disconnect placed for session %0d", what, order[n]));
      continue;
    end

    room = start;
    if (full) begin
      // A third release not seen yet comes after now, so it bounds nothing
      after = link_release_cycle[port].find_index(x) with (x >= previous);
      if (after.size() < LinkRoomReleases) room = cycle;
      else room = link_release_cycle[port][after[LinkRoomReleases-1]];
      if (room + LinkWalkFirst + LinkWalkStep > limit) limit = room + LinkWalkFirst + LinkWalkStep;
    end
    $display(
        "probe_link: %s disconnect of session %0d, list position %0d, placed %0d cycles after the start and %0d after room on port %0d, limit %0d",
        what, order[n], n, link_placed_cycle[order[n]] - start,
        longint'(link_placed_cycle[order[n]]) - longint'(room), port, limit - start);
    if (link_placed_cycle[order[n]] > limit)
      tb_error($sformatf(
               "%s: disconnect of session %0d placed at cycle %0d, %0d cycles after the start, limit %0d",
               what,
               order[n],
               link_placed_cycle[order[n]],
               link_placed_cycle[order[n]] - start,
               limit - start
               ));
    previous = link_placed_cycle[order[n]];
  end
endfunction

task automatic link_wait_placed(int order[$], int silent[$], longint unsigned start, string what);
  bit placed;
  do begin
    @(tick);
    placed = 1'b1;
    foreach (order[n])
    if (!link_listed(silent, order[n]) && !link_placed_cycle.exists(order[n])) placed = 1'b0;
  end while (!placed && !link_overdue(
      start, 100_000, what
  ));
endtask

// Ports 0 and 1 are flooded while a request disconnects session 10. Port 0
// then holds frames stamped 10 us ahead while a request disconnects session
// 1, and port 1 must keep trading. The third port next falls silent under a
// flood of the others and its list is walked. With two ports that walk
// meets one full queue only. Last, a port falls silent with its own queue
// held by stamps 20 us ahead, and its walk waits for the port's releases.
task automatic probe_link_cod_flood(crl_tb_env env);
  int                     flooded     [$];
  int                     order       [$];
  int                     silent      [$];
  int                     sessions    [$];
  int                     idle_port;
  int                     held_port;
  int                     bound;
  int                     first;
  int                     seen;
  bit                     full;
  longint unsigned        start;
  longint unsigned        lapse_cycle;
  logic            [63:0] lapse_ns;
  logic            [63:0] stamp;

  env.configure();
  idle_port = (NumPorts > 2) ? 2 : 1;
  bound     = 8000;

  // Request under a flood of two ports
  flooded   = '{0, 1};
  link_flood(env, flooded, 200);
  scoreboard.disconnect_expected[env.links[10].port] = 1'b1;
  env.wait_cycles(600);
  link_flood_held(flooded, "request");
  link_placed_cycle.delete();
  env.write_reg("COD_REQUEST", 32'd10);
  start = cycle;
  $display("probe_link: request for session 10 written at cycle %0d, gateway queues %0d and %0d",
           start, port_queue[0].size(), port_queue[1].size());
  link_wait_placed('{10}, silent, start, "the requested disconnect");
  full = link_listed(flooded, env.links[10].port);
  link_check_flood("request", start, LinkWalkFirst, env.links[10].port, '{10}, silent, full);
  env.drain(300_000, "the first flood");
  if (link_disconnects(0, 10, MsgMassCancel) != 1)
    tb_error($sformatf(
             "request: %0d mass cancels of session 10 journaled, expected 1",
             link_disconnects(
                 0, 10, MsgMassCancel
             )
             ));

  // Request beside a queue held by future stamps. Session 0 sends none of
  // them, because it is defined again below.
  link_port_sessions(env, 0, sessions);
  sessions.delete(0);
  stamp = now_ns + 64'd10_000;
  for (int i = 0; i < 16; i++)
    env.submit_at(sessions[i%sessions.size()], env.limit(0, SideBuy, 2 + i % 3, 1), stamp);
  env.wait_cycles(400);
  link_flood_held('{0}, "held queue");
  scoreboard.disconnect_expected[env.links[1].port] = 1'b1;
  link_placed_cycle.delete();
  env.write_reg("COD_REQUEST", 32'd1);
  start = cycle;
  link_wait_placed('{1}, silent, start, "the disconnect beside the held queue");
  link_check_flood("held queue", start, LinkWalkFirst, env.links[1].port, '{1}, silent, 1'b0);
  link_port_sessions(env, env.links[1].port, sessions);
  first = scoreboard.journal_log.size();
  for (int i = 0; i < 4; i++) env.submit(sessions[0], env.limit(0, SideSell, 60 + i, 1), 0);
  do begin
    @(tick);
    seen = 0;
    for (int i = first; i < scoreboard.journal_log.size(); i++)
    if (int'(scoreboard.journal_log[i].frame.header.session) == sessions[0]) seen++;
  end while (seen < 4 && !link_overdue(
      start, 3000, "port 1's frames beside the held queue"
  ));
  $display(
      "probe_link: port %0d's frames journaled %0d cycles after the request, queue 0 held for %0d more",
      env.links[1].port, cycle - start, (longint'(stamp) - longint'(now_ns)) / LinkCycleNs);
  if (now_ns >= stamp) tb_error("held queue: port 1's frames came only after port 0's stamps");

  // A request for session 0 waits behind the held queue, and a definition
  // of the session retired meanwhile must drop it
  scoreboard.disconnect_expected[0] = 1'b1;
  first = scoreboard.journal_log.size();
  env.write_reg("COD_REQUEST", 32'd0);
  link_define(env, 0);
  if (now_ns >= stamp) tb_error("held queue: session 0 was defined only after port 0's stamps");
  env.drain(300_000, "the held queue");
  if (link_placed_cycle.exists(0) || link_disconnects(first, 0, MsgMassCancel) != 0)
    tb_error("held queue: the disconnect of session 0 was placed after its new definition");
  env.submit(0, env.limit(0, SideBuy, 2, 1), 0);
  env.drain(100_000, "a frame of session 0 after its new definition");

  // Four more sessions join the idle port's list where it holds only two
  if (NumPorts > 2) begin
    for (int session = 19; session < 23; session++) begin
      env.session_table[session].port = idle_port;
      env.links[session].port         = idle_port;
      link_define(env, session);
    end
  end

  // The list is in definition order, which here is session order
  for (int session = 0; session < env.session_count; session++)
    if (env.links[session].port == idle_port) order.push_back(session);
  foreach (order[n])
    if (!env.session_table[order[n]].enable || order[n] inside {1, 10}) silent.push_back(order[n]);

  // Idle walk under a flood of the other ports
  if (NumPorts > 2) flooded = '{0, 1};
  else flooded = '{0};
  env.write_reg("IDLE_BOUND", 32'(bound));
  env.wait_cycles(200);
  scoreboard.disconnect_expected[idle_port] = 1'b1;
  link_placed_cycle.delete();
  link_flood(env, flooded, 150);
  port_heartbeat_interval[idle_port] = 0;
  lapse_cycle = 0;
  start = cycle;
  while (!link_overdue(
      start, 100_000, "the idle walk"
  )) begin
    bit placed;
    @(tick);
    lapse_ns = scoreboard.port_log[idle_port][$].time_ns + 64'(bound);
    if (lapse_cycle == 0 && now_ns >= lapse_ns) begin
      lapse_cycle = cycle;
      $display("probe_link: port %0d idle from cycle %0d, gateway queues %0d and %0d", idle_port,
               cycle, port_queue[0].size(), port_queue[1].size());
      link_flood_held(flooded, "idle walk");
    end
    placed = 1'b1;
    foreach (order[n])
    if (!link_listed(silent, order[n]) && !link_placed_cycle.exists(order[n])) placed = 1'b0;
    if (placed) break;
  end
  link_check_flood("idle walk", lapse_cycle, LinkIdleFirst, idle_port, order, silent, 1'b0);
  env.drain(300_000, "the second flood");
  env.write_reg("IDLE_BOUND", 32'd0);
  port_heartbeat_interval[idle_port] = env.heartbeat_interval;

  // Idle walk of a port whose queue holds frames stamped 20 us ahead, so
  // that every disconnect waits for the port's own releases
  held_port = (NumPorts > 2) ? 3 : 1;
  if (NumPorts > 2) begin
    for (int session = 23; session < 28; session++) begin
      env.session_table[session].port = held_port;
      env.links[session].port         = held_port;
      link_define(env, session);
    end
  end
  order.delete();
  silent.delete();
  for (int session = 0; session < env.session_count; session++)
    if (env.links[session].port == held_port) order.push_back(session);
  foreach (order[n]) begin
    if (!env.session_table[order[n]].enable) silent.push_back(order[n]);
    else if (link_disconnects(0, order[n], MsgMassCancel) != 0) link_define(env, order[n]);
  end
  link_port_sessions(env, held_port, sessions);
  port_heartbeat_interval[held_port] = 0;
  env.wait_cycles(100);
  stamp = now_ns + 64'd20_000;
  for (int i = 0; i < 11; i++)
    env.submit_at(sessions[i%sessions.size()], env.limit(0, SideSell, 70 + i % 3, 1), stamp);
  env.wait_cycles(300);
  if (port_queue[held_port].size() != 0 || port_busy[held_port])
    tb_error("held port: frames are still waiting on the wire");
  scoreboard.disconnect_expected[held_port] = 1'b1;
  link_placed_cycle.delete();
  env.write_reg("IDLE_BOUND", 32'(bound));
  lapse_cycle = 0;
  start       = cycle;
  while (!link_overdue(
      start, 100_000, "the walk of the held port"
  )) begin
    bit placed;
    @(tick);
    lapse_ns = scoreboard.port_log[held_port][$].time_ns + 64'(bound);
    if (lapse_cycle == 0 && now_ns >= lapse_ns) begin
      lapse_cycle = cycle;
      $display("probe_link: port %0d idle from cycle %0d with its queue held", held_port, cycle);
    end
    placed = 1'b1;
    foreach (order[n])
    if (!link_listed(silent, order[n]) && !link_placed_cycle.exists(order[n])) placed = 1'b0;
    if (placed) break;
  end
  link_check_flood("held port walk", lapse_cycle, LinkIdleFirst, held_port, order, silent, 1'b1);
  env.drain(300_000, "the held port");
  env.write_reg("IDLE_BOUND", 32'd0);
  port_heartbeat_interval[held_port] = env.heartbeat_interval;
  link_check_counters(env);
endtask

// ----------------------------------------------------------------------------
// Entry
// ----------------------------------------------------------------------------

task automatic probe_link_run(crl_tb_env env, string name, int unsigned seed);
  env.seed               = seed;
  env.rng                = new(longint'(seed));
  env.skew_ns            = 2000;
  env.offset_max_ns      = 0;
  env.link_delay_max     = 0;
  env.heartbeat_interval = 40;
  env.port_timeout       = 1_000_000;
  env.build_tables();
  env.randomize_links();
  for (int port = 0; port < int'(NumPorts); port++) begin
    port_heartbeat_interval[port] = env.heartbeat_interval;
    port_heartbeat_offset[port]   = 0;
    port_slow_interval[port]      = 0;
  end
  if (name == "probe_link_idle_cod") port_heartbeat_interval[1] = 0;
  env.backpressure(100, 0, 100, 2);
  fork
    env.host_pointer_loop();
  join_none
  env.apply_reset();
  case (name)
    "probe_link_throttle":        probe_link_throttle(env);
    "probe_link_idle_cod":        probe_link_idle_cod(env);
    "probe_link_port_return":     probe_link_port_return(env);
    "probe_link_relogon_walk":    probe_link_relogon_walk(env);
    "probe_link_idle_heartbeat":  probe_link_idle_heartbeat(env);
    "probe_link_ring_lag":        probe_link_ring_lag(env);
    "probe_link_skew_writes":     probe_link_skew_writes(env);
    "probe_link_mailbox_full":    probe_link_mailbox_full(env);
    "probe_link_replay_sessions": probe_link_replay_sessions(env);
    "probe_link_port_burst":      probe_link_port_burst(env);
    "probe_link_cod_flood":       probe_link_cod_flood(env);
    default:                      $fatal(1, "unknown test %s", name);
  endcase
  env.drain(200_000, "the end of the test");
  check_report_drop(env, "probe_link");
  scoreboard.finish();
endtask
