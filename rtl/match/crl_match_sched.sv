// ============================================================================
// crl_match_sched.sv
// Message contexts and the op slot scheduler
// ============================================================================

module crl_match_sched #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic slot_i,

    // Dispatcher
    input  logic                                    issue_valid_i,
    output logic                                    issue_ready_o,
    input  crl_pkg::crl_issue_t                     issue_i,
    input  logic                [crl_pkg::RobW-1:0] rob_head_i,
    input  logic                                    result_stall_i,

    // Ops in flight, stages 0 to 11
    input logic [crl_match_pkg::LastStage:0] stage_valid_i,
    input logic [crl_match_pkg::LastStage:0][crl_match_pkg::CtxW-1:0] stage_ctx_i,
    input crl_match_pkg::op_kind_e stage3_kind_i,
    input crl_match_pkg::op_kind_e stage7_kind_i,

    // Outcome of the op at c8
    input logic                                              update_valid_i,
    input logic                    [crl_match_pkg::CtxW-1:0] update_ctx_i,
    input crl_pkg::crl_ctx_t                                 update_prog_i,
    input crl_match_pkg::op_kind_e                           update_kind_i,
    input logic                                              update_done_i,

    // Progress sums at c9
    input logic                                              sums_valid_i,
    input logic                    [crl_match_pkg::CtxW-1:0] sums_ctx_i,
    input crl_pkg::crl_ctx_t                                 sums_prog_i,

    // Speculative ops dropped, with the younger ops of their message
    input logic                           drop_valid_i,
    input logic [crl_match_pkg::CtxW-1:0] drop_ctx_i,
    input logic [                    1:0] drop_count_i,
    input logic                           drop_late_valid_i,
    input logic [crl_match_pkg::CtxW-1:0] drop_late_ctx_i,

    // Session walker
    input  logic walk_slot_valid_i,
    input  logic walk_done_i,
    output logic walk_pop_o,
    output logic walk_start_o,

    // Scan context of a step at c14, and steps still past c11
    input logic                                        scan_valid_i,
    input logic              [crl_match_pkg::CtxW-1:0] scan_ctx_i,
    input crl_pkg::crl_auction_ctx_t                   scan_auction_i,
    input logic                                        scan_busy_i,

    // Op picked this cycle, at c0 in the next
    output logic                                              op_valid_o,
    output logic                    [crl_match_pkg::CtxW-1:0] op_ctx_o,
    output crl_match_pkg::op_kind_e                           op_kind_o,
    output logic                                              op_first_o,
    output logic                                              op_spec_o,
    output logic                                              op_follows_o,
    output crl_match_pkg::ctx_t                               op_context_o,

    output crl_match_pkg::ctx_t [crl_match_pkg::NumContexts-1:0] ctx_o,

    // Completion or park
    output logic                 finish_valid_o,
    output crl_pkg::crl_finish_t finish_o,
    output logic                 book_idle_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  typedef logic [CtxW-1:0] ctx_index_t;

  // ==========================================================================
  // Context table
  // ==========================================================================

  ctx_t [NumContexts-1:0] ctx_q;

  assign ctx_o = ctx_q;

  // --------------------------------------------------------------------------
  // Per-context view of the pipeline
  // --------------------------------------------------------------------------

  logic [NumContexts-1:0] is_head;
  logic [NumContexts-1:0] credit;
  logic [NumContexts-1:0] busy_early;
  logic [NumContexts-1:0] at_stage3;
  logic [NumContexts-1:0] at_stage7;
  logic [NumContexts-1:0] younger_than_end;

  always_comb begin
    for (int index = 0; index < NumContexts; index++) begin
      is_head[index] = ctx_q[index].valid && (ctx_q[index].msg.rob_index == rob_head_i);
      credit[index] = is_head[index] ? !result_stall_i : (ctx_q[index].ops < 2'd2);
      busy_early[index] = 1'b0;
      younger_than_end[index] = 1'b0;
      for (int stage = 0; stage <= LastStage; stage++) begin
        if (stage_valid_i[stage] && stage_ctx_i[stage] == ctx_index_t'(index)) begin
          if (stage <= 8) busy_early[index] = 1'b1;
          if (stage < LastStage) younger_than_end[index] = 1'b1;
        end
      end
      at_stage3[index] = stage_valid_i[3] && stage_ctx_i[3] == ctx_index_t'(index);
      at_stage7[index] = stage_valid_i[7] && stage_ctx_i[7] == ctx_index_t'(index);
    end
  end

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------

  // A context whose last op reaches c11 in a pick cycle ends there, so the
  // pick in that cycle can already give it to a new message.
  logic       [NumContexts-1:0] ending;

  always_comb begin
    for (int index = 0; index < NumContexts; index++) begin
      ending[index] = stage_valid_i[LastStage] && stage_ctx_i[LastStage] == ctx_index_t'(index) &&
                      !younger_than_end[index] &&
                      (ctx_q[index].done ||
                       (!is_head[index] &&
                        (ctx_q[index].ops == 2'd2 || ctx_q[index].next_kind == OpStep)));
    end
  end

  logic       [NumContexts-1:0] known_ready;
  logic       [NumContexts-1:0] spec_ready;
  logic       [NumContexts-1:0] spec_follows;
  logic       [NumContexts-1:0] walk_ready;
  logic                         any_free;
  ctx_index_t                   free_index;

  always_comb begin
    any_free     = 1'b0;
    free_index   = '0;
    for (int index = NumContexts - 1; index >= 0; index--) begin
      if (!ctx_q[index].valid || ending[index]) begin
        any_free   = 1'b1;
        free_index = ctx_index_t'(index);
      end
    end

    for (int index = 0; index < NumContexts; index++) begin
      logic running;
      running = ctx_q[index].valid && !ctx_q[index].done && credit[index];

      // A session mass cancel runs on its walker, which reads the list ahead
      walk_ready[index] = running && walks_session(
          ctx_q[index].msg.kind, ctx_q[index].msg.quantity[0]) && ctx_q[index].next_kind ==
          OpWalk && (walk_slot_valid_i || (walk_done_i && !busy_early[index]));

      // Scan steps run only for the reorder buffer head, so they never park
      known_ready[index] = running &&
          !walks_session(ctx_q[index].msg.kind, ctx_q[index].msg.quantity[0]) &&
          ctx_q[index].known && !busy_early[index] &&
          (ctx_q[index].next_kind != OpStep || is_head[index]);

      // Picks fall on c3, c7 and c11 of the ops in flight, so the youngest
      // op of a message sits at stage 3 or stage 7.
      spec_follows[index] = at_stage3[index];
      spec_ready[index] = running &&
          !walks_session(ctx_q[index].msg.kind, ctx_q[index].msg.quantity[0]) &&
          ((at_stage3[index] && (stage3_kind_i inside {OpFill, OpSweep, OpScan, OpCross})) ||
           (!at_stage3[index] && at_stage7[index] &&
            (stage7_kind_i inside {OpFill, OpSweep, OpScan, OpCross})));
    end
  end

  // --------------------------------------------------------------------------
  // Slot choice
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    PickNone,
    PickKnown,
    PickWalk,
    PickOffer,
    PickSpec
  } pick_e;

  pick_e      pick;
  ctx_index_t pick_index;
  logic       offer_ok;
  logic       offer_head;

  assign offer_head = issue_i.msg.rob_index == rob_head_i;
  assign offer_ok   = issue_valid_i && any_free && (!offer_head || !result_stall_i);

  always_comb begin
    pick       = PickNone;
    pick_index = '0;
    if (slot_i && enable_i) begin
      // Head continuation first
      for (int index = NumContexts - 1; index >= 0; index--) begin
        if ((known_ready[index] || walk_ready[index]) && is_head[index]) begin
          pick       = walk_ready[index] ? PickWalk : PickKnown;
          pick_index = ctx_index_t'(index);
        end
      end
      if (pick == PickNone) begin
        for (int index = NumContexts - 1; index >= 0; index--) begin
          if (known_ready[index] || walk_ready[index]) begin
            pick       = walk_ready[index] ? PickWalk : PickKnown;
            pick_index = ctx_index_t'(index);
          end
        end
      end
      if (pick == PickNone && offer_ok) begin
        pick       = PickOffer;
        pick_index = free_index;
      end
      if (pick == PickNone) begin
        for (int index = NumContexts - 1; index >= 0; index--) begin
          if (spec_ready[index]) begin
            pick       = PickSpec;
            pick_index = ctx_index_t'(index);
          end
        end
      end
    end
  end

  assign issue_ready_o = pick == PickOffer;
  assign walk_pop_o    = pick == PickWalk && walk_slot_valid_i;

  // --------------------------------------------------------------------------
  // Context of a new or resumed message
  // --------------------------------------------------------------------------

  ctx_t                  offer_ctx;
  op_kind_e              offer_kind;
  agg_t                  offer_agg;
  crl_stp_e              offer_stp_mode;
  logic     [QtyW-1:0]   offer_peak;

  if (Cfg.EnStp) begin : gen_stp
    assign offer_stp_mode = issue_i.msg.stp_mode;
  end else begin : gen_no_stp
    assign offer_stp_mode = StpNone;
  end

  if (Cfg.EnIceberg) begin : gen_iceberg
    assign offer_peak = (issue_i.msg.ord_type == OrdIceberg) ? issue_i.msg.aux_qty : '0;
  end else begin : gen_no_iceberg
    assign offer_peak = '0;
  end

  always_comb begin
    offer_agg = '0;
    offer_agg.id = issue_i.msg.order_id;
    offer_agg.side = issue_i.msg.side;
    offer_agg.market = issue_i.msg.ord_type == OrdMarket;
    offer_agg.immediate = issue_i.msg.tif != TifDay;
    offer_agg.fok = issue_i.msg.tif == TifFok;
    offer_agg.prescan = (issue_i.msg.tif == TifFok) || (issue_i.msg.ord_type == OrdMinQty);
    offer_agg.needed = (issue_i.msg.tif == TifFok) ? issue_i.msg.quantity : issue_i.msg.aux_qty;
    offer_agg.post_only = issue_i.msg.post_only;
    offer_agg.stp_group = issue_i.msg.stp_group;
    offer_agg.stp_mode = offer_stp_mode;
    offer_agg.session = issue_i.msg.session;
    offer_agg.price = issue_i.msg.price;
    offer_agg.tif = issue_i.msg.tif;
    offer_agg.modify = issue_i.msg.kind == BkModify;
    offer_agg.peak = offer_peak;

    unique case (issue_i.msg.kind)
      BkNew: offer_kind = OpHead;
      BkCancel, BkModify: offer_kind = OpNamed;
      BkMassSession: offer_kind = OpWalk;
      BkMassInstrument:
      offer_kind = walks_session(issue_i.msg.kind, issue_i.msg.quantity[0]) ? OpWalk : OpSweep;
      BkState, BkRefPrice, BkIndicative: offer_kind = OpDyn;
      default: offer_kind = OpMassDone;
    endcase
    if (issue_i.resume) begin
      offer_kind = op_kind_e'(issue_i.ctx.phase);
    end

    offer_ctx           = '0;
    offer_ctx.valid     = 1'b1;
    offer_ctx.msg       = issue_i.msg;
    offer_ctx.agg       = offer_agg;
    offer_ctx.next_kind = offer_kind;
    if (issue_i.resume) begin
      offer_ctx.prog = issue_i.ctx;
    end else begin
      offer_ctx.prog.remaining = issue_i.msg.quantity;
      offer_ctx.prog.limit_tick = issue_i.msg.tick;
      offer_ctx.prog.flags[FlagFind] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Op out at c0
  // --------------------------------------------------------------------------

  always_comb begin
    op_valid_o   = 1'b0;
    op_ctx_o     = pick_index;
    op_kind_o    = ctx_q[pick_index].next_kind;
    op_first_o   = 1'b0;
    op_spec_o    = 1'b0;
    op_follows_o    = 1'b0;
    op_context_o = ctx_q[pick_index];
    unique case (pick)
      PickKnown: op_valid_o = 1'b1;
      PickWalk: begin
        op_valid_o = 1'b1;
        op_kind_o  = walk_slot_valid_i ? OpWalk : OpMassDone;
      end
      PickOffer: begin
        op_valid_o   = offer_kind != OpWalk;
        op_kind_o    = offer_kind;
        op_first_o   = !issue_i.resume && issue_i.msg.kind == BkNew;
        op_context_o = offer_ctx;
      end
      PickSpec: begin
        op_valid_o = 1'b1;
        op_kind_o  = spec_follows[pick_index] ? stage3_kind_i : stage7_kind_i;
        op_spec_o  = 1'b1;
        op_follows_o  = spec_follows[pick_index];
      end
      default:   op_valid_o = 1'b0;
    endcase
  end

  // ==========================================================================
  // Context updates
  // ==========================================================================

  // The op at c11 ends the message or parks it when no younger op of its
  // message is in flight.
  ctx_index_t end_index;
  logic       end_finish;
  logic       end_park;

  assign end_index = stage_ctx_i[LastStage];

  // A message that parks has no credit, so the pick never continues it. A
  // message that is not the head also parks ahead of its first scan step.
  assign end_finish = ending[end_index] && ctx_q[end_index].done;
  assign end_park   = ending[end_index] && !ctx_q[end_index].done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_q <= '0;
    end else begin
      // Issue
      if (pick != PickNone) begin
        if (pick == PickOffer) begin
          ctx_q[pick_index]     <= offer_ctx;
          ctx_q[pick_index].ops <= (offer_kind == OpWalk) ? 2'd0 : 2'd1;
        end else begin
          ctx_q[pick_index].known <= 1'b0;
          if (ctx_q[pick_index].ops != 2'd3) begin
            ctx_q[pick_index].ops <= ctx_q[pick_index].ops + 2'd1;
          end
          if (pick == PickWalk && !walk_slot_valid_i) begin
            ctx_q[pick_index].next_kind <= OpMassDone;
          end
        end
      end

      // Outcome at c8
      if (update_valid_i) begin
        ctx_q[update_ctx_i].prog      <= update_prog_i;
        ctx_q[update_ctx_i].next_kind <= update_kind_i;
        ctx_q[update_ctx_i].known     <= !update_done_i;
        ctx_q[update_ctx_i].done      <= update_done_i;
      end

      // Progress sums at c9. No other op is at c8 or c10 in this cycle, and
      // the outcome of c8 wrote the same values to every other field.
      if (sums_valid_i) begin
        ctx_q[sums_ctx_i].prog <= sums_prog_i;
      end

      // Dropped speculative ops give their places back
      if (drop_valid_i) begin
        ctx_q[drop_ctx_i].ops <= (ctx_q[drop_ctx_i].ops > drop_count_i) ?
                                 ctx_q[drop_ctx_i].ops - drop_count_i : 2'd0;
      end
      if (drop_late_valid_i) begin
        ctx_q[drop_late_ctx_i].ops <= (ctx_q[drop_late_ctx_i].ops != 2'd0) ?
                                     ctx_q[drop_late_ctx_i].ops - 2'd1 : 2'd0;
      end

      // End of a message or park
      if ((end_finish || end_park) && !(pick == PickOffer && pick_index == end_index)) begin
        ctx_q[end_index].valid <= 1'b0;
      end

      // Scan sums and the best so far
      if (scan_valid_i) begin
        ctx_q[scan_ctx_i].prog.auction <= scan_auction_i;
      end
    end
  end

  // ==========================================================================
  // Finish, park and walker start
  // ==========================================================================

  logic walk_start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_start_q <= 1'b0;
    end else begin
      walk_start_q <= pick == PickOffer && walks_session(issue_i.msg.kind, issue_i.msg.quantity[0]);
    end
  end

  // Finish and park leave in the op's c11, one cycle after its last write, so
  // the park decision and the reorder buffer head are seen in one cycle.
  always_comb begin
    finish_valid_o = end_finish || end_park;
    finish_o       = '0;
    finish_o.rob_index = ctx_q[end_index].msg.rob_index;
    finish_o.park      = end_park;
    finish_o.ctx       = ctx_q[end_index].prog;
    finish_o.ctx.phase = 4'(ctx_q[end_index].next_kind);
  end

  assign walk_start_o = walk_start_q;

  always_comb begin
    book_idle_o = !(|stage_valid_i) && !finish_valid_o && !scan_busy_i;
    for (int index = 0; index < NumContexts; index++) begin
      if (ctx_q[index].valid) book_idle_o = 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_offer_free_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_ready_o |-> issue_valid_i && (!ctx_q[pick_index].valid || ending[pick_index]));

  a_issue_on_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_o |-> slot_i);

  a_non_head_two_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !is_head[op_ctx_o] && pick != PickOffer |-> ctx_q[op_ctx_o].ops < 2'd2);

`endif

endmodule
