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
    input logic early_i,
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
    input crl_match_pkg::op_kind_e stage2_kind_i,
    input crl_match_pkg::op_kind_e stage3_kind_i,
    input crl_match_pkg::op_kind_e stage6_kind_i,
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

    // Scan context of a step at c15, and steps still past c11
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
  // Early view of the pick
  // --------------------------------------------------------------------------

  // Everything that decides a pick except the head, the stall, the offer and
  // the walker is formed in the cycle before the pick cycle and registered.
  // Ops then sit only at c2, c6 and c10. A scan step's sums land at c15, in
  // the pick cycle, but only its c10 outcome writes fields that the pick reads.
  // The head can advance by one entry in between, so both heads are evaluated.
  localparam int unsigned Entries = Cfg.MaxInFlight;
  localparam bit HeadFlipsBit0 = (Entries % 2 == 0) || (Entries == 1);

  typedef logic [RobW-1:0] rob_index_t;
  typedef logic [NumContexts-1:0] ctx_mask_t;

  function automatic rob_index_t after(input rob_index_t index);
    return (32'(index) == Entries - 1) ? '0 : index + 1'b1;
  endfunction

  function automatic ctx_index_t lowest(input ctx_mask_t mask);
    ctx_index_t index;
    index = '0;
    for (int k = NumContexts - 1; k >= 0; k--) begin
      if (mask[k]) index = ctx_index_t'(k);
    end
    return index;
  endfunction

  ctx_mask_t  valid_mask;
  ctx_mask_t  updated;
  ctx_mask_t  done_early;
  ctx_mask_t  known_early;
  ctx_mask_t  step_early;
  ctx_mask_t  walk_next_early;
  ctx_mask_t  busy_early;
  ctx_mask_t  last_early;
  ctx_mask_t  head_stay;
  ctx_mask_t  head_next;
  ctx_mask_t  few_ops;
  ctx_mask_t  park_rule;
  ctx_mask_t  known_base;
  ctx_mask_t  spec_base;
  ctx_mask_t  walk_base;

  function automatic logic follows_kind(input op_kind_e kind);
    return kind inside {OpFill, OpSweep, OpScan, OpCross};
  endfunction

  always_comb begin
    for (int k = 0; k < NumContexts; k++) begin
      logic at_stage3;
      logic at_stage7;
      logic walks;

      valid_mask[k]  = ctx_q[k].valid;
      updated[k]     = update_valid_i && update_ctx_i == ctx_index_t'(k);
      done_early[k]  = updated[k] ? update_done_i : ctx_q[k].done;
      known_early[k] = updated[k] ? !update_done_i : ctx_q[k].known;
      step_early[k]  = (updated[k] ? update_kind_i : ctx_q[k].next_kind) == OpStep;
      walk_next_early[k] = (updated[k] ? update_kind_i : ctx_q[k].next_kind) == OpWalk;

      at_stage3     = stage_valid_i[2] && stage_ctx_i[2] == ctx_index_t'(k);
      at_stage7     = stage_valid_i[6] && stage_ctx_i[6] == ctx_index_t'(k);
      busy_early[k] = at_stage3 || at_stage7;
      last_early[k] = stage_valid_i[10] && stage_ctx_i[10] == ctx_index_t'(k) && !busy_early[k];

      head_stay[k] = ctx_q[k].valid && ctx_q[k].msg.rob_index == rob_head_i;
      head_next[k] = ctx_q[k].valid && ctx_q[k].msg.rob_index == after(rob_head_i);
      few_ops[k]   = ctx_q[k].ops < 2'd2;
      park_rule[k] = ctx_q[k].ops == 2'd2 || step_early[k];

      walks = walks_session(ctx_q[k].msg.kind, ctx_q[k].msg.quantity[0]);
      known_base[k] = ctx_q[k].valid && !done_early[k] && !walks && known_early[k] &&
                      !busy_early[k];
      walk_base[k] = ctx_q[k].valid && !done_early[k] && walks && walk_next_early[k];
      spec_base[k] = ctx_q[k].valid && !done_early[k] && !walks &&
                     ((at_stage3 && follows_kind(stage2_kind_i)) ||
                      (!at_stage3 && at_stage7 && follows_kind(stage6_kind_i)));
    end
  end

  // Per head case (0 stays, 1 advances) and stall value: the context that
  // ends at c11, the free context, and whether an offer can be taken
  ctx_mask_t  [1:0]      ending_case;
  logic       [1:0]      free_case;
  ctx_index_t [1:0]      free_index_case;
  logic       [1:0][1:0] ready_case;
  logic       [1:0]      finish_case;
  logic       [1:0]      park_case;
  ctx_index_t            last_index;

  assign last_index = stage_ctx_i[10];

  always_comb begin
    for (int m = 0; m < 2; m++) begin
      ctx_mask_t head;
      ctx_mask_t free;
      head = (m == 1) ? head_next : head_stay;
      ending_case[m]     = last_early & (done_early | (~head & park_rule));
      free               = ~valid_mask | ending_case[m];
      free_case[m]       = |free;
      free_index_case[m] = lowest(free);
      for (int s = 0; s < 2; s++) begin
        ctx_mask_t credit_case;
        credit_case = (head & {NumContexts{s == 0}}) | (~head & few_ops);
        ready_case[m][s] = early_i && free_case[m] &&
                           !(|(known_base & credit_case & (~step_early | head)));
      end
      finish_case[m] = ending_case[m][last_index];
      park_case[m]   = ending_case[m][last_index] && !done_early[last_index];
    end
  end

  ctx_mask_t             head_stay_q;
  ctx_mask_t             head_next_q;
  ctx_mask_t             few_ops_q;
  ctx_mask_t             known_base_q;
  ctx_mask_t             step_q;
  ctx_mask_t             spec_base_q;
  ctx_mask_t             walk_base_q;
  ctx_mask_t             busy_q;
  ctx_mask_t  [1:0]      ending_q;
  ctx_index_t [1:0]      free_index_q;
  logic       [1:0][1:0] ready_q;
  logic       [1:0]      finish_q;
  logic       [1:0]      park_q;
  rob_index_t            head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_stay_q  <= '0;
      head_next_q  <= '0;
      few_ops_q    <= '0;
      known_base_q <= '0;
      step_q       <= '0;
      spec_base_q  <= '0;
      walk_base_q  <= '0;
      busy_q       <= '0;
      ending_q     <= '0;
      free_index_q <= '0;
      ready_q      <= '0;
      finish_q     <= '0;
      park_q       <= '0;
      head_q       <= '0;
    end else begin
      head_stay_q  <= head_stay;
      head_next_q  <= head_next;
      few_ops_q    <= few_ops;
      known_base_q <= known_base;
      step_q       <= step_early;
      spec_base_q  <= spec_base;
      walk_base_q  <= walk_base;
      busy_q       <= busy_early;
      ending_q     <= ending_case;
      free_index_q <= free_index_case;
      ready_q      <= ready_case;
      finish_q     <= finish_case;
      park_q       <= park_case;
      head_q       <= rob_head_i;
    end
  end

  // --------------------------------------------------------------------------
  // Pick cycle view
  // --------------------------------------------------------------------------

  // Every step of the head flips bit 0 when the window has an even size, and
  // a window of one never moves its head
  logic moved;

  if (HeadFlipsBit0) begin : gen_moved_bit0
    assign moved = rob_head_i[0] != head_q[0];
  end else begin : gen_moved_compare
    assign moved = rob_head_i != head_q;
  end

  ctx_mask_t  is_head;
  ctx_mask_t  credit;
  ctx_mask_t  ending;
  ctx_mask_t  known_ready;
  ctx_mask_t  walk_ready;
  ctx_mask_t  spec_ready;
  ctx_mask_t  spec_follows;
  ctx_index_t free_index;

  always_comb begin
    is_head     = moved ? head_next_q : head_stay_q;
    credit      = (is_head & {NumContexts{!result_stall_i}}) | (~is_head & few_ops_q);
    ending      = moved ? ending_q[1] : ending_q[0];
    free_index  = moved ? free_index_q[1] : free_index_q[0];
    known_ready = known_base_q & credit & (~step_q | is_head);
    walk_ready  = walk_base_q & credit &
                  ({NumContexts{walk_slot_valid_i}} | ({NumContexts{walk_done_i}} & ~busy_q));
    spec_ready  = spec_base_q & credit;
    for (int k = 0; k < NumContexts; k++) begin
      spec_follows[k] = stage_valid_i[3] && stage_ctx_i[3] == ctx_index_t'(k);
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
  logic       offer_head;

  // A session walk is a barrier, so no offer waits while a walk runs and the
  // walk is left out of the take. The take is a few gates after registers,
  // and the pick forms its own copy so that the port gate drives the port
  // alone. Indices stay below MaxInFlight, so the compare takes their low
  // bits only.
  localparam int unsigned IndexBits = rob_w(Cfg);

  logic offer_ok;

  assign offer_head    = issue_i.msg.rob_index[IndexBits-1:0] == rob_head_i[IndexBits-1:0];
  assign offer_ok      = issue_valid_i &&
                         (result_stall_i ? ready_q[moved][1] && !offer_head : ready_q[moved][0]);
  assign issue_ready_o = enable_i && issue_valid_i &&
                         (result_stall_i ? ready_q[moved][1] && !offer_head : ready_q[moved][0]);

  // Head continuations first, then any continuation by lowest index
  always_comb begin
    ctx_mask_t continuing;

    pick       = PickNone;
    pick_index = '0;
    continuing = known_ready | walk_ready;
    if (|(continuing & is_head)) continuing = continuing & is_head;
    if (slot_i && enable_i) begin
      if (|continuing) begin
        pick_index = lowest(continuing);
        pick       = walk_ready[pick_index] ? PickWalk : PickKnown;
      end else if (offer_ok) begin
        pick       = PickOffer;
        pick_index = free_index;
      end else if (|spec_ready) begin
        pick       = PickSpec;
        pick_index = lowest(spec_ready);
      end
    end
  end

  assign walk_pop_o = pick == PickWalk && walk_slot_valid_i;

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
  assign end_park   = moved ? park_q[1] : park_q[0];
  assign end_finish = (moved ? finish_q[1] : finish_q[0]) && !end_park;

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

  // A finish always has its op at c11, so the stage term covers it
  always_comb begin
    book_idle_o = !(|stage_valid_i) && !scan_busy_i;
    for (int index = 0; index < NumContexts; index++) begin
      if (ctx_q[index].valid) book_idle_o = 1'b0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Reference slot choice, formed from the live inputs of the pick cycle
  ctx_mask_t  ref_head;
  ctx_mask_t  ref_busy;
  ctx_mask_t  ref_ending;
  ctx_mask_t  ref_known;
  ctx_mask_t  ref_walk;
  ctx_mask_t  ref_spec;
  pick_e      ref_pick;
  ctx_index_t ref_index;

  always_comb begin
    ctx_mask_t continuing;
    ctx_mask_t free;
    logic      ref_offer;

    for (int k = 0; k < NumContexts; k++) begin
      logic younger;
      logic running;
      logic walks;
      logic at_stage3;
      logic at_stage7;

      ref_head[k] = ctx_q[k].valid && ctx_q[k].msg.rob_index == rob_head_i;
      ref_busy[k] = 1'b0;
      younger     = 1'b0;
      for (int stage = 0; stage <= LastStage; stage++) begin
        if (stage_valid_i[stage] && stage_ctx_i[stage] == ctx_index_t'(k)) begin
          if (stage <= 8) ref_busy[k] = 1'b1;
          if (stage < LastStage) younger = 1'b1;
        end
      end
      ref_ending[k] = stage_valid_i[LastStage] && stage_ctx_i[LastStage] == ctx_index_t'(k) &&
                      !younger &&
                      (ctx_q[k].done ||
                       (!ref_head[k] && (ctx_q[k].ops == 2'd2 || ctx_q[k].next_kind == OpStep)));

      running = ctx_q[k].valid && !ctx_q[k].done &&
                (ref_head[k] ? !result_stall_i : ctx_q[k].ops < 2'd2);
      walks = walks_session(ctx_q[k].msg.kind, ctx_q[k].msg.quantity[0]);
      at_stage3 = stage_valid_i[3] && stage_ctx_i[3] == ctx_index_t'(k);
      at_stage7 = stage_valid_i[7] && stage_ctx_i[7] == ctx_index_t'(k);
      ref_walk[k] = running && walks && ctx_q[k].next_kind == OpWalk &&
                    (walk_slot_valid_i || (walk_done_i && !ref_busy[k]));
      ref_known[k] = running && !walks && ctx_q[k].known && !ref_busy[k] &&
                     (ctx_q[k].next_kind != OpStep || ref_head[k]);
      ref_spec[k] = running && !walks &&
                    ((at_stage3 && follows_kind(stage3_kind_i)) ||
                     (!at_stage3 && at_stage7 && follows_kind(stage7_kind_i)));
    end

    free       = ~valid_mask | ref_ending;
    ref_offer  = issue_valid_i && |free &&
                 (issue_i.msg.rob_index != rob_head_i || !result_stall_i);
    continuing = ref_known | ref_walk;
    if (|(continuing & ref_head)) continuing = continuing & ref_head;
    ref_pick  = PickNone;
    ref_index = '0;
    if (slot_i && enable_i) begin
      if (|continuing) begin
        ref_index = lowest(continuing);
        ref_pick  = ref_walk[ref_index] ? PickWalk : PickKnown;
      end else if (ref_offer) begin
        ref_pick  = PickOffer;
        ref_index = lowest(free);
      end else if (|ref_spec) begin
        ref_pick  = PickSpec;
        ref_index = lowest(ref_spec);
      end
    end
  end

  a_pick_as_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pick == ref_pick && (pick == PickNone || pick_index == ref_index));

  a_take_is_offer_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_ready_o == (pick == PickOffer));

  a_finish_as_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_valid_o == ref_ending[end_index] &&
      (!finish_valid_o || finish_o.park == !ctx_q[end_index].done));

  // Only contexts are compared with the registered head, so the head may
  // jump while none is valid
  a_head_steps_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |valid_mask |-> rob_head_i == head_q || rob_head_i == after(head_q));

  ctx_mask_t walking;

  always_comb begin
    for (int k = 0; k < NumContexts; k++) begin
      walking[k] = ctx_q[k].valid && walks_session(ctx_q[k].msg.kind, ctx_q[k].msg.quantity[0]);
    end
  end

  a_walk_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      |walking |-> $onehot(valid_mask) && !issue_valid_i);

  // The named check turns only named and walk ops into rejects at c2
  a_follows_kind_c2_c3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[2] |=> follows_kind($past(stage2_kind_i)) == follows_kind(stage3_kind_i));

  a_follows_kind_c6_c7 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_valid_i[6] |=> follows_kind($past(stage6_kind_i)) == follows_kind(stage7_kind_i));

  a_last_stage_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (stage_valid_i[3] || stage_valid_i[7] || stage_valid_i[LastStage]) |-> slot_i);

  a_offer_free_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_ready_o |-> issue_valid_i && (!ctx_q[pick_index].valid || ending[pick_index]));

  a_issue_on_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_o |-> slot_i);

  a_non_head_two_records :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_valid_o && !is_head[op_ctx_o] && pick != PickOffer |-> ctx_q[op_ctx_o].ops < 2'd2);

  // The scan write lands after the offer's write in the same cycle and would
  // leave the new message with the old message's auction fields
  a_offer_not_scan_context :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      scan_valid_i && pick == PickOffer |-> pick_index != scan_ctx_i);
`endif

endmodule
