// ============================================================================
// tb_top_directed.svh
// Directed cases of builds, registers, sequencing and uncross
// ============================================================================

// ----------------------------------------------------------------------------
// Stamped frames
// ----------------------------------------------------------------------------

function void submit_at(int session, crl_frame_t frame, logic [63:0] stamp);
  tb_item_t item;
  frame.header.session     = 16'(session);
  frame.header.session_seq = links[session].next_seq;
  frame.timestamp          = stamp;
  links[session].next_seq++;
  item       = make_item(frame, ExpSequenced, RsnNone, 0, 0);
  item.stamp = 1'b0;
  port_queue[links[session].port].push_back(item);
endfunction

function void heartbeat_at(int port, logic [63:0] stamp);
  tb_item_t item;
  item                 = make_item(make_header(MsgHeartbeat, 0, 0), ExpSilent, RsnNone, 0, 0);
  item.stamp           = 1'b0;
  item.frame.timestamp = stamp;
  port_queue[port].push_back(item);
endfunction

// A plain session bound to the port
function int session_on_port(int port);
  for (int s = 0; s < session_count; s++)
  if (links[s].port == port && session_table[s].enable && session_table[s].throttle_rate == 0)
    return s;
  return -1;
endfunction

function int journaled_gseq(int session, int unsigned seq);
  foreach (scoreboard.journal_log[i])
  if (scoreboard.journal_log[i].frame.header.session == session &&
        scoreboard.journal_log[i].frame.header.session_seq == seq)
    return int'(scoreboard.journal_log[i].gseq);
  return -1;
endfunction

