// ============================================================================
// crl_report_map.sv
// Result record to reports and feed event
// ============================================================================

module crl_report_map #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    /* verilator lint_off UNUSEDSIGNAL */  // sequence and journal position are handled by the caller
    input crl_pkg::crl_retire_t retire_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                                          first_valid_o,
    output crl_pkg::crl_report_t                          first_o,
    output logic                                          second_valid_o,
    output crl_pkg::crl_report_t                          second_o,
    output logic                                          feed_valid_o,
    output crl_pkg::crl_feed_t                            feed_o,
    output logic                 [crl_pkg::FeedBeatW-1:0] feed_last_beat_o
);

  import crl_pkg::*;

  localparam logic [PortW-1:0] ControlPort = PortW'(Cfg.NumPorts);

  /* verilator lint_off UNUSEDSIGNAL */  // pool bookkeeping and the late and replay flags are not reported
  crl_result_t           result;
  crl_header_t           header;
  crl_seq_flags_t        seq_flags;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  from_control;
  logic           [31:0] request_seq;
  logic           [15:0] order_session;
  logic           [15:0] contra_session;
  logic           [31:0] order_seq;
  logic           [ 7:0] side_flags;
  crl_report_t           report_base;
  crl_report_t           decrement_report;
  crl_feed_t             feed_base;

  assign result = retire_i.result;
  assign header = retire_i.frame.header;
  assign seq_flags = crl_seq_flags_t'(header.flags);
  assign from_control = (seq_flags.port == ControlPort);
  assign request_seq = from_control ? 32'd0 : header.session_seq;
  assign order_session = 16'(result.order_session);
  assign contra_session = 16'(result.contra_session);

  // A report quotes the request's sequence number only when it goes back to
  // the session that sent the message.
  assign order_seq = (!from_control && order_session == header.session) ? header.session_seq :
                                                                          32'd0;

  assign side_flags = 8'(result.flags.side) << FeedFlagSide;

  always_comb begin
    report_base            = '0;
    report_base.reason     = result.reason;
    report_base.timestamp  = retire_i.frame.timestamp;
    report_base.body.price = result.price;

    feed_base              = '0;
    feed_base.instrument   = 16'(result.instrument);
    feed_base.time_offset  = retire_i.frame.timestamp[31:0];
    feed_base.order_id     = result.order_id;
    feed_base.flags        = side_flags;
  end

  // Aggressor side of a self-trade decrement
  always_comb begin
    decrement_report               = report_base;
    decrement_report.report_type   = RptCancelled;
    decrement_report.reason        = RsnSelfTrade;
    decrement_report.session       = contra_session;
    decrement_report.session_seq   = request_seq;
    decrement_report.body.order_id = result.contra_id;
    decrement_report.body.quantity = result.quantity;
    decrement_report.body.leaves   = result.contra_leaves;
  end

  // --------------------------------------------------------------------------
  // Mapping table
  // --------------------------------------------------------------------------

  always_comb begin
    first_valid_o  = 1'b0;
    first_o        = report_base;
    second_valid_o = 1'b0;
    second_o       = report_base;
    feed_valid_o   = 1'b0;
    feed_o         = feed_base;

    unique case (result.kind)
      ResPlace: begin
        first_valid_o         = 1'b1;
        first_o.report_type   = (header.msg_type == MsgModify) ? RptModified : RptAccepted;
        first_o.session       = order_session;
        first_o.session_seq   = order_seq;
        first_o.body.order_id = result.order_id;
        first_o.body.leaves   = result.leaves;
        feed_valid_o          = 1'b1;
        feed_o.event_type     = FeedAdd;
        feed_o.value          = result.price;
        feed_o.aux            = result.display;
      end

      ResFill: begin
        first_valid_o                   = 1'b1;
        first_o.report_type             = RptFill;
        first_o.reason                  = LiqAggressor;
        first_o.session                 = contra_session;
        first_o.session_seq             = request_seq;
        first_o.body.order_id           = result.contra_id;
        first_o.body.quantity           = result.quantity;
        first_o.body.leaves             = result.contra_leaves;
        second_valid_o                  = 1'b1;
        second_o.report_type            = RptFill;
        second_o.reason                 = LiqPassive;
        second_o.session                = order_session;
        second_o.body.order_id          = result.order_id;
        second_o.body.quantity          = result.quantity;
        second_o.body.leaves            = result.leaves;
        feed_valid_o                    = 1'b1;
        feed_o.event_type               = result.flags.refill ? FeedExecReplenish : FeedExecute;
        feed_o.value                    = result.quantity;
        feed_o.aux                      = result.display;
        feed_o.flags[FeedFlagAggressor] = !result.flags.side;
      end

      ResCancel: begin
        first_valid_o         = 1'b1;
        first_o.report_type   = RptCancelled;
        first_o.session       = order_session;
        first_o.session_seq   = order_seq;
        first_o.body.order_id = result.order_id;
        first_o.body.quantity = result.quantity;
        second_valid_o        = result.flags.stp_contra;
        second_o              = decrement_report;
        feed_valid_o          = result.flags.was_resting;
        feed_o.event_type     = FeedDelete;
        feed_o.value          = result.display;
      end

      ResReduce: begin
        first_valid_o         = 1'b1;
        first_o.report_type   = RptModified;
        first_o.session       = order_session;
        first_o.session_seq   = order_seq;
        first_o.body.order_id = result.order_id;
        first_o.body.quantity = result.quantity;
        first_o.body.leaves   = result.leaves;
        second_valid_o        = result.flags.stp_contra;
        second_o              = decrement_report;
        feed_valid_o          = (result.quantity != '0);
        feed_o.event_type     = FeedReduce;
        feed_o.value          = result.quantity;
        feed_o.aux            = result.display;
      end

      ResUnlink: begin
        feed_valid_o      = 1'b1;
        feed_o.event_type = FeedDelete;
        feed_o.value      = result.display;
      end

      ResReject: begin
        first_valid_o         = !from_control;
        first_o.report_type   = RptRejected;
        first_o.session       = header.session;
        first_o.session_seq   = request_seq;
        first_o.body          = '0;
        first_o.body.order_id = result.order_id;
      end

      ResState: begin
        feed_valid_o      = 1'b1;
        feed_o.event_type = FeedState;
        feed_o.flags      = '0;
        feed_o.order_id   = 32'(result.state);
      end

      // A definition that passes returns the instrument to closed
      ResAdminAck: begin
        feed_valid_o      = retire_i.first & (header.msg_type == MsgInstDefine);
        feed_o.event_type = FeedState;
        feed_o.flags      = '0;
        feed_o.order_id   = 32'(StateClosed);
      end

      // The volume is 64 bits, split over quantity and order_id
      ResIndicative: begin
        feed_valid_o      = 1'b1;
        feed_o.event_type = FeedIndicative;
        feed_o.flags      = '0;
        feed_o.order_id   = result.price;
        feed_o.value      = result.quantity;
        feed_o.aux        = result.order_id;
        feed_o.imbalance  = {result.contra_leaves, result.leaves};
      end

      ResUncross: begin
        feed_valid_o      = 1'b1;
        feed_o.event_type = FeedUncross;
        feed_o.flags      = '0;
        feed_o.order_id   = result.price;
        feed_o.value      = result.quantity;
        feed_o.aux        = result.order_id;
      end

      // One resting order per record; the price is the uncross price of the
      // FeedUncross event ahead of it
      ResAuctionFill: begin
        first_valid_o                 = 1'b1;
        first_o.report_type           = RptFill;
        first_o.reason                = LiqAuction;
        first_o.session               = order_session;
        first_o.body.order_id         = result.order_id;
        first_o.body.quantity         = result.quantity;
        first_o.body.leaves           = result.leaves;
        feed_valid_o                  = 1'b1;
        feed_o.event_type             = result.flags.refill ? FeedExecReplenish : FeedExecute;
        feed_o.value                  = result.quantity;
        feed_o.aux                    = result.display;
        feed_o.flags[FeedFlagUncross] = 1'b1;
      end

      // Mass cancels raised by cancel-on-disconnect carry session_seq 0 and
      // get no completion report.
      ResMassDone: begin
        first_valid_o         = !from_control && (header.session_seq != '0);
        first_o.report_type   = RptMassDone;
        first_o.session       = header.session;
        first_o.session_seq   = request_seq;
        first_o.body          = '0;
        first_o.body.quantity = result.quantity;
      end

      default: begin
      end
    endcase
  end

  assign feed_last_beat_o = feed_last_beat(feed_o.event_type);

endmodule
