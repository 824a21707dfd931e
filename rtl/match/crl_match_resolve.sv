// ============================================================================
// crl_match_resolve.sv
// Named-order check and first-op resolution
// ============================================================================

module crl_match_resolve #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  crl_match_pkg::op_t  op_i,
    input  crl_match_pkg::ctx_t ctx_i,
    input  crl_pkg::crl_order_t order_rdata_i,
    output crl_match_pkg::op_t  op_o,
    output logic                named_ok_o,
    output crl_pkg::crl_order_t row_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned GenBits = id_gen_w(Cfg);
  localparam logic [TickW-1:0] TopTick = TickW'(Cfg.NumTicks - 1);


  crl_order_t             row2;
  logic                   named_ok;
  logic       [ QtyW-1:0] row2_leaves;
  logic                   continuous2;
  logic                   band_active2;
  logic       [  TickW:0] band_low2;
  logic       [  TickW:0] band_high2;
  logic       [TickW-1:0] market_limit2;
  logic       [TickW-1:0] limit2;
  crl_side_e              agg_side2;
  logic                   opp_valid2;
  logic       [TickW-1:0] opp_tick2;
  logic                   crossing2;
  logic                   state_reject2;
  logic                   band_reject2;
  logic                   rests2;

  assign row2        = (32'(op_i.slot) < Cfg.NumOrders) ? order_rdata_i : '0;
  assign row2_leaves = row2.visible + row2.hidden;
  assign continuous2 = op_i.dyn.state == StateContinuous;

  // Price band and the market limit
  if (Cfg.EnPriceBand) begin : gen_band
    assign band_active2 = (ctx_i.msg.band_ticks != '0) && op_i.dyn.ref_valid;
  end else begin : gen_no_band
    assign band_active2 = 1'b0;
  end
  assign band_low2 = {1'b0, op_i.dyn.ref_tick} - {1'b0, ctx_i.msg.band_ticks};
  assign band_high2 = {1'b0, op_i.dyn.ref_tick} + {1'b0, ctx_i.msg.band_ticks};
  assign band_reject2 = band_active2 && !ctx_i.agg.market &&
                        (({1'b0, ctx_i.msg.tick} > band_high2) ||
                         (!band_low2[TickW] && ({1'b0, ctx_i.msg.tick} < band_low2)));

  always_comb begin
    if (ctx_i.agg.side == SideBuy) begin
      market_limit2 = (band_active2 && band_high2 < {1'b0, TopTick}) ? band_high2[TickW-1:0] :
                      TopTick;
    end else begin
      market_limit2 = (band_active2 && !band_low2[TickW]) ? band_low2[TickW-1:0] : '0;
    end
  end

  always_comb begin
    if (op_i.first) begin
      limit2 = ctx_i.agg.market ? market_limit2 : ctx_i.msg.tick;
    end else begin
      limit2 = ctx_i.prog.limit_tick;
    end
  end

  // The best opposite tick; a modify uses its own row's side
  assign agg_side2  = (op_i.agg.modify) ? row2.side : op_i.agg.side;
  assign opp_valid2 = (agg_side2 == SideBuy) ? op_i.top.ask_valid : op_i.top.bid_valid;
  assign opp_tick2  = (agg_side2 == SideBuy) ? op_i.top.ask_tick : op_i.top.bid_tick;
  assign crossing2  = continuous2 && opp_valid2 && crosses(agg_side2, opp_tick2, limit2);
  assign rests2     = !ctx_i.agg.market && !ctx_i.agg.immediate && !ctx_i.prog.flags[FlagStpCancel];

  always_comb begin
    unique case (op_i.dyn.state)
      StateContinuous:         state_reject2 = 1'b0;
      StatePreOpen, StateCall: state_reject2 = ctx_i.agg.market || ctx_i.agg.immediate;
      default:                 state_reject2 = 1'b1;
    endcase
  end

  always_comb begin
    named_ok = (32'(op_i.slot) < Cfg.NumOrders) && row2.in_use;
    if (op_i.kind == OpNamed) begin
      named_ok = named_ok && row2.instrument == ctx_i.msg.instrument &&
                 row2.generation[GenBits-1:0] == ctx_i.msg.order_id[OrderIdW-1:IdSlotBits] &&
                 row2.session == ctx_i.msg.session;
    end else begin
      named_ok = named_ok && row2.session == ctx_i.msg.session;
    end
  end

  always_comb begin
    op_o = op_i;

    // A modify keeps its attributes in its own row
    if (op_i.agg.modify) begin
      op_o.agg.side      = row2.side;
      op_o.agg.post_only = row2.post_only;
      op_o.agg.stp_group = row2.stp_group;
      op_o.agg.stp_mode  = Cfg.EnStp ? row2.stp_mode : StpNone;
      op_o.agg.peak      = row2.peak;
      op_o.agg.tif       = row2.tif;
    end

    unique case (op_i.kind)
      OpHead: begin
        op_o.from_head = 1'b1;
        op_o.prog = ctx_i.prog;
        op_o.prog.limit_tick = limit2;
        op_o.prog.flags[FlagBlocked] = opp_valid2 && !crosses(agg_side2, opp_tick2, limit2);
        op_o.reject_free = !op_i.agg.modify;
        if (op_i.first && state_reject2) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnStateForbids;
        end else if (op_i.first && band_reject2) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnPriceBand;
        end else if (op_i.first && ctx_i.agg.post_only && crossing2) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnPostOnlyCross;
        end else if (op_i.first && ctx_i.agg.prescan && continuous2) begin
          op_o.kind = crossing2 ? OpScan : OpScanEnd;
          op_o.side = crl_side_e'(~agg_side2);
          op_o.tick = opp_tick2;
          op_o.at_head = 1'b1;
          op_o.prog.scan_sum = '0;
          op_o.prog.filled = '0;
          op_o.prog.flags[FlagLevelStart] = 1'b1;
        end else if (crossing2) begin
          op_o.kind    = OpFill;
          op_o.side    = crl_side_e'(~agg_side2);
          op_o.tick    = opp_tick2;
          op_o.at_head = 1'b1;
        end else if (rests2) begin
          op_o.kind = OpPlace;
          op_o.side = agg_side2;
          op_o.tick = limit2;
        end else begin
          op_o.kind = OpRemainder;
        end
      end

      OpFill: begin
        op_o.side    = crl_side_e'(~agg_side2);
        op_o.at_head = 1'b1;
      end

      OpScan: begin
        op_o.side = crl_side_e'(~agg_side2);
      end

      OpPlace: begin
        op_o.side = agg_side2;
        op_o.tick = ctx_i.prog.limit_tick;
      end

      OpNamed: begin
        op_o.reason      = RsnUnknownOrder;
        op_o.reject_free = 1'b0;
        op_o.row         = row2;
        op_o.side        = row2.side;
        op_o.tick        = row2.tick;
        op_o.named       = NamedCancel;
        if (!named_ok) begin
          op_o.kind = OpReject;
        end else if (ctx_i.msg.kind == BkModify) begin
          if (!(op_i.dyn.state inside {StatePreOpen, StateCall, StateContinuous})) begin
            op_o.kind   = OpReject;
            op_o.reason = RsnStateForbids;
          end else if (ctx_i.msg.tick == row2.tick && ctx_i.msg.quantity <= row2_leaves) begin
            op_o.named = NamedReduce;
          end else if (band_active2 &&
                       (({1'b0, ctx_i.msg.tick} > band_high2) ||
                        (!band_low2[TickW] && ({1'b0, ctx_i.msg.tick} < band_low2)))) begin
            op_o.kind   = OpReject;
            op_o.reason = RsnPriceBand;
          end else if (row2.post_only && continuous2 && opp_valid2 && crosses(
                  row2.side, opp_tick2, ctx_i.msg.tick
              )) begin
            op_o.kind   = OpReject;
            op_o.reason = RsnPostOnlyCross;
          end else begin
            op_o.named = NamedMove;
          end
        end
      end

      OpWalk: begin
        op_o.row        = row2;
        op_o.instrument = row2.instrument;
        op_o.side       = row2.side;
        op_o.tick       = row2.tick;
        op_o.named      = NamedCancel;
        if (!named_ok) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnUnknownOrder;
        end
      end

      OpSweep: begin
        op_o.side = ctx_i.prog.flags[FlagSideSell] ? SideSell : SideBuy;
        op_o.find = ctx_i.prog.flags[FlagFind];
      end

      OpDyn: begin
        op_o.to_auction = Cfg.EnAuction && op_i.dyn.state == StateCall &&
                           (ctx_i.msg.kind == BkIndicative ||
                            (ctx_i.msg.kind == BkState && ctx_i.msg.state == StateContinuous));
      end

      default: ;
    endcase
  end


  logic unused_context;
  assign unused_context = ^ctx_i;

  assign named_ok_o     = named_ok;
  assign row_o          = row2;

endmodule
