// ============================================================================
// tb_top_replay.svh
// Journal replay after reset
// ============================================================================

// ----------------------------------------------------------------------------
// Engine reset with the host's state kept
// ----------------------------------------------------------------------------

// The host keeps its books, its ring reader and the sessions' next sequence
// numbers across this reset, because replay is to restore the engine to them
task reset_engine_only(int cycles = 16);
  traffic_stop  = 1'b1;
  reset_request = 1'b1;
  @(tick);
  flush_ports();
  repeat (cycles - 1) @(tick);
  reset_request = 1'b0;
  @(tick);
  traffic_stop = 1'b0;
endtask

// Registers that the journal does not carry
task restore_settings(longint unsigned host_pointer);
  wait_init();
  write_reg("SKEW", 32'(skew_ns));
  write_reg("PORT_TIMEOUT", port_timeout);
  write_reg("RING_BASE_LOW", 32'(RingBase));
  write_reg("RING_BASE_HIGH", 32'(RingBase >> 32));
  write_reg("RING_SIZE", 32'(scoreboard.ring.ring_size));
  write_reg("HOST_READ_PTR", 32'(host_pointer));
  write_reg("JOURNAL_CTRL", 32'(scoreboard.durable) << 8 | 32'h4);
endtask

// End of the live ring, as the host sees it after a quiet checkpoint
function longint unsigned ring_end();
  return scoreboard.ring.position;
endfunction

task check_commit_pointer();
  logic [31:0] commit;
  logic [31:0] write;
  read_reg("COMMIT_PTR", commit);
  read_reg("WRITE_PTR", write);
  if (commit != 32'(ring_end()) || write != commit)
    tb_error($sformatf(
             "replay: commit pointer %0h, write pointer %0h, ring parsed to %0h",
             commit,
             write,
             ring_end()
             ));
endtask

// ----------------------------------------------------------------------------
// Replay run
// ----------------------------------------------------------------------------

task start_replay(longint unsigned ring_end_offset, bit outputs);
  logic [31:0] control;
  control               = 32'h1 | (32'(outputs) << 1);
  host_ar_ready_percent = 60;
  host_r_valid_percent  = 70;
  host_r_delay_max      = 24;
  host_reads_allowed    = 1'b1;
  write_reg("REPLAY_BEGIN", 0);
  write_reg("REPLAY_END", 32'(ring_end_offset));
  write_reg("REPLAY_CTRL", control);
  write_reg("REPLAY_CTRL", control | 32'h4);
endtask

// The host waits for every journaled message to retire, or for a halt,
// with the running bit clear and the reads stopped
task wait_replay(int unsigned messages, bit stop_expected);
  longint unsigned        retired;
  longint unsigned        reads;
  logic            [31:0] status;
  int                     polls;
  int                     quiet;
  polls = 0;
  forever begin
    wait_cycles(200);
    read_reg("STATUS", status);
    read_counter("RETIRE_MSG", retired);
    if (!status[5] && (status[3] || retired >= longint'(messages))) break;
    polls++;
    if (polls > 2000) begin
      tb_error($sformatf(
               "replay: %0d of %0d messages retired, STATUS %08h", retired, messages, status));
      return;
    end
  end
  if (status[3] && !stop_expected)
    tb_error($sformatf("replay diverged after %0d of %0d messages", retired, messages));
  if (!status[3] && retired != longint'(messages))
    tb_error($sformatf("replay: %0d messages retired, %0d journaled", retired, messages));

  // Reads must stop once the range is done or replay has halted
  quiet = 0;
  reads = host_read_bursts;
  while (quiet < 2000) begin
    @(tick);
    if (host_read_bursts != reads) begin
      reads = host_read_bursts;
      quiet = 0;
    end else begin
      quiet++;
    end
  end
endtask

task end_replay();
  write_reg("REPLAY_CTRL", 0);
  host_reads_allowed = 1'b0;
endtask

// Reports of one port, from a log of {port, report}
function void port_reports_of(ref bit [263:0] source[$], input int port, ref bit [263:0] found[$]);
  found.delete();
  foreach (source[i]) if (source[i][263:256] == port) found.push_back(source[i]);
endfunction

// Every output of the replay equals the live output at the same place, and
// the replay gives at least the first `least` and at most `most` of them
function void compare_prefix(string what, ref bit [263:0] live[$], ref bit [263:0] replayed[$],
                             input int least, input int most);
  if (replayed.size() < least || replayed.size() > most)
    tb_error($sformatf("replay: %0d %s, expected %0d to %0d", replayed.size(), what, least, most));
  foreach (replayed[i]) begin
    if (i >= live.size() || replayed[i] != live[i]) begin
      tb_error($sformatf(
               "replay: %s %0d differs from the live run: %066h against %066h",
               what,
               i,
               replayed[i],
               (i < live.size()) ? live[i] : '0
               ));
      return;
    end
  end
endfunction

// Outputs whose message timestamp is below, or not above, a bound
function void count_by_time(ref bit [263:0] log[$], input logic [63:0] bound, output int below,
                            output int not_above);
  below     = 0;
  not_above = 0;
  foreach (log[i]) begin
    logic [63:0] stamp;
    stamp = log[i][127:64];
    if (stamp < bound) below++;
    if (stamp <= bound) not_above++;
  end
endfunction

// Feed events have only a time offset, so their full times come from the
// scoreboard. A time event belongs with the event that follows it.
function void count_feed_by_time(crl_tb_scoreboard live, input logic [63:0] bound,
                                 output int below, output int not_above);
  below     = 0;
  not_above = 0;
  foreach (live.feed_log[i]) begin
    logic [63:0] stamp;
    stamp = live.feed_time_log[i];
    if (live.feed_log[i][7:0] == FeedTime && i + 1 < live.feed_log.size())
      stamp = live.feed_time_log[i+1];
    if (stamp < bound) below++;
    if (stamp <= bound) not_above++;
  end
endfunction

// Compares the outputs of an outputs-on replay with the live run. With a
// halt at a known message, the replay must give every output of the
// messages before it and none of the messages after it. A halt stamp of all
// ones leaves the halt point open.
function void compare_replay_outputs(crl_tb_scoreboard live, crl_tb_scoreboard replayed, bit halted,
                                     logic [63:0] halt_stamp);
  bit [263:0] live_port    [$];
  bit [263:0] replayed_port[$];
  int         least;
  int         most;
  for (int port = 0; port < int'(cfg.NumPorts); port++) begin
    port_reports_of(live.report_log, port, live_port);
    port_reports_of(replayed.report_log, port, replayed_port);
    least = live_port.size();
    most  = live_port.size();
    if (halted) count_by_time(live_port, halt_stamp, least, most);
    if (halted && halt_stamp == '1) least = 0;
    compare_prefix($sformatf("reports on port %0d", port), live_port, replayed_port, least, most);
  end
  least = live.feed_log.size();
  most  = live.feed_log.size();
  if (halted) count_feed_by_time(live, halt_stamp, least, most);
  if (halted && halt_stamp == '1) least = 0;
  compare_prefix("feed events", live.feed_log, replayed.feed_log, least, most);
  $display("replay: %0d reports and %0d feed events compared with the live run",
           replayed.report_log.size(), replayed.feed_log.size());
endfunction

// Scoreboard that only records the replay's outputs. Its feed book needs the
// instrument table, which the instruments keep for the whole test.
function crl_tb_scoreboard replay_recorder(crl_tb_scoreboard live);
  crl_tb_scoreboard recorder;
  recorder                = new(cfg);
  recorder.model.inst_def = live.model.inst_def;
  return recorder;
endfunction

// Reset, replay of the whole ring and return to live operation. With
// outputs on, a second scoreboard records the replay's outputs and the live
// one stays untouched.
task replay_and_resume(bit outputs);
  longint unsigned  end_offset;
  int unsigned      messages;
  crl_tb_scoreboard live;
  end_offset = ring_end();
  messages   = scoreboard.messages;
  check_commit_pointer();
  reset_engine_only(20);
  restore_settings(end_offset);
  live = scoreboard;
  if (outputs) scoreboard = replay_recorder(live);
  start_replay(end_offset, outputs);
  wait_replay(messages, 1'b0);
  if (outputs) begin
    wait_cycles(3000);
    compare_replay_outputs(live, scoreboard, 1'b0, '0);
    scoreboard = live;
  end
  end_replay();
  check_commit_pointer();
  $display("replay: %0d messages replayed, ring end %0h", messages, end_offset);
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------

// Live traffic with every feature of the build ahead of the reset
task replay_live_traffic(int messages);
  configure();
  backpressure(70, 20, 60, 30);
  random_traffic(messages, 8);
  drain(400_000);
  if (cfg.EnAuction) auction_round(6, 17);
  submit(9, make_mass_cancel(0, 0, AllInstruments));
  submit(10, make_mass_cancel(0, 0, 4));
  drain();
endtask

// First messages after replay: one from every traffic session, all at one
// stamp, so ingress must expect each session's next number, the sequence
// number must follow the ring's last one and ties must go by rank
task check_resume();
  logic            [63:0] stamp;
  longint unsigned        last;
  int                     first;
  int unsigned            seqs  [int];
  last  = scoreboard.last_gseq;
  first = scoreboard.journal_log.size();
  stamp = now_ns + 64'd3000;
  foreach (traffic_sessions[i]) begin
    int session;
    session       = traffic_sessions[i];
    seqs[session] = links[session].next_seq;
    submit_at(session, limit(3 + i % 4, SideBuy, 2 + i % 8, 1), stamp);
  end
  drain(100_000, "the first messages after replay");
  if (scoreboard.journal_log.size() <= first || scoreboard.journal_log[first].gseq != last + 1)
    tb_error($sformatf("replay: first gseq after replay is not %0d", last + 1));
  foreach (seqs[session])
    if (journaled_gseq(session, seqs[session]) < 0)
      tb_error($sformatf(
               "replay: session %0d seq %0d not sequenced after replay", session, seqs[session]));
endtask

task test_replay(bit outputs);
  int messages;
  messages = 600;
  void'($value$plusargs("messages=%d", messages));
  replay_live_traffic(messages);
  replay_and_resume(outputs);
  check_resume();

  // Books, session sequence numbers, the global sequence number and the
  // release order are checked by the live scoreboard from here on
  backpressure(70, 20, 60, 30);
  random_traffic(messages / 2, 8);
  drain(400_000, "live traffic after replay");
endtask

// Finds the journaled result of a kind, the given number of them into the
// ring, with the sequence number and timestamp of its message
function bit find_result(crl_res_kind_e kind, int skip, output longint unsigned unit,
                         output longint unsigned gseq, output logic [63:0] stamp);
  longint unsigned next_gseq;
  int              seen;
  int              i;
  next_gseq = 0;
  seen      = 0;
  i         = 0;
  while (i < scoreboard.ring.log.size()) begin
    bit [127:0] data;
    data = scoreboard.ring.log[i];
    if (data[7:0] == JrnHeaderTag) begin
      if ((i * 16) % 4096 == 4096 - 16) begin
        i++;
        continue;
      end
      next_gseq = scoreboard.ring.log[i+1][63:0];
      i += 2;
    end else if (data[7]) begin
      if (data[7:0] == (JrnResultTag | 8'(kind))) begin
        if (seen == skip) begin
          unit = i;
          return 1'b1;
        end
        seen++;
      end
      i++;
    end else begin
      gseq  = next_gseq;
      stamp = data[127:64];
      next_gseq++;
      i += 2;
    end
  end
  return 1'b0;
endfunction

// Sequence number at which replay stopped
task read_replay_seq(output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  int          offset;
  value = 0;
`ifdef CRL_TB_REGS_DPI
  offset = crl_reg_offset("REPLAY_SEQ_LOW");
`else
  offset = -1;
`endif
  if (offset < 0) begin
    tb_error("replay: the register header has no REPLAY_SEQ_LOW");
    return;
  end
  transfer(1'b0, 16'(offset), '0, low, 1'b0);
  transfer(1'b0, 16'(offset + 4), '0, high, 1'b0);
  value = {high, low};
endtask

task expect_replay_halt(crl_tb_scoreboard live, logic [63:0] halt_stamp,
                        longint unsigned halt_gseq);
  logic            [31:0] data;
  longint unsigned        mismatches;
  expect_status_bit("STATUS", 3, 1'b1, 200);
  expect_status_bit("IRQ_STATUS", 3, 1'b1, 10);
  wait_cycles(4);
  if (!host_irq) tb_error("replay: irq_o low with the divergence interrupt enabled");
  read_counter("REPLAY_MISMATCH", mismatches);
  if (mismatches != 1)
    tb_error($sformatf("replay: replay_mismatch reads %0d, expected 1", mismatches));
  if (halt_gseq != 0) begin
    longint unsigned stopped;
    read_replay_seq(stopped);
    if (stopped != halt_gseq)
      tb_error(
          $sformatf(
          "replay: REPLAY_SEQ names gseq %0d, the changed record is in gseq %0d", stopped, halt_gseq
          ));
  end
  wait_cycles(3000);
  compare_replay_outputs(live, scoreboard, 1'b1, halt_stamp);
  read_reg("STATUS", data);
  if (!data[3]) tb_error("replay: the diverged bit fell before the next start");
endtask

// One result record of the ring is changed in host memory
task test_replay_divergence();
  longint unsigned          end_offset;
  longint unsigned          unit;
  longint unsigned          gseq;
  logic             [ 63:0] stamp;
  int unsigned              messages;
  int                       fills;
  bit               [127:0] original;
  crl_tb_scoreboard         live;
  replay_live_traffic(300);

  fills = 0;
  foreach (scoreboard.ring.log[i])
    if (scoreboard.ring.log[i][7:0] == (JrnResultTag | 8'(ResFill))) fills++;
  if (!find_result(ResFill, fills / 2, unit, gseq, stamp)) begin
    tb_error("replay divergence: no fill in the journal");
    return;
  end
  original = scoreboard.ring.log[unit];
  host_pokes.push_back('{address: RingBase + unit * 16, data: original ^ (128'h1 << 96)});
  $display("replay divergence: fill of gseq %0d at ring offset %0h changed", gseq, unit * 16);

  end_offset = ring_end();
  messages   = scoreboard.messages;
  check_commit_pointer();
  reset_engine_only(20);
  restore_settings(end_offset);
  write_reg("IRQ_ENABLE", 32'h8);
  live       = scoreboard;
  scoreboard = replay_recorder(live);
  start_replay(end_offset, 1'b1);
  wait_replay(messages, 1'b1);
  expect_replay_halt(live, stamp, gseq);
  scoreboard = live;
  end_replay();

  // The books hold part of the ring now, so the host puts the record back,
  // resets the engine and replays again before going live
  host_pokes.push_back('{address: RingBase + unit * 16, data: original});
  recover_after_halt(end_offset, messages);
endtask

task recover_after_halt(longint unsigned end_offset, int unsigned messages);
  reset_engine_only(20);
  restore_settings(end_offset);
  start_replay(end_offset, 1'b0);
  wait_replay(messages, 1'b0);
  end_replay();
  check_commit_pointer();
  check_resume();
  backpressure(70, 20, 60, 30);
  random_traffic(100, 8);
  drain(400_000, "live traffic after the second replay");
endtask

// A read error response halts replay like a divergence. Which messages the
// failed burst holds is not known here, so the replay's outputs are only
// required to be a prefix of the live run's.
task test_replay_read_error();
  longint unsigned  end_offset;
  int unsigned      messages;
  crl_tb_scoreboard live;
  replay_live_traffic(300);
  end_offset = ring_end();
  messages   = scoreboard.messages;
  check_commit_pointer();
  reset_engine_only(20);
  restore_settings(end_offset);
  write_reg("IRQ_ENABLE", 32'h8);
  live                   = scoreboard;
  scoreboard             = replay_recorder(live);
  host_read_error_bursts = '{host_read_bursts + 6};
  start_replay(end_offset, 1'b1);
  wait_replay(messages, 1'b1);
  expect_replay_halt(live, '1, 0);
  if (host_read_errors_sent == 0) tb_error("replay: no read error response was sent");
  begin
    longint unsigned stopped;
    read_replay_seq(stopped);
    if (stopped >= longint'(messages))
      tb_error(
          $sformatf(
          "replay: REPLAY_SEQ names gseq %0d after a read error in a ring of %0d", stopped, messages
          ));
  end
  host_read_error_bursts.delete();
  scoreboard = live;
  end_replay();
  recover_after_halt(end_offset, messages);
endtask

// Sessions that went down before the reset are disabled again by replay
task test_replay_session_down();
  crl_frame_t frame;
  session_table[12].cancel_on_disconnect = 1'b0;
  configure();
  submit(12, limit(0, SideBuy, 12, 7));
  submit(11, limit(0, SideBuy, 13, 5));
  submit(10, limit(0, SideBuy, 14, 5));
  drain();

  // Without cancel-on-disconnect the session-down itself is sequenced
  frame = make_header(MsgSessionDown, 12, links[12].next_seq);
  port_queue[links[12].port].push_back(make_item(frame, ExpSequenced, RsnNone, 0, 0));
  frame = make_header(MsgSessionDown, 11, links[11].next_seq);
  port_queue[links[11].port].push_back(make_item(frame, ExpSequenced, RsnNone, 0, 0));
  drain();
  submit_reject(12, limit(0, SideBuy, 12, 7), RsnSessionDisabled);
  submit_reject(11, limit(0, SideBuy, 12, 7), RsnSessionDisabled);
  drain();

  replay_and_resume(1'b0);
  submit_reject(12, limit(0, SideBuy, 15, 7), RsnSessionDisabled);
  submit_reject(11, limit(0, SideBuy, 15, 7), RsnSessionDisabled);
  submit(10, limit(0, SideBuy, 15, 5));
  drain();
endtask

// A reset while replay reads are outstanding, then a full replay
task test_replay_reset_midway();
  longint unsigned end_offset;
  int unsigned     messages;
  int              waited;
  replay_live_traffic(300);
  end_offset = ring_end();
  messages   = scoreboard.messages;
  check_commit_pointer();
  reset_engine_only(20);
  restore_settings(end_offset);
  start_replay(end_offset, 1'b0);
  host_r_delay_max = 80;
  waited           = 0;
  while (host_read_bursts < 6 && waited < 100_000) begin
    @(tick);
    waited++;
  end
  if (host_read_bursts < 6) tb_error("replay: fewer than six read bursts before the reset");

  reset_engine_only(20);
  restore_settings(end_offset);
  start_replay(end_offset, 1'b0);
  wait_replay(messages, 1'b0);
  end_replay();
  check_commit_pointer();
  backpressure(70, 20, 60, 30);
  random_traffic(150, 8);
  drain(400_000, "live traffic after replay");
endtask
