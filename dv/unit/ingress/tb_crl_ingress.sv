// ============================================================================
// tb_crl_ingress.sv
// Ingress testbench with a per-port session model
// ============================================================================

module tb_crl_ingress #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
);

  import crl_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumSessions = Cfg.NumSessions;
  localparam int unsigned TimeStep = 2;
  localparam int unsigned WatchdogCycles = 600_000;
  localparam int unsigned FutureBound = 1_000_000;
  localparam int unsigned UsedSessions = (NumSessions < 64) ? NumSessions - 2 : 64;

  // --------------------------------------------------------------------------
  // Clock, reset and time
  // --------------------------------------------------------------------------

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic        [63:0] now_ns = 64'd500_000;
  logic               time_frozen = 1'b0;
  logic        [63:0] time_step_request = '0;
  int unsigned        cycle = 0;
  int unsigned        errors = 0;
  int unsigned        seed = 1;
  string              test_name = "random";

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_ingress: watchdog expired at cycle %0d", cycle);
    end
  end

  always @(negedge clk) begin
    now_ns <= now_ns + (time_frozen ? '0 : 64'(TimeStep)) + time_step_request;
  end

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------

  crl_settings_t                   settings;
  logic                            ready;
  logic                            init_done;
  crl_axis_req_t    [NumPorts-1:0] rx_req;
  crl_axis_rsp_t    [NumPorts-1:0] rx_rsp;
  logic             [NumPorts-1:0] port_valid;
  logic             [NumPorts-1:0] port_ready;
  crl_port_entry_t  [NumPorts-1:0] port_entry;
  logic                            reject_valid;
  logic                            reject_ready;
  crl_port_report_t                reject;
  logic                            cod_valid;
  logic                            cod_ready;
  logic             [SessionW-1:0] cod_session;
  logic             [   PortW-1:0] cod_port;
  logic             [NumPorts-1:0] port_idle;
  logic                            retire_valid;
  crl_retire_t                     retire;
  crl_events_t                     events;

  crl_ingress #(
      .Cfg       (Cfg),
      .axis_req_t(crl_axis_req_t),
      .axis_rsp_t(crl_axis_rsp_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .time_i        (now_ns),
      .ready_i       (ready),
      .init_done_o   (init_done),
      .settings_i    (settings),
      .rx_req_i      (rx_req),
      .rx_rsp_o      (rx_rsp),
      .port_valid_o  (port_valid),
      .port_ready_i  (port_ready),
      .port_entry_o  (port_entry),
      .reject_valid_o(reject_valid),
      .reject_ready_i(reject_ready),
      .reject_o      (reject),
      .cod_valid_i   (cod_valid),
      .cod_ready_o   (cod_ready),
      .cod_session_i (cod_session),
      .cod_port_i    (cod_port),
      .port_idle_o   (port_idle),
      .retire_valid_i(retire_valid),
      .retire_stall_i(1'b0),
      .retire_i      (retire),
      .events_o      (events)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready <= 1'b0;
    else ready <= init_done;
  end

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  typedef enum {
    ShapeGood,
    ShapeEarlyLast,
    ShapeNoLast
  } shape_e;

  typedef struct {
    crl_frame_t  frame;
    shape_e      shape;
    int unsigned beats;
    logic [63:0] received_at;
  } record_t;

  typedef struct {
    logic        enable;
    logic        cod;
    int unsigned port;
    logic [31:0] expected;
    int unsigned tokens;
    logic [53:0] period;
    int unsigned rate;
    int unsigned burst;
  } session_t;

  typedef enum {
    OutSilent,
    OutEntry,
    OutReject
  } out_kind_e;

  typedef struct {
    out_kind_e        kind;
    crl_port_entry_t  entry;
    crl_port_report_t report;
  } outcome_t;

  session_t           sessions          [NumSessions];
  logic        [63:0] prev_stamp        [   NumPorts];
  record_t            received          [   NumPorts] [$];
  outcome_t           injected          [   NumPorts] [$];
  outcome_t           predicted_entries [   NumPorts] [$];
  outcome_t           predicted_rejects [   NumPorts] [$];
  int unsigned        model_accepts;
  int unsigned        model_rejects;
  int unsigned        model_duplicates;
  int unsigned        model_throttled;
  int unsigned        model_heartbeats;
  int unsigned        model_port_accepts[   NumPorts];
  int unsigned        model_port_rejects[   NumPorts];
  int unsigned        model_reasons     [        256];
  int unsigned        seen_port_accepts [   NumPorts];
  int unsigned        seen_port_rejects [   NumPorts];
  int unsigned        seen_reasons      [        256];
  int unsigned        seen_accepts;
  int unsigned        seen_rejects;
  int unsigned        seen_duplicates;
  int unsigned        seen_throttled;
  int unsigned        seen_heartbeats;
  int unsigned        entries_out;

  task automatic model_reset();
    for (int unsigned session = 0; session < NumSessions; session++) begin
      sessions[session] = '{default: '0};
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      prev_stamp[port] = '0;
      received[port].delete();
      injected[port].delete();
      predicted_entries[port].delete();
      predicted_rejects[port].delete();
    end
    model_accepts    = 0;
    model_rejects    = 0;
    model_duplicates = 0;
    model_throttled  = 0;
    model_heartbeats = 0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      model_port_accepts[port] = 0;
      model_port_rejects[port] = 0;
      seen_port_accepts[port]  = 0;
      seen_port_rejects[port]  = 0;
    end
    for (int unsigned reason = 0; reason < 256; reason++) begin
      model_reasons[reason] = 0;
      seen_reasons[reason]  = 0;
    end
    seen_accepts    = 0;
    seen_rejects    = 0;
    seen_duplicates = 0;
    seen_throttled  = 0;
    seen_heartbeats = 0;
  endtask

  function automatic logic gateway_type(logic [7:0] msg_type);
    return msg_type inside {MsgNewOrder, MsgCancel, MsgModify, MsgMassCancel, MsgHeartbeat,
                            MsgSessionDown};
  endfunction

  function automatic logic body_clean(logic [7:0] msg_type, logic [127:0] body);
    crl_body_new_t    new_order;
    crl_body_cancel_t cancel;
    crl_body_modify_t modify;
    crl_body_mass_t   mass;
    new_order = body;
    cancel    = body;
    modify    = body;
    mass      = body;
    case (msg_type)
      MsgNewOrder:   return new_order.reserved == 0;
      MsgCancel:     return cancel.reserved == 0 && cancel.reserved_high == 0;
      MsgModify:     return modify.reserved == 0;
      MsgMassCancel: return mass.reserved == 0;
      default:       return body == 0;
    endcase
  endfunction

  function automatic outcome_t reject_of(int unsigned port, crl_frame_t frame, logic [7:0] reason);
    outcome_t outcome;
    outcome.kind = OutReject;
    outcome.report = '0;
    outcome.report.port = PortW'(port);
    outcome.report.report.report_type = RptRejected;
    outcome.report.report.reason = reason;
    outcome.report.report.session = frame.header.session;
    outcome.report.report.session_seq = frame.header.session_seq;
    outcome.report.report.timestamp = frame.timestamp;
    if (reason == RsnUnknownSession || 32'(frame.header.session) >= NumSessions) begin
      outcome.kind = OutSilent;
    end
    model_rejects++;
    model_port_rejects[port]++;
    model_reasons[reason]++;
    if (reason == RsnThrottled) model_throttled++;
    return outcome;
  endfunction

  // A disconnect is sequenced as a mass cancel with cancel-on-disconnect set
  // and as a bare session-down message otherwise
  function automatic crl_frame_t disconnect_frame(int unsigned session, logic cod,
                                                  logic [63:0] stamp);
    crl_frame_t     frame;
    crl_body_mass_t body;
    body                  = '0;
    body.instrument       = AllInstruments;
    frame                 = '0;
    frame.header.msg_type = cod ? MsgMassCancel : MsgSessionDown;
    frame.header.session  = 16'(session);
    frame.timestamp       = stamp;
    if (cod) frame.body = body;
    return frame;
  endfunction

  // Outcome of one received frame, following the contract step by step
  function automatic outcome_t judge(int unsigned port, record_t record);
    outcome_t    outcome;
    crl_frame_t  frame;
    session_t    state;
    int unsigned session;
    logic [53:0] period;
    logic [63:0] periods;
    frame = record.frame;
    session = 32'(frame.header.session);
    outcome.kind = OutSilent;
    outcome.entry = '0;

    if (record.shape != ShapeGood || !gateway_type(
            frame.header.msg_type
        ) || frame.header.flags != 0 || !body_clean(
            frame.header.msg_type, frame.body
        )) begin
      return reject_of(port, frame, RsnMalformed);
    end
    if (frame.header.msg_type != MsgHeartbeat && session >= NumSessions) begin
      return reject_of(port, frame, RsnUnknownSession);
    end
    if (frame.timestamp < prev_stamp[port]) return reject_of(port, frame, RsnTimeBackwards);
    if (frame.timestamp > record.received_at + 64'(settings.future_bound_ns)) begin
      return reject_of(port, frame, RsnFutureTimestamp);
    end
    if (frame.header.msg_type == MsgHeartbeat) begin
      prev_stamp[port] = frame.timestamp;
      model_heartbeats++;
      outcome.kind = OutEntry;
      outcome.entry.heartbeat = 1'b1;
      outcome.entry.frame = frame;
      return outcome;
    end

    state = sessions[session];
    if (!state.enable) return reject_of(port, frame, RsnSessionDisabled);
    if (state.port != port) return reject_of(port, frame, RsnWrongPort);

    if (frame.header.msg_type == MsgSessionDown) begin
      sessions[session].enable = 1'b0;
      prev_stamp[port] = frame.timestamp;
      model_accepts++;
      model_port_accepts[port]++;
      outcome.kind = OutEntry;
      outcome.entry.frame = disconnect_frame(session, state.cod, frame.timestamp);
      return outcome;
    end

    if (frame.header.session_seq < state.expected) begin
      model_duplicates++;
      return outcome;
    end
    if (frame.header.session_seq != state.expected) return reject_of(port, frame, RsnSeqGap);

    // token bucket, refilled in whole periods of 1,024 ns
    if (state.rate != 0) begin
      period  = record.received_at[63:10];
      periods = 64'(period - state.period);
      if (periods >= 64'(state.burst)) begin
        state.tokens = state.burst;
      end else if (state.tokens + state.rate * 32'(periods) > state.burst) begin
        state.tokens = state.burst;
      end else begin
        state.tokens = state.tokens + state.rate * 32'(periods);
      end
      state.period = period;
      if (state.tokens == 0) begin
        sessions[session] = state;
        return reject_of(port, frame, RsnThrottled);
      end
      state.tokens--;
    end
    state.expected++;
    sessions[session] = state;
    prev_stamp[port]  = frame.timestamp;
    model_accepts++;
    model_port_accepts[port]++;
    outcome.kind = OutEntry;
    outcome.entry.frame = frame;
    return outcome;
  endfunction

  // Entries and reject reports leave through separate queues, so each kind
  // is matched in order on its own. Frames are judged in arrival order until
  // one predicts the kind that was seen.
  function automatic logic predict_next(int unsigned port);
    outcome_t expected;
    if (received[port].size() == 0) return 1'b0;
    expected = judge(port, received[port].pop_front());
    if (expected.kind == OutEntry) predicted_entries[port].push_back(expected);
    if (expected.kind == OutReject) predicted_rejects[port].push_back(expected);
    return 1'b1;
  endfunction

  task automatic match_output(int unsigned port, outcome_t seen);
    outcome_t expected;
    if (injected[port].size() != 0 && seen.kind == OutEntry &&
        seen.entry == injected[port][0].entry) begin
      void'(injected[port].pop_front());
      return;
    end
    forever begin
      if (seen.kind == OutEntry && predicted_entries[port].size() != 0) begin
        expected = predicted_entries[port].pop_front();
        break;
      end
      if (seen.kind == OutReject && predicted_rejects[port].size() != 0) begin
        expected = predicted_rejects[port].pop_front();
        break;
      end
      if (!predict_next(port)) begin
        $error("port %0d: unexpected output kind %s %h %h", port, seen.kind.name(), seen.entry,
               seen.report);
        errors++;
        return;
      end
    end
    if ((seen.kind == OutEntry && expected.entry != seen.entry) ||
        (seen.kind == OutReject && expected.report != seen.report)) begin
      $error("port %0d: output %s %h %h, expected %h %h", port, seen.kind.name(), seen.entry,
             seen.report, expected.entry, expected.report);
      errors++;
    end
  endtask

  // Everything left must be silent once the device is quiet
  task automatic settle_model();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      while (predict_next(
          port
      )) begin
      end
      foreach (predicted_entries[port][index]) begin
        $error("port %0d: expected entry %h never came", port,
               predicted_entries[port][index].entry);
        errors++;
      end
      foreach (predicted_rejects[port][index]) begin
        $error("port %0d: expected reject %h never came", port,
               predicted_rejects[port][index].report);
        errors++;
      end
      if (injected[port].size() != 0) begin
        $error("port %0d: %0d cancel-on-disconnect frames never came", port, injected[port].size());
        errors++;
      end
      predicted_entries[port].delete();
      predicted_rejects[port].delete();
      injected[port].delete();
    end
  endtask

  // --------------------------------------------------------------------------
  // Gateway drivers
  // --------------------------------------------------------------------------

  typedef struct {
    logic [63:0] data;
    logic        last;
    logic        ends_frame;
    int unsigned record;
  } beat_t;

  beat_t                      beat_queue           [NumPorts] [$];
  record_t                    sent                 [NumPorts] [$];
  logic        [NumPorts-1:0] beat_taken;
  int unsigned                valid_percent;
  int unsigned                sink_percent;
  int unsigned                beats_before_ready;
  logic                       flush_drivers = 1'b0;
  beat_t                      sent_beat            [NumPorts];

  always @(negedge clk) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (flush_drivers) begin
        rx_req[port].tvalid <= 1'b0;
      end else if (!rx_req[port].tvalid || beat_taken[port]) begin
        if (beat_queue[port].size() != 0 && $urandom_range(99) < valid_percent) begin
          beat_t beat;
          beat = beat_queue[port].pop_front();
          rx_req[port].tvalid <= 1'b1;
          rx_req[port].tdata  <= beat.data;
          rx_req[port].tlast  <= beat.last;
          rx_req[port].tkeep  <= '1;
          rx_req[port].tdest  <= '0;
          sent_beat[port]     <= beat;
        end else begin
          rx_req[port].tvalid <= 1'b0;
        end
      end
    end
    port_ready   <= NumPorts'({$urandom, $urandom}) | {NumPorts{sink_percent == 100}};
    reject_ready <= ($urandom_range(99) < sink_percent);
  end

  always @(posedge clk) begin
    beat_taken <= '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (rx_req[port].tvalid && rx_rsp[port].tready) begin
        beat_taken[port] <= 1'b1;
        if (!ready || !rst_n) begin
          beats_before_ready++;
        end
        if (sent_beat[port].ends_frame) begin
          record_t record;
          record = sent[port].pop_front();
          record.received_at = now_ns;
          received[port].push_back(record);
        end
      end
    end
  end

  // Queue one frame as beats, in the given shape
  task automatic send_frame(int unsigned port, crl_frame_t frame, shape_e shape = ShapeGood,
                            int unsigned beats = 4);
    logic [3:0][63:0] words;
    record_t record;
    beat_t beat;
    words = frame;
    record.frame = frame;
    record.shape = shape;
    record.beats = beats;
    if (shape == ShapeEarlyLast) begin
      for (int unsigned index = beats; index < 4; index++) words[index] = '0;
      record.frame = words;
    end
    sent[port].push_back(record);
    for (int unsigned index = 0; index < beats; index++) begin
      beat.data = words[index];
      beat.last       = (shape == ShapeGood && index == 3) ||
                        (shape == ShapeEarlyLast && index == beats - 1);
      beat.ends_frame = (index == beats - 1);
      beat_queue[port].push_back(beat);
    end
    // a frame without tlast is dropped through the next tlast
    if (shape == ShapeNoLast) begin
      beat.data       = 64'hDEAD_BEEF;
      beat.last       = 1'b0;
      beat.ends_frame = 1'b0;
      beat_queue[port].push_back(beat);
      beat.last = 1'b1;
      beat_queue[port].push_back(beat);
    end
  endtask

  // --------------------------------------------------------------------------
  // Output monitors
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (port_valid[port] && port_ready[port]) begin
          outcome_t seen;
          seen.kind   = OutEntry;
          seen.entry  = port_entry[port];
          seen.report = '0;
          entries_out++;
          match_output(port, seen);
        end
      end
      if (reject_valid && reject_ready) begin
        outcome_t seen;
        seen.kind   = OutReject;
        seen.entry  = '0;
        seen.report = reject;
        if (32'(reject.port) >= NumPorts) begin
          $error("reject for port %0d", reject.port);
          errors++;
        end else begin
          match_output(32'(reject.port), seen);
        end
      end
      seen_accepts += events.ingress_accept;
      seen_rejects += events.ingress_reject;
      seen_duplicates += events.ingress_duplicate;
      seen_throttled += events.ingress_throttled;
      seen_heartbeats += events.heartbeat;
      if (events.ingress_accept || events.ingress_reject) begin
        if (32'(events.ingress_port) >= NumPorts) begin
          $error("ingress event for port %0d", events.ingress_port);
          errors++;
        end else begin
          seen_port_accepts[events.ingress_port] += events.ingress_accept;
          seen_port_rejects[events.ingress_port] += events.ingress_reject;
        end
      end
      if (events.ingress_reject) seen_reasons[events.ingress_reason]++;
      if (!events.ingress_reject && events.ingress_reason != RsnNone) begin
        $error("ingress reason %h without a reject", events.ingress_reason);
        errors++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Idle port model
  // --------------------------------------------------------------------------

  // A port is armed by every frame it receives. Once armed, it must be found
  // idle when it has received nothing for the bound, and not before. A bound
  // set late applies from its write, and the check may lag by IdleSlack ns.
  localparam int unsigned IdleSlack = TimeStep * (NumPorts + 12);

  logic        [31:0] idle_bound = '0;
  logic        [63:0] idle_bound_from = '0;
  logic        [63:0] idle_last_rx         [NumPorts];
  logic               idle_armed           [NumPorts];
  int unsigned        idle_pulses          [NumPorts];

  always @(posedge clk) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      logic [63:0] due;
      due = idle_last_rx[port] + 64'(idle_bound);
      if (due < idle_bound_from) due = idle_bound_from;
      if (!rst_n) begin
        idle_armed[port]  = 1'b0;
        idle_pulses[port] = 0;
      end else if (port_idle[port]) begin
        idle_pulses[port]++;
        if (!idle_armed[port] || idle_bound == '0 ||
            now_ns < idle_last_rx[port] + 64'(idle_bound)) begin
          $error("idle: port %0d found idle at %0d, last frame at %0d, bound %0d, armed %0b", port,
                 now_ns, idle_last_rx[port], idle_bound, idle_armed[port]);
          errors++;
        end
        idle_armed[port] = 1'b0;
      end else if (idle_armed[port] && idle_bound != '0 && now_ns > due + 64'(IdleSlack)) begin
        $error("idle: port %0d not found idle by %0d, last frame at %0d, bound %0d", port, now_ns,
               idle_last_rx[port], idle_bound);
        errors++;
        idle_armed[port] = 1'b0;
      end
      if (rst_n && rx_req[port].tvalid && rx_rsp[port].tready && rx_req[port].tlast) begin
        idle_armed[port]   = 1'b1;
        idle_last_rx[port] = now_ns;
      end
    end
  end

  task automatic set_idle_bound(logic [31:0] bound);
    @(negedge clk);
    settings.idle_bound_ns = bound;
    idle_bound             = bound;
    idle_bound_from        = now_ns;
  endtask

  // --------------------------------------------------------------------------
  // Session definitions and other control inputs
  // --------------------------------------------------------------------------

  task automatic retire_define(int unsigned session, int unsigned port, logic enable, logic cod,
                               int unsigned rate, int unsigned burst, crl_res_kind_e kind);
    crl_body_session_t body;
    body                      = '0;
    body.session              = 16'(session);
    body.port                 = 6'(port);
    body.enable               = enable;
    body.cancel_on_disconnect = cod;
    body.throttle_rate        = 16'(rate);
    body.throttle_burst       = 16'(burst);
    @(negedge clk);
    retire                       = '0;
    retire.frame.header.msg_type = MsgSessionDefine;
    retire.frame.body            = body;
    retire.result.kind           = kind;
    retire.first                 = 1'b1;
    retire.last                  = 1'b1;
    retire_valid                 = 1'b1;
    @(negedge clk);
    retire_valid = 1'b0;
  endtask

  task automatic define_session(int unsigned session, int unsigned port, logic enable, logic cod,
                                int unsigned rate, int unsigned burst);
    retire_define(session, port, enable, cod, rate, burst, ResAdminAck);
    sessions[session] = '{
        enable: enable,
        cod: cod,
        port: port,
        expected: 32'd1,
        tokens: burst,
        period: now_ns[63:10],
        rate: rate,
        burst: burst
    };
  endtask

  task automatic cancel_on_disconnect(int unsigned session);
    session_t state;
    wait_quiet();
    state = sessions[session];
    @(negedge clk);
    cod_valid   = 1'b1;
    cod_session = SessionW'(session);
    cod_port    = PortW'(state.port);
    do @(posedge clk); while (!cod_ready);
    @(negedge clk);
    cod_valid = 1'b0;
    if (state.enable) begin
      outcome_t outcome;
      sessions[session].enable = 1'b0;
      outcome.kind = OutEntry;
      outcome.entry.heartbeat = 1'b0;
      outcome.entry.frame = disconnect_frame(session, state.cod, prev_stamp[state.port]);
      outcome.report = '0;
      injected[state.port].push_back(outcome);
    end
    wait_quiet();
  endtask

  function automatic logic quiet();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (beat_queue[port].size() != 0 || rx_req[port].tvalid || port_valid[port]) return 1'b0;
    end
    return !reject_valid;
  endfunction

  task automatic wait_quiet();
    int unsigned calm;
    calm = 0;
    while (calm < 40) begin
      @(posedge clk);
      calm = quiet() ? calm + 1 : 0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Frame builders
  // --------------------------------------------------------------------------

  logic [31:0] next_seq[NumSessions];
  logic [63:0] last_stamp[NumPorts];

  function automatic crl_frame_t make_frame(logic [7:0] msg_type, int unsigned session,
                                            logic [31:0] session_seq, logic [63:0] stamp);
    crl_frame_t       frame;
    crl_body_new_t    new_order;
    crl_body_cancel_t cancel;
    crl_body_modify_t modify;
    crl_body_mass_t   mass;
    frame                    = '0;
    frame.header.msg_type    = msg_type;
    frame.header.session     = 16'(session);
    frame.header.session_seq = session_seq;
    frame.timestamp          = stamp;
    case (msg_type)
      MsgNewOrder: begin
        new_order          = {$urandom, $urandom, $urandom, $urandom};
        new_order.reserved = '0;
        frame.body         = new_order;
      end
      MsgCancel: begin
        cancel            = '0;
        cancel.instrument = 16'($urandom);
        cancel.order_id   = $urandom;
        frame.body        = cancel;
      end
      MsgModify: begin
        modify          = {$urandom, $urandom, $urandom, $urandom};
        modify.reserved = '0;
        frame.body      = modify;
      end
      MsgMassCancel: begin
        mass            = '0;
        mass.instrument = 16'($urandom);
        frame.body      = mass;
      end
      default: frame.body = '0;
    endcase
    return frame;
  endfunction

  function automatic logic [63:0] next_stamp(int unsigned port);
    logic [63:0] stamp;
    stamp = now_ns + 64'($urandom_range(300));
    if (stamp < last_stamp[port]) stamp = last_stamp[port];
    last_stamp[port] = stamp;
    return stamp;
  endfunction

  // One random frame on a port, mostly well formed and in sequence
  task automatic random_frame(int unsigned port);
    int unsigned choice;
    int unsigned session;
    logic [7:0] msg_type;
    logic [31:0] session_seq;
    logic [63:0] stamp;
    crl_frame_t frame;
    choice   = $urandom_range(99);
    session  = port + NumPorts * $urandom_range(UsedSessions / NumPorts - 1);
    msg_type = 8'($urandom_range(MsgMassCancel, MsgNewOrder));
    stamp    = next_stamp(port);
    session_seq = next_seq[session];
    if (choice < 70) begin
      next_seq[session]++;
    end else if (choice < 73) begin
      session_seq = next_seq[session] - 1;
    end else if (choice < 76) begin
      session_seq = next_seq[session] + 1;
    end else if (choice < 80) begin
      msg_type = MsgHeartbeat;
      session  = $urandom_range(NumSessions + 10);
    end else if (choice < 82) begin
      // the first session of every port is never taken down, so a frame on
      // the wrong port meets an enabled session whatever the port order
      session = (port + 1) % NumPorts;
    end else if (choice < 84) begin
      session = UsedSessions + $urandom_range(NumSessions - UsedSessions - 1);
    end else if (choice < 85) begin
      session = NumSessions + $urandom_range(100);
    end else if (choice < 87) begin
      stamp = last_stamp[port] - 64'd5;
    end else if (choice < 88) begin
      stamp = now_ns + 64'(settings.future_bound_ns) + 64'd100_000;
    end else if (choice < 90 && session >= NumPorts) begin
      msg_type = 8'(MsgSessionDown);
    end
    frame = make_frame(msg_type, session, session_seq, stamp);
    if (choice >= 90 && choice < 92) begin
      frame.header.flags = 8'h01;
    end else if (choice >= 92 && choice < 93) begin
      frame.header.msg_type = MsgInstDefine;
    end else if (choice >= 93 && choice < 94) begin
      frame.body[127] = 1'b1;
      frame.header.msg_type = MsgMassCancel;
    end
    if (choice >= 94 && choice < 96) begin
      send_frame(port, frame, ShapeEarlyLast, $urandom_range(3, 1));
    end else if (choice >= 96 && choice < 97) begin
      send_frame(port, frame, ShapeNoLast);
    end else begin
      send_frame(port, frame);
    end
  endtask

  task automatic define_all(int unsigned rate = 0, int unsigned burst = 0);
    for (int unsigned session = 0; session < UsedSessions; session++) begin
      define_session(session, session % NumPorts, 1'b1, (session % 3) == 0, rate, burst);
      next_seq[session] = 32'd1;
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic test_random(int unsigned frames);
    define_all();
    repeat (frames) begin
      @(negedge clk);
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (beat_queue[port].size() < 12 && $urandom_range(3) == 0) random_frame(port);
      end
    end
    wait_quiet();
  endtask

  task automatic test_field_checks();
    define_all();
    for (int unsigned round = 0; round < 20; round++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        crl_frame_t frame;
        frame = make_frame(MsgNewOrder, port, next_seq[port], next_stamp(port));
        case (round % 6)
          0: frame.header.flags = 8'h80;
          1: frame.header.msg_type = 8'h33;
          2: frame.body[26] = 1'b1;
          3: frame.header.msg_type = MsgAdminMassCancel;
          default: ;
        endcase
        case (round % 6)
          4: send_frame(port, frame, ShapeEarlyLast, 1 + round % 3);
          5: send_frame(port, frame, ShapeNoLast);
          default: send_frame(port, frame);
        endcase
        // a good frame follows every bad one and keeps its sequence number
        send_frame(port, make_frame(MsgCancel, port, next_seq[port], next_stamp(port)));
        next_seq[port]++;
      end
    end
    wait_quiet();
  endtask

  task automatic test_sequence();
    define_all();
    for (int unsigned round = 0; round < 30; round++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        logic [31:0] session_seq;
        session_seq = next_seq[port];
        case (round % 5)
          1: session_seq = session_seq - 1;
          3: session_seq = session_seq + 2;
          default: next_seq[port]++;
        endcase
        send_frame(port, make_frame(MsgNewOrder, port, session_seq, next_stamp(port)));
      end
    end
    wait_quiet();
  endtask

  // Time stands still while a burst goes through, so the bucket is exact
  task automatic test_throttle();
    time_frozen = 1'b1;
    for (int unsigned session = 0; session < UsedSessions; session++) begin
      define_session(session, session % NumPorts, 1'b1, 1'b0, 1 + session % 3, 2 + session % 4);
      next_seq[session] = 32'd1;
    end
    for (int unsigned round = 0; round < 4; round++) begin
      for (int unsigned burst = 0; burst < 8; burst++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          send_frame(port, make_frame(MsgNewOrder, port, next_seq[port], now_ns));
          next_seq[port]++;
        end
      end
      wait_quiet();
      // whole periods pass, and a rejected frame does not use its number
      for (int unsigned port = 0; port < NumPorts; port++) next_seq[port] = sessions[port].expected;
      @(negedge clk);
      time_step_request = 64'd1024 * 64'(1 + round);
      @(negedge clk);
      time_step_request = '0;
    end
    time_frozen = 1'b0;
    if (model_throttled == 0) begin
      $error("throttle: no frame was throttled");
      errors++;
    end
  endtask

  task automatic test_session_down();
    define_all();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned count = 0; count < 3; count++) begin
        send_frame(port, make_frame(MsgNewOrder, port, next_seq[port], next_stamp(port)));
        next_seq[port]++;
      end
      // sessions 0, 3, 6 ... have cancel-on-disconnect
      send_frame(port, make_frame(MsgSessionDown, port, 32'd0, next_stamp(port)));
      send_frame(port, make_frame(MsgNewOrder, port, next_seq[port], next_stamp(port)));
      send_frame(port, make_frame(MsgSessionDown, port, 32'd0, next_stamp(port)));
    end
    wait_quiet();

    // requests from control, on sessions still enabled and on ones already down
    for (int unsigned session = NumPorts; session < UsedSessions; session += 5) begin
      cancel_on_disconnect(session);
      cancel_on_disconnect(session % NumPorts);
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      int unsigned session;
      session = port + NumPorts;
      if (session < UsedSessions) begin
        send_frame(port, make_frame(MsgNewOrder, session, next_seq[session], next_stamp(port)));
      end
    end
    wait_quiet();
  endtask

  task automatic test_idle_ports();
    int unsigned pulses[NumPorts];
    set_idle_bound(32'd2000);
    define_all();
    for (int unsigned port = 0; port < NumPorts; port += 2) begin
      send_frame(port, make_frame(MsgHeartbeat, 0, 0, next_stamp(port)));
    end
    for (int unsigned port = 0; port < NumPorts; port++) pulses[port] = 0;
    for (int unsigned count = 0; count < 1500; count++) begin
      @(posedge clk);
      for (int unsigned port = 0; port < NumPorts; port++) pulses[port] += port_idle[port];
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (pulses[port] != ((port % 2 == 0) ? 1 : 0)) begin
        $error("idle: port %0d pulsed %0d times", port, pulses[port]);
        errors++;
      end
    end
    set_idle_bound('0);
  endtask

  // Heartbeats every 40 cycles on the given ports
  task automatic idle_heartbeats(logic [NumPorts-1:0] ports, int unsigned cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      @(negedge clk);
      if (count % 40 != 0) continue;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (ports[port]) send_frame(port, make_frame(MsgHeartbeat, 0, 0, next_stamp(port)));
      end
    end
  endtask

  // Pulses per port since the last call, against the expected set
  task automatic idle_expect(string phase, logic [NumPorts-1:0] ports);
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (idle_pulses[port] != 32'(ports[port])) begin
        $error("idle %s: port %0d found idle %0d times, expected %0d", phase, port,
               idle_pulses[port], ports[port]);
        errors++;
      end
      idle_pulses[port] = 0;
    end
  endtask

  // The bound is written while every port sends heartbeats, so no port may
  // be found idle. The odd ports then fall silent, and each sends one more
  // heartbeat after it has been found idle.
  task automatic test_idle_bound_write();
    logic [NumPorts-1:0] odd;
    for (int unsigned port = 0; port < NumPorts; port++) odd[port] = port % 2 == 1;
    idle_heartbeats('1, 600);
    set_idle_bound(32'd2000);
    idle_heartbeats('1, 3000);
    idle_expect("with heartbeats", '0);

    idle_heartbeats(~odd, 1500);
    idle_expect("odd ports silent", odd);

    for (int unsigned port = 1; port < NumPorts; port += 2) begin
      send_frame(port, make_frame(MsgHeartbeat, 0, 0, next_stamp(port)));
    end
    idle_heartbeats(~odd, 1500);
    idle_expect("odd ports back once", odd);

    set_idle_bound('0);
    idle_heartbeats('0, 1500);
    idle_expect("bound off", '0);
  endtask

  task automatic test_replay();
    crl_frame_t frame;
    define_all();
    settings.replay_mode = 1'b1;
    repeat (4) @(negedge clk);
    for (int unsigned session = 0; session < UsedSessions; session++) begin
      frame              = make_frame(MsgNewOrder, session, 32'd40 + 32'(session), now_ns);
      retire             = '0;
      retire.frame       = frame;
      retire.result.kind = ResPlace;
      retire.first       = 1'b1;
      retire_valid       = 1'b1;
      @(negedge clk);
      retire_valid = 1'b0;
      @(negedge clk);
      sessions[session].expected = 32'd41 + 32'(session);
      next_seq[session] = sessions[session].expected;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      send_frame(port, make_frame(MsgNewOrder, port, next_seq[port], next_stamp(port)));
      next_seq[port]++;
    end
    repeat (200) @(posedge clk);
    if (entries_out != 0 || beat_queue[0].size() == 0) begin
      $error("replay: gateway frames taken in replay mode");
      errors++;
    end
    settings.replay_mode = 1'b0;
    wait_quiet();
  endtask

  // A replayed mass cancel with session_seq 0 or a replayed session-down
  // message was made by a disconnect, so it takes its session down again.
  // One session is defined again after.
  task automatic test_replay_down();
    crl_frame_t frame;
    define_all();
    settings.replay_mode = 1'b1;
    repeat (4) @(negedge clk);
    for (int unsigned session = 0; session < UsedSessions; session++) begin
      logic [31:0] session_seq;
      session_seq = (session % 2 == 1) ? 32'd0 : 32'd20 + 32'(session);
      retire      = '0;
      if (session % 4 == 3) begin
        frame              = disconnect_frame(session, 1'b0, now_ns);
        retire.result.kind = ResAdminAck;
      end else begin
        frame              = make_frame(MsgMassCancel, session, session_seq, now_ns);
        retire.result.kind = ResMassDone;
      end
      retire.frame = frame;
      retire.first = 1'b1;
      retire_valid = 1'b1;
      @(negedge clk);
      retire_valid = 1'b0;
      @(negedge clk);
      if (session_seq == 0) begin
        sessions[session].enable = 1'b0;
      end else begin
        sessions[session].expected = session_seq + 1;
      end
      next_seq[session] = sessions[session].expected;
    end
    define_session(1, 1 % NumPorts, 1'b1, 1'b0, 0, 0);
    next_seq[1] = 32'd1;
    settings.replay_mode = 1'b0;

    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned session = port; session < UsedSessions; session += NumPorts) begin
        send_frame(port, make_frame(MsgNewOrder, session, next_seq[session], next_stamp(port)));
        next_seq[session]++;
      end
    end
    wait_quiet();
    if (model_rejects == 0) begin
      $error("replay_down: no frame met a disabled session");
      errors++;
    end
  endtask

  // Definitions that the front rejected retire with ResReject and must
  // leave the session table as it was.
  task automatic test_define_reject();
    define_all();
    for (int unsigned round = 0; round < 3; round++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        send_frame(port, make_frame(MsgNewOrder, port, next_seq[port], next_stamp(port)));
        next_seq[port]++;
      end
      wait_quiet();
      for (int unsigned session = 0; session < UsedSessions; session++) begin
        retire_define(session, (session + 1) % NumPorts, round[0], ~sessions[session].cod,
                      $urandom_range(1, 5), $urandom_range(1, 5), ResReject);
      end
      retire_define(NumSessions + round, 0, 1'b1, 1'b1, 0, 0, ResReject);
      retire_define(32'hFFFF, 0, 1'b0, 1'b0, 0, 0, ResReject);
    end

    // sequence numbers, ports, enables and the unthrottled buckets all held
    for (int unsigned port = 0; port < NumPorts; port++) begin
      for (int unsigned count = 0; count < 4; count++) begin
        send_frame(port, make_frame(MsgNewOrder, port, next_seq[port], next_stamp(port)));
        next_seq[port]++;
      end
      send_frame(port, make_frame(MsgSessionDown, port, 32'd0, next_stamp(port)));
    end
    wait_quiet();
    if (model_rejects != 0) begin
      $error("define_reject: %0d frames rejected after rejected definitions", model_rejects);
      errors++;
    end
  endtask

  task automatic test_rate();
    int unsigned start_entries;
    int unsigned start_cycle;
    real         interval;
    sink_percent  = 100;
    valid_percent = 100;
    define_all();
    for (int unsigned count = 0; count < 2000; count++) begin
      @(negedge clk);
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (beat_queue[port].size() < 8) begin
          send_frame(port, make_frame(MsgNewOrder, port, next_seq[port], next_stamp(port)));
          next_seq[port]++;
        end
      end
      if (count == 500) begin
        start_entries = entries_out;
        start_cycle   = cycle;
      end
    end
    interval = real'(cycle - start_cycle) / real'(entries_out - start_entries);
    $display("MEASURED ingress_interval %0.2f", interval);
    if (NumPorts > 1 && interval > 2.05) begin
      $error("ingress interval %0.2f cycles, target 2", interval);
      errors++;
    end
    wait_quiet();
  endtask

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // Reset rises just after a clock edge, and the drivers offer a beat on
  // every port in the first cycle after it.
  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      beat_queue[port].delete();
      sent[port].delete();
      last_stamp[port] = '0;
    end
    retire_valid  = 1'b0;
    cod_valid     = 1'b0;
    flush_drivers = 1'b1;
    repeat (3) @(negedge clk);
    flush_drivers = 1'b0;
    model_reset();
    for (int unsigned port = 0; port < NumPorts; port++) begin
      send_frame(port, make_frame(MsgNewOrder, port, 32'd1, now_ns));
    end
    beats_before_ready = 0;
    @(posedge clk);
    rst_n <= 1'b1;
    wait (ready);
    if (beats_before_ready != 0) begin
      $error("reset: %0d beats taken before the walk ended", beats_before_ready);
      errors++;
    end
  endtask

  task automatic test_reset();
    define_all();
    repeat (400) begin
      @(negedge clk);
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (beat_queue[port].size() < 12 && $urandom_range(3) == 0) random_frame(port);
      end
    end
    apply_reset();
    // the table was cleared, so the first frames meet a disabled session
    wait_quiet();
    test_random(1000);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));

    settings                 = '0;
    settings.future_bound_ns = 32'(FutureBound);
    retire                   = '0;
    retire_valid             = 1'b0;
    cod_valid                = 1'b0;
    cod_session              = '0;
    cod_port                 = '0;
    valid_percent            = 80;
    sink_percent             = 70;
    entries_out              = 0;
    beats_before_ready       = 0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      rx_req[port]     = '0;
      last_stamp[port] = '0;
    end
    model_reset();

    repeat (3) @(negedge clk);
    @(posedge clk);
    rst_n <= 1'b1;
    wait (ready);
    if (beats_before_ready != 0) begin
      $error("%0d beats taken before the walk ended", beats_before_ready);
      errors++;
    end

    case (test_name)
      "random":           test_random(4000);
      "field_checks":     test_field_checks();
      "sequence":         test_sequence();
      "throttle":         test_throttle();
      "session_down":     test_session_down();
      "idle_ports":       test_idle_ports();
      "idle_bound_write": test_idle_bound_write();
      "replay":           test_replay();
      "rate":             test_rate();
      "define_reject":    test_define_reject();
      "replay_down":      test_replay_down();
      "reset":            test_reset();
      default: begin
        $error("unknown test %s", test_name);
        errors++;
      end
    endcase

    wait_quiet();
    settle_model();
    if (seen_accepts != model_accepts || seen_rejects != model_rejects ||
        seen_duplicates != model_duplicates || seen_throttled != model_throttled ||
        seen_heartbeats != model_heartbeats) begin
      $error(
          "events: accept %0d/%0d reject %0d/%0d duplicate %0d/%0d throttled %0d/%0d heartbeat %0d/%0d (seen/model)",
          seen_accepts, model_accepts, seen_rejects, model_rejects, seen_duplicates,
          model_duplicates, seen_throttled, model_throttled, seen_heartbeats, model_heartbeats);
      errors++;
    end
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (seen_port_accepts[port] != model_port_accepts[port] ||
          seen_port_rejects[port] != model_port_rejects[port]) begin
        $error("port %0d events: accept %0d/%0d reject %0d/%0d (seen/model)", port,
               seen_port_accepts[port], model_port_accepts[port], seen_port_rejects[port],
               model_port_rejects[port]);
        errors++;
      end
    end
    for (int unsigned reason = 0; reason < 256; reason++) begin
      if (seen_reasons[reason] != model_reasons[reason]) begin
        $error("reason %h events: %0d seen, %0d in the model", reason, seen_reasons[reason],
               model_reasons[reason]);
        errors++;
      end
    end
    $display(
        "tb_crl_ingress: %0d entries, %0d accepts, %0d rejects, %0d duplicates, %0d throttled, %0d heartbeats",
        entries_out, model_accepts, model_rejects, model_duplicates, model_throttled,
        model_heartbeats);
    if (entries_out == 0) begin
      $error("no entry reached the port queues");
      errors++;
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "tb_crl_ingress: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
