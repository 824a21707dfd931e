// ============================================================================
// crl_report.sv
// Execution reports, feed events and port output queues
// ============================================================================

module crl_report #(
    parameter crl_pkg::crl_cfg_t Cfg        = crl_pkg::CfgDefault,
    parameter type               axis_req_t = crl_pkg::crl_axis_req_t,
    parameter type               axis_rsp_t = crl_pkg::crl_axis_rsp_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   ready_i,
    output logic                   init_done_o,
    input  crl_pkg::crl_settings_t settings_i,

    // Retire stream
    input  logic                 retire_valid_i,
    output logic                 retire_ready_o,
    input  crl_pkg::crl_retire_t retire_i,

    // Ingress rejects
    input  logic                      reject_valid_i,
    output logic                      reject_ready_o,
    input  crl_pkg::crl_port_report_t reject_i,

    // Durable output and replay suppression
    input logic [31:0] commit_units_i,
    input logic        suppress_i,

    // Gateway transmit and feed
    output axis_req_t [Cfg.NumPorts-1:0] tx_req_o,
    input  axis_rsp_t [Cfg.NumPorts-1:0] tx_rsp_i,
    output axis_req_t                    feed_req_o,
    input  axis_rsp_t                    feed_rsp_i,

    // Failed ports
    output logic [Cfg.NumPorts-1:0] port_failed_o,
    input  logic [Cfg.NumPorts-1:0] port_fail_clear_i,

    output crl_pkg::crl_events_t events_o
);

  import crl_pkg::*;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned NumSessions = Cfg.NumSessions;
  localparam int unsigned NumInstr = Cfg.NumInstruments;
  localparam int unsigned NumChannels = 2 ** ChannelW;
  localparam int unsigned RetireDepth = 4;
  localparam int unsigned PortDepth = 4;
  localparam int unsigned FeedDepth = 2;
  localparam int unsigned PortSelW = clog2_min1(NumPorts);
  localparam int unsigned SessionAddrW = $clog2(NumSessions);
  localparam int unsigned InstrAddrW = clog2_min1(NumInstr);
  // The RAM wrapper needs two rows, so one instrument gets a spare row
  localparam int unsigned ChannelRows = (NumInstr > 1) ? NumInstr : 2;
  localparam int unsigned WalkRows     = (NumSessions > NumInstr) ?
                                         ((NumSessions > NumChannels) ? NumSessions : NumChannels) :
                                         ((NumInstr > NumChannels) ? NumInstr : NumChannels);
  localparam int unsigned WalkW = $clog2(WalkRows + 1);
  localparam logic [7:0] DropLimit = 8'd240;

  // Only the port timeout, the durable bit and the replay mode are read here
  logic unused_settings;

  assign unused_settings = ^settings_i;

  typedef struct packed {
    logic                bound;
    logic [PortSelW-1:0] port;
  } session_row_t;

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  logic             walking_q;
  logic [WalkW-1:0] walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b1;
      walk_q    <= '0;
    end else if (walking_q) begin
      walk_q <= walk_q + 1'b1;
      if (walk_q == WalkW'(WalkRows - 1)) begin
        walking_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !walking_q;

  // --------------------------------------------------------------------------
  // Retire queue
  // --------------------------------------------------------------------------

  // Suppression is taken when a beat is first offered and held with it, so a
  // change of the replay settings or a replay divergence acts from the next
  // retired result on, whatever the queue holds.
  typedef struct packed {
    logic        suppress;
    crl_retire_t beat;
  } queued_t;

  logic                                    head_valid;
  logic                                    head_pop;
  queued_t                                 queue_in;
  queued_t                                 queue_out;
  crl_retire_t                             head;
  logic                                    retire_queue_ready;
  logic        [$clog2(RetireDepth+1)-1:0] unused_retire_count;

  logic                                    offer_waiting_q;
  logic                                    offer_suppress_q;

  assign queue_in.suppress = offer_waiting_q ? offer_suppress_q : suppress_i;
  assign queue_in.beat     = retire_i;
  assign head              = queue_out.beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_waiting_q  <= 1'b0;
      offer_suppress_q <= 1'b0;
    end else begin
      offer_waiting_q  <= retire_valid_i & !retire_ready_o;
      offer_suppress_q <= queue_in.suppress;
    end
  end

  crl_fifo #(
      .T    (queued_t),
      .Depth(RetireDepth)
  ) u_retire_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (retire_valid_i & !walking_q),
      .in_ready_o (retire_queue_ready),
      .in_data_i  (queue_in),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (queue_out),
      .count_o    (unused_retire_count)
  );

  assign retire_ready_o = retire_queue_ready & !walking_q;

  // --------------------------------------------------------------------------
  // Stage 0: map the result, read the tables
  // --------------------------------------------------------------------------

  logic                        map_first_valid;
  crl_report_t                 map_first;
  logic                        map_second_valid;
  crl_report_t                 map_second;
  logic                        map_feed_valid;
  crl_feed_t                   map_feed;
  logic        [FeedBeatW-1:0] map_feed_last_beat;

  crl_report_map #(
      .Cfg(Cfg)
  ) u_map (
      .retire_i        (head),
      .first_valid_o   (map_first_valid),
      .first_o         (map_first),
      .second_valid_o  (map_second_valid),
      .second_o        (map_second),
      .feed_valid_o    (map_feed_valid),
      .feed_o          (map_feed),
      .feed_last_beat_o(map_feed_last_beat)
  );

  logic s1_ready;

  assign head_pop = head_valid & s1_ready & !walking_q;

  // Table updates from acknowledged definitions
  /* verilator lint_off UNUSEDSIGNAL */  // a definition carries more fields than the tables keep
  crl_body_session_t session_body;
  crl_body_inst_t    inst_body;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              define_ack;
  logic              session_define;
  logic              inst_define;
  logic              head_inst_define;

  assign session_body = crl_body_session_t'(head.frame.body);
  assign inst_body = crl_body_inst_t'(head.frame.body);
  assign define_ack = head_pop & head.first & (head.result.kind == ResAdminAck);
  assign session_define = define_ack & (head.frame.header.msg_type == MsgSessionDefine) &
                          (32'(session_body.session) < NumSessions);
  assign inst_define    = head_pop & head_inst_define &
                          (32'(inst_body.instrument) < NumInstr);
  assign head_inst_define = head.first & (head.result.kind == ResAdminAck) &
                            (head.frame.header.msg_type == MsgInstDefine);

  logic                            session_we;
  logic         [SessionAddrW-1:0] session_waddr;
  session_row_t                    session_wdata;
  logic                            channel_we;
  logic         [  InstrAddrW-1:0] channel_waddr;
  logic         [    ChannelW-1:0] channel_wdata;

  always_comb begin
    if (walking_q) begin
      session_we    = (32'(walk_q) < NumSessions);
      session_waddr = SessionAddrW'(walk_q);
      session_wdata = '0;
      channel_we    = (32'(walk_q) < NumInstr);
      channel_waddr = InstrAddrW'(walk_q);
      channel_wdata = '0;
    end else begin
      session_we          = session_define;
      session_waddr       = SessionAddrW'(session_body.session);
      session_wdata.bound = session_body.enable & (32'(session_body.port) < NumPorts);
      session_wdata.port  = PortSelW'(session_body.port);
      channel_we          = inst_define;
      channel_waddr       = InstrAddrW'(inst_body.instrument);
      channel_wdata       = inst_body.channel;
    end
  end

  // Two copies of the session table serve both reports of a fill in one
  // cycle; they are always written together.
  session_row_t first_row;
  session_row_t second_row;
  logic [ChannelW-1:0] channel_row;

  crl_ram_1r1w #(
      .Depth(NumSessions),
      .Width($bits(session_row_t))
  ) u_session_first (
      .clk_i  (clk_i),
      .re_i   (head_pop),
      .raddr_i(SessionAddrW'(map_first.session)),
      .rdata_o(first_row),
      .we_i   (session_we),
      .waddr_i(session_waddr),
      .wdata_i(session_wdata)
  );

  crl_ram_1r1w #(
      .Depth(NumSessions),
      .Width($bits(session_row_t))
  ) u_session_second (
      .clk_i  (clk_i),
      .re_i   (head_pop),
      .raddr_i(SessionAddrW'(map_second.session)),
      .rdata_o(second_row),
      .we_i   (session_we),
      .waddr_i(session_waddr),
      .wdata_i(session_wdata)
  );

  crl_ram_1r1w #(
      .Depth(ChannelRows),
      .Width(ChannelW)
  ) u_channel_table (
      .clk_i  (clk_i),
      .re_i   (head_pop),
      .raddr_i(InstrAddrW'(map_feed.instrument)),
      .rdata_o(channel_row),
      .we_i   (channel_we),
      .waddr_i(channel_waddr),
      .wdata_i(channel_wdata)
  );

  // --------------------------------------------------------------------------
  // Stage 1: resolve ports and channel
  // --------------------------------------------------------------------------

  logic                        s1_valid_q;
  logic                        s1_first_valid_q;
  logic                        s1_first_known_q;
  crl_report_t                 s1_first_q;
  logic                        s1_second_valid_q;
  logic                        s1_second_known_q;
  crl_report_t                 s1_second_q;
  logic                        s1_feed_valid_q;
  crl_feed_t                   s1_feed_q;
  logic        [FeedBeatW-1:0] s1_feed_last_beat_q;
  logic        [         31:0] s1_time_high_q;
  logic        [         31:0] s1_units_q;
  logic                        s1_suppress_q;
  logic                        s1_define_q;
  logic        [ ChannelW-1:0] s1_define_channel_q;
  logic                        s2_ready;
  logic                        s1_advance;

  assign s1_advance = s1_valid_q & s2_ready;
  assign s1_ready   = !s1_valid_q | s2_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else if (s1_ready) begin
      s1_valid_q <= head_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_pop) begin
      s1_first_valid_q    <= map_first_valid;
      s1_first_known_q    <= (32'(map_first.session) < NumSessions);
      s1_first_q          <= map_first;
      s1_second_valid_q   <= map_second_valid;
      s1_second_known_q   <= (32'(map_second.session) < NumSessions);
      s1_second_q         <= map_second;
      s1_feed_valid_q     <= map_feed_valid;
      s1_feed_q           <= map_feed;
      s1_feed_last_beat_q <= map_feed_last_beat;
      s1_time_high_q      <= head.frame.timestamp[63:32];
      s1_units_q          <= head.journal_units;
      s1_suppress_q       <= queue_out.suppress;
      s1_define_q         <= head_inst_define;
      s1_define_channel_q <= inst_body.channel;
    end
  end

  // A definition writes the channel table in the cycle of its own read, which
  // returns the old row, so its event takes the channel from the frame.
  logic [ChannelW-1:0] s1_channel;
  logic [ChannelW-1:0] sequence_raddr;

  assign s1_channel     = s1_define_q ? s1_define_channel_q : channel_row;
  assign sequence_raddr = s1_channel;

  // --------------------------------------------------------------------------
  // Stage 2: channel sequence, hold and push
  // --------------------------------------------------------------------------

  logic                        s2_valid_q;
  logic                        first_pending_q;
  logic                        first_bound_q;
  logic        [ PortSelW-1:0] first_port_q;
  crl_report_t                 first_report_q;
  logic                        second_pending_q;
  logic                        second_bound_q;
  logic        [ PortSelW-1:0] second_port_q;
  crl_report_t                 second_report_q;
  logic                        feed_pending_q;
  crl_feed_t                   feed_event_q;
  logic        [FeedBeatW-1:0] feed_last_beat_q;
  logic        [         31:0] feed_time_high_q;
  logic        [ ChannelW-1:0] feed_channel_q;
  logic        [         31:0] s2_units_q;
  logic                        s2_suppress_q;

  logic                        first_go;
  logic                        second_go;
  logic                        feed_go;
  logic                        s2_done;

  // Stage 2 takes a beat only when it is empty. The port arbitration then
  // never reaches the table reads and the stage 1 enables in the same cycle,
  // at the cost of one idle cycle per beat, which is still twice the op rate.
  assign s2_done  = s2_valid_q & (!first_pending_q | first_go) &
                    (!second_pending_q | second_go) & (!feed_pending_q | feed_go);
  assign s2_ready = !s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q       <= 1'b0;
      first_pending_q  <= 1'b0;
      second_pending_q <= 1'b0;
      feed_pending_q   <= 1'b0;
    end else if (s2_ready) begin
      s2_valid_q       <= s1_advance;
      first_pending_q  <= s1_advance & s1_first_valid_q;
      second_pending_q <= s1_advance & s1_second_valid_q;
      feed_pending_q   <= s1_advance & s1_feed_valid_q;
    end else begin
      if (s2_done) begin
        s2_valid_q <= 1'b0;
      end
      if (first_go) begin
        first_pending_q <= 1'b0;
      end
      if (second_go) begin
        second_pending_q <= 1'b0;
      end
      if (feed_go) begin
        feed_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_advance) begin
      first_bound_q    <= s1_first_known_q & first_row.bound;
      first_port_q     <= first_row.port;
      first_report_q   <= s1_first_q;
      second_bound_q   <= s1_second_known_q & second_row.bound;
      second_port_q    <= second_row.port;
      second_report_q  <= s1_second_q;
      feed_event_q     <= s1_feed_q;
      feed_last_beat_q <= s1_feed_last_beat_q;
      feed_time_high_q <= s1_time_high_q;
      feed_channel_q   <= s1_channel;
      s2_units_q       <= s1_units_q;
      s2_suppress_q    <= s1_suppress_q;
    end
  end

  // --------------------------------------------------------------------------
  // Channel sequence and time
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] time_high;
    logic [31:0] seq;
  } channel_state_t;

  // A row is read when stage 2 is empty and written only from stage 2, so
  // every read follows the write of the event before it.
  channel_state_t                   state_rdata;
  channel_state_t                   state_wdata;
  logic                             sequence_we;
  logic           [   ChannelW-1:0] sequence_waddr;
  logic           [NumChannels-1:0] channel_known_q;
  logic                             time_changed;
  logic                             time_event;
  logic           [           31:0] time_seq;
  logic           [           31:0] skip_seq;
  logic           [           31:0] channel_seq;

  // Both sums are formed beside the time compare, which only selects one
  assign time_changed = (state_rdata.time_high != feed_time_high_q);
  assign time_event   = !channel_known_q[feed_channel_q] | time_changed;
  assign time_seq     = state_rdata.seq + 1'b1;
  assign skip_seq     = {state_rdata.seq[31:1] + 1'b1, state_rdata.seq[0]};
  assign channel_seq  = time_event ? skip_seq : time_seq;

  always_comb begin
    if (walking_q) begin
      sequence_we    = (32'(walk_q) < NumChannels);
      sequence_waddr = ChannelW'(walk_q);
      state_wdata    = '0;
    end else begin
      sequence_we           = feed_go;
      sequence_waddr        = feed_channel_q;
      state_wdata.time_high = feed_time_high_q;
      state_wdata.seq       = channel_seq;
    end
  end

  // The first event of a channel after reset always gets a FeedTime
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      channel_known_q <= '0;
    end else if (feed_go) begin
      channel_known_q[feed_channel_q] <= 1'b1;
    end
  end

  crl_ram_1r1w #(
      .Depth(NumChannels),
      .Width($bits(channel_state_t))
  ) u_channel_sequence (
      .clk_i  (clk_i),
      .re_i   (s1_advance),
      .raddr_i(sequence_raddr),
      .rdata_o(state_rdata),
      .we_i   (sequence_we),
      .waddr_i(sequence_waddr),
      .wdata_i(state_wdata)
  );

  // Durable output holds the beat until its own result record is committed.
  // The comparison is registered against the previous cycle's commit count,
  // which can only delay a release by one cycle because the count never falls.
  // Replay writes no journal, so beats in replay mode skip the hold.
  logic s1_committed;
  logic s2_committed;
  logic committed_q;
  logic committed;

  assign s1_committed = ($signed(commit_units_i - s1_units_q) >= 0);
  assign s2_committed = ($signed(commit_units_i - s2_units_q) >= 0);
  assign committed    = s2_suppress_q | settings_i.replay_mode | !settings_i.durable | committed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q <= 1'b0;
    end else begin
      committed_q <= s1_advance ? s1_committed : s2_committed;
    end
  end

  // --------------------------------------------------------------------------
  // Port arbitration
  // --------------------------------------------------------------------------

  logic [NumPorts-1:0] port_ready;
  logic [NumPorts-1:0] port_failed;
  logic [         7:0] drop_pending_q;
  logic                drop_room;

  assign drop_room     = (drop_pending_q < DropLimit);
  assign port_failed_o = port_failed;

  logic first_failed;
  logic second_failed;
  logic first_discard;
  logic second_discard;

  assign first_failed   = first_bound_q & port_failed[first_port_q];
  assign second_failed  = second_bound_q & port_failed[second_port_q];
  assign first_discard  = s2_suppress_q | !first_bound_q | first_failed;
  assign second_discard = s2_suppress_q | !second_bound_q | second_failed;

  // Ports that stage 2 holds a report for. The claim is taken from registers
  // alone and ignores the durable hold and discards, which keeps the reject
  // arbitration short. A claim that is not used only delays a reject by the
  // one cycle after which the reject wins its turn.
  logic [NumPorts-1:0] retire_claims;

  always_comb begin
    retire_claims = '0;
    if (first_pending_q) begin
      retire_claims[first_port_q] = 1'b1;
    end
    if (second_pending_q) begin
      retire_claims[second_port_q] = 1'b1;
    end
  end

  // Ingress rejects alternate with retire traffic on a contested port. A
  // reject that lost a cycle wins the next one.
  logic                reject_turn_q;
  logic                reject_known;
  logic [PortSelW-1:0] reject_port;
  logic                reject_discard;
  logic                reject_take;
  logic                reject_drop;

  assign reject_known   = (32'(reject_i.port) < NumPorts);
  assign reject_port    = PortSelW'(reject_i.port);
  assign reject_discard = !reject_known || port_failed[reject_port];

  always_comb begin
    reject_ready_o = 1'b0;
    if (ready_i && !walking_q) begin
      if (reject_discard) begin
        reject_ready_o = drop_room;
      end else begin
        reject_ready_o = port_ready[reject_port] & (reject_turn_q | !retire_claims[reject_port]);
      end
    end
  end

  assign reject_take = reject_valid_i & reject_ready_o & !reject_discard;
  assign reject_drop = reject_valid_i & reject_ready_o & reject_discard;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_turn_q <= 1'b0;
    end else if (reject_valid_i) begin
      reject_turn_q <= !reject_ready_o;
    end
  end

  logic first_port_free;
  logic second_port_free;
  logic second_in_order;

  assign first_port_free = port_ready[first_port_q] & !(reject_take && reject_port == first_port_q);
  assign second_port_free = port_ready[second_port_q] &
                            !(reject_take && reject_port == second_port_q);

  // The second report of a beat never overtakes the first on one port
  assign second_in_order = !first_pending_q |
                           (first_go & (first_discard | second_discard | first_port_q != second_port_q));

  assign first_go  = s2_valid_q & first_pending_q & committed &
                     (first_discard ? drop_room : first_port_free);
  assign second_go = s2_valid_q & second_pending_q & committed & second_in_order &
                     (second_discard ? drop_room : second_port_free);

  logic feed_ready;

  assign feed_go = s2_valid_q & feed_pending_q & committed & (s2_suppress_q | feed_ready);

  // --------------------------------------------------------------------------
  // Port queues
  // --------------------------------------------------------------------------

  logic [PortSelW-1:0] drain_select_q;
  logic [NumPorts-1:0] drain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_select_q <= '0;
    end else begin
      drain_select_q <= (32'(drain_select_q) == NumPorts - 1) ? '0 : drain_select_q + 1'b1;
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    logic                    push_reject;
    logic                    push_first;
    logic                    push_second;
    logic                    push;
    crl_report_t             report;
    logic                    tvalid;
    logic        [BeatW-1:0] tdata;
    logic                    tlast;

    assign push_reject = reject_take & (reject_port == PortSelW'(port));
    assign push_first = first_go & !first_discard & (first_port_q == PortSelW'(port));
    assign push_second = second_go & !second_discard & (second_port_q == PortSelW'(port));
    assign push = push_reject | push_first | push_second;
    assign report = push_reject ? reject_i.report : push_first ? first_report_q : second_report_q;

    crl_report_port #(
        .Cfg  (Cfg),
        .Depth(PortDepth)
    ) u_port (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .ready_i       (ready_i),
        .timeout_i     (settings_i.port_timeout),
        .fail_clear_i  (port_fail_clear_i[port]),
        .failed_o      (port_failed[port]),
        .in_valid_i    (push),
        .in_ready_o    (port_ready[port]),
        .in_report_i   (report),
        .tvalid_o      (tvalid),
        .tdata_o       (tdata),
        .tlast_o       (tlast),
        .tready_i      (tx_rsp_i[port].tready),
        .drain_enable_i(drop_room & (drain_select_q == PortSelW'(port))),
        .drain_o       (drain[port])
    );

    always_comb begin
      tx_req_o[port]        = '0;
      tx_req_o[port].tvalid = tvalid;
      tx_req_o[port].tdata  = tdata;
      tx_req_o[port].tkeep  = '1;
      tx_req_o[port].tlast  = tlast;
    end

  end

  // --------------------------------------------------------------------------
  // Feed
  // --------------------------------------------------------------------------

  crl_feed_entry_t             feed_entry;
  logic                        feed_push;
  logic                        feed_sent;
  logic                        feed_tvalid;
  logic            [BeatW-1:0] feed_tdata;
  logic                        feed_tlast;
  logic            [      7:0] feed_tdest;

  always_comb begin
    feed_entry                  = '0;
    feed_entry.time_event       = time_event;
    feed_entry.time_seq         = time_seq;
    feed_entry.time_high        = feed_time_high_q;
    feed_entry.last_beat        = feed_last_beat_q;
    feed_entry.channel          = feed_channel_q;
    feed_entry.feed             = feed_event_q;
    feed_entry.feed.channel_seq = channel_seq;
  end

  assign feed_push = feed_go & !s2_suppress_q;

  crl_report_feed #(
      .Depth(FeedDepth)
  ) u_feed (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .ready_i   (ready_i),
      .in_valid_i(feed_push),
      .in_ready_o(feed_ready),
      .in_entry_i(feed_entry),
      .tvalid_o  (feed_tvalid),
      .tdata_o   (feed_tdata),
      .tlast_o   (feed_tlast),
      .tdest_o   (feed_tdest),
      .tready_i  (feed_rsp_i.tready),
      .sent_o    (feed_sent)
  );

  always_comb begin
    feed_req_o        = '0;
    feed_req_o.tvalid = feed_tvalid;
    feed_req_o.tdata  = feed_tdata;
    feed_req_o.tkeep  = '1;
    feed_req_o.tlast  = feed_tlast;
    feed_req_o.tdest  = feed_tdest;
  end

  // --------------------------------------------------------------------------
  // Discard count and events
  // --------------------------------------------------------------------------

  // Discards arrive up to four per cycle and leave as one event pulse per
  // cycle. Near the limit, new discards wait until the backlog shrinks.
  logic [2:0] drop_add;

  assign drop_add = {2'b00, first_go & !s2_suppress_q & first_failed} +
                    {2'b00, second_go & !s2_suppress_q & second_failed} +
                    {2'b00, reject_drop} + {2'b00, |drain};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_pending_q <= '0;
    end else begin
      drop_pending_q <= drop_pending_q + 8'(drop_add) - 8'(drop_pending_q != '0);
    end
  end

  always_comb begin
    events_o             = '0;
    events_o.report_drop = (drop_pending_q != '0);
    events_o.feed_event  = feed_sent;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_retire_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retire_valid_i && !retire_ready_o |=> retire_valid_i);

  a_reject_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reject_valid_i && !reject_ready_o |=> reject_valid_i && $stable(
      reject_i
  ));

  a_reject_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reject_take && first_go && !first_discard |-> reject_port != first_port_q);

  a_second_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_go && second_go && !first_discard && !second_discard |-> first_port_q != second_port_q);

  a_one_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(drain));

  a_no_output_before_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !ready_i |-> !feed_req_o.tvalid && !reject_ready_o);

  a_pending_in_stage :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_pending_q || second_pending_q || feed_pending_q |-> s2_valid_q);

  a_drop_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_pending_q <= DropLimit + 8'd4);
`endif

endmodule