task quiet_links();
  offset_max_ns  = 0;
  link_delay_max = 0;
  randomize_links();
  for (int port = 0; port < int'(cfg.NumPorts); port++) port_heartbeat_interval[port] = 0;
  backpressure(100, 0, 100, 2);
endtask

// ----------------------------------------------------------------------------
// Lean build
// ----------------------------------------------------------------------------

function crl_frame_t make_indicative(int instrument);
  crl_frame_t     frame;
  crl_body_mass_t body;
  frame           = make_header(MsgIndicative, 0, 0);
  body            = '0;
  body.instrument = 16'(instrument);
  frame.body      = body;
  return frame;
endfunction

function void expect_first_reason(string what, int gseq, crl_reason_e reason);
  foreach (scoreboard.journal_log[i]) begin
    if (int'(scoreboard.journal_log[i].gseq) != gseq) continue;
    if (scoreboard.journal_log[i].results.size() == 0 ||
        scoreboard.journal_log[i].results[0].tag != (JrnResultTag | 8'(ResReject)) ||
        scoreboard.journal_log[i].results[0].reason != reason)
      tb_error($sformatf(
               "%s (gseq %0d): first result %0h, expected a reject with reason %0h",
               what,
               gseq,
               (scoreboard.journal_log[i].results.size() != 0) ?
                         scoreboard.journal_log[i].results[0] : '0,
               reason
               ));
    return;
  end
  tb_error($sformatf("%s: gseq %0d not journaled", what, gseq));
endfunction

// Each removed feature is asked for once and refused
task test_lean_unsupported();
  logic        [31:0] interval;
  int unsigned        iceberg_seq;
  int unsigned        stp_seq;
  int                 admin_gseq;
  int                 waited;
  crl_frame_t         frame;
  if (cfg.EnAuction || cfg.EnIceberg || cfg.EnStp || cfg.EnPriceBand)
    $fatal(1, "top_lean_unsupported needs the lean build");
  configure();

  iceberg_seq = links[0].next_seq;
  submit(0, make_new_order(0, 0, 3, SideBuy, OrdIceberg, TifDay, price_at(3, 10), 30, 10));
  stp_seq = links[2].next_seq;
  submit(2, limit(3, SideBuy, 11, 10, TifDay, StpCancelResting));
  drain();
  expect_first_reason("iceberg", journaled_gseq(0, iceberg_seq), RsnUnsupported);
  expect_first_reason("self-trade mode", journaled_gseq(2, stp_seq), RsnUnsupported);

  // Call state and an indicative request; the indicative frame is not
  // handed to the scoreboard, which skips indicative inputs
  admin(make_state(5, StateCall));
  drain();
  admin_gseq = int'(scoreboard.journal_log[$].gseq);
  expect_first_reason("trading state call", admin_gseq, RsnUnsupported);
  frame = make_indicative(5);
  frame.header.session = 16'(admin_session);
  mailbox(frame);
  waited = 0;
  while (scoreboard.journal_log[$].frame.header.msg_type != MsgIndicative && waited < 20_000) begin
    @(tick);
    waited++;
  end
  if (scoreboard.journal_log[$].frame.header.msg_type != MsgIndicative)
    tb_error("lean: the indicative request was not journaled");
  else
    expect_first_reason("indicative request", int'(scoreboard.journal_log[$].gseq), RsnUnsupported);
  drain();

  // Registers of removed features read zero
  write_reg("INDICATIVE", 400);
  read_reg("INDICATIVE", interval);
  if (interval != 0) tb_error($sformatf("lean: INDICATIVE reads %0h after a write", interval));

  // Bands are ignored: an order far outside instrument 2's band rests
  submit(1, limit(2, SideBuy, mid_tick + 12, 5));
  drain();
  if (find_resting(1, 2, mid_tick + 12) < 0)
    tb_error("lean: an order outside the ignored band does not rest in the model");
endtask

// ----------------------------------------------------------------------------
// Counters and status registers
// ----------------------------------------------------------------------------

task expect_reg(string name, logic [31:0] value, int unsigned index = 0);
  logic [31:0] data;
  read_reg(name, data, 0, index);
  if (data != value)
    tb_error($sformatf("register %s[%0d] reads %08h, expected %08h", name, index, data, value));
endtask

task check_reset_values();
  expect_reg("ID", DeviceId);
  expect_reg("STATUS", 32'h1);
  expect_reg("IRQ_STATUS", 32'h1);
  expect_reg("IRQ_ENABLE", 32'h0);
  expect_reg("SKEW", 32'h0);
  expect_reg("FUTURE_BOUND", 32'h000F_4240);
  expect_reg("IDLE_BOUND", 32'h0);
  expect_reg("PORT_TIMEOUT", 32'h0001_0000);
  expect_reg("RING_BASE_LOW", 32'h0);
  expect_reg("RING_BASE_HIGH", 32'h0);
  expect_reg("RING_SIZE", 32'h0001_0000);
  expect_reg("HOST_READ_PTR", 32'h0);
  expect_reg("WRITE_PTR", 32'h0);
  expect_reg("COMMIT_PTR", 32'h0);
  expect_reg("JOURNAL_CTRL", 32'h4);
  expect_reg("REPLAY_CTRL", 32'h0);
  expect_reg("REPLAY_BEGIN", 32'h0);
  expect_reg("REPLAY_END", 32'h0);
  expect_reg("INDICATIVE", 32'h0);
  expect_reg("PORT_FAILED", 32'h0);
  expect_reg("COD_REQUEST", 32'h0);
  expect_reg("MAILBOX_CTRL", 32'h0);
  for (int word = 0; word < 8; word++) expect_reg("MAILBOX_DATA0", 32'h0, word);
  for (int i = 0; i < 28; i++) expect_reg("COUNTER_BASE", 32'h0, i);
`ifdef CRL_TB_REGS_DPI
  if (header_has("REPLAY_SEQ_LOW")) begin
    logic [31:0] data;
    transfer(1'b0, 16'(crl_reg_offset("REPLAY_SEQ_LOW")), '0, data, 1'b0);
    if (data != 0) tb_error($sformatf("REPLAY_SEQ_LOW reads %08h after reset", data));
    transfer(1'b0, 16'(crl_reg_offset("REPLAY_SEQ_LOW") + 4), '0, data, 1'b0);
    if (data != 0) tb_error($sformatf("REPLAY_SEQ_HIGH reads %08h after reset", data));
  end
`endif
endtask

task expect_counter(string name, longint unsigned value);
  longint unsigned data;
  read_counter(name, data);
  $display("counter %-18s %0d", name, data);
  if (data != value) tb_error($sformatf("counter %s reads %0d, expected %0d", name, data, value));
endtask

function bit header_has(string name);
`ifdef CRL_TB_REGS_DPI
  if (crl_reg_offset(name) >= 0) return 1'b1;
`endif
  tb_error($sformatf("the register header has no %s", name));
  return 1'b0;
endfunction

// Counter at a byte offset of the register header, low word first
task read_counter_at(string base, int unsigned offset, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  int          address;
  value = 0;
`ifdef CRL_TB_REGS_DPI
  address = crl_reg_offset(base);
`else
  address = -1;
`endif
  if (address < 0) begin
    tb_error($sformatf("counters: the register header has no %s", base));
    return;
  end
  transfer(1'b0, 16'(address + offset), '0, low, 1'b0);
  transfer(1'b0, 16'(address + offset + 4), '0, high, 1'b0);
  value = {high, low};
endtask

task expect_counter_at(string base, int unsigned offset, string what, longint unsigned value);
  longint unsigned data;
  read_counter_at(base, offset, data);
  if (data != value) tb_error($sformatf("counter %s reads %0d, expected %0d", what, data, value));
endtask

int port_accepts[int];
int port_rejects[int];
int reason_rejects[int];

function void counted_submit(int session, crl_frame_t frame, int delay = -1);
  int port;
  port = int'(links[session].port);
  if (!port_accepts.exists(port)) port_accepts[port] = 0;
  port_accepts[port]++;
  submit(session, frame, delay);
endfunction

function void counted_reject(int session, crl_frame_t frame, crl_reason_e reason, int port = -1,
                             bit keep_seq = 0);
  int on_port;
  on_port = (port < 0) ? int'(links[session].port) : port;
  if (!port_rejects.exists(on_port)) port_rejects[on_port] = 0;
  if (!reason_rejects.exists(int'(reason))) reason_rejects[int'(reason)] = 0;
  port_rejects[on_port]++;
  reason_rejects[int'(reason)]++;
  submit_reject(session, frame, reason, port, keep_seq);
endfunction

task test_counters();
  longint unsigned        expected_retry;
  int                     accepted;
  int                     rejected;
  int                     late;
  int                     front;
  int                     fills;
  int                     heartbeats;
  int                     port;
  crl_frame_t             frame;
  logic            [31:0] data;

  // A fresh reset without heartbeats, so every counter starts at zero
  quiet_links();
  apply_reset(20);
  wait_init();
  check_reset_values();

  // Register rules
  write_reg("SKEW", 32'd25_000);
  expect_reg("SKEW", 32'd10_000);
  write_reg("ID", 32'h0, 1);
  transfer(1'b0, 16'h005C, '0, data, 1'b1);
  write_reg("IRQ_STATUS", 32'h1);
  expect_reg("IRQ_STATUS", 32'h0);
  configure();
  accepted   = 0;
  rejected   = 0;
  heartbeats = 0;
  port_accepts.delete();
  port_rejects.delete();
  reason_rejects.delete();

  // Matching traffic, front rejects and a journal error per round
  mem_error_bursts = '{mem_bursts + 2, mem_bursts + 5};
  for (int i = 0; i < 40; i++) begin
    bit side;
    side = i % 2;
    counted_submit(
        traffic_sessions[i%traffic_sessions.size()], limit(
        3 + (i / 2) % 4, side, mid_tick + ((side == SideBuy) ? 0 : 1) - (i % 3), 1 + i % 5));
    accepted++;
  end
  counted_submit(0, make_new_order(0, 0, cfg.NumInstruments, SideBuy, OrdLimit, TifDay, 2000, 5));
  counted_submit(0, make_new_order(0, 0, 0, SideBuy, OrdLimit, TifDay, price_at(0, 10) + 3, 10));
  accepted += 2;
  drain();

  // Ingress rejects, one of each kind
  frame = limit(0, SideBuy, 10, 5);
  frame.header.msg_type = MsgInstDefine;
  counted_reject(0, frame, RsnMalformed);
  counted_reject(cfg.NumSessions, limit(0, SideBuy, 10, 5), RsnUnknownSession, 0);
  counted_reject(13, limit(0, SideBuy, 10, 5), RsnSessionDisabled);
  counted_reject(0, limit(0, SideBuy, 10, 5), RsnWrongPort, (links[0].port + 1) % cfg.NumPorts);
  frame = limit(0, SideBuy, 10, 5);
  frame.header.session_seq = links[0].next_seq + 3;
  counted_reject(0, frame, RsnSeqGap, -1, 1);
  rejected += 5;
  drain();

  // Duplicate and throttle
  counted_submit(0, limit(0, SideBuy, 10, 5));
  accepted++;
  frame = limit(0, SideBuy, 10, 5);
  frame.header.session_seq = links[0].next_seq - 1;
  port_queue[links[0].port].push_back(make_item(frame, ExpSilent, RsnNone, 0, 0));
  drain();
  wait_refill_boundary();
  counted_submit(4, limit(0, SideBuy, 11, 5), 0);
  counted_submit(4, limit(0, SideBuy, 11, 5), 0);
  counted_reject(4, limit(0, SideBuy, 11, 5), RsnThrottled);
  accepted += 2;
  rejected++;
  drain();

  // Heartbeats
  for (int i = 0; i < 5; i++) begin
    port_queue[i%cfg.NumPorts].push_back(
        make_item(make_header(MsgHeartbeat, 0, 0), ExpSilent, RsnNone, 0, 0));
    heartbeats++;
  end
  drain();

  // A frame stamped 6 us back on a port that has been quiet is late
  wait_cycles(6000);
  links[7].offset = -6000;
  counted_submit(7, limit(5, SideBuy, 12, 3), 0);
  accepted++;
  drain();
  links[7].offset = 0;

  // Bookkeeping from the journal, whose records the scoreboard has
  // compared with the model
  late = 0;
  front = 0;
  fills = 0;
  foreach (scoreboard.journal_log[i]) begin
    crl_seq_flags_t flags;
    flags = scoreboard.journal_log[i].frame.header.flags;
    if (flags.late) late++;
    foreach (scoreboard.journal_log[i].results[j]) begin
      crl_jrn_result_t result;
      result = scoreboard.journal_log[i].results[j];
      if (result.tag inside {JrnResultTag | 8'(ResFill), JrnResultTag | 8'(ResAuctionFill)})
        fills++;
      if (result.tag == (JrnResultTag | 8'(ResReject)) && result.reason >= 8'h10 &&
          result.reason < 8'h20)
        front++;
    end
  end
  if (late == 0) tb_error("counters: no late frame was made");
  if (fills == 0) tb_error("counters: no fill was made");
  if (mem_errors_sent != 2)
    tb_error($sformatf("counters: %0d journal error responses sent, expected 2", mem_errors_sent));
  expected_retry = mem_errors_sent;

  expect_counter("INGRESS_ACCEPT", accepted);
  expect_counter("INGRESS_REJECT", rejected);
  expect_counter("INGRESS_DUPLICATE", 1);
  expect_counter("INGRESS_THROTTLED", 1);
  expect_counter("HEARTBEAT", heartbeats);
  expect_counter("LATE_FRAME", late);
  expect_counter("RELEASE_MSG", scoreboard.messages);
  expect_counter("FRONT_REJECT", front);
  expect_counter("FILL", fills);
  expect_counter("RETIRE_MSG", scoreboard.messages);
  expect_counter("REPORT_DROP", scoreboard.expected_report_drop());
  expect_counter("FEED_EVENT", scoreboard.feed_log.size());
  expect_counter("JOURNAL_RETRY", expected_retry);
  expect_counter("REPLAY_MISMATCH", 0);

  // Status after a quiet checkpoint
  expect_reg("STATUS", 32'h1);
  expect_reg("IRQ_STATUS", 32'h0);
  expect_reg("WRITE_PTR", 32'(scoreboard.ring.position));
  expect_reg("COMMIT_PTR", 32'(scoreboard.ring.position));
  expect_reg("PORT_FAILED", 32'h0);
  expect_reg("MAILBOX_CTRL", 32'h0);

  // Ingress rejects by reason, and frames per port
  if (!header_has("REASON_BASE") || !header_has("PORT_COUNT_BASE")) return;
  for (int reason = RsnMalformed; reason <= RsnFutureTimestamp; reason++)
    expect_counter_at("REASON_BASE", 8 * (reason - 1), $sformatf("reject reason %02h", reason),
                      reason_rejects.exists(reason) ? reason_rejects[reason] : 0);
  for (port = 0; port < int'(cfg.NumPorts); port++) begin
    expect_counter_at("PORT_COUNT_BASE", 16 * port, $sformatf("port %0d accepted", port),
                      port_accepts.exists(port) ? port_accepts[port] : 0);
    expect_counter_at("PORT_COUNT_BASE", 16 * port + 8, $sformatf("port %0d rejected", port),
                      port_rejects.exists(port) ? port_rejects[port] : 0);
  end
`ifdef CRL_TB_REGS_DPI
  transfer(1'b0, 16'(crl_reg_offset("PORT_COUNT_BASE") + 16 * cfg.NumPorts), '0, data, 1'b1);
`endif
endtask

// ----------------------------------------------------------------------------
// Equal timestamps
// ----------------------------------------------------------------------------

task test_equal_timestamps();
  int inputs;
  quiet_links();
  configure(2000);
  inputs = int'(cfg.NumPorts) + 1;
  for (int group = 0; group < 2 * inputs; group++) begin
    logic [63:0] stamp;
    int          order [$];
    int          seen  [$];
    int          ranked[$];

    // The stamp's low bits pick the base port, so every base is used
    stamp = now_ns + 64'd3000;
    while (int'(stamp[5:0]) != group % 64) stamp++;
    for (int port = 0; port < int'(cfg.NumPorts); port++) begin
      int session;
      session = session_on_port(port);
      submit_at(session, limit(3 + port % 4, SideBuy, 2 + group % 8, 1), stamp);
      submit_at(session, limit(3 + port % 4, SideBuy, 3 + group % 8, 1), stamp);
    end
    drain();

    // Ports in rank order, each port's two frames together
    for (int rank = 0; rank < inputs; rank++)
    for (int port = 0; port < int'(cfg.NumPorts); port++)
    if (release_rank(cfg.NumPorts, port, stamp) == rank) begin
      ranked.push_back(port);
      ranked.push_back(port);
    end
    foreach (scoreboard.journal_log[i])
    if (scoreboard.journal_log[i].frame.timestamp == stamp) begin
      crl_seq_flags_t flags;
      flags = scoreboard.journal_log[i].frame.header.flags;
      seen.push_back(int'(flags.port));
    end
    if (seen != ranked)
      tb_error($sformatf(
               "equal timestamps: stamp %0d released ports %p, rank order %p", stamp, seen, ranked
               ));
  end
  submit(0, make_mass_cancel(0, 0, AllInstruments));
  drain();
endtask

// ----------------------------------------------------------------------------
// Sequencer cases from the protocol model
// ----------------------------------------------------------------------------

// Port 0 holds a head at t, port 1 has a heartbeat at t and the control
// port a message below t, which must not wait for the port 0 head
task test_seq_blocked_head();
  logic        [63:0] stamp;
  int unsigned        order_seq;
  int                 order_gseq;
  int                 admin_gseq;
  quiet_links();
  configure(0);
  stamp     = now_ns + 64'd40_000;
  order_seq = links[0].next_seq;
  submit_at(0, limit(3, SideBuy, 10, 5), stamp);
  heartbeat_at(links[1].port, stamp);
  wait_cycles(400);
  admin(make_ref_price(3, price_at(3, 20)));
  wait_cycles(2000);
  if (scoreboard.admin.size() != 0)
    tb_error("blocked head: the control message waits behind the port 0 head");
  if (journaled_gseq(0, order_seq) >= 0)
    tb_error("blocked head: the port 0 head was released before port 1's watermark passed it");
  drain();
  order_gseq = journaled_gseq(0, order_seq);
  admin_gseq = -1;
  foreach (scoreboard.journal_log[i])
    if (scoreboard.journal_log[i].frame.header.msg_type == MsgRefPrice)
      admin_gseq = int'(scoreboard.journal_log[i].gseq);
  if (!(admin_gseq >= 0 && order_gseq > admin_gseq))
    tb_error($sformatf(
             "blocked head: control message gseq %0d, port 0 head gseq %0d", admin_gseq, order_gseq
             ));
endtask

// Cancel-on-disconnect of a session whose port last sent long ago
task test_seq_raised_disconnect();
  logic [63:0] old_stamp;
  logic [63:0] newest;
  int          found;
  int          last_other;
  int          session;
  quiet_links();
  configure(2000);
  session = session_on_port(1 % cfg.NumPorts);
  submit(session, limit(0, SideBuy, 12, 7), 0);
  drain();
  old_stamp = scoreboard.journal_log[$].frame.timestamp;
  wait_cycles(5000);

  // Other ports release above the old stamp
  for (int i = 0; i < 5; i++) submit(session_on_port(0), limit(3, SideBuy, 10 + i, 1), 0);
  drain();
  newest                                              = scoreboard.journal_log[$].frame.timestamp;
  last_other                                          = int'(scoreboard.journal_log[$].gseq);

  scoreboard.disconnect_expected[links[session].port] = 1'b1;
  write_reg("COD_REQUEST", 32'(session));
  drain();
  found = 0;
  foreach (scoreboard.journal_log[i]) begin
    crl_seq_flags_t flags;
    tb_jrn_msg_t    message;
    message = scoreboard.journal_log[i];
    flags   = message.frame.header.flags;
    if (message.frame.header.msg_type != MsgMassCancel || message.frame.header.session != session)
      continue;
    found++;
    if (message.frame.header.session_seq != 0 || !flags.late ||
        message.frame.timestamp <= old_stamp || message.frame.timestamp < newest ||
        int'(message.gseq) <= last_other)
      tb_error($sformatf(
               "raised disconnect: mass cancel gseq %0d seq %0d late %0b at %0d (old stamp %0d, newest %0d, last gseq %0d)",
               message.gseq,
               message.frame.header.session_seq,
               flags.late,
               message.frame.timestamp,
               old_stamp,
               newest,
               last_other
               ));
  end
  if (found != 1) tb_error($sformatf("raised disconnect: %0d mass cancels journaled", found));
  if (find_resting(session, 0, 12) >= 0)
    tb_error("raised disconnect: the session's order still rests in the model");
  scoreboard.disconnect_expected[links[session].port] = 1'b0;
  submit_reject(session, limit(0, SideBuy, 12, 7), RsnSessionDisabled);
endtask

// An empty port's watermark equals the head's stamp; a lower-rank frame at
// that stamp arrives later and is released first. The stamp lies behind
// time_i so that the control port's watermark is already above it, and the
// skew window keeps port 1's bound below it for about 4,500 cycles.
task test_seq_watermark_equal();
  logic        [63:0] stamp;
  int unsigned        held_seq;
  int unsigned        late_seq;
  int                 held;
  int                 lower;
  int                 low_session;
  int                 held_session;
  quiet_links();
  configure(10_000);
  stamp = now_ns - 64'd1000;
  while (release_rank(cfg.NumPorts, 1, stamp) >= release_rank(cfg.NumPorts, 0, stamp)) stamp--;
  held_session = session_on_port(0);
  low_session  = session_on_port(1);
  held_seq     = links[held_session].next_seq;
  submit_at(held_session, limit(3, SideBuy, 10, 5), stamp);
  heartbeat_at(1, stamp);
  wait_cycles(1000);
  if (journaled_gseq(held_session, held_seq) >= 0)
    tb_error("watermark equal: the head was released at a watermark equal to its stamp");
  late_seq = links[low_session].next_seq;
  submit_at(low_session, limit(3, SideSell, 30, 5), stamp);
  drain();
  held  = journaled_gseq(held_session, held_seq);
  lower = journaled_gseq(low_session, late_seq);
  if (!(lower >= 0 && held > lower))
    tb_error($sformatf("watermark equal: lower rank gseq %0d, held head gseq %0d", lower, held));
endtask

// ----------------------------------------------------------------------------
// Reset with accesses in the first cycle after it
// ----------------------------------------------------------------------------

task test_reset_port_kinds();
  longint unsigned        ticket;
  logic            [31:0] data;
  configure();
  backpressure(70, 20, 30, 80);
  start_traffic(600, 8, 2, 1);
  wait_cycles(4000);

  traffic_stop  = 1'b1;
  reset_request = 1'b1;
  @(tick);
  flush_ports();
  scoreboard.reset();
  for (int s = 0; s <= int'(cfg.NumSessions); s++) links[s].next_seq = 1;

  // Every bus partner is ready from the first cycle after reset
  backpressure(100, 0, 100, 2);
  repeat (12) @(tick);

  // Gateway frames and an APB read are offered across the release
  early_access = 1'b1;
  for (int port = 0; port < int'(cfg.NumPorts); port++)
    port_queue[port].push_back(make_item(make_header(MsgHeartbeat, 0, 0), ExpSilent, RsnNone, 0, 0
                               ));
  ticket = apb_issued;
  apb_issued++;
  apb_requests.push_back('{write: 1'b0, address: reg_address["ID"], data: '0, expect_error: 1'b0
                         });
  repeat (3) @(tick);
  reset_request = 1'b0;
  @(tick);
  traffic_stop = 1'b0;
  @(tick);
  early_access = 1'b0;
  while (apb_served <= ticket) @(tick);
  if (apb_responses[ticket] != DeviceId)
    tb_error($sformatf("ID reads %08h across the reset release", apb_responses[ticket]));
  apb_responses.delete(ticket);
  write_reg("MAILBOX_CTRL", 32'h1, 1);
  wait_traffic();

  configure();
  backpressure(70, 20, 60, 30);
  random_traffic(300, 8);
endtask

// ----------------------------------------------------------------------------
// Uncross and wide levels
// ----------------------------------------------------------------------------

// Expected journal record; a fill compares its side and refill flags too
function crl_jrn_result_t record_of_kind(crl_res_kind_e kind, longint unsigned order_id = 0,
                                         int price = 0, longint unsigned quantity = 0, bit side = 0,
                                         bit refill = 0);
  crl_jrn_result_t record;
  crl_res_flags_t  flags;
  flags        = '0;
  flags.side   = side;
  flags.refill = refill;
  record       = '0;
  record.tag   = JrnResultTag | 8'(kind);
  record.flags = flags;
  record.price = price;
  if (kind inside {ResUncross, ResIndicative}) begin
    record.quantity = quantity[31:0];
    record.order_id = quantity[63:32];
  end else begin
    record.quantity = 32'(quantity);
    record.order_id = 32'(order_id);
  end
  return record;
endfunction

function int last_state_change(int instrument, crl_trade_state_e state);
  for (int i = scoreboard.journal_log.size() - 1; i >= 0; i--) begin
    crl_body_state_t body;
    body = crl_body_state_t'(scoreboard.journal_log[i].frame.body);
    if (scoreboard.journal_log[i].frame.header.msg_type == MsgTradingState &&
        int'(body.instrument) == instrument && body.state == state)
      return int'(scoreboard.journal_log[i].gseq);
  end
  return -1;
endfunction

function int last_indicative(int instrument);
  for (int i = scoreboard.journal_log.size() - 1; i >= 0; i--)
  if (scoreboard.journal_log[i].frame.header.msg_type == MsgIndicative &&
        int'(scoreboard.journal_log[i].frame.body[15:0]) == instrument)
    return int'(scoreboard.journal_log[i].gseq);
  return -1;
endfunction

// Journal records of one message, scan steps left out, against a worked list
function void expect_records(string what, int gseq, crl_jrn_result_t expected[$]);
  crl_jrn_result_t seen  [$];
  int              found;
  found = -1;
  foreach (scoreboard.journal_log[i]) if (int'(scoreboard.journal_log[i].gseq) == gseq) found = i;
  if (gseq < 0 || found < 0) begin
    tb_error($sformatf("%s: message not journaled", what));
    return;
  end
  foreach (scoreboard.journal_log[found].results[i])
  if (scoreboard.journal_log[found].results[i].tag != (JrnResultTag | 8'(ResStep)))
    seen.push_back(scoreboard.journal_log[found].results[i]);
  if (seen.size() != expected.size())
    tb_error($sformatf(
             "%s (gseq %0d): %0d records, expected %0d", what, gseq, seen.size(), expected.size()));

  foreach (expected[i]) begin
    crl_res_kind_e  kind;
    crl_res_flags_t seen_flags;
    crl_res_flags_t expected_flags;
    string          difference;
    if (i >= seen.size()) break;
    kind           = crl_res_kind_e'(expected[i].tag[3:0]);
    seen_flags     = seen[i].flags;
    expected_flags = expected[i].flags;
    difference     = "";
    if (seen[i].tag != expected[i].tag) difference = "kind";
    else if (kind inside {ResFill, ResAuctionFill, ResCancel, ResUncross, ResIndicative} &&
             (seen[i].order_id != expected[i].order_id ||
              seen[i].quantity != expected[i].quantity))
      difference = "order_id or quantity";
    else if (kind inside {ResFill, ResAuctionFill, ResUncross, ResIndicative} &&
             seen[i].price != expected[i].price)
      difference = "price";
    else if (kind inside {ResFill, ResAuctionFill} &&
             (seen_flags.side != expected_flags.side || seen_flags.refill != expected_flags.refill))
      difference = "side or refill flag";
    if (difference != "")
      tb_error($sformatf(
               "%s (gseq %0d) record %0d %s differs: seen %032h, expected %032h",
               what,
               gseq,
               i,
               difference,
               seen[i],
               expected[i]
               ));
  end
endfunction

// Order of the model by ID, with its visible and hidden quantity
function void expect_model_order(string what, longint id, longint visible, longint hidden);
  int slot;
  slot = int'(id & ((1 << scoreboard.model.slot_bits) - 1));
  if (id < 0 || !scoreboard.model.orders[slot].in_use || scoreboard.model.make_id(slot) != id) begin
    tb_error($sformatf("%s: order %0h does not rest in the model", what, id));
    return;
  end
  if (scoreboard.model.orders[slot].visible != visible ||
      scoreboard.model.orders[slot].hidden != hidden)
    tb_error($sformatf(
             "%s: order %0h shows %0d with %0d hidden, expected %0d with %0d",
             what,
             id,
             scoreboard.model.orders[slot].visible,
             scoreboard.model.orders[slot].hidden,
             visible,
             hidden
             ));
endfunction

task publish_indicative();
  write_reg("INDICATIVE", 400);
  repeat (2000) @(tick);
  write_reg("INDICATIVE", 0);
  drain();
endtask

// Buys of 100 at 101 and 10 at 99, sells of 100 at 99 and 10 at 101, with
// the reference at 95. Ticks 20, 21 and 22 stand for 99, 100 and 101 and
// tick 16 for 95. Volume is 100 at all three ticks, and the empty tick 21
// is the only one without imbalance.
task test_uncross_empty_tick();
  int              instrument;
  int              price;
  longint          buy_id;
  longint          sell_id;
  crl_jrn_result_t expected   [$];
  quiet_links();
  configure();
  instrument = 6;
  price      = price_at(instrument, 21);
  admin(make_state(instrument, StateCall));
  admin(make_ref_price(instrument, price_at(instrument, 16)));
  drain();

  submit(1, limit(instrument, SideBuy, 22, 100));
  submit(3, limit(instrument, SideBuy, 20, 10));
  submit(0, limit(instrument, SideSell, 20, 100));
  submit(7, limit(instrument, SideSell, 22, 10));
  drain();
  buy_id  = need_resting(1, instrument, 22);
  sell_id = need_resting(0, instrument, 20);

  publish_indicative();
  expect_records("indicative", last_indicative(instrument),
                 '{record_of_kind(ResIndicative, 0, price, 100)});

  admin(make_state(instrument, StateContinuous));
  drain();
  expected = '{
      record_of_kind(ResUncross, 0, price, 100),
      record_of_kind(ResAuctionFill, buy_id, price, 100, SideBuy),
      record_of_kind(ResAuctionFill, sell_id, price, 100, SideSell),
      record_of_kind(ResState)
  };
  expect_records("uncross", last_state_change(instrument, StateContinuous), expected);

  // The two small orders stay, uncrossed
  void'(need_resting(3, instrument, 20));
  void'(need_resting(7, instrument, 22));
  if (scoreboard.model.crossed(instrument))
    tb_error("uncross empty tick: the model's book still crosses");
endtask

// The uncross at tick 20 uses 38 of 45 bought. The buy iceberg at the
// uncross tick is refilled twice and the second time comes back behind
// nothing, so it fills again in the same sweep. The sell iceberg is
// refilled twice and used up.
task test_uncross_iceberg_refill();
  int              instrument;
  int              price;
  longint          top_bid;
  longint          buy_iceberg;
  longint          buy_plain;
  longint          low_ask;
  longint          sell_iceberg;
  crl_jrn_result_t expected     [$];
  quiet_links();
  configure();
  instrument = 7;
  price      = price_at(instrument, 20);
  admin(make_state(instrument, StateCall));
  admin(make_ref_price(instrument, price));
  drain();

  // Each order drains alone, so time priority at tick 20 is as written
  submit(1, limit(instrument, SideBuy, 22, 5));
  drain();
  submit(3, make_new_order(0, 0, instrument, SideBuy, OrdIceberg, TifDay, price, 30, 10));
  drain();
  submit(7, limit(instrument, SideBuy, 20, 10));
  drain();
  submit(0, limit(instrument, SideSell, 19, 20));
  drain();
  submit(8, make_new_order(0, 0, instrument, SideSell, OrdIceberg, TifDay, price, 18, 6));
  drain();
  top_bid      = need_resting(1, instrument, 22);
  buy_iceberg  = need_resting(3, instrument, 20);
  buy_plain    = need_resting(7, instrument, 20);
  low_ask      = need_resting(0, instrument, 19);
  sell_iceberg = need_resting(8, instrument, 20);

  publish_indicative();
  expect_records("indicative", last_indicative(instrument),
                 '{record_of_kind(ResIndicative, 0, price, 38)});

  admin(make_state(instrument, StateContinuous));
  drain();
  expected = '{
      record_of_kind(ResUncross, 0, price, 38),
      record_of_kind(ResAuctionFill, top_bid, price, 5, SideBuy),
      record_of_kind(ResAuctionFill, buy_iceberg, price, 10, SideBuy, 1),
      record_of_kind(ResAuctionFill, buy_plain, price, 10, SideBuy),
      record_of_kind(ResAuctionFill, buy_iceberg, price, 10, SideBuy, 1),
      record_of_kind(ResAuctionFill, buy_iceberg, price, 3, SideBuy),
      record_of_kind(ResAuctionFill, low_ask, price, 20, SideSell),
      record_of_kind(ResAuctionFill, sell_iceberg, price, 6, SideSell, 1),
      record_of_kind(ResAuctionFill, sell_iceberg, price, 6, SideSell, 1),
      record_of_kind(ResAuctionFill, sell_iceberg, price, 6, SideSell),
      record_of_kind(ResState)
  };
  expect_records("uncross", last_state_change(instrument, StateContinuous), expected);
  expect_model_order("uncross iceberg", buy_iceberg, 7, 0);
  if (scoreboard.model.best_tick(instrument, SideSell) >= 0 || find_resting(7, instrument, 20) >= 0)
    tb_error("uncross iceberg: orders other than the buy iceberg are left in the model");
endtask

// Instrument 5 takes orders of up to 2,600,000,000 (65,000 lots of 40,000)
// at prices of 10 to 73, so two orders of 2,200,000,000 on one tick make a
// level of 4,400,000,000. An FOK sell that needs both orders is rejected
// if the level total wraps at 32 bits.
task test_level_over_2e32();
  localparam int unsigned Large = 2_200_000_000;
  localparam int unsigned Larger = 2_600_000_000;
  localparam longint Both = 64'd4_400_000_000;
  int              instrument;
  int              price;
  int unsigned     fok_seq;
  longint          first;
  longint          second;
  longint          third;
  longint          fourth;
  crl_jrn_result_t expected   [$];
  quiet_links();
  configure();
  instrument                        = 5;
  inst_table[instrument].base_price = 10;
  inst_table[instrument].tick_size  = 1;
  inst_table[instrument].lot_size   = 40_000;
  inst_table[instrument].max_lots   = 65_000;
  admin(make_inst_define(instrument, inst_table[instrument]));
  admin(make_state(instrument, StateContinuous));
  drain();

  // Sweep in continuous trading
  price = price_at(instrument, 20);
  submit(1, make_new_order(0, 0, instrument, SideBuy, OrdLimit, TifDay, price, Large));
  drain();
  submit(3, make_new_order(0, 0, instrument, SideBuy, OrdLimit, TifDay, price, Large));
  drain();
  first   = need_resting(1, instrument, 20);
  second  = need_resting(3, instrument, 20);
  fok_seq = links[0].next_seq;
  submit(0, make_new_order(0, 0, instrument, SideSell, OrdLimit, TifFok, price, Larger));
  drain();
  expected = '{
      record_of_kind(ResFill, first, price, Large, SideBuy),
      record_of_kind(ResFill, second, price, Larger - Large, SideBuy)
  };
  expect_records("fok sweep", journal_gseq(0, fok_seq, MsgNewOrder), expected);
  submit(7, make_new_order(0, 0, instrument, SideSell, OrdLimit, TifIoc, price, Large));
  drain();
  if (scoreboard.model.best_tick(instrument, SideBuy) >= 0)
    tb_error("level over 2^32: the sweep left buy orders in the model");

  // Uncross of two such levels, with a small sell at 20 so that tick 19
  // wins on imbalance
  admin(make_state(instrument, StateCall));
  admin(make_ref_price(instrument, price));
  drain();
  submit(1, make_new_order(0, 0, instrument, SideBuy, OrdLimit, TifDay, price, Large));
  drain();
  submit(3, make_new_order(0, 0, instrument, SideBuy, OrdLimit, TifDay, price, Large));
  drain();
  price = price_at(instrument, 19);
  submit(0, make_new_order(0, 0, instrument, SideSell, OrdLimit, TifDay, price, Large));
  drain();
  submit(7, make_new_order(0, 0, instrument, SideSell, OrdLimit, TifDay, price, Large));
  drain();
  submit(8, limit(instrument, SideSell, 20, 40_000));
  drain();
  first  = need_resting(1, instrument, 20);
  second = need_resting(3, instrument, 20);
  third  = need_resting(0, instrument, 19);
  fourth = need_resting(7, instrument, 19);

  publish_indicative();
  expect_records("indicative", last_indicative(instrument),
                 '{record_of_kind(ResIndicative, 0, price, Both)});

  admin(make_state(instrument, StateContinuous));
  drain();
  expected = '{
      record_of_kind(ResUncross, 0, price, Both),
      record_of_kind(ResAuctionFill, first, price, Large, SideBuy),
      record_of_kind(ResAuctionFill, second, price, Large, SideBuy),
      record_of_kind(ResAuctionFill, third, price, Large, SideSell),
      record_of_kind(ResAuctionFill, fourth, price, Large, SideSell),
      record_of_kind(ResState)
  };
  expect_records("uncross", last_state_change(instrument, StateContinuous), expected);
  void'(need_resting(8, instrument, 20));
  if (scoreboard.model.best_tick(instrument, SideBuy) >= 0)
    tb_error("level over 2^32: the uncross left buy orders in the model");
endtask

// ----------------------------------------------------------------------------
// Market orders at the band edge
// ----------------------------------------------------------------------------

// Last journal record of a message against its kind, reason and, unless
// negative, its quantity
function void expect_last_record(string what, int gseq, crl_res_kind_e kind, crl_reason_e reason,
                                 longint quantity = -1);
  foreach (scoreboard.journal_log[i]) begin
    crl_jrn_result_t last;
    if (int'(scoreboard.journal_log[i].gseq) != gseq) continue;
    if (scoreboard.journal_log[i].results.size() == 0) break;
    last = scoreboard.journal_log[i].results[$];
    if (last.tag != (JrnResultTag | 8'(kind)) || last.reason != reason ||
        (quantity >= 0 && last.quantity != 32'(quantity)))
      tb_error($sformatf(
               "%s (gseq %0d): last record %032h, expected kind %0h, reason %0h, quantity %0d",
               what,
               gseq,
               last,
               kind,
               reason,
               quantity
               ));
    return;
  end
  tb_error($sformatf("%s: gseq %0d not journaled or without records", what, gseq));
endfunction

// Journal records of a message without its last one, against a worked list
function void expect_records_but_last(string what, int gseq, crl_jrn_result_t expected[$]);
  tb_jrn_msg_t entry;
  if (!journal_entry(gseq, entry) || entry.results.size() == 0) begin
    tb_error($sformatf("%s: gseq %0d not journaled or without records", what, gseq));
    return;
  end
  if (entry.results[$].tag == (JrnResultTag | 8'(ResFill))) begin
    expect_records(what, gseq, expected);
    return;
  end
  expected.push_back(entry.results[$]);
  expect_records(what, gseq, expected);
endfunction

// Instrument 2 has a band of 4 ticks. The book is built around the
// reference at mid_tick, and the reference is then moved one tick away from
// the side to be swept, so that the last level of that side lies one tick
// past the band edge. Each market order sweeps up to and including the
// edge, and its remainder is cancelled there.
task test_market_band_edge();
  localparam int BandInst = 2;
  int          edge_tick;
  int unsigned seq;
  int          gseq;
  longint      near_id;
  longint      edge_first;
  longint      edge_second;
  longint      past_id;
  quiet_links();
  configure();

  if (inst_table[BandInst].band_ticks != 4)
    tb_error("band edge: instrument 2 is expected to have a band of 4 ticks");

  for (int run = 0; run < 2; run++) begin
    bit side;
    int sign;
    side = (run == 0) ? SideSell : SideBuy;
    sign = (run == 0) ? 1 : -1;

    // Resting side: 5 one tick in, 4 and 3 at the edge, 7 past it
    admin(make_ref_price(BandInst, price_at(BandInst, mid_tick)));
    drain();
    submit(1, limit(BandInst, side, mid_tick + sign, 5));
    drain();
    submit(7, limit(BandInst, side, mid_tick + 3 * sign, 4));
    drain();
    submit(9, limit(BandInst, side, mid_tick + 3 * sign, 3));
    drain();
    submit(11, limit(BandInst, side, mid_tick + 4 * sign, 7));
    drain();
    near_id     = need_resting(1, BandInst, mid_tick + sign);
    edge_first  = need_resting(7, BandInst, mid_tick + 3 * sign);
    edge_second = need_resting(9, BandInst, mid_tick + 3 * sign);
    past_id     = need_resting(11, BandInst, mid_tick + 4 * sign);

    // Reference one tick back puts the edge at mid_tick + 3 ticks
    admin(make_ref_price(BandInst, price_at(BandInst, mid_tick - sign)));
    drain();
    edge_tick = mid_tick + 3 * sign;
    seq  = links[0].next_seq;
    submit(0, make_new_order(0, 0, BandInst, !side, OrdMarket, (run == 0) ? TifIoc : TifDay, 0, 20));
    drain();
    gseq = journal_gseq(0, seq, MsgNewOrder);
    expect_records_but_last($sformatf("band edge %s", (run == 0) ? "buy" : "sell"), gseq, '{
                            record_of_kind(ResFill, near_id, price_at(BandInst, mid_tick + sign), 5,
                                           side),
                            record_of_kind(ResFill, edge_first, price_at(BandInst, edge_tick), 4, side),
                            record_of_kind(ResFill, edge_second, price_at(BandInst, edge_tick), 3, side)
                            });
    expect_last_record($sformatf("band edge %s", (run == 0) ? "buy" : "sell"), gseq, ResCancel,
                       RsnBandRemainder, 8);
    expect_model_order("band edge, order past the edge", past_id, 7, 0);

    // The order past the edge trades once the band moves over it, and a
    // market order that meets exactly what lies inside the band ends
    // without a remainder
    admin(make_ref_price(BandInst, price_at(BandInst, mid_tick)));
    drain();
    seq = links[0].next_seq;
    submit(0, make_new_order(0, 0, BandInst, !side, OrdMarket, TifIoc, 0, 7));
    drain();
    expect_records($sformatf("band edge %s, whole level", (run == 0) ? "buy" : "sell"),
                   journal_gseq(0, seq, MsgNewOrder), '{
                   record_of_kind(ResFill, past_id, price_at(BandInst, mid_tick + 4 * sign), 7, side)
                   });

    // A book that runs out inside the band does not stop at the edge
    submit(1, limit(BandInst, side, mid_tick + 2 * sign, 2));
    drain();
    near_id = need_resting(1, BandInst, mid_tick + 2 * sign);
    seq     = links[0].next_seq;
    submit(0, make_new_order(0, 0, BandInst, !side, OrdMarket, TifIoc, 0, 5));
    drain();
    gseq = journal_gseq(0, seq, MsgNewOrder);
    expect_records_but_last($sformatf("band edge %s, short book", (run == 0) ? "buy" : "sell"),
                            gseq, '{
                            record_of_kind(ResFill, near_id, price_at(BandInst, mid_tick + 2 * sign),
                                           2, side)
                            });
    expect_last_record($sformatf("band edge %s, short book", (run == 0) ? "buy" : "sell"), gseq,
                       ResCancel, RsnMarketRemainder, 3);
    if (scoreboard.model.best_tick(BandInst, side) >= 0)
      tb_error("band edge: the model keeps orders on the swept side");
  end

  // A modify is held to the band only when it moves the price or raises
  // the quantity. The order rests 2 ticks past the band after the
  // reference moves, so it can shrink in place but not grow.
  admin(make_ref_price(BandInst, price_at(BandInst, mid_tick)));
  drain();
  submit(1, limit(BandInst, SideBuy, mid_tick - 4, 6));
  drain();
  near_id = need_resting(1, BandInst, mid_tick - 4);
  admin(make_ref_price(BandInst, price_at(BandInst, mid_tick + 2)));
  drain();
  seq = links[1].next_seq;
  submit(1, make_modify(0, 0, BandInst, 32'(near_id), price_at(BandInst, mid_tick - 4), 8));
  drain();
  expect_last_record("band modify up", journal_gseq(1, seq, MsgModify), ResReject, RsnPriceBand);
  expect_model_order("band modify up", near_id, 6, 0);
  seq = links[1].next_seq;
  submit(1, make_modify(0, 0, BandInst, 32'(near_id), price_at(BandInst, mid_tick - 5), 6));
  drain();
  expect_last_record("band modify away", journal_gseq(1, seq, MsgModify), ResReject, RsnPriceBand);
  seq = links[1].next_seq;
  submit(1, make_modify(0, 0, BandInst, 32'(near_id), price_at(BandInst, mid_tick - 4), 4));
  drain();
  expect_model_order("band modify down", near_id, 4, 0);
  submit(1, make_cancel(0, 0, BandInst, 32'(near_id)));
  drain();

  // With the reference one tick inside the ladder end, the band edge lies
  // past the end, so the order stops at the end of the book
  for (int run = 0; run < 2; run++) begin
    bit side;
    int end_tick;
    int sign;
    side     = (run == 0) ? SideSell : SideBuy;
    end_tick = (run == 0) ? int'(cfg.NumTicks) - 1 : 0;
    sign     = (run == 0) ? 1 : -1;
    admin(make_ref_price(BandInst, price_at(BandInst, end_tick - sign)));
    drain();
    submit(1, limit(BandInst, side, end_tick - 2 * sign, 2));
    drain();
    submit(7, limit(BandInst, side, end_tick, 3));
    drain();
    near_id = need_resting(1, BandInst, end_tick - 2 * sign);
    past_id = need_resting(7, BandInst, end_tick);
    seq     = links[0].next_seq;
    submit(0, make_new_order(0, 0, BandInst, !side, OrdMarket, TifIoc, 0, 10));
    drain();
    gseq = journal_gseq(0, seq, MsgNewOrder);
    expect_records_but_last($sformatf("band past the ladder end, %s", (run == 0) ? "buy" : "sell"),
                            gseq, '{
                            record_of_kind(ResFill, near_id, price_at(BandInst, end_tick - 2 * sign),
                                           2, side),
                            record_of_kind(ResFill, past_id, price_at(BandInst, end_tick), 3, side)
                            });
    expect_last_record($sformatf("band past the ladder end, %s", (run == 0) ? "buy" : "sell"), gseq,
                       ResCancel, RsnMarketRemainder, 5);
  end
endtask

// ----------------------------------------------------------------------------
// Corner cases beyond the five directed ones
// ----------------------------------------------------------------------------

// Sells of 30 at 20, an iceberg of 50 showing 10 at 21 with a plain 15
// behind it, and 20 at 22. Up to tick 21, 95 is available of which 40 is
// hidden. An FOK of 96 is one over it, one of 95 uses it all, and one of 94
// stops one short, so the iceberg keeps 1.
task test_fok_short_iceberg();
  localparam int FokInst = 5;
  int              limit_price;
  int unsigned     seq;
  longint          low;
  longint          iceberg;
  longint          plain;
  crl_jrn_result_t expected   [$];
  quiet_links();
  configure();
  limit_price = price_at(FokInst, 21);

  for (int quantity = 96; quantity >= 94; quantity--) begin
    if (quantity != 95) begin
      submit(1, limit(FokInst, SideSell, 20, 30));
      drain();
      submit(3, make_new_order(0, 0, FokInst, SideSell, OrdIceberg, TifDay, limit_price, 50, 10));
      drain();
      submit(7, limit(FokInst, SideSell, 21, 15));
      drain();
      if (quantity == 96) begin
        submit(1, limit(FokInst, SideSell, 22, 20));
        drain();
      end
    end
    low     = need_resting(1, FokInst, 20);
    iceberg = need_resting(3, FokInst, 21);
    plain   = need_resting(7, FokInst, 21);
    seq     = links[0].next_seq;
    submit(0, make_new_order(0, 0, FokInst, SideBuy, OrdLimit, TifFok, limit_price, quantity));
    drain();
    if (quantity == 96) begin
      expect_last_record("FOK one over", journal_gseq(0, seq, MsgNewOrder), ResReject,
                         RsnFokUnfilled);
      expect_model_order("FOK one over, iceberg", iceberg, 10, 40);
      continue;
    end
    expected = '{
        record_of_kind(ResFill, low, price_at(FokInst, 20), 30, SideSell),
        record_of_kind(ResFill, iceberg, limit_price, 10, SideSell, 1),
        record_of_kind(ResFill, plain, limit_price, 15, SideSell),
        record_of_kind(ResFill, iceberg, limit_price, 10, SideSell, 1),
        record_of_kind(ResFill, iceberg, limit_price, 10, SideSell, 1),
        record_of_kind(ResFill, iceberg, limit_price, 10, SideSell, 1),
        record_of_kind(ResFill, iceberg, limit_price, quantity - 85, SideSell)
    };
    expect_records($sformatf("FOK of %0d", quantity), journal_gseq(0, seq, MsgNewOrder), expected);
    if (quantity == 94) expect_model_order("FOK one short, iceberg", iceberg, 1, 0);
    else if (find_resting(3, FokInst, 21) >= 0) tb_error("FOK exact: the iceberg still rests");
  end

  // Minimum quantity at the same edge, with the iceberg rebuilt
  submit(8, limit(FokInst, SideSell, 20, 29));
  submit(3, make_new_order(0, 0, FokInst, SideSell, OrdIceberg, TifDay, limit_price, 50, 10));
  drain();
  seq = links[0].next_seq;
  submit(0, make_new_order(0, 0, FokInst, SideBuy, OrdMinQty, TifIoc, limit_price, 100, 81));
  drain();
  expect_last_record("minimum quantity one over", journal_gseq(0, seq, MsgNewOrder), ResReject,
                     RsnMinQtyUnmet);
  seq = links[0].next_seq;
  submit(0, make_new_order(0, 0, FokInst, SideBuy, OrdMinQty, TifIoc, limit_price, 100, 80));
  drain();
  expect_last_record("minimum quantity exact", journal_gseq(0, seq, MsgNewOrder), ResCancel,
                     RsnIocRemainder, 20);
endtask

// A self-trade against an iceberg in the middle of a sweep, in every mode.
// Each instrument has 10 at 20 from another session, an own-group iceberg
// of 40 showing 10 at 21 and 10 at 22, and a buy of 60 at 22 from the
// other session of the group.
task test_stp_iceberg_modes();
  crl_stp_e        modes   [5];
  int              aggressor_quantity;
  int unsigned     seq;
  int              gseq;
  longint          low;
  longint          iceberg;
  longint          high;
  crl_jrn_result_t expected[$];
  quiet_links();
  configure();
  modes = '{StpCancelResting, StpCancelAggressor, StpCancelBoth, StpDecrement, StpDecrement};
  foreach (modes[m]) begin
    int instrument;
    instrument = 3 + m;
    submit(0, limit(instrument, SideSell, 20, 10));
    drain();
    submit(3, make_new_order(0, 0, instrument, SideSell, OrdIceberg, TifDay, price_at(
           instrument, 21), 40, 10));
    drain();
    submit(1, limit(instrument, SideSell, 22, 10));
    drain();
    low                = need_resting(0, instrument, 20);
    iceberg            = need_resting(3, instrument, 21);
    high               = need_resting(1, instrument, 22);
    aggressor_quantity = (m == 4) ? 25 : 60;
    seq                = links[2].next_seq;
    submit(2, limit(instrument, SideBuy, 22, aggressor_quantity, TifIoc, modes[m]));
    drain();
    gseq = journal_gseq(2, seq, MsgNewOrder);
    case (m)
      0: begin
        expected = '{
            record_of_kind(ResFill, low, price_at(instrument, 20), 10, SideSell),
            record_of_kind(ResCancel, iceberg, 0, 40),
            record_of_kind(ResFill, high, price_at(instrument, 22), 10, SideSell)
        };
        expect_records_but_last("self-trade cancel resting", gseq, expected);
        expect_last_record("self-trade cancel resting", gseq, ResCancel, RsnIocRemainder, 40);
      end
      1: begin
        expect_records_but_last("self-trade cancel aggressor", gseq, '{
                                record_of_kind(ResFill, low, price_at(instrument, 20), 10, SideSell)
                                });
        expect_last_record("self-trade cancel aggressor", gseq, ResCancel, RsnSelfTrade, 50);
        expect_model_order("self-trade cancel aggressor, iceberg", iceberg, 10, 30);
      end
      2: begin
        expected = '{
            record_of_kind(ResFill, low, price_at(instrument, 20), 10, SideSell),
            record_of_kind(ResCancel, iceberg, 0, 40)
        };
        expect_records_but_last("self-trade cancel both", gseq, expected);
        expect_last_record("self-trade cancel both", gseq, ResCancel, RsnSelfTrade, 50);
        expect_model_order("self-trade cancel both, far order", high, 10, 0);
      end
      3: begin
        expected = '{
            record_of_kind(ResFill, low, price_at(instrument, 20), 10, SideSell),
            record_of_kind(ResCancel, iceberg, 0, 40),
            record_of_kind(ResFill, high, price_at(instrument, 22), 10, SideSell)
        };
        expect_records("self-trade decrement through", gseq, expected);
      end
      default: begin
        expect_records_but_last("self-trade decrement into hidden", gseq, '{
                                record_of_kind(ResFill, low, price_at(instrument, 20), 10, SideSell)
                                });
        expect_last_record("self-trade decrement into hidden", gseq, ResReduce, RsnSelfTrade, 15);
        expect_model_order("self-trade decrement into hidden, iceberg", iceberg, 10, 15);
      end
    endcase
  end
endtask

// Sparse levels on both sides, one at each power-of-two distance from the
// window edge, so that the sweeps cross every word of the occupancy row.
// A limit buy at the top tick empties the sells and rests 2 there, and a
// market sell, which is limited to the ladder end without a band, then
// empties the buys.
task test_sweep_sparse_edge();
  localparam int SweepInst = 4;
  int          total;
  int          levels;
  int unsigned seq;
  quiet_links();
  configure();
  total  = 0;
  levels = 0;
  for (int distance = 1; distance <= int'(cfg.NumTicks) / 2; distance *= 2) begin
    submit(1 + 2 * (levels % 3), limit(SweepInst, SideSell, int'(cfg.NumTicks) - distance, 3));
    submit(1 + 2 * (levels % 3), limit(SweepInst, SideBuy, distance - 1, 3));
    total += 3;
    levels++;
  end
  drain();
  submit(0, limit(SweepInst, SideBuy, int'(cfg.NumTicks) - 1, total + 2));
  drain();
  if (scoreboard.model.best_tick(SweepInst, SideSell) >= 0)
    tb_error("sparse sweep: sells left in the model");
  if (find_resting(0, SweepInst, int'(cfg.NumTicks) - 1) < 0)
    tb_error("sparse sweep: the buy remainder does not rest at the top tick");
  seq = links[8].next_seq;
  submit(8, make_new_order(0, 0, SweepInst, SideSell, OrdMarket, TifIoc, 0, total + 5));
  drain();
  expect_last_record("sparse market sweep", journal_gseq(8, seq, MsgNewOrder), ResCancel,
                     RsnMarketRemainder, 3);
  if (scoreboard.model.best_tick(SweepInst, SideBuy) >= 0)
    tb_error("sparse sweep: buys left in the model");
endtask

// A sweep, a halt and two more messages on instrument 7 are in flight
// together while sweeps on three other instruments keep the pipeline full,
// so the sweep on 7 is not the reorder buffer head and parks. The halt
// must split the messages: every fill of the sweep sees the continuous
// state, the modify after the halt is refused and the cancel is allowed.
task test_halt_between_busy();
  localparam int HaltInst = 7;
  int unsigned     sweep_seq;
  int unsigned     modify_seq;
  int unsigned     cancel_seq;
  int              sweep;
  int              halt;
  int              modify;
  int              cancel;
  longint          resting;
  longint unsigned halt_sent;
  longint unsigned last_execute;
  int              events_before;
  tb_jrn_msg_t     entry;
  quiet_links();
  configure();
  for (int i = 0; i < 20; i++) begin
    for (int instrument = 3; instrument <= 5; instrument++)
      submit(session_off_port(0, i + instrument), limit(instrument, SideSell, 10 + i, 5), 0);
    submit(session_off_port(0, i), limit(HaltInst, SideSell, 10 + i, 5), 0);
  end
  submit(1, limit(HaltInst, SideBuy, 5, 10), 0);
  drain();
  resting = need_resting(1, HaltInst, 5);

  events_before = feed_event_cycle.size();
  for (int instrument = 3; instrument <= 5; instrument++)
    submit(0, limit(instrument, SideBuy, 29, 100), 0);
  sweep_seq = links[0].next_seq;
  submit(0, limit(HaltInst, SideBuy, 29, 100), 0);
  admin(make_state(HaltInst, StateHalted));
  halt_sent = cycle;

  // The control port stamps the halt a few cycles after the doorbell
  wait_cycles(8);
  modify_seq = links[1].next_seq;
  submit(1, make_modify(0, 0, HaltInst, 32'(resting), price_at(HaltInst, 6), 10), 0);
  cancel_seq = links[1].next_seq;
  submit(1, make_cancel(0, 0, HaltInst, 32'(resting)), 0);
  drain();

  sweep  = journal_gseq(0, sweep_seq, MsgNewOrder);
  modify = journal_gseq(1, modify_seq, MsgModify);
  cancel = journal_gseq(1, cancel_seq, MsgCancel);
  halt   = last_state_change(HaltInst, StateHalted);
  if (!(sweep >= 0 && sweep < halt && halt < modify && modify < cancel))
    tb_error($sformatf(
             "halt busy: not sequenced sweep, halt, modify, cancel: gseq %0d, %0d, %0d, %0d",
             sweep,
             halt,
             modify,
             cancel
             ));
  if (journal_entry(sweep, entry) && count_records(entry, ResFill) != 20)
    tb_error($sformatf("halt busy: the sweep has %0d fills, expected 20",
                       count_records(entry, ResFill)));

  // The halt was queued before the sweep's last fill reached the feed
  last_execute = 0;
  for (int i = events_before; i < feed_event_cycle.size(); i++)
  if (feed_type_at(i) == FeedExecute &&
        int'(scoreboard.feed_log[i-(feed_event_cycle.size()-scoreboard.feed_log.size())][31:16]) ==
        HaltInst)
    last_execute = feed_event_cycle[i];
  $display("halt busy: halt queued at cycle %0d, last execute of the sweep at cycle %0d", halt_sent,
           last_execute);
  if (last_execute <= halt_sent)
    tb_error("halt busy: the sweep had finished before the halt was queued");
  expect_first_reason("halt busy, modify", modify, RsnStateForbids);
  expect_last_record("halt busy, cancel", cancel, ResCancel, RsnRequested, 10);

  admin(make_state(HaltInst, StateContinuous));
  drain();
  submit(0, limit(HaltInst, SideBuy, 29, 5));
  drain();
endtask

// The pool is full. A cancel and a new order on another instrument are in
// flight together, the cancel first, so the order takes the returned slot.
// Then the order comes first and is refused for an empty pool, and an IOC
// that would fill a resting order is refused too, before matching.
task test_pool_in_flight();
  int unsigned seq[2];
  longint      first;
  longint      second;
  longint      crossed;
  quiet_links();
  configure();
  for (int i = 0; i < int'(cfg.NumOrders); i++) begin
    int session;
    session = traffic_sessions[i%traffic_sessions.size()];
    while (port_queue[links[session].port].size() > 6) @(tick);
    submit(session, limit(3 + i % 4, (i == 0) ? SideSell : SideBuy,
                          (i == 0) ? mid_tick + 2 : (i / 4) % (mid_tick - 4), 1), 0);
  end
  drain(600_000, "the pool to fill");
  crossed = need_resting(traffic_sessions[0], 3, mid_tick + 2);
  first   = need_resting(traffic_sessions[1], 4, 0);
  second  = need_resting(traffic_sessions[2], 5, 0);

  submit(traffic_sessions[1], make_cancel(0, 0, 4, 32'(first)), 0);
  wait_cycles(4);
  submit(0, limit(6, SideSell, mid_tick + 4, 1), 0);
  drain();
  if (find_resting(0, 6, mid_tick + 4) < 0)
    tb_error("pool in flight: the order behind the cancel did not take the returned slot");

  seq[0] = links[0].next_seq;
  submit(0, limit(6, SideSell, mid_tick + 5, 1), 0);
  wait_cycles(4);
  submit(traffic_sessions[2], make_cancel(0, 0, 5, 32'(second)), 0);
  drain();
  expect_first_reason("pool in flight, order ahead of the cancel",
                      journal_gseq(0, seq[0], MsgNewOrder), RsnPoolEmpty);

  // Pool full again, then an IOC against the resting sell
  submit(0, limit(6, SideSell, mid_tick + 5, 1), 0);
  drain();
  seq[1] = links[0].next_seq;
  submit(0, limit(3, SideBuy, mid_tick + 2, 1, TifIoc), 0);
  drain();
  expect_first_reason("pool in flight, crossing IOC", journal_gseq(0, seq[1], MsgNewOrder),
                      RsnPoolEmpty);
  expect_model_order("pool in flight, resting sell", crossed, 1, 0);
endtask

// ----------------------------------------------------------------------------
// Instrument definitions over resting and emptied books
// ----------------------------------------------------------------------------

// Definition with the base price raised by 500 and the tick size doubled,
// so that a price of the old ladder no longer means the same tick
function tb_inst_def_t moved_ladder(int instrument);
  tb_inst_def_t definition;
  definition            = inst_table[instrument];
  definition.base_price = definition.base_price + 500;
  definition.tick_size  = definition.tick_size * 2;
  return definition;
endfunction

function int last_definition(int instrument);
  for (int i = scoreboard.journal_log.size() - 1; i >= 0; i--)
  if (scoreboard.journal_log[i].frame.header.msg_type == MsgInstDefine &&
        int'(scoreboard.journal_log[i].frame.body[15:0]) == instrument)
    return int'(scoreboard.journal_log[i].gseq);
  return -1;
endfunction

// The last definition of the instrument, right behind the message at gseq
// behind unless that is negative, accepted or refused for its book
function void expect_definition(string what, int instrument, int behind, bit accepted);
  int gseq;
  gseq = last_definition(instrument);
  if (gseq < 0) begin
    tb_error($sformatf("%s: no definition of instrument %0d journaled", what, instrument));
    return;
  end
  if (behind >= 0 && gseq != behind + 1)
    tb_error($sformatf("%s: definition at gseq %0d, expected right behind gseq %0d", what, gseq,
                       behind));
  if (accepted) expect_last_record(what, gseq, ResAdminAck, RsnNone);
  else expect_first_reason(what, gseq, RsnBookNotEmpty);
endfunction

// Mailbox words written ahead, so that only the doorbell is left to ring
task stage_admin(crl_frame_t frame);
  logic [31:0] status;
  int          polls;
  frame.header.session = 16'(admin_session);
  polls                = 0;
  do begin
    read_reg("MAILBOX_CTRL", status);
    polls++;
    if (polls > 20000) $fatal(1, "APB: mailbox stays full");
  end while (status[1]);
  for (int word = 0; word < 8; word++) write_reg("MAILBOX_DATA0", frame[32*word+:32], 0, word);
  scoreboard.admin_sent(frame);
endtask

// Rings the staged doorbell once time has passed the stamp. With the skew
// window holding both, the definition is stamped a few ns above a message
// at that stamp and is released the same few cycles behind it.
task doorbell_after(logic [63:0] stamp);
  while (now_ns <= stamp + 64'd2) @(tick);
  write_reg("MAILBOX_CTRL", 32'h1);
endtask

// Release watch over one step, which must release exactly two messages
task watch_releases();
  start_release_watcher();
  release_log.delete();
  release_watch = 1'b1;
endtask

function int watched_gap(string what);
  release_watch = 1'b0;
  if (release_log.size() != 2) begin
    tb_error($sformatf("%s: %0d releases, expected the message and the definition", what,
                       release_log.size()));
    return -1;
  end
  $display("%s: definition released %0d cycles behind the message ahead", what,
           int'(release_log[1] - release_log[0]));
  return int'(release_log[1] - release_log[0]);
endfunction

// A message spends 34 cycles or more from release to its first report, so
// a definition released at most 16 cycles behind it finds it in flight
function void expect_in_flight(string what, int gap);
  if (gap < 0 || gap > 16)
    tb_error($sformatf("%s: definition released %0d cycles behind, not in flight together", what,
                       gap));
endfunction

// Sends the frame stamped a little ahead and the staged definition just
// above it, and checks that the two were in flight together
task send_with_definition(string what, int session, crl_frame_t frame, crl_frame_t definition);
  logic [63:0] stamp;
  stage_admin(definition);
  watch_releases();
  stamp = now_ns + 64'd200;
  submit_at(session, frame, stamp);
  doorbell_after(stamp);
  drain();
  expect_in_flight(what, watched_gap(what));
endtask

// Each case leaves orders of instrument 4 holding slots and then asks for a
// definition with a moved ladder, or a removal, which must be refused. The
// old ladder must then still trade, and once the book is swept the same
// definition is accepted.
task test_redefine_busy(string name);
  localparam int Inst = 4;
  tb_inst_def_t definition;
  longint       id;
  int           behind;
  int unsigned  seq;
  quiet_links();
  configure();
  definition = moved_ladder(Inst);
  behind     = -1;

  // Orders that hold slots
  case (name)
    "buy", "sell": begin
      submit(1, limit(Inst, (name == "buy") ? SideBuy : SideSell, 20, 10));
      drain();
    end
    "iceberg": begin
      // Two refills leave 5 visible and nothing hidden, all of it once hidden
      submit(1, make_new_order(0, 0, Inst, SideSell, OrdIceberg, TifDay, price_at(Inst, 20), 25,
                               10));
      drain();
      id = need_resting(1, Inst, 20);
      submit(0, limit(Inst, SideBuy, 20, 20, TifIoc));
      drain();
      expect_model_order("busy iceberg", id, 5, 0);
    end
    "pre_open": begin
      admin(make_state(Inst, StatePreOpen));
      drain();
      submit(1, limit(Inst, SideBuy, 20, 10));
      submit(7, limit(Inst, SideSell, 22, 10));
      drain();
    end
    "call": begin
      admin(make_state(Inst, StateCall));
      admin(make_ref_price(Inst, price_at(Inst, 21)));
      drain();
      submit(1, limit(Inst, SideBuy, 22, 10));
      submit(7, limit(Inst, SideSell, 20, 6));
      drain();
      if (!scoreboard.model.crossed(Inst)) tb_error("busy call: the book does not cross");
    end
    "halted", "closed": begin
      submit(1, limit(Inst, SideBuy, 20, 10));
      submit(7, limit(Inst, SideSell, 24, 10));
      drain();
      admin(make_state(Inst, (name == "halted") ? StateHalted : StateClosed));
      drain();
    end
    "removal": begin
      submit(1, limit(Inst, SideBuy, 20, 10));
      submit(7, limit(Inst, SideSell, 24, 10));
      drain();
      definition.defined = 1'b0;
    end
    "behind": ;
    default: $fatal(1, "top_redefine_busy: unknown case %s", name);
  endcase

  // A zero tick size is refused first, as a bad field
  if (name != "behind") begin
    tb_inst_def_t zero_tick;
    zero_tick           = definition;
    zero_tick.defined   = 1'b1;
    zero_tick.tick_size = 0;
    admin(make_inst_define(Inst, zero_tick));
    drain();
    expect_first_reason($sformatf("busy %s, zero tick", name), last_definition(Inst), RsnBadField);
  end

  // Definition, or an order that rests and the definition right behind it
  if (name == "behind") begin
    seq = links[1].next_seq;
    send_with_definition("busy behind", 1, limit(Inst, SideBuy, 20, 10),
                         make_inst_define(Inst, definition));
    behind = journal_gseq(1, seq, MsgNewOrder);
  end else begin
    admin(make_inst_define(Inst, definition));
    drain();
  end
  expect_definition($sformatf("busy %s", name), Inst, behind, 1'b0);

  // The old ladder still trades, and the swept book takes the definition
  admin(make_state(Inst, StateContinuous));
  drain();
  submit(0, limit(Inst, SideBuy, int'(cfg.NumTicks) - 1, 100, TifIoc));
  submit(8, limit(Inst, SideSell, 0, 100, TifIoc));
  drain();
  if (scoreboard.model.best_tick(Inst, SideBuy) >= 0 ||
      scoreboard.model.best_tick(Inst, SideSell) >= 0)
    tb_error($sformatf("busy %s: the sweeps left orders in the model", name));
  admin(make_inst_define(Inst, definition));
  drain();
  expect_definition($sformatf("busy %s, swept", name), Inst, -1, 1'b1);
endtask

// After the new definition: closed, no reference, and two orders that
// cross on the new ladder in continuous trading
task trade_moved_ladder(string what, int instrument);
  tb_inst_def_t definition;
  int unsigned  seq;
  definition             = moved_ladder(instrument);
  inst_table[instrument] = definition;
  if (scoreboard.model.inst_state[instrument] != StateClosed ||
      scoreboard.model.ref_valid[instrument])
    tb_error($sformatf("%s: the model keeps state %0d and reference %0b", what,
                       scoreboard.model.inst_state[instrument],
                       scoreboard.model.ref_valid[instrument]));
  admin(make_state(instrument, StateContinuous));
  drain();
  submit(1, limit(instrument, SideSell, 30, 6));
  drain();
  seq = links[0].next_seq;
  submit(0, limit(instrument, SideBuy, 31, 4));
  drain();
  expect_records($sformatf("%s, fill", what), journal_gseq(0, seq, MsgNewOrder),
                 '{record_of_kind(ResFill, need_resting(1, instrument, 30),
                                  price_at(instrument, 30), 4, SideSell)});
endtask

// The last order of an instrument leaves its book by a cancel, a fill, an
// uncross, a session mass cancel and cancel-on-disconnect, each on its own
// instrument, and a definition sequenced right behind is accepted. Each
// definition is in flight with the message ahead, except behind the
// uncross, which is a mailbox frame too.
task test_redefine_emptied();
  localparam int Session = 10;
  logic        [63:0] stamp;
  longint             id;
  int unsigned        seq;
  quiet_links();
  configure();

  // Cancel
  submit(0, limit(3, SideBuy, 20, 10));
  drain();
  id  = need_resting(0, 3, 20);
  seq = links[0].next_seq;
  send_with_definition("emptied by a cancel", 0, make_cancel(0, 0, 3, 32'(id)),
                       make_inst_define(3, moved_ladder(3)));
  expect_definition("emptied by a cancel", 3, journal_gseq(0, seq, MsgCancel), 1'b1);
  trade_moved_ladder("emptied by a cancel", 3);

  // Fill of the last resting orders by an IOC that is used up
  submit(1, limit(4, SideSell, 20, 10));
  submit(1, make_new_order(0, 0, 4, SideSell, OrdIceberg, TifDay, price_at(4, 21), 9, 3));
  drain();
  seq = links[0].next_seq;
  send_with_definition("emptied by a fill", 0, limit(4, SideBuy, 21, 19, TifIoc),
                       make_inst_define(4, moved_ladder(4)));
  expect_definition("emptied by a fill", 4, journal_gseq(0, seq, MsgNewOrder), 1'b1);
  trade_moved_ladder("emptied by a fill", 4);

  // Uncross that fills all 13 orders on leaving call, at tick 21
  admin(make_state(5, StateCall));
  admin(make_ref_price(5, price_at(5, 21)));
  drain();
  for (int i = 0; i < 6; i++) begin
    submit(0, limit(5, SideBuy, 22 + i / 2, 5));
    submit(1, limit(5, SideSell, (i < 3) ? 19 : 21, 3));
  end
  submit(7, make_new_order(0, 0, 5, SideSell, OrdIceberg, TifDay, price_at(5, 20), 12, 4));
  drain();
  watch_releases();
  admin(make_state(5, StateContinuous));
  admin(make_inst_define(5, moved_ladder(5)));
  drain();
  void'(watched_gap("emptied by an uncross"));
  expect_definition("emptied by an uncross", 5, last_state_change(5, StateContinuous), 1'b1);
  trade_moved_ladder("emptied by an uncross", 5);

  // Session mass cancel
  submit(7, limit(6, SideBuy, 18, 10));
  submit(7, limit(6, SideSell, 24, 10));
  drain();
  seq = links[7].next_seq;
  send_with_definition("emptied by a session mass cancel", 7, make_mass_cancel(0, 0, 6),
                       make_inst_define(6, moved_ladder(6)));
  expect_definition("emptied by a session mass cancel", 6, journal_gseq(7, seq, MsgMassCancel),
                    1'b1);
  trade_moved_ladder("emptied by a session mass cancel", 6);

  // Cancel-on-disconnect of the only session with orders. Its mass cancel
  // takes the stamp of the port's last heartbeat, which is set ahead.
  submit(Session, limit(7, SideBuy, 18, 10));
  submit(Session, limit(7, SideSell, 24, 10));
  drain();
  stage_admin(make_inst_define(7, moved_ladder(7)));
  watch_releases();
  stamp = now_ns + 64'd400;
  heartbeat_at(links[Session].port, stamp);
  wait_cycles(40);
  scoreboard.disconnect_expected[links[Session].port] = 1'b1;
  write_reg("COD_REQUEST", 32'(Session));
  doorbell_after(stamp);
  drain();
  scoreboard.disconnect_expected[links[Session].port] = 1'b0;
  expect_in_flight("emptied by cancel-on-disconnect", watched_gap(
                   "emptied by cancel-on-disconnect"));
  expect_definition("emptied by cancel-on-disconnect", 7, journal_gseq(Session, 0, MsgMassCancel),
                    1'b1);
  trade_moved_ladder("emptied by cancel-on-disconnect", 7);
endtask

// A definition with a new base price and tick size after trading on the
// old ladder. The instrument is closed without a reference, and orders on
// the new ladder rest in pre-open and match in continuous trading.
task test_redefine_new_ladder();
  localparam int Inst = 4;
  int unsigned     seq  [3];
  int              new_base;
  longint          iceberg;
  crl_jrn_result_t fills[$];
  quiet_links();
  configure();

  // Trading on the old ladder
  admin(make_ref_price(Inst, price_at(Inst, 30)));
  submit(1, limit(Inst, SideSell, 30, 10));
  submit(7, limit(Inst, SideSell, 31, 10));
  submit(1, limit(Inst, SideBuy, 26, 10));
  drain();
  submit(0, limit(Inst, SideBuy, 31, 15, TifIoc));
  drain();
  admin(make_admin_mass(Inst));
  drain();

  // New ladder
  inst_table[Inst].base_price = 7300;
  inst_table[Inst].tick_size  = 20;
  new_base                    = inst_table[Inst].base_price;
  admin(make_inst_define(Inst, inst_table[Inst]));
  drain();
  expect_definition("new ladder", Inst, -1, 1'b1);
  if (scoreboard.model.inst_state[Inst] != StateClosed || scoreboard.model.ref_valid[Inst] ||
      scoreboard.model.traded[Inst])
    tb_error("new ladder: the model keeps its state, reference or last trade");

  // Closed until opened, and prices checked on the new ladder
  seq[0] = links[0].next_seq;
  submit(0, limit(Inst, SideBuy, 10, 5));
  drain();
  expect_first_reason("new ladder, closed", journal_gseq(0, seq[0], MsgNewOrder),
                      RsnStateForbids);
  admin(make_state(Inst, StatePreOpen));
  drain();
  seq[1] = links[0].next_seq;
  submit(0, make_new_order(0, 0, Inst, SideBuy, OrdLimit, TifDay, new_base + 5, 5));
  seq[2] = links[0].next_seq;
  submit(0, make_new_order(0, 0, Inst, SideBuy, OrdLimit, TifDay, new_base - 20, 5));
  drain();
  expect_first_reason("new ladder, off tick", journal_gseq(0, seq[1], MsgNewOrder), RsnOffTick);
  expect_first_reason("new ladder, below base", journal_gseq(0, seq[2], MsgNewOrder),
                      RsnOutsideLadder);

  // Book in pre-open, then matching
  submit(1, limit(Inst, SideSell, 12, 8));
  submit(7, limit(Inst, SideSell, int'(cfg.NumTicks) - 1, 3));
  if (cfg.EnIceberg)
    submit(8, make_new_order(0, 0, Inst, SideSell, OrdIceberg, TifDay, price_at(Inst, 13), 12, 4));
  else submit(8, limit(Inst, SideSell, 13, 12));
  submit(0, limit(Inst, SideBuy, 10, 6));
  submit(0, limit(Inst, SideBuy, 0, 2));
  drain();
  iceberg = need_resting(8, Inst, 13);
  admin(make_state(Inst, StateContinuous));
  admin(make_ref_price(Inst, price_at(Inst, 12)));
  drain();
  seq[0] = links[9].next_seq;
  submit(9, limit(Inst, SideBuy, 13, 14));
  fills.push_back(record_of_kind(ResFill, need_resting(1, Inst, 12), price_at(Inst, 12), 8,
                                 SideSell));
  if (cfg.EnIceberg) begin
    fills.push_back(record_of_kind(ResFill, iceberg, price_at(Inst, 13), 4, SideSell, 1'b1));
    fills.push_back(record_of_kind(ResFill, iceberg, price_at(Inst, 13), 2, SideSell));
  end else begin
    fills.push_back(record_of_kind(ResFill, iceberg, price_at(Inst, 13), 6, SideSell));
  end
  drain();
  expect_records("new ladder, sweep", journal_gseq(9, seq[0], MsgNewOrder), fills);
  seq[1] = links[9].next_seq;
  submit(9, limit(Inst, SideSell, 0, 20, TifIoc));
  drain();
  if (scoreboard.model.best_tick(Inst, SideBuy) >= 0)
    tb_error("new ladder: the sell IOC left bids in the model");
  if (scoreboard.model.best_tick(Inst, SideSell) != 13 ||
      find_resting(7, Inst, int'(cfg.NumTicks) - 1) < 0)
    tb_error("new ladder: the asks at ticks 13 and the ladder end are not left in the model");
endtask

// ----------------------------------------------------------------------------
// Auction at the minimum range
// ----------------------------------------------------------------------------

// Indicative of the instrument against the model's uncross on its book
task expect_indicative(string what, int instrument);
  int     tick;
  int     price;
  longint volume;
  model_uncross(instrument, tick, price, volume);
  publish_indicative();
  expect_records(what, last_indicative(instrument),
                 '{record_of_kind(ResIndicative, 0, price, volume)});
endtask

// Rounds of call on instrument 0, each leaving call for another state. The
// crossed book reaches both ends of the ladder, so the scan runs over every
// tick, and icebergs are in it where the build has them.
task test_min_auction();
  localparam int Inst = 0;
  crl_trade_state_e exits   [4] = '{StateContinuous, StatePreOpen, StateHalted, StateClosed};
  int               makers  [6] = '{1, 7, 8, 9, 11, 12};
  int               last_tick;
  int               indicatives;
  if (!cfg.EnAuction) $fatal(1, "top_min_auction needs the auction feature");
  last_tick = int'(cfg.NumTicks) - 1;
  configure();

  foreach (exits[round]) begin
    int          tick;
    int          price;
    longint      volume;
    int          seen_price;
    longint      seen_volume;
    longint      cancelled;
    longint      moved;
    tb_jrn_msg_t entry;
    admin(make_state(Inst, StateCall));
    admin(make_ref_price(Inst, price_at(Inst, rng.range(20, 40))));
    drain();

    // Crossed book from one ladder end to the other
    submit(0, limit(Inst, SideBuy, last_tick, rng.range(1, 6)));
    submit(1, limit(Inst, SideSell, 0, rng.range(1, 6)));
    submit(7, limit(Inst, SideBuy, 26, 4));
    submit(8, limit(Inst, SideSell, 38, 4));
    for (int i = 0; i < 16; i++) begin
      int session;
      bit side;
      int quantity;
      session  = makers[rng.below(6)];
      side     = i % 2;
      quantity = rng.range(1, 12);
      tick     = (side == SideBuy) ? rng.range(24, 44) : rng.range(20, 40);
      if (cfg.EnIceberg && i % 4 == 3)
        submit(session, make_new_order(0, 0, Inst, side, OrdIceberg, TifDay, price_at(Inst, tick),
                                       quantity * 3, quantity));
      else submit(session, limit(Inst, side, tick, quantity));
    end
    drain();
    if (!scoreboard.model.crossed(Inst))
      tb_error($sformatf("min auction: round %0d book does not cross", round));
    expect_indicative($sformatf("min auction round %0d, indicative", round), Inst);

    // Changes in call with the indicative timer running: a cancel, a sell
    // moved below the bids, a new bid
    cancelled = need_resting(7, Inst, 26);
    moved     = need_resting(8, Inst, 38);
    write_reg("INDICATIVE", 60);
    submit(7, make_cancel(0, 0, Inst, 32'(cancelled)));
    submit(8, make_modify(0, 0, Inst, 32'(moved), price_at(Inst, 22), 9));
    submit(9, limit(Inst, SideBuy, 41, 7));
    drain();
    expect_indicative($sformatf("min auction round %0d, indicative after changes", round), Inst);

    // Uncross on leaving call
    model_uncross(Inst, tick, price, volume);
    admin(make_state(Inst, exits[round]));
    drain();
    if (!journal_entry(last_state_change(Inst, exits[round]), entry) ||
        !uncross_summary(entry, seen_price, seen_volume))
      tb_error($sformatf("min auction: round %0d has no ResUncross", round));
    else if (seen_price != price || seen_volume != volume)
      tb_error($sformatf("min auction: round %0d uncross at %0d for %0d, model %0d for %0d",
                         round, seen_price, seen_volume, price, volume));
    else
      $display("min auction: round %0d uncross at tick %0d for %0d in %0d scan steps, then %0s",
               round, tick, volume, count_records(entry, ResStep), exits[round].name());
    if (count_records(entry, ResStep) == 0)
      tb_error($sformatf("min auction: round %0d uncross ran no scan step", round));
    if (scoreboard.model.crossed(Inst))
      tb_error($sformatf("min auction: round %0d left a crossed book", round));

    admin(make_admin_mass(Inst));
    drain();
  end
  admin(make_state(Inst, StateContinuous));
  drain();

  indicatives = 0;
  foreach (scoreboard.journal_log[i])
    if (scoreboard.journal_log[i].frame.header.msg_type == MsgIndicative) indicatives++;
  $display("min auction: %0d indicatives journaled", indicatives);
  if (indicatives < 2 * $size(exits))
    tb_error($sformatf("min auction: %0d indicatives journaled over %0d rounds", indicatives,
                       $size(exits)));
endtask
