// ============================================================================
// crl_match_record.sv
// Result record of an op at c9
// ============================================================================

module crl_match_record #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input crl_match_pkg::op_t  op_i,
    input crl_match_pkg::ctx_t ctx_i,
    input crl_pkg::crl_ctx_t   prog_i,

    // Fill, place, unlink and pre-scan arithmetic of the op
    input logic [crl_pkg::QtyW-1:0] fill_display_i,
    input logic                     fill_refill_i,
    input logic                     fill_done_i,
    input logic [crl_pkg::QtyW-1:0] fill_remaining_i,
    input logic [crl_pkg::QtyW-1:0] fill_quantity_i,
    input logic [crl_pkg::QtyW-1:0] fill_leaves_i,
    input logic [crl_pkg::QtyW-1:0] agg_left_i,

    // The c8 compare that the aggressor is used up, which replaces a zero
    // test of agg_left_i or fill_remaining_i after their subtract
    input logic                     used_up_i,

    input logic [crl_pkg::QtyW-1:0] place_visible_i,
    input logic [crl_pkg::QtyW-1:0] target_leaves_i,
    input logic [crl_pkg::QtyW-1:0] reduced_i,
    input logic [crl_pkg::QtyW-1:0] reduce_visible_i,
    input logic [crl_pkg::QtyW-1:0] scan_sum_i,

    output logic                 valid_o,
    output crl_pkg::crl_result_t result_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam logic [OrderIdW-1:0] SlotMask = OrderIdW'((64'd1 << IdSlotBits) - 64'd1);

  function automatic logic [OrderIdW-1:0] id_of(input logic [15:0] generation,
                                                input logic [SlotW-1:0] slot);
    return (OrderIdW'(generation) << IdSlotBits) | (OrderIdW'(slot) & SlotMask);
  endfunction

  // Uncross volume and imbalance of the record op
  logic [63:0] auction_volume;
  logic [63:0] auction_imbalance;

  assign auction_volume    = 64'(prog_i.auction.best_volume);
  assign auction_imbalance = 64'(prog_i.auction.best_imbalance);

  // A market remainder stopped by an active price band
  logic band_set;

  if (Cfg.EnPriceBand) begin : gen_band
    assign band_set = ctx_i.msg.band_ticks != '0 && op_i.dyn.ref_valid;
  end else begin : gen_no_band
    assign band_set = 1'b0;
  end

  crl_result_t aggressor_cancel;
  crl_reason_e mass_reason;

  // Cancel of the aggressor's remainder
  always_comb begin
    aggressor_cancel               = '0;
    aggressor_cancel.instrument    = op_i.instrument;
    aggressor_cancel.state         = op_i.dyn.state;
    aggressor_cancel.kind          = ResCancel;
    aggressor_cancel.reason        = RsnSelfTrade;
    aggressor_cancel.order_id      = op_i.agg.id;
    aggressor_cancel.order_session = op_i.agg.session;
    aggressor_cancel.price         = op_i.agg.price;
    aggressor_cancel.quantity      = prog_i.remaining;
    aggressor_cancel.flags.side    = op_i.agg.side;
    aggressor_cancel.flags.last    = 1'b1;
    aggressor_cancel.pool_op       = PoolFree;
  end

  assign mass_reason = (ctx_i.msg.aux_qty[7:0] != 8'h00) ? crl_reason_e'(ctx_i.msg.aux_qty[7:0]) :
                        RsnMassCancel;

  always_comb begin
    valid_o             = op_i.valid;
    result_o            = '0;
    result_o.instrument = op_i.instrument;
    result_o.state      = op_i.dyn.state;

    unique case (op_i.kind)
      OpReject: begin
        result_o.kind          = ResReject;
        result_o.reason        = op_i.reason;
        result_o.order_id      = ctx_i.msg.order_id;
        result_o.order_session = ctx_i.msg.session;
        result_o.flags.last    = !walks_session(ctx_i.msg.kind, ctx_i.msg.quantity[0]);
        result_o.pool_op       = op_i.reject_free ? PoolFree : PoolNone;
        if (walks_session(ctx_i.msg.kind, ctx_i.msg.quantity[0])) begin
          result_o.order_id   = OrderIdW'(op_i.slot);
          result_o.instrument = ctx_i.msg.instrument;
        end
      end

      OpScanEnd: begin
        result_o.kind          = ResReject;
        result_o.reason        = op_i.agg.fok ? RsnFokUnfilled : RsnMinQtyUnmet;
        result_o.order_id      = ctx_i.msg.order_id;
        result_o.order_session = ctx_i.msg.session;
        result_o.flags.last    = 1'b1;
        result_o.pool_op       = PoolFree;
      end

      OpScan: begin
        result_o.kind          = ResStep;
        result_o.order_id      = ctx_i.msg.order_id;
        result_o.order_session = ctx_i.msg.session;
        result_o.quantity      = scan_sum_i;
      end

      OpRemainder: begin
        result_o = aggressor_cancel;
        result_o.reason = prog_i.flags[FlagStpCancel] ? RsnSelfTrade :
                         !op_i.agg.market ? RsnIocRemainder :
                         (prog_i.flags[FlagBlocked] && band_set) ?
                         RsnBandRemainder : RsnMarketRemainder;
      end

      OpPlace: begin
        result_o.kind          = ResPlace;
        result_o.order_id      = op_i.agg.id;
        result_o.order_session = op_i.agg.session;
        result_o.price         = op_i.agg.price;
        result_o.leaves        = prog_i.remaining;
        result_o.display       = place_visible_i;
        result_o.flags.side    = op_i.agg.side;
        result_o.flags.last    = 1'b1;
        result_o.pool_op       = op_i.agg.modify ? PoolNone : PoolLink;
      end

      OpFill: begin
        result_o.order_id          = id_of(op_i.row.generation, op_i.slot);
        result_o.order_session     = op_i.row.session;
        result_o.price             = op_i.row.price;
        result_o.flags.side        = op_i.row.side;
        result_o.flags.was_resting = 1'b1;
        unique case (op_i.action)
          ActFill: begin
            result_o.kind                 = ResFill;
            result_o.contra_id            = op_i.agg.id;
            result_o.contra_session       = op_i.agg.session;
            result_o.quantity             = fill_quantity_i;
            result_o.leaves               = fill_leaves_i;
            result_o.contra_leaves        = fill_remaining_i;
            result_o.display              = fill_display_i;
            result_o.flags.refill         = fill_refill_i;
            result_o.flags.aggressor_done = used_up_i;
            result_o.flags.last           = used_up_i;
            result_o.pool_op              = fill_done_i ? PoolUnlinkFree : PoolNone;
            result_o.free_contra          = used_up_i;
          end
          ActAggressor: begin
            result_o = aggressor_cancel;
          end
          default: begin
            result_o.reason   = RsnSelfTrade;
            result_o.kind     = (op_i.action == ActReduce) ? ResReduce : ResCancel;
            result_o.quantity = fill_quantity_i;
            result_o.leaves   = fill_leaves_i;
            result_o.display  = (op_i.action == ActReduce) ? fill_display_i : op_i.row.visible;
            result_o.pool_op  = (op_i.action == ActReduce) ? PoolNone : PoolUnlinkFree;
            if (op_i.agg.stp_mode == StpDecrement) begin
              result_o.quantity         = (op_i.action == ActReduce) ? prog_i.remaining :
                                         op_i.row.visible + op_i.row.hidden;
              result_o.contra_id        = op_i.agg.id;
              result_o.contra_session   = op_i.agg.session;
              result_o.contra_leaves    = agg_left_i;
              result_o.flags.stp_contra = 1'b1;
              result_o.flags.last       = used_up_i;
              result_o.free_contra      = used_up_i;
            end
          end
        endcase
      end

      OpCross: begin
        result_o.kind              = ResAuctionFill;
        result_o.order_id          = id_of(op_i.row.generation, op_i.slot);
        result_o.order_session     = op_i.row.session;
        result_o.price             = prog_i.auction.best_price;
        result_o.quantity          = fill_quantity_i;
        result_o.leaves            = fill_leaves_i;
        result_o.display           = fill_display_i;
        result_o.flags.side        = op_i.row.side;
        result_o.flags.was_resting = 1'b1;
        result_o.flags.refill      = fill_refill_i;
        result_o.pool_op           = fill_done_i ? PoolUnlinkFree : PoolNone;
      end

      // The volume and imbalance are 64 bits wide, split over two fields
      OpAuction: begin
        result_o.kind          = (ctx_i.msg.kind == BkIndicative) ? ResIndicative : ResUncross;
        result_o.price         = prog_i.auction.best_price;
        result_o.quantity      = auction_volume[31:0];
        result_o.order_id      = OrderIdW'(auction_volume[63:32]);
        result_o.leaves        = auction_imbalance[31:0];
        result_o.contra_leaves = auction_imbalance[63:32];
        result_o.flags.last    = ctx_i.msg.kind == BkIndicative;
        if (!prog_i.auction.found) begin
          result_o.price = '0;
        end
      end

      OpNamed: begin
        result_o.order_id          = ctx_i.msg.order_id;
        result_o.order_session     = op_i.row.session;
        result_o.price             = op_i.row.price;
        result_o.flags.side        = op_i.row.side;
        result_o.flags.was_resting = 1'b1;
        unique case (op_i.named)
          NamedReduce: begin
            result_o.kind       = ResReduce;
            result_o.quantity   = reduced_i;
            result_o.leaves     = ctx_i.msg.quantity;
            result_o.display    = reduce_visible_i;
            result_o.flags.last = 1'b1;
          end
          NamedMove: begin
            result_o.kind     = ResUnlink;
            result_o.quantity = target_leaves_i;
            result_o.display  = op_i.row.visible;
          end
          default: begin
            result_o.kind       = ResCancel;
            result_o.reason     = RsnRequested;
            result_o.quantity   = target_leaves_i;
            result_o.display    = op_i.row.visible;
            result_o.flags.last = 1'b1;
            result_o.pool_op    = PoolUnlinkFree;
          end
        endcase
      end

      OpWalk, OpSweep: begin
        valid_o = op_i.valid && (op_i.kind == OpWalk || (!op_i.find && op_i.own));

        result_o.kind              = ResCancel;
        result_o.reason            = mass_reason;
        result_o.order_id          = id_of(op_i.row.generation, op_i.slot);
        result_o.order_session     = op_i.row.session;
        result_o.price             = op_i.row.price;
        result_o.quantity          = target_leaves_i;
        result_o.display           = op_i.row.visible;
        result_o.flags.side        = op_i.row.side;
        result_o.flags.was_resting = 1'b1;
        result_o.pool_op           = PoolUnlinkFree;
      end

      OpMassDone: begin
        result_o.kind          = ResMassDone;
        result_o.order_session = ctx_i.msg.session;
        result_o.quantity      = prog_i.count;
        result_o.flags.last    = 1'b1;
      end

      OpDyn: begin
        valid_o             = op_i.valid && !op_i.to_auction;
        result_o.flags.last = 1'b1;
        unique case (ctx_i.msg.kind)
          BkState: begin
            result_o.kind  = ResState;
            result_o.state = ctx_i.msg.state;
          end
          BkRefPrice: begin
            result_o.kind  = ResAdminAck;
            result_o.price = ctx_i.msg.price;
          end
          default: result_o.kind = ResNone;
        endcase
      end

      default: valid_o = 1'b0;
    endcase
  end

  logic unused_fields;
  assign unused_fields = ^{op_i, ctx_i, prog_i};

endmodule
