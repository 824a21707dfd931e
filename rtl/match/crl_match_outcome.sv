// ============================================================================
// crl_match_outcome.sv
// New best ticks and the next op of a message
// ============================================================================

module crl_match_outcome #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input crl_match_pkg::op_t                       op_i,
    input crl_match_pkg::ctx_t                      ctx_i,
    input logic                                     low_found_i,
    input logic                [crl_pkg::TickW-1:0] low_tick_i,
    input logic                                     high_found_i,
    input logic                [crl_pkg::TickW-1:0] high_tick_i,

    output crl_match_pkg::top_t     top_o,
    output crl_pkg::crl_ctx_t       update_prog_o,
    output crl_match_pkg::op_kind_e update_kind_o,
    output logic                    update_done_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;


  op_t  op7;
  ctx_t ctx7;

  assign op7  = op_i;
  assign ctx7 = ctx_i;


  // The next occupied tick beyond this op's level on the side it works
  logic             worse_found7;
  logic [TickW-1:0] worse_tick7;
  logic             old_valid7;
  logic [TickW-1:0] old_best7;

  assign worse_found7 = (op7.side == SideSell) ? low_found_i : high_found_i;
  assign worse_tick7  = (op7.side == SideSell) ? low_tick_i : high_tick_i;
  assign old_valid7   = (op7.side == SideSell) ? op7.top.ask_valid : op7.top.bid_valid;
  assign old_best7    = (op7.side == SideSell) ? op7.top.ask_tick : op7.top.bid_tick;

  always_comb begin
    logic             new_valid;
    logic [TickW-1:0] new_best;
    new_valid = old_valid7;
    new_best  = old_best7;
    if (op7.kind == OpPlace) begin
      if (!old_valid7 || !crosses(op7.side, op7.tick, old_best7) || op7.tick == old_best7) begin
        new_valid = 1'b1;
        new_best  = op7.tick;
      end
    end else if (op7.emptied && (!old_valid7 || op7.tick == old_best7)) begin
      new_valid = worse_found7;
      new_best  = worse_tick7;
    end
    top_o = op7.top;
    if (op7.side == SideSell) begin
      top_o.ask_valid = new_valid;
      top_o.ask_tick  = new_best;
    end else begin
      top_o.bid_valid = new_valid;
      top_o.bid_tick  = new_best;
    end
  end

  // Outcome: the next op of the message
  logic rests7;

  assign rests7 = !ctx7.agg.market && !ctx7.agg.immediate;

  always_comb begin
    logic             next_found;
    logic [TickW-1:0] next_tick;
    update_prog_o = op7.prog;
    update_prog_o.cursor_tick = op7.tick;
    update_kind_o = OpNone;
    update_done_o = 1'b0;
    next_found = op7.emptied ? worse_found7 : 1'b1;
    next_tick = op7.emptied ? worse_tick7 : op7.tick;

    unique case (op7.kind)
      OpFill: begin
        if (op7.action == ActAggressor || op7.prog.remaining == '0) begin
          update_done_o = 1'b1;
        end else if (op7.prog.flags[FlagStpCancel]) begin
          update_kind_o = OpRemainder;
        end else if (next_found && crosses(op7.agg.side, next_tick, op7.prog.limit_tick)) begin
          update_kind_o = OpFill;
          update_prog_o.cursor_tick = next_tick;
        end else begin
          update_prog_o.flags[FlagBlocked] = next_found;
          update_kind_o = rests7 ? OpPlace : OpRemainder;
        end
      end

      OpScan: begin
        if (op7.prog.scan_sum == op7.agg.needed) begin
          update_kind_o = OpHead;
        end else if (op7.prog.flags[FlagScanStop]) begin
          update_kind_o = OpScanEnd;
        end else if (Cfg.EnStp && op7.agg.stp_mode != StpNone && op7.agg.stp_group != '0 &&
                     op7.prog.count != '0) begin
          update_kind_o = OpScan;
          update_prog_o.cursor_slot = op7.next_slot;
          update_prog_o.flags[FlagLevelStart] = 1'b0;
        end else begin
          next_tick  = worse_tick7;
          next_found = worse_found7;
          if (next_found && crosses(op7.agg.side, next_tick, op7.prog.limit_tick)) begin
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
        if (op7.find || op7.slot == op7.level.tail) begin
          // Next occupied tick upward; the sells start at the best ask, which
          // the op's copy of the top row holds.
          update_prog_o.flags[FlagFind]       = 1'b0;
          update_prog_o.flags[FlagLevelStart] = 1'b1;
          update_prog_o.scan_sum              = '0;
          if (low_found_i) begin
            update_prog_o.cursor_tick = low_tick_i;
          end else if (op7.side == SideBuy && op7.top.ask_valid) begin
            update_prog_o.cursor_tick         = op7.top.ask_tick;
            update_prog_o.flags[FlagSideSell] = 1'b1;
          end else begin
            update_kind_o = OpMassDone;
          end
        end else begin
          update_prog_o.cursor_slot = op7.next_slot;
          update_prog_o.flags[FlagLevelStart] = op7.own && op7.slot == op7.level.head;
          if (!op7.own) begin
            update_prog_o.scan_sum = QtyW'(op7.slot);
          end
        end
      end

      OpWalk, OpReject: begin
        if (walks_session(ctx7.msg.kind, ctx7.msg.quantity[0])) begin
          update_kind_o = ctx7.next_kind;
        end else begin
          update_done_o = 1'b1;
        end
      end

      OpNamed: begin
        if (op7.named == NamedMove) begin
          update_kind_o = OpHead;
          update_prog_o.remaining = ctx7.msg.quantity;
          update_prog_o.limit_tick = ctx7.msg.tick;
        end else begin
          update_done_o = 1'b1;
        end
      end

      OpDyn: begin
        update_done_o = !op7.to_auction;
      end

      OpHead: update_kind_o = OpHead;

      default: update_done_o = 1'b1;
    endcase
  end


  logic unused_fields;
  assign unused_fields = ^{op7, ctx7};

endmodule
