// ============================================================================
// crl_match_resolve.sv
// First-op resolution and continuation setup at c1
// ============================================================================

module crl_match_resolve #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  crl_match_pkg::op_t  op_i,
    input  crl_match_pkg::ctx_t ctx_i,
    output crl_match_pkg::op_t  op_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  localparam logic [TickW-1:0] TopTick = TickW'(Cfg.NumTicks - 1);

  // ==========================================================================
  // Aggressor attributes
  // ==========================================================================

  // The unlink of a modify copied the attributes of its order into the context
  agg_t     agg;
  crl_stp_e kept_stp_mode;

  if (Cfg.EnStp) begin : gen_stp
    assign kept_stp_mode = ctx_i.prog.kept.stp_mode;
  end else begin : gen_no_stp
    assign kept_stp_mode = StpNone;
  end

  always_comb begin
    agg = op_i.agg;
    if (op_i.agg.modify) begin
      agg.side      = ctx_i.prog.kept.side;
      agg.post_only = ctx_i.prog.kept.post_only;
      agg.stp_group = ctx_i.prog.kept.stp_group;
      agg.stp_mode  = kept_stp_mode;
      agg.peak      = ctx_i.prog.kept.peak;
      agg.tif       = ctx_i.prog.kept.tif;
    end
  end

  // ==========================================================================
  // Trading state, price band and best opposite tick
  // ==========================================================================

  logic             continuous;
  logic             band_active;
  logic [TickW-1:0] band_low;
  logic [TickW-1:0] band_high;
  logic [TickW-1:0] market_limit;
  logic [TickW-1:0] limit;
  logic             opp_valid;
  logic [TickW-1:0] opp_tick;
  logic             state_reject;
  logic             rests;

  assign continuous = op_i.dyn.state == StateContinuous;

  if (Cfg.EnPriceBand) begin : gen_band
    assign band_active = (ctx_i.msg.band_ticks != '0) && op_i.dyn.ref_valid;
  end else begin : gen_no_band
    assign band_active = 1'b0;
  end

  // The market limit only goes into a register. Its band edge is chosen by
  // compares of the reference tick with sums of the message, made beside
  // the edge's own sum.
  logic [TickW:0] top_less_band;

  assign band_low      = op_i.dyn.ref_tick - ctx_i.msg.band_ticks;
  assign band_high     = op_i.dyn.ref_tick + ctx_i.msg.band_ticks;
  assign top_less_band = {1'b0, TopTick} - {1'b0, ctx_i.msg.band_ticks};

  always_comb begin
    if (agg.side == SideBuy) begin
      market_limit = (band_active && !top_less_band[TickW] &&
                      op_i.dyn.ref_tick < top_less_band[TickW-1:0]) ? band_high :
                     TopTick;
    end else begin
      market_limit = (band_active && op_i.dyn.ref_tick >= ctx_i.msg.band_ticks) ?
                     band_low : '0;
    end
  end

  assign limit     = op_i.first ? (agg.market ? market_limit : ctx_i.msg.tick) : ctx_i.prog.limit_tick;
  assign opp_valid = (agg.side == SideBuy) ? op_i.top.ask_valid : op_i.top.bid_valid;
  assign opp_tick  = (agg.side == SideBuy) ? op_i.top.ask_tick : op_i.top.bid_tick;
  assign rests     = !agg.market && !agg.immediate && !ctx_i.prog.flags[FlagStpCancel];

  // The instrument row arrives late in c1, so the band sums are formed from
  // the message and the top row, and the reference tick meets them only in
  // a compare. A tick is above ref + band when tick - band > ref, and below
  // ref - band when tick + band < ref.
  logic [TickW:0] tick_less_band;
  logic [TickW:0] tick_plus_band;
  logic [TickW:0] opp_less_band;
  logic [TickW:0] opp_plus_band;
  logic           above_band;
  logic           below_band;
  logic           market_crosses;
  logic           limit_crosses;
  logic           band_reject;
  logic           crossing;

  assign tick_less_band = {1'b0, ctx_i.msg.tick} - {1'b0, ctx_i.msg.band_ticks};
  assign tick_plus_band = {1'b0, ctx_i.msg.tick} + {1'b0, ctx_i.msg.band_ticks};
  assign opp_less_band  = {1'b0, opp_tick} - {1'b0, ctx_i.msg.band_ticks};
  assign opp_plus_band  = {1'b0, opp_tick} + {1'b0, ctx_i.msg.band_ticks};
  assign above_band     = !tick_less_band[TickW] && (tick_less_band[TickW-1:0] > op_i.dyn.ref_tick);
  assign below_band     = tick_plus_band < {1'b0, op_i.dyn.ref_tick};

  // Bands apply in the continuous state only, so a call book may take
  // orders outside them
  assign band_reject = band_active && continuous && !agg.market && (above_band || below_band);

  // A banded market buy reaches the best ask when ask - band <= ref, and a
  // sell the best bid when bid + band >= ref
  always_comb begin
    if (agg.side == SideBuy) begin
      market_crosses = !band_active || opp_less_band[TickW] ||
                       (opp_less_band[TickW-1:0] <= op_i.dyn.ref_tick);
    end else begin
      market_crosses = !band_active || (opp_plus_band >= {1'b0, op_i.dyn.ref_tick});
    end
  end

  logic [TickW-1:0] head_limit;
  logic             head_scan;
  logic             head_opposite;

  assign head_limit    = op_i.first ? ctx_i.msg.tick : ctx_i.prog.limit_tick;
  assign limit_crosses = (op_i.first && agg.market) ? market_crosses :
                         crosses(agg.side, opp_tick, head_limit);
  assign crossing      = continuous && opp_valid && limit_crosses;
  assign head_scan     = op_i.first && agg.prescan && continuous;

  // No uncross follows pre-open, so its book must not cross
  logic pre_open_cross;

  assign pre_open_cross = op_i.dyn.state == StatePreOpen && opp_valid &&
                          crosses(agg.side, opp_tick, head_limit);

  // The side and tick of an op from the head feed the bitmap request that
  // is registered at c1, so they leave the band out. A market order that the
  // band stops short of the best opposite tick ends in a remainder, which
  // reads nothing.
  assign head_opposite = continuous &&
                         (agg.market || head_scan ||
                          (opp_valid && crosses(agg.side, opp_tick, head_limit)));

  always_comb begin
    unique case (op_i.dyn.state)
      StateContinuous:         state_reject = 1'b0;
      StatePreOpen, StateCall: state_reject = agg.market || agg.immediate;
      default:                 state_reject = 1'b1;
    endcase
  end

  // An indicative request in call, or any change out of call, which must
  // uncross first because a book may cross in call only
  logic auction_call;

  if (Cfg.EnAuction) begin : gen_auction
    assign auction_call = !ctx_i.prog.flags[FlagUncrossed] && op_i.dyn.state == StateCall &&
                          (ctx_i.msg.kind == BkIndicative ||
                           (ctx_i.msg.kind == BkState && ctx_i.msg.state != StateCall));
  end else begin : gen_no_auction
    assign auction_call = 1'b0;
  end

  // ==========================================================================
  // Resolution
  // ==========================================================================

  always_comb begin
    op_o     = op_i;
    op_o.agg = agg;

    unique case (op_i.kind)
      OpHead: begin
        op_o.from_head = 1'b1;
        op_o.prog = ctx_i.prog;
        op_o.prog.limit_tick = limit;
        op_o.prog.flags[FlagBlocked] = opp_valid && !limit_crosses;
        op_o.reject_free = !agg.modify;
        op_o.side = head_opposite ? crl_side_e'(~agg.side) : agg.side;
        op_o.tick = head_opposite ? opp_tick : head_limit;
        op_o.at_head = head_opposite;
        if (head_scan) begin
          op_o.prog.scan_sum = '0;
          op_o.prog.filled = '0;
          op_o.prog.flags[FlagLevelStart] = 1'b1;
        end
        if (op_i.first && state_reject) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnStateForbids;
        end else if (op_i.first && band_reject) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnPriceBand;
        end else if (op_i.first && agg.post_only && crossing) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnPostOnlyCross;
        end else if (op_i.first && pre_open_cross) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnStateForbids;
        end else if (head_scan) begin
          op_o.kind = crossing ? OpScan : OpScanEnd;
        end else if (crossing) begin
          op_o.kind = OpFill;
        end else if (rests) begin
          op_o.kind = OpPlace;
        end else begin
          op_o.kind = OpRemainder;
        end
      end

      // A follower keeps the side it took at issue and gets its
      // tick at c3; every other continuation reads the context.
      OpFill: begin
        op_o.at_head = 1'b1;
        if (!op_i.follows) begin
          op_o.side = crl_side_e'(~agg.side);
          op_o.tick = ctx_i.prog.cursor_tick;
        end
      end

      OpScan: begin
        if (!op_i.follows) begin
          op_o.side = crl_side_e'(~agg.side);
          op_o.tick = ctx_i.prog.cursor_tick;
        end
      end

      OpSweep: begin
        if (!op_i.follows) begin
          op_o.side = ctx_i.prog.flags[FlagSideSell] ? SideSell : SideBuy;
          op_o.find = ctx_i.prog.flags[FlagFind];
          op_o.tick = ctx_i.prog.cursor_tick;
        end
      end

      OpPlace: begin
        op_o.side = agg.side;
        op_o.tick = ctx_i.prog.limit_tick;
      end

      // An auction message takes the crossed range from its top row
      OpDyn: begin
        op_o.to_auction = auction_call;
        op_o.tick = op_i.top.ask_tick;
        op_o.upper = op_i.top.bid_tick;
        op_o.crossed = op_i.top.ask_valid && op_i.top.bid_valid &&
                       op_i.top.ask_tick <= op_i.top.bid_tick;
      end

      OpStep: begin
        op_o.side  = SideBuy;
        op_o.tick  = ctx_i.prog.cursor_tick;
        op_o.upper = ctx_i.prog.limit_tick;
      end

      OpCross: begin
        op_o.at_head = 1'b1;
        if (!op_i.follows) begin
          op_o.side = ctx_i.prog.flags[FlagSideSell] ? SideSell : SideBuy;
          op_o.tick = ctx_i.prog.cursor_tick;
        end
      end

      default: ;
    endcase
  end

  logic unused_context;
  assign unused_context = ^ctx_i;

endmodule
