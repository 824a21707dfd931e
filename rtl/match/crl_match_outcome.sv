// ============================================================================
// crl_match_outcome.sv
// Next op of a message at c8
// ============================================================================

module crl_match_outcome (
    input crl_match_pkg::op_t  op_i,
    input crl_match_pkg::ctx_t ctx_i,
    input logic                scan_reached_i,
    input logic                scan_more_i,
    input logic                used_up_i,
    input logic                cross_spent_i,

    output crl_pkg::crl_ctx_t       update_prog_o,
    output crl_match_pkg::op_kind_e update_kind_o,
    output logic                    update_done_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  op_t  op8;
  ctx_t ctx8;

  assign op8  = op_i;
  assign ctx8 = ctx_i;

  // The next occupied tick beyond this op's level on the side it works
  logic             worse_found8;
  logic [TickW-1:0] worse_tick8;

  assign worse_found8 = (op8.side == SideSell) ? op8.low_found : op8.high_found;
  assign worse_tick8  = (op8.side == SideSell) ? op8.low_tick : op8.high_tick;

  // Whether a fill empties its level is known late in c8, so the limit
  // compare is made for both next ticks ahead of that choice
  logic same_crosses8;
  logic worse_crosses8;

  assign same_crosses8  = crosses(op8.agg.side, op8.tick, op8.prog.limit_tick);
  assign worse_crosses8 = worse_found8 && crosses(op8.agg.side, worse_tick8, op8.prog.limit_tick);

  // Outcome: the next op of the message
  logic rests8;

  assign rests8 = !ctx8.agg.market && !ctx8.agg.immediate;

  always_comb begin
    logic             next_found;
    logic [TickW-1:0] next_tick;
    update_prog_o = op8.prog;
    update_prog_o.cursor_tick = op8.tick;
    update_kind_o = OpNone;
    update_done_o = 1'b0;
    next_found = op8.emptied ? worse_found8 : 1'b1;
    next_tick = op8.emptied ? worse_tick8 : op8.tick;

    unique case (op8.kind)
      OpFill: begin
        if (used_up_i) begin
          update_done_o = 1'b1;
        end else if (op8.prog.flags[FlagStpCancel]) begin
          update_kind_o = OpRemainder;
        end else if (op8.emptied ? worse_crosses8 : same_crosses8) begin
          update_kind_o = OpFill;
          update_prog_o.cursor_tick = next_tick;
        end else begin
          update_prog_o.flags[FlagBlocked] = next_found;
          update_kind_o = rests8 ? OpPlace : OpRemainder;
        end
      end

      OpScan: begin
        if (scan_reached_i) begin
          update_kind_o = OpHead;
        end else if (op8.prog.flags[FlagScanStop]) begin
          update_kind_o = OpScanEnd;
        end else if (op8.agg.stp_mode != StpNone && op8.agg.stp_group != '0 && scan_more_i) begin
          update_kind_o = OpScan;
          update_prog_o.cursor_slot = op8.next_slot;
          update_prog_o.flags[FlagLevelStart] = 1'b0;
        end else begin
          next_tick  = worse_tick8;
          next_found = worse_found8;
          if (next_found && crosses(op8.agg.side, next_tick, op8.prog.limit_tick)) begin
            update_kind_o = OpScan;
            update_prog_o.cursor_tick = next_tick;
            update_prog_o.flags[FlagLevelStart] = 1'b1;
          end else begin
            update_kind_o = OpScanEnd;
          end
        end
      end

      OpSweep: begin
        update_kind_o = OpSweep;
        if (op8.find || op8.slot == op8.level.tail) begin
          // Next occupied tick upward; the sells start at the best ask, which
          // the op's copy of the top row holds.
          update_prog_o.flags[FlagFind]       = 1'b0;
          update_prog_o.flags[FlagLevelStart] = 1'b1;
          update_prog_o.scan_sum              = '0;
          if (op8.low_found) begin
            update_prog_o.cursor_tick = op8.low_tick;
          end else if (op8.side == SideBuy && op8.top.ask_valid) begin
            update_prog_o.cursor_tick         = op8.top.ask_tick;
            update_prog_o.flags[FlagSideSell] = 1'b1;
          end else begin
            update_kind_o = OpMassDone;
          end
        end else begin
          update_prog_o.cursor_slot = op8.next_slot;
          update_prog_o.flags[FlagLevelStart] = op8.own && op8.slot == op8.level.head;
          if (!op8.own) begin
            update_prog_o.scan_sum = QtyW'(op8.slot);
          end
        end
      end

      OpWalk, OpReject: begin
        if (walks_session(ctx8.msg.kind, ctx8.msg.quantity[0])) begin
          update_kind_o = ctx8.next_kind;
        end else begin
          update_done_o = 1'b1;
        end
      end

      OpNamed: begin
        if (op8.named == NamedMove) begin
          update_kind_o = OpHead;
          update_prog_o.remaining = ctx8.msg.quantity;
          update_prog_o.limit_tick = ctx8.msg.tick;
          update_prog_o.kept.side = op8.row.side;
          update_prog_o.kept.post_only = op8.row.post_only;
          update_prog_o.kept.stp_group = op8.row.stp_group;
          update_prog_o.kept.stp_mode = op8.row.stp_mode;
          update_prog_o.kept.peak = op8.row.peak;
          update_prog_o.kept.tif = op8.row.tif;
        end else begin
          update_done_o = 1'b1;
        end
      end

      // An auction scans a crossed book from both ends, else goes to its record
      OpDyn: begin
        update_done_o = !op8.to_auction;
        if (op8.to_auction) begin
          update_kind_o                       = op8.crossed ? OpStep : OpAuction;
          update_prog_o.cursor_tick           = op8.tick;
          update_prog_o.limit_tick            = op8.upper;
          update_prog_o.count                 = QtyW'(op8.tick);
          update_prog_o.scan_sum              = QtyW'(op8.upper);
          update_prog_o.flags[FlagEvaluate]   = 1'b0;
          update_prog_o.auction               = '0;
        end
      end

      OpAuction: begin
        if (ctx8.msg.kind == BkIndicative) begin
          update_done_o = 1'b1;
        end else if (op8.prog.auction.found && op8.prog.auction.best_volume != '0) begin
          update_kind_o                      = OpCross;
          update_prog_o.cursor_tick          = op8.top.bid_tick;
          update_prog_o.flags[FlagSideSell]  = 1'b0;
          update_prog_o.auction.buy_total    = op8.prog.auction.best_volume;
        end else begin
          update_kind_o                      = OpDyn;
          update_prog_o.flags[FlagUncrossed] = 1'b1;
        end
      end

      // The buys fill V down from the best bid, then the sells up from the
      // best ask, and the state op ends the message
      OpCross: begin
        if (cross_spent_i || !next_found) begin
          if (!op8.prog.flags[FlagSideSell]) begin
            update_kind_o                     = OpCross;
            update_prog_o.cursor_tick         = op8.top.ask_tick;
            update_prog_o.flags[FlagSideSell] = 1'b1;
            update_prog_o.auction.buy_total   = op8.prog.auction.best_volume;
          end else begin
            update_kind_o                      = OpDyn;
            update_prog_o.flags[FlagUncrossed] = 1'b1;
          end
        end else begin
          update_kind_o             = OpCross;
          update_prog_o.cursor_tick = next_tick;
        end
      end

      OpHead: update_kind_o = OpHead;

      default: update_done_o = 1'b1;
    endcase
  end


  logic unused_fields;
  assign unused_fields = ^{op8, ctx8};

endmodule
