// ============================================================================
// crl_tb_scoreboard.svh
// Ring parser and output scoreboard
// ============================================================================

// ----------------------------------------------------------------------------
// Ring parser
// ----------------------------------------------------------------------------

typedef class crl_tb_scoreboard;

class crl_tb_ring;

  localparam int unsigned UnitBytes = 16;
  localparam int unsigned PageBytes = 4096;

  crl_tb_scoreboard         scoreboard;
  longint unsigned          ring_size;
  longint unsigned          position;
  bit               [127:0] ring_units[longint unsigned];
  longint unsigned          unit_cycle[longint unsigned];
  longint unsigned          next_gseq;
  bit                       have_gseq;
  bit                       in_message;
  tb_jrn_msg_t              current;
  longint unsigned          consumed_units;
  bit               [127:0] log                          [$];
  bit                       unreleased[longint unsigned];
  longint unsigned          host_pointer;

  function new(crl_tb_scoreboard owner);
    scoreboard = owner;
    ring_size  = 65536;
    reset();
  endfunction

  function void reset();
    ring_units.delete();
    unit_cycle.delete();
    position       = 0;
    have_gseq      = 1'b0;
    in_message     = 1'b0;
    consumed_units = 0;
    log.delete();
    unreleased.delete();
    host_pointer = 0;
  endfunction

  // Units the host has read stay owned by the host until its read pointer
  // register moves past them
  function void host_pointer_written(longint unsigned pointer);
    while (host_pointer != pointer) begin
      unreleased.delete(host_pointer / UnitBytes);
      host_pointer += UnitBytes;
      if (host_pointer >= ring_size) host_pointer = 0;
    end
  endfunction

  // A committed unit; a unit the host has not read yet must not change
  function void write_unit(longint unsigned offset, bit [127:0] data, longint unsigned when);
    longint unsigned index;
    if (offset >= ring_size || offset % UnitBytes != 0) begin
      tb_error($sformatf("journal write at ring offset %0h outside the ring", offset));
      return;
    end
    index = offset / UnitBytes;
    if (unreleased.exists(index))
      tb_error($sformatf(
               "journal wrote ring offset %0h before the host read pointer passed it", offset));
    if (ring_units.exists(index) && ring_units[index] != data)
      tb_error($sformatf("journal overwrote unread ring offset %0h", offset));
    ring_units[index] = data;
    unit_cycle[index] = when;
    parse();
  endfunction

  function bit ready(longint unsigned count);
    for (longint unsigned i = 0; i < count; i++)
    if (!ring_units.exists(position / UnitBytes + i)) return 1'b0;
    return 1'b1;
  endfunction

  function void consume(longint unsigned count, output bit [255:0] data,
                        output longint unsigned when);
    data = '0;
    when = 0;
    for (longint unsigned i = 0; i < count; i++) begin
      longint unsigned index;
      index = position / UnitBytes + i;
      data[128*i+:128] = ring_units[index];
      if (unit_cycle[index] > when) when = unit_cycle[index];
      log.push_back(ring_units[index]);
      unreleased[index] = 1'b1;
      ring_units.delete(index);
      unit_cycle.delete(index);
    end
    consumed_units += count;
    position += count * UnitBytes;
    if (position >= ring_size) position = 0;
  endfunction

  function void parse();
    forever begin
      bit              [  7:0] tag;
      bit              [255:0] data;
      longint unsigned         when;
      if (!ready(1)) return;
      tag = ring_units[position/UnitBytes][7:0];

      // Header records, which may fall between the results of one message,
      // and the short pad at a page end
      if (tag == JrnHeaderTag) begin
        crl_jrn_header_t header;
        if (position % PageBytes == PageBytes - UnitBytes) begin
          consume(1, data, when);
          continue;
        end
        if (!ready(2)) return;
        consume(2, data, when);
        header = data;

        // Header time is time_i at writing, which no two runs share
        log[log.size()-1][127:64] = '0;
        if (have_gseq && header.gseq != next_gseq)
          tb_error($sformatf("journal: header gseq %0d, expected %0d", header.gseq, next_gseq));
        next_gseq = header.gseq;
        have_gseq = 1'b1;
        continue;
      end

      if (position % PageBytes == 0)
        tb_error($sformatf("journal: page at offset %0h does not start with a header", position));

      // Result records
      if (tag[7]) begin
        crl_jrn_result_t result;
        consume(1, data, when);
        result = data[127:0];
        if (!in_message) begin
          tb_error($sformatf("journal: result record %0h outside a message", result));
          continue;
        end
        current.results.push_back(result);
        current.commit_cycle.push_back(when);
        if (result.flags[7]) begin
          in_message = 1'b0;
          scoreboard.journal_message(current);
        end
        continue;
      end

      // Input records
      if (!ready(2)) return;
      consume(2, data, when);
      if (in_message) tb_error("journal: input record before the previous message ended");
      if (!have_gseq) tb_error("journal: input record before any header record");
      current.gseq  = next_gseq;
      current.frame = data;
      current.results.delete();
      current.commit_cycle.delete();
      current.commit_cycle.push_back(when);
      next_gseq++;
      in_message = 1'b1;
    end
  endfunction

endclass

// ----------------------------------------------------------------------------
// Scoreboard
// ----------------------------------------------------------------------------

