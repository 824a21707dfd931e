// ============================================================================
// crl_ingress.sv
// Gateway frame checks, session stage and throttles
// ============================================================================

module crl_ingress #(
    parameter crl_pkg::crl_cfg_t Cfg        = crl_pkg::CfgDefault,
    parameter type               axis_req_t = crl_pkg::crl_axis_req_t,
    parameter type               axis_rsp_t = crl_pkg::crl_axis_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                   [63:0] time_i,
    input  logic                          ready_i,
    output logic                          init_done_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only the bounds and the replay mode are used here
    input  crl_pkg::crl_settings_t        settings_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Gateway receive
    input  axis_req_t [Cfg.NumPorts-1:0] rx_req_i,
    output axis_rsp_t [Cfg.NumPorts-1:0] rx_rsp_o,

    // Port queues in the sequencer
    output logic                     [Cfg.NumPorts-1:0] port_valid_o,
    input  logic                     [Cfg.NumPorts-1:0] port_ready_i,
    output crl_pkg::crl_port_entry_t [Cfg.NumPorts-1:0] port_entry_o,

    // Reject reports to the formatter
    output logic                      reject_valid_o,
    input  logic                      reject_ready_i,
    output crl_pkg::crl_port_report_t reject_o,

    // Cancel-on-disconnect requests
    input  logic                         cod_valid_i,
    output logic                         cod_ready_o,
    input  logic [crl_pkg::SessionW-1:0] cod_session_i,
    input  logic [   crl_pkg::PortW-1:0] cod_port_i,
    output logic [     Cfg.NumPorts-1:0] port_idle_o,

    // Retire stream, observed only. An unconnected stall input reads as low,
    // which takes every valid cycle as a new beat.
    input logic                 retire_valid_i,
    input logic                 retire_stall_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the input record and result kind are enough
    input crl_pkg::crl_retire_t retire_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output crl_pkg::crl_events_t events_o
);

  import crl_pkg::*;
  import crl_ingress_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned PortBits = clog2_min1(NumPorts);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutBits = $clog2(OutDepth + 1);
  localparam int unsigned RejectDepth = 4;
  localparam int unsigned RejectBits = $clog2(RejectDepth + 1);
  localparam int unsigned RetireDepth = (Cfg.MaxInFlight < 2) ? 2 : Cfg.MaxInFlight;
  localparam int unsigned InFlightBits = 3;

  // --------------------------------------------------------------------------
  // Frame assembly
  // --------------------------------------------------------------------------

  logic                               open;
  logic           [NumPorts-1:0]      pending_valid;
  logic           [NumPorts-1:0]      pending_pop;
  crl_frame_t     [NumPorts-1:0]      pending_frame;
  logic           [NumPorts-1:0][7:0] pending_reason;
  pending_count_t [NumPorts-1:0]      pending_count;
  logic           [NumPorts-1:0]      received;

  assign open = ready_i & init_done_o & ~settings_i.replay_mode;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_frame
    crl_ingress_frame #(
        .Cfg       (Cfg),
        .axis_req_t(axis_req_t),
        .axis_rsp_t(axis_rsp_t)
    ) u_frame (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .open_i          (open),
        .rx_req_i        (rx_req_i[port]),
        .rx_rsp_o        (rx_rsp_o[port]),
        .pending_valid_o (pending_valid[port]),
        .pending_pop_i   (pending_pop[port]),
        .pending_frame_o (pending_frame[port]),
        .pending_reason_o(pending_reason[port]),
        .pending_count_o (pending_count[port]),
        .received_o      (received[port])
    );
  end

  // --------------------------------------------------------------------------
  // Retire updates and cancel-on-disconnect requests
  // --------------------------------------------------------------------------

  // The retire stream cannot be stalled, so its table updates wait in a
  // queue that holds a full reorder buffer and are served first.
  crl_body_session_t                             retire_define;
  logic                                          retire_is_define;
  logic                                          retire_is_replay;
  logic                                          retire_is_down;
  op_t                                           retire_op;
  logic                                          retire_push;
  logic                                          retire_room;
  logic                                          retire_op_valid;
  op_t                                           retire_op_out;
  logic                                          retire_pop;
  logic              [$clog2(RetireDepth+1)-1:0] retire_count;

  // Frames written into the mailbox come from the control port and never
  // passed the session checks, so replay leaves their session alone.
  /* verilator lint_off UNUSEDSIGNAL */  // only the port of the sequencer flags is read
  crl_seq_flags_t                                retire_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                          retire_from_gateway;

  assign retire_flags = crl_seq_flags_t'(retire_i.frame.header.flags);
  assign retire_from_gateway = 32'(retire_flags.port) < NumPorts;

  assign retire_define = crl_body_session_t'(retire_i.frame.body);
  assign retire_is_define = retire_i.frame.header.msg_type == MsgSessionDefine &&
                            retire_i.result.kind == ResAdminAck &&
                            32'(retire_define.session) < Cfg.NumSessions;
  assign retire_is_replay = settings_i.replay_mode && retire_from_gateway &&
                            (retire_i.frame.header.msg_type == MsgNewOrder ||
                             retire_i.frame.header.msg_type == MsgCancel ||
                             retire_i.frame.header.msg_type == MsgModify ||
                             retire_i.frame.header.msg_type == MsgMassCancel) &&
                            retire_i.frame.header.session_seq != '0 &&
                            32'(retire_i.frame.header.session) < Cfg.NumSessions;

  // A disconnect enters the stream as a session-down message or, with
  // cancel-on-disconnect set, as a mass cancel with session_seq 0.
  assign retire_is_down = settings_i.replay_mode && retire_from_gateway &&
                          (retire_i.frame.header.msg_type == MsgSessionDown ||
                           retire_i.frame.header.msg_type == MsgMassCancel &&
                           retire_i.frame.header.session_seq == '0) &&
                          32'(retire_i.frame.header.session) < Cfg.NumSessions;

  // A beat is taken in the first cycle it is offered, not when the formatter
  // and the pool accept it. Its journal copy is pushed as it is loaded, so a
  // definition can be committed to the ring while retire is stalled, and a
  // frame sent after that commit must already meet the new row.
  logic retire_offered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_offered_q <= 1'b0;
    end else begin
      retire_offered_q <= retire_stall_i;
    end
  end

  assign retire_push = retire_valid_i & ~retire_offered_q & retire_i.first &
                       (retire_is_define | retire_is_replay | retire_is_down);

  always_comb begin
    retire_op = '0;
    if (retire_is_define) begin
      retire_op.kind = OpDefine;
    end else if (retire_is_down) begin
      retire_op.kind = OpReplayDown;
    end else begin
      retire_op.kind = OpReplaySeq;
    end
    retire_op.frame = retire_i.frame;
    retire_op.define = retire_define;
    retire_op.session = retire_is_define ? SessionW'(retire_define.session) :
                                           SessionW'(retire_i.frame.header.session);
  end

  crl_fifo #(
      .T    (op_t),
      .Depth(RetireDepth)
  ) u_retire_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (retire_push),
      .in_ready_o (retire_room),
      .in_data_i  (retire_op),
      .out_valid_o(retire_op_valid),
      .out_ready_i(retire_pop),
      .out_data_o (retire_op_out),
      .count_o    (retire_count)
  );

  logic                   cod_pending_q;
  logic                   cod_fresh_q;
  logic [   SessionW-1:0] cod_session_q;
  logic [      PortW-1:0] cod_port_q;
  logic [PendingBits-1:0] cod_ahead_q;
  logic [PendingBits-1:0] cod_ahead;
  logic                   cod_accept;
  logic                   cod_take;
  logic                   define_hits_offer;
  logic                   define_hits_pending;

  assign cod_ready_o = ~cod_pending_q & init_done_o;
  assign cod_accept = cod_valid_i & cod_ready_o;

  // A definition of the session retired while its disconnect waits drops
  // the disconnect, which would otherwise be sequenced after the new logon.
  assign define_hits_offer = retire_push & retire_is_define &
                             SessionW'(retire_define.session) == cod_session_i;
  assign define_hits_pending = retire_push & retire_is_define &
                               SessionW'(retire_define.session) == cod_session_q;

  // --------------------------------------------------------------------------
  // Issue
  // --------------------------------------------------------------------------

  // An operation is issued only when its outputs have room: the queue of
  // its port, which for a disconnect comes with the offer, and for a frame
  // the reject queue as well.
  logic                                          issue_slot;
  logic     [    NumPorts-1:0][     OutBits-1:0] out_count;
  logic     [    NumPorts-1:0][InFlightBits-1:0] ops_in_flight_q;
  logic     [InFlightBits-1:0]                   rejects_in_flight_q;
  logic     [  RejectBits-1:0]                   reject_count;
  logic                                          reject_room;
  logic     [    NumPorts-1:0]                   port_room;
  logic     [    NumPorts-1:0]                   port_spare;
  logic     [    NumPorts-1:0]                   cod_hold;
  logic                                          cod_room;
  logic     [    NumPorts-1:0]                   eligible;
  logic     [    NumPorts-1:0]                   eligible_q;
  logic     [    NumPorts-1:0]                   grant;
  logic     [    PortBits-1:0]                   grant_index;
  logic                                          frame_take;
  logic                                          op_valid;
  op_t                                           op;

  logic                                          done_valid;
  op_kind_e                                      done_kind;
  logic     [       PortW-1:0]                   done_port;

  assign reject_room = 32'(reject_count) + 32'(rejects_in_flight_q) < RejectDepth;

  // While a disconnect waits, its port takes a frame only if room for the
  // disconnect is left, so a queue never loses the room that a release gave it.
  for (genvar port = 0; port < NumPorts; port++) begin : gen_room
    assign port_room[port] = 32'(out_count[port]) + 32'(ops_in_flight_q[port]) < OutDepth;
    assign port_spare[port] = 32'(out_count[port]) + 32'(ops_in_flight_q[port]) + 1 < OutDepth;
    assign cod_hold[port]   = cod_pending_q & (32'(cod_port_q) == port) & (cod_ahead_q == '0) &
                              ~port_spare[port];
    assign eligible[port] = pending_valid[port] & port_room[port] & ~cod_hold[port] & reject_room;
  end

  always_comb begin
    cod_room = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (32'(cod_port_q) == port) cod_room = port_room[port];
    end
  end

  // The port is picked in the cycle before the issue slot and its frame is
  // registered, which keeps the room sums, the arbiter and the frame mux off
  // the path to the session table. Nothing is issued in that cycle, and until
  // the slot a port can only gain room, so the picked port is still eligible.
  // The one exception is a disconnect accepted in the pick cycle for the
  // picked port, which the slot then skips (cod_fresh_q). The arbiter sees
  // the same requests in both cycles and grants the same port.
  logic       [NumPorts-1:0] arbiter_request;
  logic       [PortBits-1:0] pick_index_q;
  crl_frame_t                pick_frame_q;
  logic       [         7:0] pick_reason_q;

  assign arbiter_request = issue_slot ? eligible_q : eligible;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eligible_q <= '0;
    end else begin
      eligible_q <= eligible;
    end
  end

  always_ff @(posedge clk_i) begin
    pick_index_q  <= grant_index;
    pick_frame_q  <= pending_frame[grant_index];
    pick_reason_q <= pending_reason[grant_index];
  end

  crl_rr_arb #(
      .NumReq(NumPorts)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (arbiter_request),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .advance_i    (frame_take)
  );

  assign retire_pop = issue_slot & retire_op_valid;
  assign cod_take = issue_slot & ~retire_op_valid & cod_pending_q & (cod_ahead_q == '0) &
                    cod_room & ~define_hits_pending;
  assign frame_take = issue_slot & ~retire_op_valid & ~cod_take & (eligible_q != '0) &
                      ~(cod_fresh_q & cod_pending_q & (cod_ahead_q == '0) &
                        PortW'(pick_index_q) == cod_port_q);
  assign op_valid = retire_pop | cod_take | frame_take;
  assign pending_pop = frame_take ? grant : '0;

  always_comb begin
    op = '0;
    if (retire_op_valid) begin
      op = retire_op_out;
    end else if (cod_take) begin
      op.kind    = OpCod;
      op.port    = cod_port_q;
      op.session = cod_session_q;
    end else begin
      op.kind    = OpFrame;
      op.port    = PortW'(pick_index_q);
      op.frame   = pick_frame_q;
      op.reason  = pick_reason_q;
      op.session = SessionW'(pick_frame_q.header.session);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ops_in_flight_q     <= '0;
      rejects_in_flight_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        ops_in_flight_q[port] <= ops_in_flight_q[port]
            + InFlightBits'(frame_take && 32'(grant_index) == port)
            + InFlightBits'(cod_take && 32'(cod_port_q) == port)
            - InFlightBits'(done_valid && (done_kind == OpFrame || done_kind == OpCod) &&
                            32'(done_port) == port);
      end
      rejects_in_flight_q <= rejects_in_flight_q + InFlightBits'(frame_take)
                             - InFlightBits'(done_valid && done_kind == OpFrame);
    end
  end

  // Frames that the port had received when the disconnect arrived go ahead
  // of it. A frame popped in the same cycle is already on its way.
  always_comb begin
    cod_ahead = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (32'(cod_port_i) == port) begin
        cod_ahead = pending_count[port] - PendingBits'(pending_pop[port]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cod_pending_q <= 1'b0;
      cod_fresh_q   <= 1'b0;
      cod_session_q <= '0;
      cod_port_q    <= '0;
      cod_ahead_q   <= '0;
    end else begin
      cod_fresh_q <= cod_accept;
      if (cod_accept) begin
        cod_pending_q <= ~define_hits_offer;
        cod_session_q <= cod_session_i;
        cod_port_q    <= cod_port_i;
        cod_ahead_q   <= cod_ahead;
      end else begin
        if (cod_take || define_hits_pending) begin
          cod_pending_q <= 1'b0;
        end
        if (frame_take && cod_ahead_q != '0 && PortW'(grant_index) == cod_port_q) begin
          cod_ahead_q <= cod_ahead_q - 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Session stage
  // --------------------------------------------------------------------------

  logic                         entry_valid;
  logic             [PortW-1:0] entry_port;
  crl_port_entry_t              entry;
  logic                         reject_valid;
  crl_port_report_t             reject;

  crl_ingress_session #(
      .Cfg(Cfg)
  ) u_session (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .time_i        (time_i),
      .future_bound_i(settings_i.future_bound_ns),
      .init_done_o   (init_done_o),
      .issue_slot_o  (issue_slot),
      .op_valid_i    (op_valid),
      .op_i          (op),
      .done_valid_o  (done_valid),
      .done_kind_o   (done_kind),
      .done_port_o   (done_port),
      .entry_valid_o (entry_valid),
      .entry_port_o  (entry_port),
      .entry_o       (entry),
      .reject_valid_o(reject_valid),
      .reject_o      (reject),
      .events_o      (events_o)
  );

  // --------------------------------------------------------------------------
  // Port queues and reject queue
  // --------------------------------------------------------------------------

  logic [NumPorts-1:0] out_ready;
  logic                reject_ready;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_out
    crl_fifo #(
        .T    (crl_port_entry_t),
        .Depth(OutDepth)
    ) u_out (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (entry_valid && 32'(entry_port) == port),
        .in_ready_o (out_ready[port]),
        .in_data_i  (entry),
        .out_valid_o(port_valid_o[port]),
        .out_ready_i(port_ready_i[port]),
        .out_data_o (port_entry_o[port]),
        .count_o    (out_count[port])
    );
  end

  crl_fifo #(
      .T    (crl_port_report_t),
      .Depth(RejectDepth)
  ) u_reject (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (reject_valid),
      .in_ready_o (reject_ready),
      .in_data_i  (reject),
      .out_valid_o(reject_valid_o),
      .out_ready_i(reject_ready_i),
      .out_data_o (reject_o),
      .count_o    (reject_count)
  );

  // --------------------------------------------------------------------------
  // Idle ports
  // --------------------------------------------------------------------------

  // One port is checked per cycle in turn. A frame that arrives while its
  // port is being checked marks the port, and the check result is dropped.
  // The scan takes at least three slots, because a port scanned again
  // before its check ends would lose the mark of a frame in between.
  localparam int unsigned ScanSlots = (NumPorts < 3) ? 3 : NumPorts;
  localparam int unsigned ScanBits = $clog2(ScanSlots);

  logic [NumPorts-1:0][63:0] last_rx_q;
  logic [NumPorts-1:0]       armed_q;
  logic [NumPorts-1:0]       touched_q;
  logic [PortBits-1:0]       check_port_q    [3];
  logic [         2:0]       check_valid_q;
  logic [        32:0]       deadline_low_q;
  logic [        31:0]       deadline_high_q;
  logic [        63:0]       deadline_q;
  logic [         3:0]       passed_gt_q;
  logic [         3:0]       passed_eq_q;
  logic                      passed;
  logic [ScanBits-1:0]       scan_q;
  logic [PortBits-1:0]       scan_port;
  logic                      scan_valid;
  logic [        31:0]       bound_q;
  logic                      bound_stale_q;
  logic                      idle_on;

  assign scan_port = PortBits'(scan_q);
  assign scan_valid = 32'(scan_q) < NumPorts;
  assign idle_on = bound_q != '0;

  // time_i arrives late in the cycle, so it is compared with the deadline in
  // 16-bit quarters, which are combined here from flops.
  assign passed = passed_gt_q[3] | passed_eq_q[3] & (passed_gt_q[2] | passed_eq_q[2] &
      (passed_gt_q[1] | passed_eq_q[1] & (passed_gt_q[0] | passed_eq_q[0])));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q         <= '0;
      touched_q       <= '0;
      check_valid_q   <= '0;
      scan_q          <= '0;
      bound_q         <= '0;
      bound_stale_q   <= 1'b0;
      port_idle_o     <= '0;
      deadline_low_q  <= '0;
      deadline_high_q <= '0;
      deadline_q      <= '0;
      passed_gt_q     <= '0;
      passed_eq_q     <= '0;
      for (int unsigned stage = 0; stage < 3; stage++) begin
        check_port_q[stage] <= '0;
      end
    end else begin
      scan_q           <= (32'(scan_q) == ScanSlots - 1) ? '0 : scan_q + 1'b1;

      // A new bound drops the checks in flight, which were started with the
      // previous one. A bound written from 0 would otherwise find every port
      // that has received anything idle at once.
      bound_q          <= settings_i.idle_bound_ns;
      bound_stale_q    <= settings_i.idle_bound_ns != bound_q;

      // deadline = last reception + idle bound, in halves
      check_valid_q[0] <= scan_valid & idle_on;
      check_port_q[0]  <= scan_port;
      deadline_low_q   <= {1'b0, last_rx_q[scan_port][31:0]} + {1'b0, bound_q};
      deadline_high_q  <= last_rx_q[scan_port][63:32];

      check_valid_q[1] <= check_valid_q[0] & ~bound_stale_q;
      check_port_q[1]  <= check_port_q[0];
      deadline_q       <= {deadline_high_q + 32'(deadline_low_q[32]), deadline_low_q[31:0]};

      check_valid_q[2] <= check_valid_q[1] & ~bound_stale_q;
      check_port_q[2]  <= check_port_q[1];
      for (int unsigned quarter = 0; quarter < 4; quarter++) begin
        passed_gt_q[quarter] <= time_i[quarter*16+:16] > deadline_q[quarter*16+:16];
        passed_eq_q[quarter] <= time_i[quarter*16+:16] == deadline_q[quarter*16+:16];
      end

      port_idle_o <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (received[port]) begin
          armed_q[port]   <= 1'b1;
          touched_q[port] <= 1'b1;
        end else if (32'(scan_q) == port) begin
          touched_q[port] <= 1'b0;
        end
        if (check_valid_q[2] && !bound_stale_q && 32'(check_port_q[2]) == port &&
            armed_q[port] && !touched_q[port] && !received[port] && passed) begin
          port_idle_o[port] <= 1'b1;
          armed_q[port]     <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (received[port]) last_rx_q[port] <= time_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_retire_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire_push |-> retire_room);

  a_retire_queue_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(retire_count) <= RetireDepth);

  logic entry_room;

  always_comb begin
    entry_room = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (32'(entry_port) == port) entry_room = out_ready[port];
    end
  end

  a_out_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid |-> entry_room);

  a_reject_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reject_valid |-> reject_ready);

  a_closed_while_walking :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done_o |-> rx_rsp_o == '0);

  a_granted_still_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_take |-> (grant & ~eligible) == '0);

  a_pick_is_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_take |-> grant_index == pick_index_q);

  // A waiting disconnect never loses the room it has on its port
  a_cod_keeps_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cod_pending_q && cod_ahead_q == '0 && cod_room && !cod_take && !define_hits_pending
      |=> cod_room);

  // The frames counted ahead of a disconnect are still waiting for it
  a_cod_ahead_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cod_pending_q |-> 32'(cod_ahead_q) <= 32'(pending_count[cod_port_q]));

  a_cod_port_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cod_pending_q |-> 32'(cod_port_q) < NumPorts);

  a_reject_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reject_valid_o && !reject_ready_i |=> reject_valid_o);
`endif

endmodule
