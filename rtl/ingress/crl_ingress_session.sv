// ============================================================================
// crl_ingress_session.sv
// Session table stage with sequence and throttle checks
// ============================================================================

module crl_ingress_session #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [63:0] time_i,
    input  logic [31:0] future_bound_i,
    output logic        init_done_o,

    // Operation issue, at most one every other cycle
    output logic                 issue_slot_o,
    input  logic                 op_valid_i,
    input  crl_ingress_pkg::op_t op_i,

    // Outcome, five cycles after issue
    output logic                                           done_valid_o,
    output crl_ingress_pkg::op_kind_e                      done_kind_o,
    output logic                      [crl_pkg::PortW-1:0] done_port_o,
    output logic                                           entry_valid_o,
    output logic                      [crl_pkg::PortW-1:0] entry_port_o,
    output crl_pkg::crl_port_entry_t                       entry_o,
    output logic                                           reject_valid_o,
    output crl_pkg::crl_port_report_t                      reject_o,
    output crl_pkg::crl_events_t                           events_o
);

  import crl_pkg::*;
  import crl_ingress_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumPorts;
  localparam int unsigned AddrBits = $clog2(Cfg.NumSessions);
  localparam int unsigned RowBits = $bits(session_row_t);
  localparam int unsigned SplitBit = 16;
  localparam int unsigned HighBits = PeriodW - SplitBit;
  localparam int unsigned ProductW = 32;

  typedef logic [AddrBits-1:0] address_t;
  typedef logic [PeriodW-1:0] period_t;

  function automatic logic needs_row(op_kind_e kind, logic [7:0] reason, logic [7:0] msg_type);
    case (kind)
      OpCod, OpDefine, OpReplaySeq, OpReplayDown: return 1'b1;
      OpFrame: return reason == RsnNone && msg_type != MsgHeartbeat;
      default: return 1'b0;
    endcase
  endfunction

  // Whole periods between two period counts, saturated at 2^16. The high
  // parts are only checked for equality, with the decrement precomputed.
  function automatic logic [SplitBit:0] periods_between(period_t now, logic [HighBits-1:0] now_dec,
                                                        period_t then);
    logic [SplitBit:0] low;
    logic              near;
    low = {1'b0, now[SplitBit-1:0]} - {1'b0, then[SplitBit-1:0]};
    near = low[SplitBit] ? (now_dec == then[PeriodW-1:SplitBit]) :
                           (now[PeriodW-1:SplitBit] == then[PeriodW-1:SplitBit]);
    return {~near, low[SplitBit-1:0]};
  endfunction

  // --------------------------------------------------------------------------
  // Initialization walk and issue slots
  // --------------------------------------------------------------------------

  logic     walking_q;
  address_t walk_q;
  logic     phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b1;
      walk_q    <= '0;
      phase_q   <= 1'b0;
    end else if (walking_q) begin
      walk_q <= walk_q + 1'b1;
      if (walk_q == address_t'(Cfg.NumSessions - 1)) begin
        walking_q <= 1'b0;
      end
    end else begin
      phase_q <= ~phase_q;
    end
  end

  assign init_done_o  = ~walking_q;
  assign issue_slot_o = ~walking_q & ~phase_q;

  // --------------------------------------------------------------------------
  // Time references
  // --------------------------------------------------------------------------

  period_t        period_q;
  logic    [16:0] limit_low_q;
  logic    [16:0] limit_middle_q;
  logic    [31:0] limit_time_high_q;
  logic    [16:0] limit_middle;
  logic    [63:0] limit_q;

  // The future limit time_i + bound is added in quarters and saturates.
  // time_i arrives late in the cycle, so only 16-bit adds follow it, and
  // the carries are resolved from flops in the next cycle.
  assign limit_middle = limit_middle_q + 17'(limit_low_q[16]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q          <= '0;
      limit_low_q       <= '0;
      limit_middle_q    <= '0;
      limit_time_high_q <= '0;
      limit_q           <= '0;
    end else begin
      period_q          <= time_i[63:10];
      limit_low_q       <= {1'b0, time_i[15:0]} + {1'b0, future_bound_i[15:0]};
      limit_middle_q    <= {1'b0, time_i[31:16]} + {1'b0, future_bound_i[31:16]};
      limit_time_high_q <= time_i[63:32];
      if (limit_middle[16] && limit_time_high_q == '1) begin
        limit_q <= '1;
      end else begin
        limit_q <= {
          limit_time_high_q + 32'(limit_middle[16]), limit_middle[15:0], limit_low_q[15:0]
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Session table
  // --------------------------------------------------------------------------

  logic                        ram_req;
  logic                        ram_we;
  address_t                    ram_addr;
  session_row_t                ram_wdata;
  session_row_t                ram_rdata;
  logic                        issue;
  logic                        issue_row;

  // Stage registers: 1 reads the table, 2 multiplies, 3 selects the row, 4
  // decides and 5 writes back.
  logic                        valid_q   [1:5];
  op_t                         op_q      [1:5];
  period_t                     now_q     [1:4];
  logic         [HighBits-1:0] now_dec_q;
  logic                        row_q     [1:5];
  session_row_t                new_row_q;

  assign issue     = op_valid_i & issue_slot_o;
  assign issue_row = needs_row(op_i.kind, op_i.reason, op_i.frame.header.msg_type);

  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = address_t'(op_i.session);
    ram_wdata = new_row_q;
    if (walking_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = walk_q;
      ram_wdata = '0;
    end else if (valid_q[5] && row_q[5]) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = address_t'(op_q[5].session);
    end else if (issue && issue_row && op_i.kind != OpDefine) begin
      ram_req = 1'b1;
    end
  end

  crl_ram_1rw #(
      .Depth(Cfg.NumSessions),
      .Width(RowBits)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= 5; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[1] <= issue;
      for (int unsigned stage = 2; stage <= 5; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    op_q[1]   <= op_i;
    row_q[1]  <= issue_row;
    now_q[1]  <= period_q;
    now_dec_q <= period_q[PeriodW-1:SplitBit] - 1'b1;
    for (int unsigned stage = 2; stage <= 5; stage++) begin
      op_q[stage]  <= op_q[stage-1];
      row_q[stage] <= row_q[stage-1];
    end
    for (int unsigned stage = 2; stage <= 4; stage++) begin
      now_q[stage] <= now_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 1: base row and periods
  // --------------------------------------------------------------------------

  // The table misses the write of the operation two slots ahead, which is in
  // stage 5 now; its row is taken instead. The operation one slot ahead is
  // forwarded later, in stage 3.
  session_row_t              base;
  logic                      same_write;
  logic                      same_next;
  session_row_t              base_q;
  logic         [SplitBit:0] base_periods_q;
  logic         [SplitBit:0] next_periods_q;
  logic                      same_next_q;
  logic                      fresh_next_q;

  assign same_write = valid_q[5] & row_q[5] & (op_q[5].session == op_q[1].session);
  assign same_next  = valid_q[3] & row_q[3] & (op_q[3].session == op_q[1].session);
  assign base       = same_write ? new_row_q : ram_rdata;

  always_ff @(posedge clk_i) begin
    base_q         <= base;
    base_periods_q <= periods_between(now_q[1], now_dec_q, base.period);
    next_periods_q <= periods_between(now_q[1], now_dec_q, now_q[3]);
    same_next_q    <= same_next;
    fresh_next_q   <= (op_q[3].kind == OpDefine);
  end

  // --------------------------------------------------------------------------
  // Stage 2: refill products
  // --------------------------------------------------------------------------

  session_row_t                base_2q;
  logic         [ProductW-1:0] base_product_q;
  logic         [ProductW-1:0] next_product_q;
  logic                        base_full_q;
  logic                        next_full_q;
  logic                        same_next_2q;
  logic                        fresh_next_2q;

  always_ff @(posedge clk_i) begin
    base_2q        <= base_q;
    base_product_q <= base_q.rate * base_periods_q[SplitBit-1:0];
    next_product_q <= base_q.rate * next_periods_q[SplitBit-1:0];
    base_full_q    <= base_periods_q[SplitBit];
    next_full_q    <= next_periods_q[SplitBit];
    same_next_2q   <= same_next_q;
    fresh_next_2q  <= fresh_next_q;
  end

  // --------------------------------------------------------------------------
  // Stage 3: row select, refill and compares
  // --------------------------------------------------------------------------

  function automatic logic [TokenW-1:0] refill(logic [TokenW-1:0] tokens, logic [TokenW-1:0] burst,
                                               logic [ProductW-1:0] product, logic full);
    logic [ProductW:0] sum;
    sum = {1'b0, product} + (ProductW + 1)'(tokens);
    if (full || sum > (ProductW + 1)'(burst)) return burst;
    return sum[TokenW-1:0];
  endfunction

  logic         [63:0] prev_stamp_q    [NumPorts];
  session_row_t        row;
  logic         [31:0] sequence_3;
  logic         [63:0] stamp_3;
  logic         [63:0] port_stamp;
  logic         [63:0] bound_stamp;
  session_row_t        row_q4;
  logic                seq_equal_q;
  logic                seq_below_q;
  logic         [31:0] expected_next_q;
  logic         [31:0] replay_next_q;
  logic                back_hi_lt_q;
  logic                back_hi_eq_q;
  logic                back_lo_lt_q;
  logic                ahead_hi_gt_q;
  logic                ahead_hi_eq_q;
  logic                ahead_lo_gt_q;
  logic         [63:0] bound_stamp_q;

  assign sequence_3 = op_q[3].frame.header.session_seq;
  assign stamp_3 = op_q[3].frame.timestamp;

  always_comb begin
    if (same_next_2q) begin
      row = new_row_q;
      row.tokens = fresh_next_2q ? new_row_q.burst :
          refill(new_row_q.tokens, new_row_q.burst, next_product_q, next_full_q);
    end else begin
      row        = base_2q;
      row.tokens = refill(base_2q.tokens, base_2q.burst, base_product_q, base_full_q);
    end
    row.period = now_q[3];
  end

  always_comb begin
    port_stamp  = '0;
    bound_stamp = '0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (32'(op_q[3].port) == port) port_stamp = prev_stamp_q[port];
      if (32'(row.port) == port) bound_stamp = prev_stamp_q[port];
    end
  end

  always_ff @(posedge clk_i) begin
    row_q4          <= row;
    seq_equal_q     <= sequence_3 == row.expected;
    seq_below_q     <= sequence_3 < row.expected;
    expected_next_q <= row.expected + 1'b1;
    replay_next_q   <= sequence_3 + 1'b1;
    back_hi_lt_q    <= stamp_3[63:32] < port_stamp[63:32];
    back_hi_eq_q    <= stamp_3[63:32] == port_stamp[63:32];
    back_lo_lt_q    <= stamp_3[31:0] < port_stamp[31:0];
    ahead_hi_gt_q   <= stamp_3[63:32] > limit_q[63:32];
    ahead_hi_eq_q   <= stamp_3[63:32] == limit_q[63:32];
    ahead_lo_gt_q   <= stamp_3[31:0] > limit_q[31:0];
    bound_stamp_q   <= bound_stamp;
  end

  // --------------------------------------------------------------------------
  // Stage 4: decision
  // --------------------------------------------------------------------------

  op_t                  op_4;
  crl_frame_t           frame_4;
  logic                 heartbeat_4;
  logic                 down_4;
  logic                 time_back;
  logic                 time_ahead;
  logic                 throttled;
  logic           [7:0] reason;
  logic                 accept;
  logic                 duplicate;
  logic                 inject;
  logic                 report;
  session_row_t         new_row;
  crl_frame_t           cancel_frame;
  crl_body_mass_t       cancel_body;

  assign op_4        = op_q[4];
  assign frame_4     = op_4.frame;
  assign heartbeat_4 = frame_4.header.msg_type == MsgHeartbeat;
  assign down_4      = frame_4.header.msg_type == MsgSessionDown;
  assign time_back   = back_hi_lt_q | back_hi_eq_q & back_lo_lt_q;
  assign time_ahead  = ahead_hi_gt_q | ahead_hi_eq_q & ahead_lo_gt_q;
  assign throttled   = (row_q4.rate != '0) & (row_q4.tokens == '0);

  always_comb begin
    reason    = RsnNone;
    accept    = 1'b0;
    duplicate = 1'b0;
    inject    = 1'b0;
    new_row   = row_q4;

    case (op_4.kind)
      OpFrame: begin
        if (op_4.reason != RsnNone) begin
          reason = op_4.reason;
        end else if (time_back) begin
          reason = RsnTimeBackwards;
        end else if (time_ahead) begin
          reason = RsnFutureTimestamp;
        end else if (heartbeat_4) begin
          accept = 1'b1;
        end else if (!row_q4.enable) begin
          reason = RsnSessionDisabled;
        end else if (row_q4.port != op_4.port) begin
          reason = RsnWrongPort;
        end else if (down_4) begin
          accept         = 1'b1;
          inject         = 1'b1;
          new_row.enable = 1'b0;
        end else if (seq_below_q) begin
          duplicate = 1'b1;
        end else if (!seq_equal_q) begin
          reason = RsnSeqGap;
        end else if (throttled) begin
          reason = RsnThrottled;
        end else begin
          accept           = 1'b1;
          new_row.expected = expected_next_q;
          if (row_q4.rate != '0) new_row.tokens = row_q4.tokens - 1'b1;
        end
      end
      // The queue room was reserved on the offered port. A session that a
      // definition has moved since the offer keeps its row and gets nothing.
      OpCod: begin
        if (row_q4.port == op_4.port) begin
          new_row.enable = 1'b0;
          inject         = row_q4.enable;
        end
      end
      OpDefine: begin
        new_row          = '0;
        new_row.enable   = op_4.define.enable;
        new_row.cod      = op_4.define.cancel_on_disconnect;
        new_row.port     = op_4.define.port;
        new_row.expected = 32'd1;
        new_row.tokens   = op_4.define.throttle_burst;
        new_row.burst    = op_4.define.throttle_burst;
        new_row.rate     = op_4.define.throttle_rate;
        new_row.period   = now_q[4];
      end
      OpReplaySeq: begin
        new_row.expected = replay_next_q;
      end
      OpReplayDown: begin
        new_row.enable = 1'b0;
      end
      default: ;
    endcase
  end

  // Reports go out for every reject of a known session
  assign report = (reason != RsnNone) & (reason != RsnUnknownSession) &
                  (32'(frame_4.header.session) < Cfg.NumSessions);

  // Every disconnect enters the stream, so replay disables the same sessions.
  // Only a session with cancel-on-disconnect set gets a mass cancel.
  always_comb begin
    cancel_body                     = '0;
    cancel_body.instrument          = AllInstruments;
    cancel_frame                    = '0;
    cancel_frame.header.session     = 16'(op_4.session);
    cancel_frame.header.session_seq = '0;
    cancel_frame.timestamp          = (op_4.kind == OpCod) ? bound_stamp_q : frame_4.timestamp;
    if (row_q4.cod) begin
      cancel_frame.header.msg_type = MsgMassCancel;
      cancel_frame.body            = cancel_body;
    end else begin
      cancel_frame.header.msg_type = MsgSessionDown;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 5: write back and outcome
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_o  <= 1'b0;
      reject_valid_o <= 1'b0;
      events_o       <= '0;
      for (int unsigned port = 0; port < NumPorts; port++) begin
        prev_stamp_q[port] <= '0;
      end
    end else begin
      entry_valid_o              <= valid_q[4] & (accept & ~down_4 | inject);
      reject_valid_o             <= valid_q[4] & report;

      events_o                   <= '0;
      events_o.ingress_accept    <= valid_q[4] & accept & ~heartbeat_4;
      events_o.heartbeat         <= valid_q[4] & accept & heartbeat_4;
      events_o.ingress_reject    <= valid_q[4] & (reason != RsnNone);
      events_o.ingress_duplicate <= valid_q[4] & duplicate;
      events_o.ingress_throttled <= valid_q[4] & (reason == RsnThrottled);
      events_o.ingress_port      <= op_4.port;
      events_o.ingress_reason    <= valid_q[4] ? reason : RsnNone;

      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (valid_q[4] && op_4.kind == OpFrame && accept && 32'(op_4.port) == port) begin
          prev_stamp_q[port] <= frame_4.timestamp;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    new_row_q    <= new_row;
    entry_port_o <= op_4.port;
    if (inject) begin
      entry_o.heartbeat <= 1'b0;
      entry_o.frame     <= cancel_frame;
    end else begin
      entry_o.heartbeat <= heartbeat_4;
      entry_o.frame     <= frame_4;
    end

    reject_o.port               <= op_4.port;
    reject_o.report             <= '0;
    reject_o.report.report_type <= RptRejected;
    reject_o.report.reason      <= reason;
    reject_o.report.session     <= frame_4.header.session;
    reject_o.report.session_seq <= frame_4.header.session_seq;
    reject_o.report.timestamp   <= frame_4.timestamp;
  end

  assign done_valid_o = valid_q[5];
  assign done_kind_o  = op_q[5].kind;
  assign done_port_o  = op_q[5].port;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_issue_on_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> issue_slot_o);

  a_write_on_odd_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q[5] |-> phase_q);

  a_frame_port_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && op_i.kind == OpFrame |-> 32'(op_i.port) < NumPorts);

  a_session_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue && issue_row |-> 32'(op_i.session) < Cfg.NumSessions);

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(accept && (reason != RsnNone || duplicate)));
`endif

endmodule