class crl_tb_scoreboard;

  crl_cfg_t                cfg;
  crl_tb_model             model;
  crl_tb_book              book;
  crl_tb_ring              ring;

  // Expectations from the gateways and the mailbox
  tb_sent_t                sequenced                       [ $];
  tb_sent_t                ingress_rejects                 [ $];
  crl_frame_t              admin                           [ $];

  // Outputs
  tb_exp_report_t          expected_reports                [ $];
  tb_obs_report_t          observed_reports                [ $];
  int unsigned             expected_port                   [ $];
  int unsigned             observed_port                   [ $];
  tb_exp_feed_t            expected_feed                   [ $];
  tb_obs_feed_t            observed_feed                   [ $];
  int unsigned             feed_channel_seq[int];
  logic            [ 31:0] feed_channel_upper[int];

  // Run state
  bit                      port_failed                     [];
  bit                      disconnect_expected             [];
  bit                      durable;
  longint unsigned         last_gseq;
  logic            [ 63:0] last_timestamp;
  int unsigned             last_rank;
  int unsigned             last_port;
  bit                      have_last;
  bit                      from_mailbox;
  int unsigned             messages;
  int unsigned             matched_reports;
  int unsigned             matched_feed;
  int unsigned             matched_time;
  int unsigned             journal_results                 [ $];

  // Logs for the determinism comparison
  bit              [263:0] report_log                      [ $];
  bit              [263:0] feed_log                        [ $];
  logic            [ 63:0] feed_time_log                   [ $];

  // Hook for tests that watch the sequenced stream
  tb_jrn_msg_t             journal_log                     [ $];
  bit                      keep_journal;

  // Per-order quantities from the reports the engine sent
  crl_frame_t              requests[longint unsigned];
  tb_sent_report_t         sent_reports                    [ $];
  tb_ledger_t              ledger[longint unsigned];
  bit                      ledger_gap[int];
  longint unsigned         report_serial;
  longint                  engine_hidden[longint unsigned];
  int unsigned             engine_orders;
  int unsigned             ledger_orders;

  // Expected counters
  longint unsigned         count_accept                    [];
  longint unsigned         count_reject                    [];
  longint unsigned         count_reason[int];
  longint unsigned         count_duplicate;
  longint unsigned         count_throttled;
  longint unsigned         count_heartbeat;
  longint unsigned         count_late;
  longint unsigned         count_front_reject;
  longint unsigned         count_fill;
  longint unsigned         count_feed;
  longint unsigned         report_drops;

  // Port history for the disconnect checks, by receipt time in ns
  typedef struct {
    logic [63:0] time_ns;
    logic [63:0] stamp;
    bit          accepted;
    int unsigned frame;
  } tb_port_item_t;

  typedef struct {
    logic [63:0] time_ns;
    int unsigned value;
  } tb_reg_change_t;

  logic            [ 63:0] now_time;
  tb_port_item_t           port_log                        [][$];
  int unsigned             port_frames                     [];
  int unsigned             port_released                   [];
  logic            [ 63:0] port_clear_time                 [];
  tb_reg_change_t          idle_bound_log                  [ $];
  tb_reg_change_t          skew_log                        [ $];
  tb_reg_change_t          cod_log                         [ $];
  logic            [ 63:0] disconnect_entry[int];
  int unsigned             disconnects_checked;


  function new(crl_cfg_t configuration);
    cfg = configuration;
    model = new(cfg);
    book = new(model);
    ring = new(this);
    port_failed = new[cfg.NumPorts];
    disconnect_expected = new[cfg.NumPorts];
    count_accept = new[cfg.NumPorts];
    count_reject = new[cfg.NumPorts];
    port_log = new[cfg.NumPorts];
    port_frames = new[cfg.NumPorts];
    port_released = new[cfg.NumPorts];
    port_clear_time = new[cfg.NumPorts];
    book.owner = this;
    now_time = '0;
    reset();
    engine_reset();
  endfunction

  // Everything in flight at a reset is lost
  function void reset();
    model.reset();
    book.reset();
    ring.reset();
    sequenced.delete();
    ingress_rejects.delete();
    admin.delete();
    expected_reports.delete();
    observed_reports.delete();
    expected_port.delete();
    observed_port.delete();
    expected_feed.delete();
    observed_feed.delete();
    feed_channel_seq.delete();
    feed_channel_upper.delete();
    foreach (port_failed[i]) port_failed[i] = 1'b0;
    foreach (disconnect_expected[i]) disconnect_expected[i] = 1'b0;
    have_last       = 1'b0;
    last_gseq       = 0;
    messages        = 0;
    matched_reports = 0;
    matched_feed    = 0;
    matched_time    = 0;
    report_log.delete();
    feed_log.delete();
    feed_time_log.delete();
    journal_log.delete();
    requests.delete();
    sent_reports.delete();
    ledger.delete();
    ledger_gap.delete();
    engine_hidden.delete();
    report_serial = 0;
    foreach (count_accept[i]) count_accept[i] = 0;
    foreach (count_reject[i]) count_reject[i] = 0;
    count_reason.delete();
    count_duplicate    = 0;
    count_throttled    = 0;
    count_heartbeat    = 0;
    count_late         = 0;
    count_front_reject = 0;
    count_fill         = 0;
    count_feed         = 0;
    report_drops       = 0;
    disconnects_checked = 0;
    forget_ports();
  endfunction

  // Ports lose their history at a reset of the engine, and the registers
  // return to their reset values
  function void engine_reset();
    forget_ports();
    idle_bound_log.delete();
    skew_log.delete();
    cod_log.delete();
    idle_bound_log.push_back('{time_ns: now_time, value: 0});
    skew_log.push_back('{time_ns: now_time, value: 0});
    foreach (port_clear_time[i]) port_clear_time[i] = now_time;
    report_drops = 0;
  endfunction

  function void forget_ports();
    foreach (port_log[i]) port_log[i].delete();
    foreach (port_frames[i]) port_frames[i] = 0;
    foreach (port_released[i]) port_released[i] = 0;
    disconnect_entry.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Inputs from the gateway and mailbox models
  // --------------------------------------------------------------------------

  function void frame_sent(tb_sent_t sent);
    count_frame(sent);
    log_receipt(sent);
    if (sent.port < cfg.NumPorts && port_failed[sent.port] && sent.expectation == ExpSilent &&
        reject_reported(sent))
      report_drops++;
    if (sent.frame.header.msg_type == MsgSessionDown && sent.expectation == ExpSequenced)
      sent.frame = disconnect_frame(sent.frame);
    case (sent.expectation)
      ExpSequenced: sequenced.push_back(sent);
      ExpRejected: ingress_rejects.push_back(sent);
      default: ;
    endcase
  endfunction

  // A session-down is sequenced as the session's mass cancel when it has
  // cancel-on-disconnect, and as itself otherwise, at the frame's timestamp
  function crl_frame_t disconnect_frame(crl_frame_t frame);
    int session;
    session                  = int'(frame.header.session);
    frame.header.session_seq = 0;
    frame.body               = '0;
    if (session < int'(cfg.NumSessions) && model.session_def[session].cancel_on_disconnect) begin
      frame.header.msg_type = MsgMassCancel;
      frame.body            = 128'(AllInstruments);
    end else begin
      frame.header.msg_type = MsgSessionDown;
    end
    return frame;
  endfunction

  // Silent frames are heartbeats, duplicates, or rejects that send no
  // report because the session is out of range
  function void count_frame(tb_sent_t sent);
    if (sent.port >= cfg.NumPorts) return;
    case (sent.expectation)
      ExpSequenced: count_accept[sent.port]++;
      ExpRejected: begin
        count_reject[sent.port]++;
        if (!count_reason.exists(int'(sent.reason))) count_reason[int'(sent.reason)] = 0;
        count_reason[int'(sent.reason)]++;
        if (sent.reason == RsnThrottled) count_throttled++;
      end
      default: begin
        if (sent.frame.header.msg_type == MsgHeartbeat && sent.reason == RsnNone) begin
          count_heartbeat++;
        end else if (sent.reason != RsnNone) begin
          count_reject[sent.port]++;
          if (!count_reason.exists(int'(sent.reason))) count_reason[int'(sent.reason)] = 0;
          count_reason[int'(sent.reason)]++;
        end else begin
          count_duplicate++;
        end
      end
    endcase
  endfunction

  // Every frame counts as received for the idle bound, and frames and
  // heartbeats that pass the timestamp checks set the disconnect stamp
  function void log_receipt(tb_sent_t sent);
    tb_port_item_t item;
    if (sent.port >= cfg.NumPorts) return;
    if (sent.expectation == ExpSequenced) port_frames[sent.port]++;
    item.time_ns  = now_time;
    item.stamp    = sent.frame.timestamp;
    item.accepted = sent.expectation == ExpSequenced ||
                    (sent.expectation == ExpSilent && sent.reason == RsnNone &&
                     sent.frame.header.msg_type == MsgHeartbeat);
    item.frame    = port_frames[sent.port];
    port_log[sent.port].push_back(item);
  endfunction

  // Ingress rejects that send a report when the port is in service
  function bit reject_reported(tb_sent_t sent);
    if (sent.frame.header.msg_type == MsgHeartbeat) return 1'b0;
    if (sent.reason inside {RsnNone, RsnUnknownSession}) return 1'b0;
    return !(sent.reason == RsnMalformed && sent.frame.header.session >= cfg.NumSessions);
  endfunction

  function void admin_sent(crl_frame_t frame);
    admin.push_back(frame);
  endfunction

  // --------------------------------------------------------------------------
  // Register accesses seen on the APB port
  // --------------------------------------------------------------------------

  // A completed access without PSLVERR, at the edge that ends it
  function void register_access(bit write, logic [15:0] address, logic [31:0] data);
    case (address)
      RegIdleBound: if (write) idle_bound_log.push_back('{time_ns: now_time, value: data});
      RegSkew:
      if (write) skew_log.push_back('{time_ns: now_time, value: (data > 10_000) ? 10_000 : data});
      RegCodRequest: if (write) cod_log.push_back('{time_ns: now_time, value: 32'(data[15:0])});

      // A port that reads as in service, or is returned to it, fails later
      RegPortFailed: begin
        for (int port = 0; port < int'(cfg.NumPorts); port++)
        if (data[port] == write) port_clear_time[port] = now_time;
      end
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Sequenced stream checks
  // --------------------------------------------------------------------------

  function bit same_request(crl_frame_t seen, crl_frame_t sent);
    return seen.header.msg_type == sent.header.msg_type &&
           seen.header.session == sent.header.session &&
           seen.header.session_seq == sent.header.session_seq && seen.body == sent.body;
  endfunction

  function void check_input(tb_jrn_msg_t message);
    crl_seq_flags_t flags;
    int unsigned    port;
    int unsigned    rank;
    int             found;
    flags = message.frame.header.flags;
    port  = flags.port;
    if (have_last && message.gseq != last_gseq + 1)
      tb_error($sformatf("journal: gseq %0d follows %0d", message.gseq, last_gseq));
    if (!have_last && message.gseq != 1)
      tb_error($sformatf("journal: first gseq after reset is %0d", message.gseq));
    if (flags.replayed) tb_error("journal: replayed flag set in live operation");

    // Release order: (effective timestamp, rank) never decreases
    rank = release_rank(cfg.NumPorts, port, message.frame.timestamp);
    if (have_last && (message.frame.timestamp < last_timestamp ||
                      (message.frame.timestamp == last_timestamp &&
                       (rank < last_rank || (rank == last_rank && port != last_port)))))
      tb_error($sformatf(
               "sequencer: gseq %0d (t=%0d port %0d rank %0d) released after t=%0d port %0d rank %0d",
               message.gseq,
               message.frame.timestamp,
               port,
               rank,
               last_timestamp,
               last_port,
               last_rank
               ));
    have_last      = 1'b1;
    last_gseq      = message.gseq;
    last_timestamp = message.frame.timestamp;
    last_rank      = rank;
    last_port      = port;

    // Control port: mailbox frames in order. An indicative request comes
    // from the mailbox too, or else from the periodic indicative timer.
    from_mailbox = 1'b0;
    if (port == cfg.NumPorts) begin
      if (message.frame.header.msg_type == MsgIndicative &&
          (admin.size() == 0 || !same_request(message.frame, admin[0])))
        return;
      if (admin.size() == 0 || !same_request(message.frame, admin[0])) begin
        tb_error($sformatf(
                 "journal: admin input gseq %0d type %0h not the next mailbox frame",
                 message.gseq,
                 message.frame.header.msg_type
                 ));
        return;
      end
      void'(admin.pop_front());
      from_mailbox = 1'b1;
      return;
    end
    if (port >= cfg.NumPorts) begin
      tb_error($sformatf("journal: input gseq %0d from port %0d", message.gseq, port));
      return;
    end

    // Gateway port: the oldest accepted frame of that port
    found = -1;
    foreach (sequenced[i]) begin
      if (sequenced[i].port == port) begin
        found = i;
        break;
      end
    end
    if (disconnect_expected[port] && message.frame.header.session_seq == 0 &&
        (found < 0 || !same_request(
            message.frame, sequenced[found].frame
        ))) begin
      int session;
      session = int'(message.frame.header.session);
      if (session < int'(cfg.NumSessions) && same_request(
              message.frame, disconnect_frame(message.frame)
          ) && model.session_def[session].port == port) begin
        check_disconnect(message, port);
        return;
      end
    end
    if (found < 0 || !same_request(message.frame, sequenced[found].frame)) begin
      tb_error($sformatf(
               "journal: gseq %0d from port %0d (session %0d seq %0d type %0h) is not the port's next accepted frame",
               message.gseq,
               port,
               message.frame.header.session,
               message.frame.header.session_seq,
               message.frame.header.msg_type
               ));
      return;
    end
    if (message.frame.timestamp < sequenced[found].frame.timestamp)
      tb_error($sformatf(
               "sequencer: gseq %0d effective time %0d below gateway time %0d",
               message.gseq,
               message.frame.timestamp,
               sequenced[found].frame.timestamp
               ));
    if (flags.late != (message.frame.timestamp != sequenced[found].frame.timestamp))
      tb_error($sformatf(
               "sequencer: gseq %0d late flag %0b with effective %0d, gateway %0d",
               message.gseq,
               flags.late,
               message.frame.timestamp,
               sequenced[found].frame.timestamp
               ));
    sequenced.delete(found);
    port_released[port]++;
  endfunction

  // --------------------------------------------------------------------------
  // Disconnects without a session-down frame
  // --------------------------------------------------------------------------

  // Receipt time and frame time are compared within this many ns, for the
  // cycles that ingress and the watermarks take after the gateway handshake
  localparam longint unsigned LinkSlackNs = 32;

  // Bound of the watermarks from time_i minus RegSkew, which never falls
  function logic [63:0] skew_floor(logic [63:0] at_time);
    logic [63:0] floor;
    floor = '0;
    foreach (skew_log[i]) begin
      logic [63:0] ends;
      if (skew_log[i].time_ns > at_time) break;
      ends = (i + 1 < skew_log.size() && skew_log[i+1].time_ns <= at_time) ?
              skew_log[i+1].time_ns : at_time;
      if (ends > 64'(skew_log[i].value) && ends - 64'(skew_log[i].value) > floor)
        floor = ends - 64'(skew_log[i].value);
    end
    return floor;
  endfunction

  // Times from which a disconnect of the session on the port can have been
  // started: its requests, the last time the port was seen in service while
  // the test fails it, and every lapse of the idle bound
  function void disconnect_causes(int unsigned port, int session, ref logic [63:0] causes[$],
                                  ref string kinds[$]);
    foreach (cod_log[i]) begin
      if (int'(cod_log[i].value) != session) continue;
      causes.push_back(cod_log[i].time_ns);
      kinds.push_back("request");
    end
    if (port_failed[port]) begin
      causes.push_back(port_clear_time[port]);
      kinds.push_back("failed port");
    end

    // The bound runs from the receipt of every frame or heartbeat
    foreach (port_log[port][i]) begin
      logic [63:0] from;
      logic [63:0] ends;
      from = port_log[port][i].time_ns;
      ends = (i + 1 < port_log[port].size()) ? port_log[port][i+1].time_ns : now_time;
      foreach (idle_bound_log[j]) begin
        logic [63:0] start;
        logic [63:0] stop;
        logic [63:0] lapse;
        if (idle_bound_log[j].value == 0) continue;
        start = idle_bound_log[j].time_ns;
        stop  = (j + 1 < idle_bound_log.size()) ? idle_bound_log[j+1].time_ns : now_time;
        lapse = from + 64'(idle_bound_log[j].value);
        if (lapse < start) lapse = start;
        if (lapse <= stop + LinkSlackNs && lapse <= ends + LinkSlackNs) begin
          causes.push_back(lapse);
          kinds.push_back("idle bound");
          break;
        end
      end
    end
  endfunction

  // A disconnect enters its port's queue with the latest accepted timestamp,
  // raised to the watermark when below it. Its stamp must therefore be that
  // of a frame or heartbeat received between the port's frames released on
  // either side of it, and still current when one of its causes arose. A
  // cause older than the session's previous disconnect is spent, because
  // the session was disabled then.
  function void check_disconnect(tb_jrn_msg_t message, int unsigned port);
    crl_seq_flags_t         flags;
    int                     session;
    int unsigned            released;
    logic            [63:0] stamp;
    logic            [63:0] causes  [$];
    string                  kinds   [$];
    string                  tried;
    flags    = message.frame.header.flags;
    session  = int'(message.frame.header.session);
    released = port_released[port];
    stamp    = message.frame.timestamp;
    disconnect_causes(port, session, causes, kinds);
    if (causes.size() == 0) begin
      tb_error($sformatf(
               "disconnect gseq %0d of session %0d on port %0d has no request, failed port or idle lapse",
               message.gseq,
               session,
               port
               ));
      return;
    end

    // Slot -1 stands for nothing accepted since reset, with stamp 0
    tried = "";
    for (int slot = -1; slot < int'(port_log[port].size()); slot++) begin
      logic [63:0] raw;
      logic [63:0] from;
      logic [63:0] ends;
      if (slot >= 0 && (!port_log[port][slot].accepted || port_log[port][slot].frame != released))
        continue;
      if (slot < 0 && released != 0) continue;
      raw   = (slot < 0) ? '0 : port_log[port][slot].stamp;
      from  = (slot < 0) ? '0 : port_log[port][slot].time_ns;
      ends  = now_time;
      for (int next = slot + 1; next < int'(port_log[port].size()); next++) begin
        if (port_log[port][next].accepted) begin
          ends = port_log[port][next].time_ns;
          break;
        end
      end
      foreach (causes[i]) begin
        logic [63:0] entry;
        if (ends + LinkSlackNs < causes[i]) continue;
        if (disconnect_entry.exists(session) && causes[i] + LinkSlackNs < disconnect_entry[session])
          continue;
        entry = (causes[i] > from) ? causes[i] : from;
        if (flags.late ? (stamp > raw && stamp + LinkSlackNs >= skew_floor(entry) &&
                          stamp <= skew_floor(now_time) + LinkSlackNs) :
                         (stamp == raw && raw + LinkSlackNs >= skew_floor(entry))) begin
          disconnects_checked++;
          disconnect_entry[session] = entry;
          return;
        end
        if (tried.len() < 400)
          tried = {tried, $sformatf(" [%s at %0d: stamp %0d, floor %0d]", kinds[i], causes[i], raw,
                                    skew_floor(entry))};
      end
    end
    tb_error($sformatf(
             "disconnect gseq %0d of session %0d on port %0d stamped %0d late %0b after %0d of the port's frames, expected one of%s",
             message.gseq,
             session,
             port,
             stamp,
             flags.late,
             released,
             (tried == "") ? " nothing: no accepted frame or heartbeat fits a cause" : tried
             ));
  endfunction

  // --------------------------------------------------------------------------
  // Journal results against the model
  // --------------------------------------------------------------------------

  function crl_jrn_result_t record_of(crl_result_t result);
    crl_jrn_result_t record;
    record          = '0;
    record.tag      = JrnResultTag | 8'(result.kind);
    record.reason   = result.reason;
    record.flags    = result.flags;
    record.order_id = result.order_id;
    record.price    = result.price;
    record.quantity = result.quantity;
    return record;
  endfunction

  function bit same_kind(crl_res_kind_e expected, crl_res_kind_e seen);
    if (expected == seen) return 1'b1;
    return expected inside {ResNone, ResAdminAck} && seen inside {ResNone, ResAdminAck};
  endfunction

  // Compares the fields the specification defines for the kind
  function string result_difference(crl_result_t expected, crl_jrn_result_t seen);
    crl_res_kind_e  kind;
    crl_res_flags_t flags;
    kind  = crl_res_kind_e'(seen.tag[3:0]);
    flags = seen.flags;
    if (seen.tag[7:4] != 4'h8 || !same_kind(expected.kind, kind)) return "kind";
    if (flags.last != expected.flags.last) return "last flag";
    if (expected.kind != ResMassDone && expected.reason != seen.reason) return "reason";
    if (expected.kind inside {ResPlace, ResFill, ResCancel, ResReduce, ResUnlink, ResAuctionFill,
                              ResUncross} && expected.order_id != seen.order_id)
      return "order_id";
    if (expected.kind == ResReject && expected.pool_op != PoolFree &&
        expected.order_id != seen.order_id)
      return "order_id";
    if (expected.kind inside {ResPlace, ResFill, ResReduce, ResAuctionFill, ResUncross} &&
        expected.price != seen.price)
      return "price";
    if (expected.kind inside {ResFill, ResCancel, ResReduce, ResMassDone, ResAuctionFill,
                              ResUncross} && expected.quantity != seen.quantity)
      return "quantity";
    if (expected.kind == ResCancel && flags.was_resting != expected.flags.was_resting)
      return "was_resting flag";
    if (expected.kind == ResFill && (flags.refill != expected.flags.refill ||
                                     flags.aggressor_done != expected.flags.aggressor_done))
      return "fill flags";
    if (expected.kind == ResAuctionFill && flags.refill != expected.flags.refill)
      return "refill flag";
    if (expected.kind inside {ResPlace, ResFill, ResCancel, ResReduce, ResUnlink, ResAuctionFill} &&
        flags.side != expected.flags.side)
      return "side flag";
    if (expected.kind inside {ResFill, ResCancel, ResReduce} &&
        flags.stp_contra != expected.flags.stp_contra)
      return "stp_contra flag";
    return "";
  endfunction

  // A reject carries nothing read from an order row. Front rejects and
  // failed named-order checks have price and quantity zero, and other book
  // rejects may copy them from the request.
  function string reject_difference(crl_frame_t request, crl_jrn_result_t seen);
    crl_body_new_t           new_body;
    crl_body_modify_t        modify_body;
    logic             [31:0] request_price;
    logic             [31:0] request_quantity;
    new_body         = crl_body_new_t'(request.body);
    modify_body      = crl_body_modify_t'(request.body);
    request_price    = '0;
    request_quantity = '0;
    case (request.header.msg_type)
      MsgNewOrder: begin
        request_price    = new_body.price;
        request_quantity = new_body.quantity;
      end
      MsgModify: begin
        request_price    = modify_body.price;
        request_quantity = modify_body.quantity;
      end
      default: ;
    endcase
    if (seen.reason == RsnUnknownOrder || seen.reason inside {[8'h10 : 8'h1F]} ||
        request.header.msg_type != MsgNewOrder && request.header.msg_type != MsgModify) begin
      request_price    = '0;
      request_quantity = '0;
    end
    if (seen.price != 0 && seen.price != request_price) return "reject price";
    if (seen.quantity != 0 && seen.quantity != request_quantity) return "reject quantity";
    return "";
  endfunction

  function void journal_message(tb_jrn_msg_t message);
    crl_jrn_result_t seen      [$];
    longint unsigned seen_cycle[$];
    crl_result_t     expected  [$];
    messages++;
    if (keep_journal) journal_log.push_back(message);
    requests[message.gseq] = message.frame;
    if (message.frame.header.flags[7]) count_late++;
    check_input(message);

    // Pre-scan and auction steps are journaled only
    foreach (message.results[i]) begin
      if (message.results[i].tag != (JrnResultTag | 8'(ResStep))) begin
        seen.push_back(message.results[i]);
        seen_cycle.push_back(
            message.commit_cycle[i + 1] > message.commit_cycle[0] ?
                             message.commit_cycle[i + 1] : message.commit_cycle[0]);
      end
    end

    // The timer asks for an indicative only where the book has changed
    if (message.frame.header.msg_type == MsgIndicative && !from_mailbox) begin
      int instrument;
      instrument = int'(message.frame.body[15:0]);
      if (instrument < int'(cfg.NumInstruments) && model.inst_state[instrument] == StateCall &&
          !model.book_changed[instrument])
        tb_error($sformatf(
                 "control: indicative gseq %0d for instrument %0d, whose book has not changed since its last indicative",
                 message.gseq,
                 instrument
                 ));
    end

    model.process(message.frame);
    expected = model.results;
    if (!model.conservation_ok) begin
      tb_error($sformatf("model: quantity not conserved at gseq %0d", message.gseq));
      model.conservation_ok = 1'b1;
    end

    if (seen.size() != expected.size())
      tb_error($sformatf(
               "journal: gseq %0d type %0h has %0d results, model expects %0d",
               message.gseq,
               message.frame.header.msg_type,
               seen.size(),
               expected.size()
               ));
    foreach (expected[i]) begin
      string difference;
      if (i >= seen.size()) begin
        tb_error($sformatf(
                 "journal: gseq %0d missing result %0d: %s",
                 message.gseq,
                 i,
                 describe_result(
                     expected[i]
                 )
                 ));
        continue;
      end
      difference = result_difference(expected[i], seen[i]);
      if (difference == "" && expected[i].kind == ResReject)
        difference = reject_difference(message.frame, seen[i]);
      if (difference != "")
        tb_error($sformatf(
                 "journal: gseq %0d result %0d %s differs: seen %0h, model %s",
                 message.gseq,
                 i,
                 difference,
                 seen[i],
                 describe_result(
                     expected[i]
                 )
                 ));
    end

    foreach (expected[i]) begin
      if (expected[i].kind == ResReject &&
          expected[i].reason inside {RsnMalformed, [8'h10 : 8'h1F]})
        count_front_reject++;
      if (expected[i].kind inside {ResFill, ResAuctionFill}) count_fill++;
      expand(message, expected[i], i, (i < seen_cycle.size()) ? seen_cycle[i] : 0);
    end
    match_outputs();
  endfunction

  function string describe_result(crl_result_t result);
    return $sformatf(
        "kind %0d reason %0h order %0h contra %0h price %0d qty %0d leaves %0d",
        result.kind,
        result.reason,
        result.order_id,
        result.contra_id,
        $signed(
            result.price
        ),
        result.quantity,
        result.leaves
    );
  endfunction

  // --------------------------------------------------------------------------
  // Expected reports and feed events of one result
  // --------------------------------------------------------------------------

  function void add_report(
      crl_report_type_e report_type, logic [7:0] reason, int session, logic [31:0] session_seq,
      tb_jrn_msg_t message, crl_result_t result, int unsigned order_id, logic [31:0] price,
      logic [31:0] quantity, logic [31:0] leaves, bit check_price, bit check_quantity,
      bit check_leaves, bit check_order_id, int unsigned index, longint unsigned commit);
    tb_exp_report_t item;
    if (session >= int'(cfg.NumSessions)) return;
    if (!model.session_def[session].defined || !model.session_def[session].enable ||
        model.session_def[session].port >= cfg.NumPorts) begin
      ledger_gap[session] = 1'b1;
      return;
    end
    report_serial++;
    item                      = '{default: 0};
    item.serial               = report_serial;
    item.report.report_type   = report_type;
    item.report.reason        = reason;
    item.report.session       = 16'(session);
    item.report.session_seq   = session_seq;
    item.report.timestamp     = message.frame.timestamp;
    item.report.body.order_id = order_id;
    item.report.body.price    = price;
    item.report.body.quantity = quantity;
    item.report.body.leaves   = leaves;
    item.check_order_id       = check_order_id;
    item.check_price          = check_price;
    item.check_quantity       = check_quantity;
    item.check_leaves         = check_leaves;
    item.gseq                 = message.gseq;
    item.result_index         = index;
    item.commit_cycle         = commit;
    expected_reports.push_back(item);
    expected_port.push_back(model.session_def[session].port);
  endfunction

  function void push_feed(tb_feed_t feed, int channel, tb_jrn_msg_t message,
                         longint unsigned commit);
    tb_exp_feed_t item;
    if (!feed_channel_seq.exists(channel)) feed_channel_seq[channel] = 0;
    feed_channel_seq[channel]++;
    feed.channel_seq  = feed_channel_seq[channel];
    item              = '{default: 0};
    item.feed         = feed;
    item.tdest        = channel;
    item.timestamp    = message.frame.timestamp;
    item.gseq         = message.gseq;
    item.commit_cycle = commit;
    expected_feed.push_back(item);
    count_feed++;
  endfunction

  // One event, behind a FeedTime when its channel has no upper half yet or
  // another one
  function void add_feed(crl_feed_type_e event_type, tb_jrn_msg_t message, crl_result_t result,
                         logic [7:0] flags, logic [31:0] order_field, logic [31:0] first_value,
                         logic [31:0] second_value, logic [63:0] imbalance,
                         longint unsigned commit, int channel = -1);
    tb_feed_t    feed;
    logic [31:0] upper;
    if (channel < 0) channel = int'(model.inst_def[result.instrument].channel);
    upper = message.frame.timestamp[63:32];

    if (!feed_channel_upper.exists(channel) || feed_channel_upper[channel] != upper) begin
      feed                       = '0;
      feed.event_type            = FeedTime;
      feed.instrument            = 16'(result.instrument);
      feed.time_offset           = upper;
      feed_channel_upper[channel] = upper;
      push_feed(feed, channel, message, commit);
    end

    feed              = '0;
    feed.event_type   = event_type;
    feed.flags        = flags;
    feed.instrument   = 16'(result.instrument);
    feed.time_offset  = message.frame.timestamp[31:0];
    feed.order_id     = order_field;
    feed.first_value  = first_value;
    feed.second_value = second_value;
    feed.imbalance    = imbalance;
    push_feed(feed, channel, message, commit);
  endfunction

  // Flags of an event that names a resting order
  function logic [7:0] order_flags(crl_result_t result);
    logic [7:0] flags;
    flags               = '0;
    flags[FeedBitSide]  = result.flags.side;
    return flags;
  endfunction

  // Decrement reduction as the aggressor sees it
  function void contra_report(tb_jrn_msg_t message, crl_result_t result, int unsigned index,
                              longint unsigned commit);
    add_report(RptCancelled, RsnSelfTrade, result.contra_session, message.frame.header.session_seq,
               message, result, result.contra_id, result.price, result.quantity,
               result.contra_leaves, 1, 1, 1, 1, index, commit);
  endfunction

  function void expand(tb_jrn_msg_t message, crl_result_t result, int unsigned index,
                       longint unsigned commit);
    int          requester;
    logic [31:0] request_seq;
    bit          is_modify;
    bit          is_admin;
    logic [31:0] owner_seq;
    requester   = int'(message.frame.header.session);
    request_seq = message.frame.header.session_seq;
    is_modify   = message.frame.header.msg_type == MsgModify;
    is_admin    = message.frame.header.msg_type >= MsgInstDefine;
    owner_seq   = (!is_admin && int'(result.order_session) == requester) ? request_seq : 0;

    case (result.kind)
      ResPlace: begin
        add_report(is_modify ? RptModified : RptAccepted, 8'h00, result.order_session, request_seq,
                   message, result, result.order_id, result.price, 0, result.leaves, 1, 1, 1, 1,
                   index, commit);
        add_feed(FeedAdd, message, result, order_flags(result), result.order_id, result.price,
                 result.display, '0, commit);
      end
      ResFill: begin
        logic [7:0] flags;
        add_report(RptFill, LiqAggressor, result.contra_session, request_seq, message, result,
                   result.contra_id, result.price, result.quantity, result.contra_leaves, 1, 1, 1,
                   1, index, commit);
        add_report(RptFill, LiqPassive, result.order_session, 0, message, result, result.order_id,
                   result.price, result.quantity, result.leaves, 1, 1, 1, 1, index, commit);
        flags              = order_flags(result);
        flags[FeedBitSold] = (result.flags.side == SideBuy);
        add_feed(result.flags.refill ? FeedExecReplenish : FeedExecute, message, result, flags,
                 result.order_id, result.quantity, result.display, '0, commit);
      end
      ResCancel: begin
        add_report(RptCancelled, result.reason, result.order_session, owner_seq, message, result,
                   result.order_id, result.price, result.quantity, 0, 0, 1, 1, 1, index, commit);
        if (result.flags.stp_contra) contra_report(message, result, index, commit);
        if (result.flags.was_resting)
          add_feed(FeedDelete, message, result, order_flags(result), result.order_id,
                   result.display, 0, '0, commit);
      end
      ResReduce: begin
        add_report(RptModified, result.reason, result.order_session, owner_seq, message, result,
                   result.order_id, result.price, result.quantity, result.leaves, 1, 1, 1, 1, index,
                   commit);
        if (result.flags.stp_contra) contra_report(message, result, index, commit);
        if (result.quantity != 0)
          add_feed(FeedReduce, message, result, order_flags(result), result.order_id,
                   result.quantity, result.display, '0, commit);
      end
      ResUnlink: begin
        add_feed(FeedDelete, message, result, order_flags(result), result.order_id, result.display,
                 0, '0, commit);
      end
      ResReject: begin
        add_report(RptRejected, result.reason, requester, request_seq, message, result,
                   result.order_id, 0, 0, 0, 1, 1, 1, result.pool_op != PoolFree, index, commit);
      end
      ResState: begin
        add_feed(FeedState, message, result, '0, 32'(result.state), 0, 0, '0, commit);
      end

      // A definition returns the instrument to closed on the channel it names
      ResAdminAck: begin
        if (message.frame.header.msg_type == MsgInstDefine) begin
          crl_body_inst_t body;
          crl_result_t    defined;
          body               = crl_body_inst_t'(message.frame.body);
          defined            = result;
          defined.instrument = InstW'(body.instrument);
          add_feed(FeedState, message, defined, '0, 32'(StateClosed), 0, 0, '0, commit,
                   int'(body.channel));
        end
      end

      // Volumes are 64 bits, with the upper half in order_id
      ResIndicative: begin
        add_feed(FeedIndicative, message, result, '0, result.price, result.quantity,
                 result.order_id, {result.contra_leaves, result.leaves}, commit);
      end
      ResUncross: begin
        add_feed(FeedUncross, message, result, '0, result.price, result.quantity, result.order_id,
                 '0, commit);
      end

      // One resting order at the uncross price
      ResAuctionFill: begin
        logic [7:0] flags;
        add_report(RptFill, LiqAuction, result.order_session, 0, message, result, result.order_id,
                   result.price, result.quantity, result.leaves, 1, 1, 1, 1, index, commit);
        flags                 = order_flags(result);
        flags[FeedBitUncross] = 1'b1;
        add_feed(result.flags.refill ? FeedExecReplenish : FeedExecute, message, result, flags,
                 result.order_id, result.quantity, result.display, '0, commit);
      end
      ResMassDone: begin
        if (!(message.frame.header.msg_type == MsgMassCancel &&
              message.frame.header.session_seq == 0))
          add_report(RptMassDone, 8'h00, requester, request_seq, message, result, 0, 0,
                     result.quantity, 0, 0, 1, 0, 0, index, commit);
      end
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Observed outputs
  // --------------------------------------------------------------------------

  function void observe_report(int unsigned port, crl_report_t report, longint unsigned when);
    tb_obs_report_t item;
    if (report.report_type == RptRejected && report.reason < 8'h10) begin
      ingress_reject_seen(port, report);
      return;
    end
    item.report = report;
    item.cycle  = when;
    observed_reports.push_back(item);
    observed_port.push_back(port);
    report_log.push_back({8'(port), report});
    match_outputs();
  endfunction

  function void observe_feed(tb_feed_t feed, int unsigned beats, int unsigned tdest,
                            longint unsigned when);
    tb_obs_feed_t item;
    item.feed      = feed;
    item.beats     = beats;
    item.tdest     = tdest;
    item.cycle     = when;
    item.full_time = book.consume(feed, tdest);
    observed_feed.push_back(item);
    feed_log.push_back({8'(tdest), feed});
    feed_time_log.push_back(item.full_time);
    match_outputs();
  endfunction

  function void ingress_reject_seen(int unsigned port, crl_report_t report);
    foreach (ingress_rejects[i]) begin
      if (ingress_rejects[i].port == port &&
          ingress_rejects[i].frame.header.session == report.session &&
          ingress_rejects[i].frame.header.session_seq == report.session_seq) begin
        if (report.reason != ingress_rejects[i].reason ||
            report.timestamp != ingress_rejects[i].frame.timestamp || report.body != '0)
          tb_error($sformatf(
                   "ingress reject on port %0d session %0d seq %0d: reason %0h time %0d, expected reason %0h time %0d",
                   port,
                   report.session,
                   report.session_seq,
                   report.reason,
                   report.timestamp,
                   ingress_rejects[i].reason,
                   ingress_rejects[i].frame.timestamp
                   ));
        ingress_rejects.delete(i);
        return;
      end
    end
    tb_error($sformatf(
             "unexpected ingress reject on port %0d: session %0d seq %0d reason %0h",
             port,
             report.session,
             report.session_seq,
             report.reason
             ));
  endfunction

  function string report_difference(tb_exp_report_t expected, crl_report_t seen);
    crl_report_t want;
    want = expected.report;
    if (seen.report_type != want.report_type) return "type";
    if (seen.reason != want.reason) return "reason";
    if (seen.session != want.session) return "session";
    if (seen.session_seq != want.session_seq) return "session_seq";
    if (seen.timestamp != want.timestamp) return "timestamp";
    if (expected.check_order_id && seen.body.order_id != want.body.order_id) return "order_id";
    if (expected.check_price && seen.body.price != want.body.price) return "price";
    if (expected.check_quantity && seen.body.quantity != want.body.quantity) return "quantity";
    if (expected.check_leaves && seen.body.leaves != want.body.leaves) return "leaves";
    return "";
  endfunction

  // Beats past the event's length are not compared. The instrument field of
  // a FeedTime is left open by the interface.
  function string feed_difference(tb_exp_feed_t expected, tb_obs_feed_t seen);
    tb_feed_t    want;
    logic [255:0] mask;
    int unsigned beats;
    want  = expected.feed;
    beats = feed_event_beats(want.event_type);
    mask  = '0;
    for (int beat = 0; beat < int'(beats); beat++) mask[BeatW*beat+:BeatW] = '1;
    if (want.event_type == FeedTime) begin
      want.instrument = seen.feed.instrument;
    end
    if (seen.feed.event_type != want.event_type) return "type";
    if (seen.beats != beats) return "length";
    if (seen.tdest != expected.tdest) return "tdest";
    if (seen.feed.instrument != want.instrument) return "instrument";
    if (seen.feed.flags != want.flags) return "flags";
    if (seen.feed.channel_seq != want.channel_seq) return "channel_seq";
    if (seen.feed.time_offset != want.time_offset) return "time_offset";
    if (want.event_type != FeedTime && seen.full_time != expected.timestamp) return "full time";
    if (seen.feed.order_id != want.order_id) return "bits 127:96";
    if (beats > 2 && seen.feed.first_value != want.first_value) return "bits 159:128";
    if (beats > 2 && seen.feed.second_value != want.second_value) return "bits 191:160";
    if (beats > 3 && seen.feed.imbalance != want.imbalance) return "imbalance";
    if ((256'(seen.feed) & ~mask) != '0) return "bits past the event's length";
    return "";
  endfunction

  // Pairs observed outputs with expected ones, in order per port and on the feed
  function void match_outputs();
    for (int port = 0; port < int'(cfg.NumPorts); port++) begin
      forever begin
        int    seen;
        int    want;
        int    second;
        string difference;
        seen   = -1;
        want   = -1;
        second = -1;
        foreach (observed_port[i])
        if (observed_port[i] == port) begin
          seen = i;
          break;
        end
        foreach (expected_port[i])
        if (expected_port[i] == port) begin
          if (want < 0) want = i;
          else begin
            second = i;
            break;
          end
        end
        if (seen < 0 || want < 0) break;
        difference = report_difference(expected_reports[want], observed_reports[seen].report);

        // Both reports of one fill may reach one port in either order
        if (difference != "" && second >= 0 &&
            expected_reports[second].gseq == expected_reports[want].gseq &&
            expected_reports[second].result_index == expected_reports[want].result_index &&
            report_difference(
                expected_reports[second], observed_reports[seen].report
            ) == "") begin
          want       = second;
          difference = "";
        end

        // A failed port loses its queued and later reports
        if (difference != "" && port_failed[port]) begin
          report_drops++;
          ledger_gap[int'(expected_reports[want].report.session)] = 1'b1;
          expected_reports.delete(want);
          expected_port.delete(want);
          continue;
        end
        if (difference != "")
          tb_error($sformatf(
                   "port %0d report %s differs: seen type %0h reason %0h session %0d seq %0d time %0d body %0h, expected type %0h reason %0h session %0d seq %0d time %0d body %0h (gseq %0d)",
                   port,
                   difference,
                   observed_reports[seen].report.report_type,
                   observed_reports[seen].report.reason,
                   observed_reports[seen].report.session,
                   observed_reports[seen].report.session_seq,
                   observed_reports[seen].report.timestamp,
                   observed_reports[seen].report.body,
                   expected_reports[want].report.report_type,
                   expected_reports[want].report.reason,
                   expected_reports[want].report.session,
                   expected_reports[want].report.session_seq,
                   expected_reports[want].report.timestamp,
                   expected_reports[want].report.body,
                   expected_reports[want].gseq
                   ));
        else if (durable && observed_reports[seen].cycle <= expected_reports[want].commit_cycle)
          tb_error($sformatf(
                   "durable output: report for gseq %0d left at cycle %0d, journal committed at %0d",
                   expected_reports[want].gseq,
                   observed_reports[seen].cycle,
                   expected_reports[want].commit_cycle
                   ));
        matched_reports++;
        sent_reports.push_back('{report: observed_reports[seen].report,
                               gseq: expected_reports[want].gseq,
                               serial: expected_reports[want].serial});
        expected_reports.delete(want);
        expected_port.delete(want);
        observed_reports.delete(seen);
        observed_port.delete(seen);
      end
    end

    while (expected_feed.size() != 0 && observed_feed.size() != 0) begin
      string difference;
      difference = feed_difference(expected_feed[0], observed_feed[0]);
      if (difference != "")
        tb_error($sformatf(
                 "feed event %s differs: seen %0d beats %h on channel %0d, expected %h on channel %0d at time %0d (gseq %0d)",
                 difference,
                 observed_feed[0].beats,
                 observed_feed[0].feed,
                 observed_feed[0].tdest,
                 expected_feed[0].feed,
                 expected_feed[0].tdest,
                 expected_feed[0].timestamp,
                 expected_feed[0].gseq
                 ));
      else if (durable && observed_feed[0].cycle <= expected_feed[0].commit_cycle)
        tb_error($sformatf(
                 "durable output: feed event for gseq %0d left at cycle %0d, journal committed at %0d",
                 expected_feed[0].gseq,
                 observed_feed[0].cycle,
                 expected_feed[0].commit_cycle
                 ));
      matched_feed++;
      if (expected_feed[0].feed.event_type == FeedTime) matched_time++;
      void'(expected_feed.pop_front());
      void'(observed_feed.pop_front());
    end
  endfunction

  // --------------------------------------------------------------------------
  // Engine books through the backdoor
  // --------------------------------------------------------------------------

  // Ladder row of one instrument side, as the level and bitmap RAMs index it
  function int engine_row(int instrument, bit side);
    return instrument * 2 + side;
  endfunction

  function void engine_mismatch(ref int mismatches, input string text);
    mismatches++;
    if (mismatches <= 8) tb_error({"engine book: ", text});
  endfunction

  // Walks every occupied level of the engine and compares it with the feed
  // book, then checks that no order row is in use outside a level
  function int compare_engine();
    int          mismatches;
    int          resting;
    int          in_use;
    int unsigned slot_mask;
    mismatches = 0;
    resting    = 0;
    engine_hidden.delete();
    if (engine_view == null) begin
      tb_error("engine book: no backdoor to the engine RAMs, books not compared");
      return 1;
    end
    slot_mask = (1 << model.slot_bits) - 1;

    for (int instrument = 0; instrument < int'(cfg.NumInstruments); instrument++) begin
      for (int side = 0; side < 2; side++) begin
        logic [MaxTicks-1:0] occupied;
        occupied = engine_view.bitmap_row(engine_row(instrument, side));
        for (int tick = 0; tick < int'(cfg.NumTicks); tick++) begin
          crl_level_t  level;
          string       seen;
          string       expected;
          int unsigned slot;
          int unsigned last;
          longint      visible;
          longint      hidden;
          expected = book.level_text(instrument, side, tick);
          if (!occupied[tick]) begin
            if (expected != "")
              engine_mismatch(mismatches, $sformatf(
                              "%0d side %0d tick %0d: bitmap clear, feed has [%s]",
                              instrument,
                              side,
                              tick,
                              expected
                              ));
            continue;
          end

          // Level queue from head through the next links
          level   = engine_view.level_entry(engine_row(instrument, side) * cfg.NumTicks + tick);
          seen    = "";
          visible = 0;
          hidden  = 0;
          slot    = int'(level.head);
          last    = slot;
          for (int count = 0; count < int'(level.count); count++) begin
            crl_order_t      row;
            longint unsigned id;
            if (slot >= cfg.NumOrders || count >= int'(cfg.NumOrders)) begin
              engine_mismatch(
                  mismatches, $sformatf(
                  "%0d side %0d tick %0d: link to slot %0d", instrument, side, tick, slot));
              break;
            end
            row = engine_view.order_row(slot);
            if (!row.in_use || int'(row.instrument) != instrument || row.side != side ||
                int'(row.tick) != tick)
              engine_mismatch(mismatches, $sformatf(
                              "%0d side %0d tick %0d: slot %0d row has in_use %0b instrument %0d side %0d tick %0d",
                              instrument,
                              side,
                              tick,
                              slot,
                              row.in_use,
                              row.instrument,
                              row.side,
                              row.tick
                              ));
            id = longint'((int'(row.generation) & model.gen_mask) << model.slot_bits | slot);
            seen = {seen, $sformatf(" %0h:%0d", id, row.visible)};
            engine_hidden[id] = longint'(row.hidden);
            visible += longint'(row.visible);
            hidden += longint'(row.hidden);
            resting++;
            last = slot;
            slot = engine_view.level_next(slot) & slot_mask;
          end

          if (seen != expected)
            engine_mismatch(mismatches, $sformatf(
                            "%0d side %0d tick %0d: engine has [%s], feed has [%s]",
                            instrument,
                            side,
                            tick,
                            seen,
                            expected
                            ));
          else if (level.count == 0 || int'(level.tail) != int'(last) ||
                   longint'(level.visible) != visible || longint'(level.hidden) != hidden)
            engine_mismatch(mismatches, $sformatf(
                            "%0d side %0d tick %0d: level entry count %0d tail %0d visible %0d hidden %0d, orders give tail %0d visible %0d hidden %0d",
                            instrument,
                            side,
                            tick,
                            level.count,
                            level.tail,
                            level.visible,
                            level.hidden,
                            last,
                            visible,
                            hidden
                            ));
        end
      end
    end

    // Rows in use outside every level
    in_use = 0;
    for (int slot = 0; slot < int'(cfg.NumOrders); slot++)
    if (engine_view.order_row(slot).in_use) in_use++;
    if (in_use != resting)
      engine_mismatch(mismatches, $sformatf(
                      "%0d order rows in use, %0d orders rest in the levels", in_use, resting));
    engine_orders = resting;
    return mismatches;
  endfunction

  // Trading state, reference price and last trade price of every defined
  // instrument
  function int compare_instruments();
    int mismatches;
    mismatches = 0;
    for (int instrument = 0; instrument < int'(cfg.NumInstruments); instrument++) begin
      crl_inst_dyn_t row;
      string         difference;
      if (!model.inst_def[instrument].defined) continue;
      row        = engine_view.instrument_state(instrument);
      difference = "";
      if (row.state != model.inst_state[instrument]) difference = "trading state";
      else if (row.ref_valid != model.ref_valid[instrument]) difference = "reference valid";
      else if (row.ref_valid && int'(row.ref_tick) != model.ref_tick[instrument])
        difference = "reference tick";
      else if (model.traded[instrument] &&
               int'(row.last_price) != model.last_trade_price[instrument])
        difference = "last trade price";
      if (difference != "")
        engine_mismatch(mismatches, $sformatf(
                        "instrument %0d %s: engine state %0d ref %0b/%0d last %0d, model state %0d ref %0b/%0d last %0d",
                        instrument,
                        difference,
                        row.state,
                        row.ref_valid,
                        row.ref_tick,
                        $signed(
                            row.last_price
                        ),
                        model.inst_state[instrument],
                        model.ref_valid[instrument],
                        model.ref_tick[instrument],
                        model.last_trade_price[instrument]
                        ));
    end
    return mismatches;
  endfunction

  // --------------------------------------------------------------------------
  // Quantity conservation on the engine's reports
  // --------------------------------------------------------------------------

  // Reports are applied in sequence order. The first report of a modify that
  // re-enters the order sets the new original quantity, because the order
  // restarts with the modify's quantity on top of what it has done so far.
  function void apply_report(tb_sent_report_t sent);
    crl_frame_t       request;
    crl_report_t      report;
    crl_body_new_t    new_body;
    crl_body_modify_t modify_body;
    longint unsigned  id;
    bit               own;
    report = sent.report;
    id     = longint'(report.body.order_id);
    if (report.report_type inside {RptRejected, RptMassDone} || id == 0) return;
    if (!requests.exists(sent.gseq)) return;
    request     = requests[sent.gseq];
    new_body    = crl_body_new_t'(request.body);
    modify_body = crl_body_modify_t'(request.body);
    own         = report.session_seq != 0 && report.session == request.header.session;

    if (!ledger.exists(id)) begin
      ledger[id]         = '{default: 0};
      ledger[id].session = int'(report.session);
      if (own && request.header.msg_type == MsgNewOrder) begin
        ledger[id].known    = 1'b1;
        ledger[id].original = longint'(new_body.quantity);
      end
    end
    if (own && request.header.msg_type == MsgModify && longint'(modify_body.order_id) == id &&
        ledger[id].modify_gseq != longint'(sent.gseq)) begin
      ledger[id].modify_gseq = longint'(sent.gseq);
      if (!(report.report_type == RptModified && report.body.quantity != 0))
        ledger[id].original = ledger[id].filled + ledger[id].cancelled +
                              longint'(modify_body.quantity);
    end

    case (report.report_type)
      RptFill:                   ledger[id].filled += longint'(report.body.quantity);
      RptCancelled, RptModified: ledger[id].cancelled += longint'(report.body.quantity);
      default:                   ;
    endcase
    ledger[id].leaves = longint'(report.body.leaves);
  endfunction

  // Original = filled + cancelled + resting for every order whose session
  // got all its reports, with resting from the feed book and the engine's
  // hidden quantity
  function int check_conservation();
    int mismatches;
    mismatches    = 0;
    ledger_orders = 0;
    sent_reports.sort(item) with (item.serial);
    foreach (sent_reports[i]) apply_report(sent_reports[i]);
    sent_reports.delete();

    foreach (ledger[id]) begin
      longint resting;
      int     session;
      session = ledger[id].session;
      if (!ledger[id].known || ledger_gap.exists(session)) continue;
      if (session < int'(cfg.NumSessions) && model.session_def[session].port < cfg.NumPorts &&
          port_failed[model.session_def[session].port])
        continue;
      ledger_orders++;
      resting = 0;
      if (book.book_orders.exists(longint'(id))) begin
        resting = book.book_orders[longint'(id)].visible;
        if (engine_hidden.exists(id)) resting += engine_hidden[id];
      end
      if (ledger[id].original != ledger[id].filled + ledger[id].cancelled + resting ||
          ledger[id].leaves != resting) begin
        mismatches++;
        if (mismatches <= 8)
          tb_error($sformatf(
                   "conservation: order %0h of session %0d original %0d, reports fill %0d cancel %0d, rests %0d, last leaves %0d",
                   id,
                   session,
                   ledger[id].original,
                   ledger[id].filled,
                   ledger[id].cancelled,
                   resting,
                   ledger[id].leaves
                   ));
      end
    end
    return mismatches;
  endfunction

  // Quiet checkpoint: feed book against the engine and the reports
  function int check_engine_books();
    int mismatches;
    mismatches = compare_engine();
    if (engine_view != null) mismatches += compare_instruments();
    mismatches += check_conservation();
    return mismatches;
  endfunction

  // --------------------------------------------------------------------------
  // Expected counters
  // --------------------------------------------------------------------------

  // Counter i of the register map, or -1 where the testbench cannot know it
  function longint expected_counter(int index);
    longint unsigned total;
    total = 0;
    case (index)
      0: foreach (count_accept[i]) total += count_accept[i];
      1: foreach (count_reject[i]) total += count_reject[i];
      2: total = count_duplicate;
      3: total = count_throttled;
      4: total = count_heartbeat;
      5: total = count_late;
      6, 9: total = messages;
      7: total = count_front_reject;
      8: total = count_fill;
      10: total = expected_report_drop();
      11: total = count_feed;
      12: return -1;
      13: total = 0;
      default: return -1;
    endcase
    return longint'(total);
  endfunction

  function longint expected_reason_count(int reason);
    return count_reason.exists(reason) ? longint'(count_reason[reason]) : 0;
  endfunction

  function longint expected_port_accept(int port);
    return (port < int'(cfg.NumPorts)) ? longint'(count_accept[port]) : -1;
  endfunction

  function longint expected_port_reject(int port);
    return (port < int'(cfg.NumPorts)) ? longint'(count_reject[port]) : -1;
  endfunction

  // Reports for a failed port are discarded and counted, so every report
  // that the model gives the port and the gateway never takes is a drop,
  // once the outputs have drained
  function longint unsigned expected_report_drop();
    longint unsigned total;
    total = report_drops;
    foreach (expected_port[i]) if (port_failed[expected_port[i]]) total++;
    foreach (ingress_rejects[i])
    if (ingress_rejects[i].port < cfg.NumPorts && port_failed[ingress_rejects[i].port]) total++;
    return total;
  endfunction

  // Called when 1 is written to the port's bit of RegPortFailed, after the
  // outputs have drained. The reports still owed to it were discarded.
  function void port_returned(int unsigned port);
    for (int i = expected_port.size() - 1; i >= 0; i--) begin
      if (expected_port[i] != port) continue;
      ledger_gap[int'(expected_reports[i].report.session)] = 1'b1;
      expected_reports.delete(i);
      expected_port.delete(i);
      report_drops++;
    end
    for (int i = ingress_rejects.size() - 1; i >= 0; i--) begin
      if (ingress_rejects[i].port != port) continue;
      ingress_rejects.delete(i);
      report_drops++;
    end
    port_failed[port]         = 1'b0;
    disconnect_expected[port] = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Release order of equal timestamps
  // --------------------------------------------------------------------------

  // Order in which the sequencer must release frames that reach it together,
  // by effective timestamp, then rank, then arrival on one port
  function void predict_release(ref tb_sent_t frames[$]);
    frames.sort(
    item
    ) with ({
      item.frame.timestamp,
      8'(release_rank(cfg.NumPorts, item.port, item.frame.timestamp)),
      item.accept_cycle
    });
  endfunction

  // --------------------------------------------------------------------------
  // End of run
  // --------------------------------------------------------------------------

  function bit idle();
    return sequenced.size() == 0 && admin.size() == 0 && expected_feed.size() == 0 &&
           observed_feed.size() == 0 && observed_reports.size() == 0 &&
           failed_ports_only();
  endfunction

  function bit failed_ports_only();
    foreach (expected_port[i]) if (!port_failed[expected_port[i]]) return 1'b0;
    foreach (ingress_rejects[i])
    if (ingress_rejects[i].port >= cfg.NumPorts || !port_failed[ingress_rejects[i].port])
      return 1'b0;
    return 1'b1;
  endfunction

  function void finish();
    foreach (sequenced[i])
    tb_error($sformatf(
             "accepted frame never journaled: port %0d session %0d seq %0d type %0h",
             sequenced[i].port,
             sequenced[i].frame.header.session,
             sequenced[i].frame.header.session_seq,
             sequenced[i].frame.header.msg_type
             ));
    foreach (admin[i])
    tb_error($sformatf("mailbox frame type %0h never journaled", admin[i].header.msg_type));
    foreach (ingress_rejects[i])
    if (ingress_rejects[i].port >= cfg.NumPorts || !port_failed[ingress_rejects[i].port])
      tb_error($sformatf(
             "ingress reject never seen: port %0d session %0d seq %0d reason %0h",
             ingress_rejects[i].port,
             ingress_rejects[i].frame.header.session,
             ingress_rejects[i].frame.header.session_seq,
             ingress_rejects[i].reason
             ));
    foreach (expected_reports[i])
    if (!port_failed[expected_port[i]])
      tb_error($sformatf(
               "report never seen on port %0d: type %0h session %0d seq %0d order %0h (gseq %0d)",
               expected_port[i],
               expected_reports[i].report.report_type,
               expected_reports[i].report.session,
               expected_reports[i].report.session_seq,
               expected_reports[i].report.body.order_id,
               expected_reports[i].gseq
               ));
    foreach (observed_reports[i])
    tb_error($sformatf(
             "report without a journaled cause on port %0d: type %0h session %0d seq %0d order %0h",
             observed_port[i],
             observed_reports[i].report.report_type,
             observed_reports[i].report.session,
             observed_reports[i].report.session_seq,
             observed_reports[i].report.body.order_id
             ));
    foreach (expected_feed[i])
    tb_error($sformatf(
             "feed event never seen: type %0h instrument %0d order %0h (gseq %0d)",
             expected_feed[i].feed.event_type,
             expected_feed[i].feed.instrument,
             expected_feed[i].feed.order_id,
             expected_feed[i].gseq
             ));
    foreach (observed_feed[i])
    tb_error($sformatf(
             "feed event without a journaled cause: type %0h instrument %0d order %0h",
             observed_feed[i].feed.event_type,
             observed_feed[i].feed.instrument,
             observed_feed[i].feed.order_id
             ));
    if (ring.in_message) tb_error("journal: last message has no last result");
    void'(book.compare_model());
    for (int slot = 0; slot < int'(cfg.NumOrders); slot++) begin
      if (model.orders[slot].in_use &&
          model.orders[slot].original != model.orders[slot].filled +
                                         model.orders[slot].cancelled + model.leaves(
              slot
          ))
        tb_error($sformatf(
                 "model: order slot %0d original %0d, filled %0d cancelled %0d resting %0d",
                 slot,
                 model.orders[slot].original,
                 model.orders[slot].filled,
                 model.orders[slot].cancelled,
                 model.leaves(
                     slot
                 )
                 ));
    end
    $display(
        "scoreboard: %0d messages, %0d reports, %0d feed events matched (%0d FeedTime), %0d reports dropped on failed ports",
        messages, matched_reports, matched_feed, matched_time, expected_report_drop());
    $display("scoreboard: %0d disconnects without a session-down frame checked against their port",
             disconnects_checked);
    $display(
        "scoreboard: %0d resting orders compared in the engine, %0d orders checked for conservation",
        engine_orders, ledger_orders);
  endfunction

endclass
