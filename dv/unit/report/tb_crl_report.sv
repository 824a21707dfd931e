// ============================================================================
// tb_crl_report.sv
// Retire-driven test of the report and feed formatter
// ============================================================================

module tb_crl_report;

  import crl_pkg::*;

  function automatic crl_cfg_t test_cfg();
    crl_cfg_t cfg;
    cfg = CfgSmall;
    cfg.NumPorts = 4;
    cfg.NumSessions = 32;
    cfg.NumInstruments = 16;
    return cfg;
  endfunction

`ifdef TB_CFG_DEFAULT
  localparam crl_cfg_t Cfg = CfgDefault;
`else
  localparam crl_cfg_t Cfg = test_cfg();
`endif

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumSessions = Cfg.NumSessions;
  localparam int unsigned NumInstruments = Cfg.NumInstruments;
  localparam int unsigned NumChannels = 256;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned DefinedSessions = 24;
  localparam int unsigned DisabledSessions = 4;
  localparam int unsigned SlowPort = 0;
  localparam int unsigned SlowTimeout = 1000;
  localparam int unsigned SlowReportInterval = 120;
  localparam int unsigned Fills = 64;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_report: watchdog expired at cycle %0d", cycle);
    end
  end

  logic                            ready;
  logic                            init_done;
  crl_settings_t                   settings;
  logic                            retire_valid;
  logic                            retire_ready;
  crl_retire_t                     retire;
  logic                            reject_valid;
  logic                            reject_ready;
  crl_port_report_t                reject;
  logic             [        31:0] commit_units;
  logic                            suppress;
  crl_axis_req_t    [NumPorts-1:0] tx_req;
  crl_axis_rsp_t    [NumPorts-1:0] tx_rsp;
  crl_axis_req_t                   feed_req;
  crl_axis_rsp_t                   feed_rsp;
  logic             [NumPorts-1:0] port_failed;
  logic             [NumPorts-1:0] port_fail_clear;
  crl_events_t                     events;

  crl_report #(
      .Cfg       (Cfg),
      .axis_req_t(crl_axis_req_t),
      .axis_rsp_t(crl_axis_rsp_t)
  ) u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ready_i          (ready),
      .init_done_o      (init_done),
      .settings_i       (settings),
      .retire_valid_i   (retire_valid),
      .retire_ready_o   (retire_ready),
      .retire_i         (retire),
      .reject_valid_i   (reject_valid),
      .reject_ready_o   (reject_ready),
      .reject_i         (reject),
      .commit_units_i   (commit_units),
      .suppress_i       (suppress),
      .tx_req_o         (tx_req),
      .tx_rsp_i         (tx_rsp),
      .feed_req_o       (feed_req),
      .feed_rsp_i       (feed_rsp),
      .port_failed_o    (port_failed),
      .port_fail_clear_i(port_fail_clear),
      .events_o         (events)
  );

  // ----------------------------------------------------------------------------
  // Reference model
  // ----------------------------------------------------------------------------

  typedef struct {
    crl_report_t report;
    int unsigned record_units;
  } port_expect_t;

  // Feed event as the interface lays it out, up to four beats
  typedef struct packed {
    logic [63:0] imbalance;
    logic [31:0] second_value;
    logic [31:0] first_value;
    logic [31:0] order_id;
    logic [31:0] time_offset;
    logic [31:0] channel_seq;
    logic [15:0] instrument;
    logic [7:0]  flags;
    logic [7:0]  event_type;
  } feed_event_t;

  localparam int unsigned FlagSide    = 0;
  localparam int unsigned FlagSold    = 1;
  localparam int unsigned FlagUncross = 2;

  typedef struct {
    feed_event_t event_data;
    int unsigned beats;
    logic [7:0]  channel;
    int unsigned record_units;
  } feed_expect_t;

  function automatic int unsigned event_beats(logic [7:0] event_type);
    case (event_type)
      FeedState, FeedTime: return 2;
      FeedIndicative:      return 4;
      default:             return 3;
    endcase
  endfunction

  logic               model_bound           [   NumSessions];
  int unsigned        model_port            [   NumSessions];
  logic         [7:0] model_channel         [NumInstruments];
  int unsigned        model_sequence        [   NumChannels];
  logic               model_time_valid      [   NumChannels];
  logic        [31:0] model_time_upper      [   NumChannels];
  port_expect_t       expect_retire         [      NumPorts] [$];
  crl_report_t        expect_reject         [      NumPorts] [$];
  feed_expect_t       expect_feed           [             $];
  int unsigned        expected_reports      [      NumPorts];
  int unsigned        expected_feed = 0;
  logic               model_suppress = 1'b0;
  logic               beat_suppress = 1'b0;

  function automatic void model_reset();
    for (int session = 0; session < NumSessions; session++) begin
      model_bound[session] = 1'b0;
      model_port[session]  = 0;
    end
    for (int instrument = 0; instrument < NumInstruments; instrument++) begin
      model_channel[instrument] = '0;
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      model_sequence[channel]   = 0;
      model_time_valid[channel] = 1'b0;
      model_time_upper[channel] = '0;
    end
  endfunction

  function automatic void expect_report(crl_report_t report, int unsigned record_units);
    int unsigned session;
    session = report.session;
    if (beat_suppress || session >= NumSessions || !model_bound[session]) return;
    expect_retire[model_port[session]].push_back('{report: report, record_units: record_units});
    expected_reports[model_port[session]]++;
  endfunction

  // Suppressed events still take their sequence numbers and move the
  // channel's time
  function automatic void expect_event(feed_event_t feed, logic [7:0] channel,
                                       int unsigned record_units);
    model_sequence[channel]++;
    feed.channel_seq = model_sequence[channel];
    if (!beat_suppress) begin
      expect_feed.push_back('{event_data: feed, beats: event_beats(feed.event_type),
                            channel: channel, record_units: record_units});
      expected_feed++;
    end
  endfunction

  function automatic crl_report_t new_report(crl_retire_t beat, logic [7:0] kind,
                                             logic [15:0] session, logic [31:0] session_seq);
    crl_report_t report;
    report             = '0;
    report.report_type = kind;
    report.reason      = beat.result.reason;
    report.session     = session;
    report.session_seq = session_seq;
    report.timestamp   = beat.frame.timestamp;
    report.body.price  = beat.result.price;
    return report;
  endfunction

  // A self-trade decrement also cancels the reduced quantity of the aggressor
  function automatic crl_report_t decrement_report(crl_retire_t beat, logic [31:0] request_seq);
    crl_report_t report;
    report = new_report(beat, RptCancelled, 16'(beat.result.contra_session), request_seq);
    report.reason = RsnSelfTrade;
    report.body.order_id = beat.result.contra_id;
    report.body.quantity = beat.result.quantity;
    report.body.leaves = beat.result.contra_leaves;
    return report;
  endfunction

  // Section 6 of the behavioral contract, one result kind at a time
  function automatic void model_beat(crl_retire_t beat);
    crl_result_t              result;
    crl_seq_flags_t           seq_flags;
    logic                     from_control;
    logic              [15:0] requester;
    logic              [31:0] request_seq;
    logic              [31:0] owner_seq;
    crl_report_t              report;
    crl_report_t              other;
    feed_event_t              feed;
    logic                     has_feed;
    logic              [ 7:0] feed_channel;
    crl_body_session_t        session_body;
    crl_body_inst_t           inst_body;

    result = beat.result;
    seq_flags = crl_seq_flags_t'(beat.frame.header.flags);
    from_control = (seq_flags.port == PortW'(NumPorts));
    requester = beat.frame.header.session;
    request_seq = from_control ? 32'd0 : beat.frame.header.session_seq;
    owner_seq    = (!from_control && 16'(result.order_session) == requester) ?
        beat.frame.header.session_seq : 32'd0;

    // Definitions take effect for every later beat
    if (beat.first && result.kind == ResAdminAck) begin
      if (beat.frame.header.msg_type == MsgSessionDefine) begin
        session_body = crl_body_session_t'(beat.frame.body);
        if (session_body.session < NumSessions) begin
          model_bound[session_body.session] = session_body.enable && (session_body.port < NumPorts);
          model_port[session_body.session] = session_body.port;
        end
      end
      if (beat.frame.header.msg_type == MsgInstDefine) begin
        inst_body = crl_body_inst_t'(beat.frame.body);
        if (inst_body.instrument < NumInstruments) begin
          model_channel[inst_body.instrument] = inst_body.channel;
        end
      end
    end

    has_feed             = 1'b0;
    feed                 = '0;
    feed.instrument      = 16'(result.instrument);
    feed.time_offset     = beat.frame.timestamp[31:0];
    feed.order_id        = result.order_id;
    feed.flags[FlagSide] = result.flags.side;
    feed_channel         = model_channel[result.instrument];

    case (result.kind)
      ResPlace: begin
        report = new_report(
            beat,
            (beat.frame.header.msg_type == MsgModify) ? RptModified : RptAccepted,
            16'(result.order_session),
            owner_seq
        );
        report.body.order_id = result.order_id;
        report.body.leaves = result.leaves;
        expect_report(report, beat.journal_units);
        has_feed          = 1'b1;
        feed.event_type   = FeedAdd;
        feed.first_value  = result.price;
        feed.second_value = result.display;
      end
      ResFill: begin
        report               = new_report(beat, RptFill, 16'(result.contra_session), request_seq);
        report.reason        = LiqAggressor;
        report.body.order_id = result.contra_id;
        report.body.quantity = result.quantity;
        report.body.leaves   = result.contra_leaves;
        expect_report(report, beat.journal_units);
        other               = new_report(beat, RptFill, 16'(result.order_session), 32'd0);
        other.reason        = LiqPassive;
        other.body.order_id = result.order_id;
        other.body.quantity = result.quantity;
        other.body.leaves   = result.leaves;
        expect_report(other, beat.journal_units);
        has_feed             = 1'b1;
        feed.event_type      = result.flags.refill ? FeedExecReplenish : FeedExecute;
        feed.first_value     = result.quantity;
        feed.second_value    = result.display;
        feed.flags[FlagSold] = !result.flags.side;
      end
      ResCancel: begin
        report = new_report(beat, RptCancelled, 16'(result.order_session), owner_seq);
        report.body.order_id = result.order_id;
        report.body.quantity = result.quantity;
        expect_report(report, beat.journal_units);
        if (result.flags.stp_contra) begin
          expect_report(decrement_report(beat, request_seq), beat.journal_units);
        end
        has_feed         = result.flags.was_resting;
        feed.event_type  = FeedDelete;
        feed.first_value = result.display;
      end
      ResReduce: begin
        report = new_report(beat, RptModified, 16'(result.order_session), owner_seq);
        report.body.order_id = result.order_id;
        report.body.quantity = result.quantity;
        report.body.leaves = result.leaves;
        expect_report(report, beat.journal_units);
        if (result.flags.stp_contra) begin
          expect_report(decrement_report(beat, request_seq), beat.journal_units);
        end
        has_feed          = (result.quantity != 0);
        feed.event_type   = FeedReduce;
        feed.first_value  = result.quantity;
        feed.second_value = result.display;
      end
      ResUnlink: begin
        has_feed         = 1'b1;
        feed.event_type  = FeedDelete;
        feed.first_value = result.display;
      end
      ResReject: begin
        if (!from_control) begin
          report               = new_report(beat, RptRejected, requester, request_seq);
          report.body          = '0;
          report.body.order_id = result.order_id;
          expect_report(report, beat.journal_units);
        end
      end
      ResState: begin
        has_feed        = 1'b1;
        feed.event_type = FeedState;
        feed.order_id   = 32'(result.state);
        feed.flags      = '0;
      end

      // A definition that passes, removal included, returns the instrument to
      // closed on the channel it names
      ResAdminAck: begin
        if (beat.first && beat.frame.header.msg_type == MsgInstDefine) begin
          inst_body       = crl_body_inst_t'(beat.frame.body);
          has_feed        = 1'b1;
          feed.event_type = FeedState;
          feed.instrument = inst_body.instrument;
          feed.order_id   = 32'(StateClosed);
          feed.flags      = '0;
          feed_channel    = inst_body.channel;
        end
      end

      // Volumes are 64 bits, with the upper half in order_id
      ResIndicative: begin
        has_feed          = 1'b1;
        feed.event_type   = FeedIndicative;
        feed.flags        = '0;
        feed.order_id     = result.price;
        feed.first_value  = result.quantity;
        feed.second_value = result.order_id;
        feed.imbalance    = {result.contra_leaves, result.leaves};
      end
      ResUncross: begin
        has_feed          = 1'b1;
        feed.event_type   = FeedUncross;
        feed.flags        = '0;
        feed.order_id     = result.price;
        feed.first_value  = result.quantity;
        feed.second_value = result.order_id;
      end
      ResAuctionFill: begin
        report               = new_report(beat, RptFill, 16'(result.order_session), 32'd0);
        report.reason        = LiqAuction;
        report.body.order_id = result.order_id;
        report.body.quantity = result.quantity;
        report.body.leaves   = result.leaves;
        expect_report(report, beat.journal_units);
        has_feed                = 1'b1;
        feed.event_type         = result.flags.refill ? FeedExecReplenish : FeedExecute;
        feed.first_value        = result.quantity;
        feed.second_value       = result.display;
        feed.flags[FlagUncross] = 1'b1;
      end
      ResMassDone: begin
        if (!from_control && beat.frame.header.session_seq != 0) begin
          report               = new_report(beat, RptMassDone, requester, request_seq);
          report.body          = '0;
          report.body.quantity = result.quantity;
          expect_report(report, beat.journal_units);
        end
      end
      default: begin
      end
    endcase

    // A FeedTime goes first when the channel's upper half is new
    if (has_feed) begin
      logic        [7:0] channel;
      feed_event_t       time_event;
      channel = feed_channel;
      if (!model_time_valid[channel] ||
          model_time_upper[channel] != beat.frame.timestamp[63:32]) begin
        time_event                = '0;
        time_event.event_type     = FeedTime;
        time_event.instrument     = feed.instrument;
        time_event.time_offset    = beat.frame.timestamp[63:32];
        model_time_valid[channel] = 1'b1;
        model_time_upper[channel] = beat.frame.timestamp[63:32];
        expect_event(time_event, channel, beat.journal_units);
      end
      expect_event(feed, channel, beat.journal_units);
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Stimulus
  // ----------------------------------------------------------------------------

  int unsigned journal_units = 0;
  int unsigned retire_gap_percent = 30;
  int unsigned reject_percent = 0;
  int unsigned tready_percent            [NumPorts];
  int unsigned feed_tready_percent = 100;
  logic        slow_mode = 1'b0;
  logic        stall_slow = 1'b0;
  int unsigned accepted_beats = 0;
  int unsigned handshake_cycle = 0;

  function automatic crl_retire_t define_session(int unsigned session, int unsigned port,
                                                 logic enable);
    crl_retire_t       beat;
    crl_body_session_t body;
    beat                       = '0;
    body                       = '0;
    body.session               = 16'(session);
    body.port                  = 6'(port);
    body.enable                = enable;
    beat.frame.header.msg_type = MsgSessionDefine;
    beat.frame.header.flags    = 8'(NumPorts);
    beat.frame.body            = body;
    beat.result.kind           = ResAdminAck;
    beat.first                 = 1'b1;
    beat.last                  = 1'b1;
    return beat;
  endfunction

  // The front acknowledges a definition with its instrument and the state
  // closed in the result
  function automatic crl_retire_t define_instrument(int unsigned instrument, int unsigned channel,
                                                    logic enable = 1'b1,
                                                    logic [63:0] timestamp = '0);
    crl_retire_t    beat;
    crl_body_inst_t body;
    beat                       = '0;
    body                       = '0;
    body.instrument            = 16'(instrument);
    body.channel               = 8'(channel);
    body.enable                = enable;
    body.tick_size             = 16'(enable);
    body.lot_size              = 16'(enable);
    beat.frame.header.msg_type = MsgInstDefine;
    beat.frame.header.flags    = 8'(NumPorts);
    beat.frame.header.session  = 16'($urandom_range(0, NumSessions - 1));
    beat.frame.timestamp       = timestamp;
    beat.frame.body            = body;
    beat.gseq                  = {$urandom, $urandom};
    beat.result.kind           = ResAdminAck;
    beat.result.flags.last     = 1'b1;
    beat.result.instrument     = 10'(instrument);
    beat.result.order_session  = 12'(beat.frame.header.session);
    beat.result.state          = StateClosed;
    beat.first                 = 1'b1;
    beat.last                  = 1'b1;
    return beat;
  endfunction

  function automatic logic [63:0] traffic_time();
    return {32'h0000_00E8 + 32'($urandom_range(0, 3) == 0), $urandom};
  endfunction

  function automatic logic [11:0] random_session();
    if ($urandom_range(0, 3) != 0) begin
      return 12'($urandom_range(0, DefinedSessions + DisabledSessions + 3));
    end
    return 12'($urandom_range(0, NumSessions + 3));
  endfunction

  function automatic crl_retire_t random_beat();
    crl_retire_t beat;
    crl_res_kind_e kinds[13] = '{
        ResAdminAck,
        ResPlace,
        ResFill,
        ResCancel,
        ResReduce,
        ResUnlink,
        ResReject,
        ResState,
        ResIndicative,
        ResAuctionFill,
        ResMassDone,
        ResStep,
        ResUncross
    };
    crl_msg_type_e types[5] = '{MsgNewOrder, MsgCancel, MsgModify, MsgMassCancel, MsgTradingState};
    crl_seq_flags_t flags;
    beat = '0;
    flags = '0;
    flags.port = 6'(($urandom_range(0, 9) == 0) ? NumPorts : $urandom_range(0, NumPorts - 1));
    flags.late = 1'($urandom);
    beat.gseq = {$urandom, $urandom};
    beat.frame.header.msg_type = types[$urandom_range(0, 4)];
    beat.frame.header.flags = flags;
    beat.frame.header.session = 16'(random_session());
    beat.frame.header.session_seq = ($urandom_range(0, 7) == 0) ? 32'd0 : $urandom;
    beat.frame.timestamp = traffic_time();
    beat.frame.body = {$urandom, $urandom, $urandom, $urandom};
    beat.result.kind = kinds[$urandom_range(0, 12)];
    beat.result.reason = 8'($urandom);
    beat.result.flags = 8'($urandom);
    beat.result.instrument = 10'($urandom_range(0, NumInstruments - 1));
    beat.result.order_id = $urandom;
    beat.result.order_session = ($urandom_range(0, 3) == 0) ? 12'(beat.frame.header.session) :
        random_session();
    beat.result.contra_id = $urandom;
    beat.result.contra_session = ($urandom_range(0, 1) == 0) ? 12'(beat.frame.header.session) :
        random_session();
    beat.result.price = $urandom;
    beat.result.quantity = ($urandom_range(0, 5) == 0) ? 32'd0 : $urandom;
    beat.result.leaves = $urandom;
    beat.result.contra_leaves = $urandom;
    beat.result.display = $urandom;
    beat.result.state = crl_trade_state_e'($urandom_range(0, 4));
    beat.result.pool_op = crl_pool_op_e'($urandom_range(0, 3));
    beat.first = 1'($urandom);
    beat.last = 1'($urandom);
    return beat;
  endfunction

  function automatic crl_retire_t fill_beat(int unsigned aggressor, int unsigned resting,
                                            int unsigned instrument);
    crl_retire_t beat;
    beat                       = random_beat();
    beat.frame.header.flags    = 8'(0);
    beat.frame.header.msg_type = MsgNewOrder;
    beat.frame.header.session  = 16'(aggressor);
    beat.result.kind           = ResFill;
    beat.result.contra_session = 12'(aggressor);
    beat.result.order_session  = 12'(resting);
    beat.result.instrument     = 10'(instrument);
    beat.frame.timestamp[63:32] = 32'h0000_00E8;
    return beat;
  endfunction

  // A book event that always reaches the feed
  function automatic crl_retire_t book_beat(crl_res_kind_e kind, int unsigned instrument,
                                            logic [63:0] timestamp);
    crl_retire_t beat;
    beat                       = random_beat();
    beat.frame.header.msg_type = MsgNewOrder;
    beat.frame.timestamp       = timestamp;
    beat.result.kind           = kind;
    beat.result.instrument     = 10'(instrument);
    beat.first                 = 1'b1;
    return beat;
  endfunction

  // Drives one retire beat, then hands it to the model at the handshake. Stimulus
  // changes just after a falling edge and ready is sampled once it has settled.
  task automatic send_beat(crl_retire_t beat);
    while (retire_gap_percent != 0 && $urandom_range(
        0, 99
    ) < retire_gap_percent) begin
      @(negedge clk);
    end
    journal_units += 1 + $urandom_range(0, 2);
    beat.journal_units = journal_units;
    retire_valid = 1'b1;
    retire = beat;
    #1;
    // The formatter takes the suppress setting of the cycle a beat is first offered
    beat_suppress = model_suppress;
    while (!retire_ready) begin
      @(negedge clk);
      #1;
    end
    handshake_cycle = cycle;
    model_beat(beat);
    accepted_beats++;
    @(negedge clk);
    retire_valid = 1'b0;
    retire = '0;
  endtask

  // Ingress rejects, running beside the retire stream
  int unsigned rejects_sent = 0;
  int unsigned rejects_wanted = 0;

  initial begin
    reject_valid = 1'b0;
    reject = '0;
    wait (rst_n && init_done && ready);
    forever begin
      @(negedge clk);
      if (rejects_sent < rejects_wanted && $urandom_range(0, 99) < reject_percent) begin
        crl_port_report_t item;
        item = '0;
        item.port = 6'($urandom_range(0, NumPorts - 1));
        item.report = {
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        };
        item.report.report_type = RptRejected;
        reject_valid = 1'b1;
        reject = item;
        #1;
        while (!reject_ready) begin
          @(negedge clk);
          #1;
        end
        expect_reject[item.port].push_back(item.report);
        expected_reports[item.port]++;
        rejects_sent++;
        @(negedge clk);
        reject_valid = 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Output monitors
  // ----------------------------------------------------------------------------

  int unsigned                received_reports            [NumPorts];
  int unsigned                received_feed = 0;
  int unsigned                drop_events = 0;
  int unsigned                feed_events = 0;
  int unsigned                first_port_beat_cycle = 0;
  logic                       first_port_beat_seen = 1'b0;
  int unsigned                feed_first_cycle = 0;
  int unsigned                feed_last_cycle = 0;
  int unsigned                slow_first_valid_cycle = 0;
  logic                       slow_seen_valid = 1'b0;
  int unsigned                slow_fail_cycle = 0;
  int unsigned                drained_reports = 0;

  logic        [NumPorts-1:0] tx_valid;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) tx_valid[port] = tx_req[port].tvalid;
  end

  always @(negedge clk) begin
    #2;
    if (rst_n) begin
      drop_events <= drop_events + 32'(events.report_drop);
      drained_reports <= drained_reports + 32'(u_dut.drain != '0);
      feed_events <= feed_events + 32'(events.feed_event);
      if (port_failed[SlowPort] && slow_fail_cycle == 0) slow_fail_cycle <= cycle;
      if (tx_req[SlowPort].tvalid && !slow_seen_valid) begin
        slow_seen_valid        <= 1'b1;
        slow_first_valid_cycle <= cycle;
      end
      if (!ready) begin
        if (feed_req.tvalid || tx_valid != '0) begin
          $error("output valid before ready");
          errors++;
        end
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_monitor
    logic [63:0] beats[4];
    int unsigned beat_index = 0;
    int unsigned commit_at_first = 0;

    always @(negedge clk) begin
      #2;
      if (!rst_n) beat_index = 0;
      if (rst_n && tx_req[port].tvalid && tx_rsp[port].tready) begin
        if (beat_index == 0) begin
          commit_at_first = commit_units;
          if (!first_port_beat_seen) begin
            first_port_beat_seen  = 1'b1;
            first_port_beat_cycle = cycle;
          end
        end
        if (tx_req[port].tkeep != 8'hFF || tx_req[port].tdest != 0) begin
          $error("port %0d: tkeep %h tdest %h", port, tx_req[port].tkeep, tx_req[port].tdest);
          errors++;
        end
        if (tx_req[port].tlast != (beat_index == 3)) begin
          $error("port %0d: tlast on beat %0d", port, beat_index);
          errors++;
        end
        beats[beat_index] = tx_req[port].tdata;
        if (beat_index == 3) begin
          crl_report_t seen;
          seen = {beats[3], beats[2], beats[1], beats[0]};
          received_reports[port]++;
          if (expect_retire[port].size() != 0 && expect_retire[port][0].report == seen) begin
            if (settings.durable && commit_at_first < expect_retire[port][0].record_units) begin
              $error("port %0d: report left at commit %0d before its record %0d", port,
                     commit_at_first, expect_retire[port][0].record_units);
              errors++;
            end
            void'(expect_retire[port].pop_front());
          end else if (expect_reject[port].size() != 0 && expect_reject[port][0] == seen) begin
            void'(expect_reject[port].pop_front());
          end else begin
            $error("port %0d: unexpected report %h", port, seen);
            if (expect_retire[port].size() != 0) begin
              $display("  retire head %h", expect_retire[port][0].report);
            end
            if (expect_reject[port].size() != 0) begin
              $display("  reject head %h", expect_reject[port][0]);
            end
            errors++;
          end
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
    end
  end

  logic         [63:0] feed_beats               [4];
  int unsigned         feed_beat_index = 0;
  int unsigned         feed_length = 0;
  int unsigned         feed_commit_at_first = 0;
  int unsigned         feed_beat_count = 0;
  feed_expect_t        seen_feed                [$];

  // The instrument field of a FeedTime is left open by the interface, so it
  // is not compared
  always @(negedge clk) begin
    #2;
    if (!rst_n) feed_beat_index = 0;
    if (rst_n && feed_req.tvalid && feed_rsp.tready) begin
      feed_beat_count++;
      if (feed_beat_index == 0) begin
        feed_commit_at_first = commit_units;
        feed_length          = event_beats(feed_req.tdata[7:0]);
        feed_beats           = '{default: '0};
        if (received_feed == 0) feed_first_cycle = cycle;
      end
      if (feed_req.tkeep != 8'hFF || feed_req.tlast != (feed_beat_index == feed_length - 1)) begin
        $error("feed: tkeep %h tlast %0d on beat %0d of %0d", feed_req.tkeep, feed_req.tlast,
               feed_beat_index, feed_length);
        errors++;
      end
      feed_beats[feed_beat_index] = feed_req.tdata;
      if (feed_beat_index == feed_length - 1) begin
        feed_event_t seen;
        feed_event_t want;
        seen = {feed_beats[3], feed_beats[2], feed_beats[1], feed_beats[0]};
        received_feed++;
        seen_feed.push_back('{event_data: seen, beats: feed_length, channel: feed_req.tdest,
                            record_units: 0});
        feed_last_cycle = cycle;
        if (expect_feed.size() == 0) begin
          $error("feed: unexpected event %h", seen);
          errors++;
        end else begin
          want = expect_feed[0].event_data;
          if (want.event_type == FeedTime) want.instrument = seen.instrument;
          if (want != seen || expect_feed[0].channel != feed_req.tdest) begin
            $error("feed: event %h on channel %0d, expected %h on channel %0d", seen,
                   feed_req.tdest, want, expect_feed[0].channel);
            errors++;
          end
          if (settings.durable && feed_commit_at_first < expect_feed[0].record_units) begin
            $error("feed: event left at commit %0d before its record %0d", feed_commit_at_first,
                   expect_feed[0].record_units);
            errors++;
          end
          void'(expect_feed.pop_front());
        end
        feed_beat_index = 0;
      end else begin
        feed_beat_index++;
      end
    end
  end

  // Monitors sample once the falling-edge stimulus has settled, which is what
  // the next rising edge will see.

  // Receiver backpressure. The slow port takes one whole report per interval.
  always @(negedge clk) begin
    for (int port = 0; port < NumPorts; port++) begin
      if (stall_slow && port == SlowPort) begin
        tx_rsp[port].tready <= 1'b0;
      end else if (slow_mode && port == SlowPort) begin
        tx_rsp[port].tready <= (cycle % SlowReportInterval < 4);
      end else begin
        tx_rsp[port].tready <= ($urandom_range(0, 99) < tready_percent[port]);
      end
    end
    feed_rsp.tready <= ($urandom_range(0, 99) < feed_tready_percent);
  end

  // ----------------------------------------------------------------------------
  // Sequences
  // ----------------------------------------------------------------------------

  task automatic setup_tables();
    for (int session = 0; session < NumSessions; session++) begin
      if (session < DefinedSessions) begin
        send_beat(define_session(session, session % NumPorts, 1'b1));
      end else if (session < DefinedSessions + DisabledSessions) begin
        send_beat(define_session(session, session % NumPorts, 1'b0));
      end
    end
    // Several instruments share a channel
    for (int instrument = 0; instrument < NumInstruments; instrument++) begin
      send_beat(define_instrument(instrument, (instrument * 37) % 6));
    end
  endtask

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 200) begin
      @(posedge clk);
      if (expect_feed.size() == 0 && !retire_valid && !reject_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      for (int port = 0; port < NumPorts; port++) begin
        if (!(slow_mode && port == SlowPort) &&
            (expect_retire[port].size() != 0 || expect_reject[port].size() != 0)) begin
          quiet = 0;
        end
      end
    end
    @(negedge clk);
  endtask

  task automatic run_random(int unsigned beats);
    for (int unsigned index = 0; index < beats; index++) begin
      if ($urandom_range(0, 49) == 0) begin
        // Rebind a session or remap an instrument in mid-stream
        if ($urandom_range(0, 1) == 0) begin
          send_beat(define_session(
                    $urandom_range(
                        0, NumSessions + 2
                    ),
                    $urandom_range(
                        0, NumPorts
                    ),
                    1'($urandom_range(
                        0, 5) != 0)
                    ));
        end else begin
          int unsigned instrument;
          int unsigned channel;
          logic        enable;
          instrument = $urandom_range(0, NumInstruments - 1);
          channel    = $urandom_range(0, 7);
          enable     = ($urandom_range(0, 3) != 0);
          send_beat(define_instrument(instrument, channel, enable, traffic_time()));
        end
      end else begin
        send_beat(random_beat());
      end
    end
  endtask

  // Checks one logged event of a channel against literal values. The order ID
  // of a FeedState is the state, and FeedTime carries no instrument.
  task automatic check_logged(int unsigned channel, int unsigned index, logic [7:0] event_type,
                              int unsigned instrument, logic [31:0] time_offset);
    int unsigned found;
    found = 0;
    foreach (seen_feed[entry]) begin
      if (seen_feed[entry].channel == 8'(channel)) begin
        if (found == index) begin
          feed_event_t seen;
          seen = seen_feed[entry].event_data;
          if (seen.event_type != event_type || seen.channel_seq != index + 1 ||
              seen.time_offset != time_offset ||
              (event_type != FeedTime && seen.instrument != 16'(instrument)) ||
              (event_type == FeedState && (seen.order_id != 32'(StateClosed) || seen.flags != 0))) begin
            $error("channel %0d event %0d: %h, expected type %0d seq %0d instrument %0d time %h",
                   channel, index, seen, event_type, index + 1, instrument, time_offset);
            errors++;
          end
          return;
        end
        found++;
      end
    end
    $error("channel %0d: event %0d never arrived", channel, index);
    errors++;
  endtask

  function automatic int unsigned logged_count(int unsigned channel);
    int unsigned count;
    count = 0;
    foreach (seen_feed[entry]) count += 32'(seen_feed[entry].channel == 8'(channel));
    return count;
  endfunction

  // The definitions of setup_tables are the first events after reset, at
  // time 0: channel 0 holds instruments 0 and 6
  task automatic check_setup_feed();
    wait_idle();
    check_logged(0, 0, FeedTime, 0, 32'd0);
    check_logged(0, 1, FeedState, 0, 32'd0);
    check_logged(0, 2, FeedState, 6, 32'd0);
  endtask

  // Definitions between book events of the same instrument, of another
  // instrument on the same channel and of another channel, back to back.
  // Channels base to base + 2 are unused until then.
  task automatic definition_pass(int unsigned base);
    logic        [63:0] early;
    logic        [63:0] late;
    int unsigned        counts[3];
    early = {32'h0000_00E8, 32'h0001_0000 + 32'(base)};
    late  = {32'h0000_00E9, 32'h0000_0100 + 32'(base)};
    wait_idle();
    seen_feed.delete();

    // First definition, then the instrument's own traffic
    send_beat(define_instrument(3, base, 1'b1, early));
    send_beat(book_beat(ResPlace, 3, early + 1));
    send_beat(book_beat(ResPlace, 3, early + 2));

    // Redefinition onto a new channel with traffic right behind it
    send_beat(define_instrument(3, base + 1, 1'b1, early + 3));
    send_beat(book_beat(ResFill, 3, early + 4));

    // Definitions between events of another channel
    send_beat(book_beat(ResPlace, 5, early + 5));
    send_beat(define_instrument(7, base + 1, 1'b1, early + 6));
    send_beat(book_beat(ResPlace, 5, early + 7));
    send_beat(book_beat(ResPlace, 3, early + 8));

    // Redefinition on the same channel, a new time half, a removal
    send_beat(define_instrument(7, base + 1, 1'b1, early + 9));
    send_beat(book_beat(ResPlace, 7, early + 10));
    send_beat(define_instrument(3, base + 1, 1'b1, late));
    send_beat(define_instrument(7, base + 2, 1'b0, late + 1));
    send_beat(book_beat(ResPlace, 3, late + 2));
    wait_idle();

    check_logged(base, 0, FeedTime, 3, early[63:32]);
    check_logged(base, 1, FeedState, 3, early[31:0]);
    check_logged(base, 2, FeedAdd, 3, early[31:0] + 1);
    check_logged(base, 3, FeedAdd, 3, early[31:0] + 2);
    check_logged(base + 1, 0, FeedTime, 3, early[63:32]);
    check_logged(base + 1, 1, FeedState, 3, early[31:0] + 3);
    check_logged(base + 1, 3, FeedState, 7, early[31:0] + 6);
    check_logged(base + 1, 4, FeedAdd, 3, early[31:0] + 8);
    check_logged(base + 1, 5, FeedState, 7, early[31:0] + 9);
    check_logged(base + 1, 6, FeedAdd, 7, early[31:0] + 10);
    check_logged(base + 1, 7, FeedTime, 3, late[63:32]);
    check_logged(base + 1, 8, FeedState, 3, late[31:0]);
    check_logged(base + 1, 9, FeedAdd, 3, late[31:0] + 2);
    check_logged(base + 2, 0, FeedTime, 7, late[63:32]);
    check_logged(base + 2, 1, FeedState, 7, late[31:0] + 1);
    counts = '{logged_count(base), logged_count(base + 1), logged_count(base + 2)};
    if (counts != '{4, 10, 2}) begin
      $error("definition pass on channel %0d: %0d, %0d and %0d events", base, counts[0], counts[1],
             counts[2]);
      errors++;
    end
  endtask

  // Without gaps and with the feed or the ports holding the stages
  task automatic test_definitions();
    int unsigned saved_gap;
    int unsigned saved_feed;
    saved_gap = retire_gap_percent;
    saved_feed = feed_tready_percent;
    retire_gap_percent = 0;
    feed_tready_percent = 100;
    definition_pass(200);
    feed_tready_percent = 20;
    definition_pass(210);
    retire_gap_percent  = 40;
    feed_tready_percent = 60;
    definition_pass(220);
    retire_gap_percent  = saved_gap;
    feed_tready_percent = saved_feed;
  endtask

  task automatic test_latency();
    int unsigned start;
    retire_gap_percent = 0;
    for (int port = 0; port < NumPorts; port++) tready_percent[port] = 100;
    wait_idle();
    first_port_beat_seen = 1'b0;
    send_beat(fill_beat(1, 2, 3));
    start = handshake_cycle;
    wait (first_port_beat_seen);
    $display("MEASURED report_latency %0d", first_port_beat_cycle - start);
    if (first_port_beat_cycle - start > 7) begin
      $error("latency %0d cycles above the budget of 7", first_port_beat_cycle - start);
      errors++;
    end
    wait_idle();

    // Back-to-back fills with their reports spread over four ports: the
    // feed must carry every beat without a bubble
    received_feed = 0;
    feed_beat_count = 0;
    for (int index = 0; index < Fills; index++) begin
      send_beat(fill_beat(index % 2, 2 + index % 2, index % NumInstruments));
    end
    wait_idle();
    $display("MEASURED report_fill_cycles %0.2f",
             real'(feed_last_cycle - feed_first_cycle + 1) / Fills);
    if (feed_last_cycle - feed_first_cycle + 1 != feed_beat_count) begin
      $error("feed took %0d cycles for %0d beats of %0d fills",
             feed_last_cycle - feed_first_cycle + 1, feed_beat_count, Fills);
      errors++;
    end
  endtask

  // Decrement records from a live session pair, on one port and on two ports,
  // with the aggressor used up or not and the resting order cancelled or reduced
  task automatic test_decrement();
    crl_retire_t    beat;
    crl_res_flags_t flags;
    for (int port = 0; port < NumPorts; port++) tready_percent[port] = 60;
    for (int index = 0; index < 400; index++) begin
      beat = fill_beat(1 + index % 7, 2 + index % 9, index % NumInstruments);
      flags = '0;
      flags.stp_contra = 1'b1;
      flags.was_resting = 1'b1;
      flags.side = 1'($urandom);
      flags.last = 1'($urandom);
      beat.result.kind = ($urandom_range(0, 1) == 0) ? ResReduce : ResCancel;
      beat.result.reason = RsnSelfTrade;
      beat.result.flags = flags;
      beat.result.quantity = $urandom_range(1, 1000);
      beat.result.leaves = (beat.result.kind == ResCancel) ? 32'd0 : $urandom_range(1, 99);
      beat.result.contra_leaves = ($urandom_range(0, 2) == 0) ? 32'd0 : $urandom_range(1, 99);
      beat.frame.header.session_seq = $urandom_range(1, 1 << 20);
      send_beat(beat);
      if ($urandom_range(0, 3) == 0) send_beat(random_beat());
    end
  endtask

  task automatic test_slow_port();
    int unsigned stall_limit;
    int unsigned last_accept;
    int unsigned total;
    settings.port_timeout = SlowTimeout;
    slow_mode = 1'b1;
    retire_gap_percent = 0;
    // Fills whose passive side sits on the slow port, plus other traffic
    for (int index = 0; index < 300; index++) begin
      last_accept = cycle;
      send_beat(fill_beat(
                1, NumPorts * (index % (DefinedSessions / NumPorts)), index % NumInstruments));
      if (!port_failed[SlowPort] && cycle - last_accept > 4 * SlowTimeout) begin
        $error("retire stalled %0d cycles on the slow port", cycle - last_accept);
        errors++;
      end
    end
    stall_limit = cycle + 50;
    for (int index = 0; index < 100; index++) begin
      send_beat(fill_beat(
                1, NumPorts * (index % (DefinedSessions / NumPorts)), index % NumInstruments));
    end
    if (!port_failed[SlowPort]) begin
      $error("slow port was not failed");
      errors++;
    end else if (cycle > stall_limit + 100 * 6) begin
      $error("a failed port still stalls retire");
      errors++;
    end
    if (slow_fail_cycle - slow_first_valid_cycle < SlowTimeout ||
        slow_fail_cycle - slow_first_valid_cycle > SlowTimeout * 6 / 5 + 50) begin
      $error("port failed after %0d cycles, timeout %0d", slow_fail_cycle - slow_first_valid_cycle,
             SlowTimeout);
      errors++;
    end
    wait_idle();

    // The report on the wire finishes at the slow rate; everything else is dropped
    while (tx_req[SlowPort].tvalid) @(posedge clk);
    repeat (20) @(posedge clk);
    total = received_reports[SlowPort] + drop_events;
    $display("slow port: %0d queued reports drained", drained_reports);
    $display("slow port: %0d received, %0d dropped, %0d expected, failed at cycle %0d",
             received_reports[SlowPort], drop_events, expected_reports[SlowPort], slow_fail_cycle);
    if (received_reports[SlowPort] < 5) begin
      $error("slow port took only %0d reports before it failed", received_reports[SlowPort]);
      errors++;
    end
    if (total != expected_reports[SlowPort]) begin
      $error("slow port: received plus dropped %0d, expected %0d", total,
             expected_reports[SlowPort]);
      errors++;
    end
    if (port_failed[0] == 1'b0 || port_failed[NumPorts-1:1] != '0) begin
      $error("failed ports %b", port_failed);
      errors++;
    end

    // Clear the failure: the port carries reports again
    expect_retire[SlowPort].delete();
    expect_reject[SlowPort].delete();
    slow_mode = 1'b0;
    @(negedge clk);
    port_fail_clear[SlowPort] = 1'b1;
    @(negedge clk);
    port_fail_clear[SlowPort] = 1'b0;
    #1;
    if (port_failed[SlowPort]) begin
      $error("port failure did not clear");
      errors++;
    end
    settings.port_timeout = 65536;
    for (int index = 0; index < 50; index++) begin
      send_beat(fill_beat(
                1, NumPorts * (index % (DefinedSessions / NumPorts)), index % NumInstruments));
    end
    wait_idle();

    // A port that stops dead with a full queue and no traffic behind it. Each
    // report left in its queue is drained alone and counted once.
    begin
      int unsigned drops_before;
      int unsigned received_before;
      int unsigned expected_before;
      int unsigned drained_before;
      drops_before          = drop_events;
      received_before       = received_reports[SlowPort];
      expected_before       = expected_reports[SlowPort];
      drained_before        = drained_reports;
      settings.port_timeout = SlowTimeout;
      slow_mode             = 1'b1;
      stall_slow            = 1'b1;
      for (int index = 0; index < 6; index++) begin
        send_beat(fill_beat(1, NumPorts * (1 + index % 2), index % NumInstruments));
      end
      wait (port_failed[SlowPort]);
      repeat (100) @(negedge clk);
      $display("dead port: %0d received, %0d dropped, %0d drained, %0d expected",
               received_reports[SlowPort] - received_before, drop_events - drops_before,
               drained_reports - drained_before, expected_reports[SlowPort] - expected_before);
      if (drained_reports == drained_before) begin
        $error("dead port: no queued report was drained");
        errors++;
      end
      // The report on the wire stays there, because the port never takes it
      if (received_reports[SlowPort] - received_before + drop_events - drops_before +
              32'(tx_req[SlowPort].tvalid) != expected_reports[SlowPort] - expected_before) begin
        $error(
            "dead port: received plus dropped plus on the wire %0d, expected %0d",
            received_reports[SlowPort] - received_before + drop_events - drops_before + 32'(tx_req[SlowPort].tvalid),
            expected_reports[SlowPort] - expected_before);
        errors++;
      end
      // Only the report on the wire is still to come
      if (tx_req[SlowPort].tvalid) begin
        while (expect_retire[SlowPort].size() > 1) void'(expect_retire[SlowPort].pop_back());
      end else begin
        expect_retire[SlowPort].delete();
      end
      expect_reject[SlowPort].delete();
      stall_slow = 1'b0;
      slow_mode  = 1'b0;
      @(negedge clk);
      port_fail_clear[SlowPort] = 1'b1;
      @(negedge clk);
      port_fail_clear[SlowPort] = 1'b0;
      settings.port_timeout = 65536;
      wait_idle();
    end
  endtask

  // The feed events of the setup definitions left without the hold, so they
  // drain before it is turned on
  task automatic test_durable();
    wait_idle();
    settings.durable = 1'b1;
    fork
      run_random(400);
      begin
        // The journal commits in bursts, some time behind retire
        while (accepted_beats < 400 + 40) begin
          repeat ($urandom_range(1, 40)) @(negedge clk);
          if (commit_units < journal_units) begin
            commit_units <= commit_units + $urandom_range(1, journal_units - commit_units);
          end
        end
      end
    join_any
    repeat (10) begin
      repeat (30) @(negedge clk);
      commit_units <= journal_units;
    end
    wait_idle();
    settings.durable = 1'b0;
  endtask

  task automatic test_suppress();
    run_random(100);
    wait_idle();
    @(negedge clk);
    suppress = 1'b1;
    model_suppress = 1'b1;
    run_random(200);
    wait_idle();
    @(negedge clk);
    suppress = 1'b0;
    model_suppress = 1'b0;
    run_random(200);
    wait_idle();

    // Suppression follows each beat from the cycle it is first offered, also while
    // earlier beats still wait in the formatter
    for (int port = 0; port < NumPorts; port++) tready_percent[port] = 30;
    fork
      run_random(400);
      forever begin
        repeat ($urandom_range(3, 40)) @(negedge clk);
        suppress = !suppress;
        model_suppress = suppress;
      end
    join_any
    disable fork;
    @(negedge clk);
    suppress = 1'b0;
    model_suppress = 1'b0;
    wait_idle();
  endtask

  // Reset in the middle of traffic. Whatever was in flight is lost; the
  // tables come back empty and the first cycle after reset accepts nothing.
  task automatic test_reset();
    for (int port = 0; port < NumPorts; port++) tready_percent[port] = 40;
    feed_tready_percent = 60;
    reject_percent      = 20;
    rejects_wanted      = 1_000_000;
    fork
      run_random(100_000);
    join_none
    repeat (1500) @(negedge clk);
    disable fork;
    rejects_wanted = rejects_sent;

    // A beat cut off by the reset is dropped only once reset is asserted, so
    // the handshake rules hold. A reject in flight stays valid across it.
    #3;
    rst_n = 1'b0;
    ready = 1'b0;
    retire_valid = 1'b0;
    retire = '0;
    repeat (3) @(negedge clk);

    model_reset();
    expect_feed.delete();
    for (int port = 0; port < NumPorts; port++) begin
      expect_retire[port].delete();
      expect_reject[port].delete();
    end
    expected_feed = 0;
    feed_events   = 0;
    seen_feed.delete();
    rst_n = 1'b1;
    #1;
    if (retire_ready || reject_ready || tx_valid != '0 || feed_req.tvalid || init_done) begin
      $error("first cycle after reset: retire_ready %0d reject_ready %0d tvalid %b feed %0d",
             retire_ready, reject_ready, tx_valid, feed_req.tvalid);
      errors++;
    end
    wait (init_done);
    @(negedge clk);
    ready = 1'b1;
    setup_tables();
    check_setup_feed();
    test_definitions();
    rejects_wanted = rejects_sent + 200;
    run_random(1000);
    wait (rejects_sent == rejects_wanted);
    wait_idle();
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------

  initial begin
    string       test;
    int unsigned seed;
    int unsigned beats;

    if (!$value$plusargs("test=%s", test)) test = "report_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("beats=%d", beats)) beats = 3000;
    void'($urandom(seed));

    model_reset();
    for (int port = 0; port < NumPorts; port++) begin
      tready_percent[port]   = 100;
      received_reports[port] = 0;
      expected_reports[port] = 0;
    end
    settings              = '0;
    settings.port_timeout = 65536;
    retire_valid          = 1'b0;
    retire                = '0;
    commit_units          = '0;
    suppress              = 1'b0;
    port_fail_clear       = '0;
    ready                 = 1'b0;

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done);
    repeat (3) @(negedge clk);
    ready = 1'b1;
    setup_tables();

    case (test)
      "report_random": begin
        for (int port = 0; port < NumPorts; port++) tready_percent[port] = 30 + 20 * port;
        feed_tready_percent = 60;
        reject_percent      = 20;
        rejects_wanted      = beats / 4;
        check_setup_feed();
        test_definitions();
        run_random(beats);
        wait (rejects_sent == rejects_wanted);
        wait_idle();
      end
      "report_latency": test_latency();
      "report_decrement": test_decrement();
      "report_slow_port": test_slow_port();
      "report_durable": begin
        for (int port = 0; port < NumPorts; port++) tready_percent[port] = 70;
        test_durable();
      end
      "report_reset": test_reset();
      "report_suppress": begin
        feed_tready_percent = 80;
        test_suppress();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase

    // Final accounting
    wait_idle();
    for (int port = 0; port < NumPorts; port++) begin
      if (expect_retire[port].size() != 0 || expect_reject[port].size() != 0) begin
        $error("port %0d: %0d reports never arrived", port,
               expect_retire[port].size() + expect_reject[port].size());
        errors++;
      end
    end
    if (expect_feed.size() != 0) begin
      $error("%0d feed events never arrived", expect_feed.size());
      errors++;
    end
    if (feed_events != expected_feed) begin
      $error("feed_event pulses %0d, expected %0d", feed_events, expected_feed);
      errors++;
    end
    if (test != "report_slow_port" && (drop_events != 0 || port_failed != '0)) begin
      $error("%0d reports dropped, failed ports %b", drop_events, port_failed);
      errors++;
    end
    $display("%s: %0d beats, %0d feed events, %0d rejects", test, accepted_beats, expected_feed,
             rejects_sent);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
