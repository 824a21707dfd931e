// ============================================================================
// crl_match_named.sv
// Named-order check of a cancel, modify or walk cancel
// ============================================================================

module crl_match_named #(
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

  crl_order_t            row;
  logic                  named_ok;
  logic       [QtyW-1:0] row_leaves;
  logic                  continuous;
  logic                  band_active;
  logic       [ TickW:0] band_low;
  logic       [ TickW:0] band_high;
  logic                  opp_valid;
  logic       [TickW-1:0] opp_tick;

  assign row        = (32'(op_i.slot) < Cfg.NumOrders) ? order_rdata_i : '0;
  assign row_leaves = row.visible + row.hidden;
  assign continuous = op_i.dyn.state == StateContinuous;

  if (Cfg.EnPriceBand) begin : gen_band
    assign band_active = (ctx_i.msg.band_ticks != '0) && op_i.dyn.ref_valid;
  end else begin : gen_no_band
    assign band_active = 1'b0;
  end
  assign band_low  = {1'b0, op_i.dyn.ref_tick} - {1'b0, ctx_i.msg.band_ticks};
  assign band_high = {1'b0, op_i.dyn.ref_tick} + {1'b0, ctx_i.msg.band_ticks};
  assign opp_valid = (row.side == SideBuy) ? op_i.top.ask_valid : op_i.top.bid_valid;
  assign opp_tick  = (row.side == SideBuy) ? op_i.top.ask_tick : op_i.top.bid_tick;

  // ==========================================================================
  // Check
  // ==========================================================================

  always_comb begin
    named_ok = (32'(op_i.slot) < Cfg.NumOrders) && row.in_use;
    if (op_i.kind == OpNamed) begin
      named_ok = named_ok && row.instrument == ctx_i.msg.instrument &&
                 row.generation[GenBits-1:0] == ctx_i.msg.order_id[OrderIdW-1:IdSlotBits] &&
                 row.session == ctx_i.msg.session;
    end else begin
      named_ok = named_ok && row.session == ctx_i.msg.session;
    end
  end

  // ==========================================================================
  // Resolution
  // ==========================================================================

  always_comb begin
    op_o = op_i;
    unique case (op_i.kind)
      OpNamed: begin
        op_o.reason      = RsnUnknownOrder;
        op_o.reject_free = 1'b0;
        op_o.row         = row;
        op_o.side        = row.side;
        op_o.tick        = row.tick;
        op_o.named       = NamedCancel;
        if (!named_ok) begin
          op_o.kind = OpReject;
        end else if (ctx_i.msg.kind == BkModify) begin
          if (!(op_i.dyn.state inside {StatePreOpen, StateCall, StateContinuous})) begin
            op_o.kind   = OpReject;
            op_o.reason = RsnStateForbids;
          end else if (ctx_i.msg.tick == row.tick && ctx_i.msg.quantity <= row_leaves) begin
            op_o.named = NamedReduce;
          end else if (band_active && continuous &&
                       (({1'b0, ctx_i.msg.tick} > band_high) ||
                        (!band_low[TickW] && ({1'b0, ctx_i.msg.tick} < band_low)))) begin
            op_o.kind   = OpReject;
            op_o.reason = RsnPriceBand;
          end else if (row.post_only && continuous && opp_valid &&
                       crosses(row.side, opp_tick, ctx_i.msg.tick)) begin
            op_o.kind   = OpReject;
            op_o.reason = RsnPostOnlyCross;
          end else if (op_i.dyn.state == StatePreOpen && opp_valid &&
                       crosses(row.side, opp_tick, ctx_i.msg.tick)) begin
            // No uncross follows pre-open, so its book must not cross
            op_o.kind   = OpReject;
            op_o.reason = RsnStateForbids;
          end else begin
            op_o.named = NamedMove;
          end
        end
      end

      OpWalk: begin
        op_o.row        = row;
        op_o.instrument = row.instrument;
        op_o.side       = row.side;
        op_o.tick       = row.tick;
        op_o.named      = NamedCancel;
        if (!named_ok) begin
          op_o.kind   = OpReject;
          op_o.reason = RsnUnknownOrder;
        end
      end

      default: ;
    endcase
  end

  logic unused_context;
  assign unused_context = ^ctx_i;

  assign named_ok_o = named_ok;
  assign row_o      = row;

endmodule
