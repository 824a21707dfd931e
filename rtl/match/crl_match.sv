// ============================================================================
// crl_match.sv
// Matching core op pipeline
// ============================================================================

module crl_match #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue from the dispatcher
    input  logic                issue_valid_i,
    output logic                issue_ready_o,
    input  crl_pkg::crl_issue_t issue_i,

    // Completion or park
    output logic                                     finish_valid_o,
    output crl_pkg::crl_finish_t                     finish_o,
    output logic                                     book_idle_o,
    input  logic                 [crl_pkg::RobW-1:0] rob_head_i,

    // Results to the reorder buffer
    output logic                     result_valid_o,
    output crl_pkg::crl_rob_result_t result_o,
    input  logic                     result_stall_i,

    // Instrument dynamic state
    output logic                                        dyn_read_o,
    output logic                   [crl_pkg::InstW-1:0] dyn_read_index_o,
    input  crl_pkg::crl_inst_dyn_t                      dyn_read_data_i,
    output logic                                        dyn_write_o,
    output logic                   [crl_pkg::InstW-1:0] dyn_write_index_o,
    output crl_pkg::crl_inst_dyn_t                      dyn_write_data_o,

    // Order data
    output logic                                     order_req_o,
    output logic                                     order_we_o,
    output logic                [crl_pkg::SlotW-1:0] order_addr_o,
    output crl_pkg::crl_order_t                      order_wdata_o,
    input  crl_pkg::crl_order_t                      order_rdata_i,

    // Level next links
    output logic                      next_req_o,
    output logic                      next_we_o,
    output logic [crl_pkg::SlotW-1:0] next_addr_o,
    output logic [crl_pkg::SlotW-1:0] next_wdata_o,
    input  logic [crl_pkg::SlotW-1:0] next_rdata_i,

    // Level prev links
    output logic                      prev_req_o,
    output logic                      prev_we_o,
    output logic [crl_pkg::SlotW-1:0] prev_addr_o,
    output logic [crl_pkg::SlotW-1:0] prev_wdata_o,
    input  logic [crl_pkg::SlotW-1:0] prev_rdata_i,

    // Session list walk for a session mass cancel
    output logic                         session_head_read_o,
    output logic [crl_pkg::SessionW-1:0] session_head_index_o,
    input  logic                         session_head_valid_i,
    input  logic [   crl_pkg::SlotW-1:0] session_head_i,
    input  logic [   crl_pkg::InstW-1:0] session_head_instrument_i,
    output logic                         session_next_read_o,
    output logic [   crl_pkg::SlotW-1:0] session_next_index_o,
    input  logic                         session_next_valid_i,
    input  logic [   crl_pkg::SlotW-1:0] session_next_i,
    input  logic [   crl_pkg::InstW-1:0] session_next_instrument_i,

    // Level entries
    output logic                                     level_req_o,
    output logic                                     level_we_o,
    output logic                [  crl_pkg::InstW:0] level_row_o,
    output logic                [crl_pkg::TickW-1:0] level_tick_o,
    output crl_pkg::crl_level_t                      level_wdata_o,
    input  crl_pkg::crl_level_t                      level_rdata_i,

    // Occupancy bitmap rows, one per instrument side
    output logic                    bitmap_read_o,
    output logic [crl_pkg::InstW:0] bitmap_read_row_o,
    input  logic [Cfg.NumTicks-1:0] bitmap_read_data_i,
    output logic                    bitmap_write_o,
    output logic [crl_pkg::InstW:0] bitmap_write_row_o,
    output logic [Cfg.NumTicks-1:0] bitmap_write_data_o,

    // Find-first-set, one unit per direction
    output logic                      ffs_low_valid_o,
    output logic [  Cfg.NumTicks-1:0] ffs_low_bits_o,
    input  logic                      ffs_low_valid_i,
    input  logic                      ffs_low_found_i,
    input  logic [crl_pkg::TickW-1:0] ffs_low_index_i,
    output logic                      ffs_high_valid_o,
    output logic [  Cfg.NumTicks-1:0] ffs_high_bits_o,
    input  logic                      ffs_high_valid_i,
    input  logic                      ffs_high_found_i,
    input  logic [crl_pkg::TickW-1:0] ffs_high_index_i,

    // Auction evaluator
    output logic                                                               auction_valid_o,
    output logic                                                               auction_totals_o,
    output crl_pkg::crl_auction_ctx_t                                          auction_ctx_o,
    output logic                      [crl_pkg::TickW-1:0]                     auction_ref_tick_o,
    output logic                      [               1:0]                     auction_tick_valid_o,
    output logic                      [               1:0][crl_pkg::TickW-1:0] auction_tick_o,
    output logic                      [               1:0][              47:0] auction_buy_qty_o,
    output logic                      [               1:0][              47:0] auction_sell_qty_o,
    input  logic                                                               auction_valid_i,
    input  crl_pkg::crl_auction_ctx_t                                          auction_ctx_i,

    output crl_pkg::crl_events_t events_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned TickBits = $clog2(Cfg.NumTicks);
  localparam int unsigned FfsLatency = ffs_latency(Cfg.NumTicks);
  localparam int unsigned FfsRowDone = 4 + FfsLatency;
  localparam int unsigned FfsNamedDone = 6 + FfsLatency;

  typedef logic [Cfg.NumTicks-1:0] bits_t;
  typedef logic [CtxW-1:0] ctx_index_t;

  // One compare per bit, because a subtract over the whole row is a carry
  // chain of NumTicks bits in front of the find-first-set
  function automatic bits_t above(input logic [TickW-1:0] tick);
    bits_t mask;
    for (int unsigned i = 0; i < Cfg.NumTicks; i++) mask[i] = TickW'(i) > tick;
    return mask;
  endfunction

  function automatic bits_t below(input logic [TickW-1:0] tick);
    bits_t mask;
    for (int unsigned i = 0; i < Cfg.NumTicks; i++) mask[i] = TickW'(i) < tick;
    return mask;
  endfunction

  localparam logic [OrderIdW-1:0] SlotMask = OrderIdW'((64'd1 << IdSlotBits) - 64'd1);

  function automatic logic [SlotW-1:0] slot_of(input logic [OrderIdW-1:0] id);
    return SlotW'(id & SlotMask);
  endfunction

  function automatic logic slot_in_range(input logic [SlotW-1:0] slot);
    return 32'(slot) < Cfg.NumOrders;
  endfunction

  function automatic logic searches_row(input op_kind_e kind);
    return kind inside {OpFill, OpSweep, OpScan, OpCross};
  endfunction

  function automatic logic is_named(input op_kind_e kind);
    return kind inside {OpNamed, OpWalk};
  endfunction

  function automatic logic searches_late(input op_kind_e kind);
    return kind inside {OpNamed, OpWalk, OpStep};
  endfunction

  // ==========================================================================
  // Slot counter and start-up
  // ==========================================================================

  // Ops are picked in phase 3 and enter c0 in phase 0
  logic [1:0] phase_q;
  logic       top_init_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 2'd1;
    end
  end

  // ==========================================================================
  // Scheduler and contexts
  // ==========================================================================

  op_t                                    op_q             [0:LastStage];
  logic       [    LastStage:0]           stage_valid;
  logic       [    LastStage:0][CtxW-1:0] stage_ctx;
  ctx_t       [NumContexts-1:0]           ctx;

  logic                                   sched_valid;
  ctx_index_t                             sched_ctx;
  op_kind_e                               sched_kind;
  logic                                   sched_first;
  logic                                   sched_spec;
  logic                                   sched_follows;
  ctx_t                                   sched_context;

  logic                                   update_valid;
  crl_ctx_t                               update_prog;
  op_kind_e                               update_kind;
  logic                                   update_done;
  logic                                   drop_close;
  logic                                   drop_late;
  logic                                   drop_younger;
  logic       [                1:0]       drop_close_count;

  logic                                   walk_slot_valid;
  logic       [      SlotW-1:0]           walk_slot;
  logic                                   walk_pop;
  logic                                   walk_done;
  logic                                   walk_start;

  logic                                   update_step;
  ctx_index_t                             update_ctx;
  logic                                   scan_valid;
  ctx_index_t                             scan_ctx;
  crl_auction_ctx_t                       scan_auction;
  logic                                   scan_busy;
  crl_ctx_t                               step_prog;
  op_kind_e                               step_kind;

  always_comb begin
    for (int stage = 0; stage <= LastStage; stage++) begin
      stage_valid[stage] = op_q[stage].valid;
      stage_ctx[stage]   = op_q[stage].ctx;
    end
  end

  crl_match_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .enable_i          (top_init_done),
      .slot_i            (phase_q == 2'd3),
      .issue_valid_i     (issue_valid_i),
      .issue_ready_o     (issue_ready_o),
      .issue_i           (issue_i),
      .rob_head_i        (rob_head_i),
      .result_stall_i    (result_stall_i),
      .stage_valid_i     (stage_valid),
      .stage_ctx_i       (stage_ctx),
      .stage3_kind_i     (op_q[3].kind),
      .stage7_kind_i     (op_q[7].kind),
      .update_valid_i    (update_valid),
      .update_ctx_i      (update_ctx),
      .update_prog_i     (update_step ? step_prog : update_prog),
      .update_kind_i     (update_step ? step_kind : update_kind),
      .update_done_i     (update_done && !update_step),
      .drop_valid_i      (drop_close),
      .drop_ctx_i        (op_q[5].ctx),
      .drop_count_i      (drop_close_count),
      .drop_late_valid_i (drop_late && !drop_younger),
      .drop_late_ctx_i   (op_q[1].ctx),
      .walk_slot_valid_i (walk_slot_valid),
      .walk_done_i       (walk_done),
      .walk_pop_o        (walk_pop),
      .walk_start_o      (walk_start),
      .scan_valid_i      (scan_valid),
      .scan_ctx_i        (scan_ctx),
      .scan_auction_i    (scan_auction),
      .scan_busy_i       (scan_busy),
      .op_valid_o        (sched_valid),
      .op_ctx_o          (sched_ctx),
      .op_kind_o         (sched_kind),
      .op_first_o        (sched_first),
      .op_spec_o         (sched_spec),
      .op_follows_o      (sched_follows),
      .op_context_o      (sched_context),
      .ctx_o             (ctx),
      .finish_valid_o    (finish_valid_o),
      .finish_o          (finish_o),
      .book_idle_o       (book_idle_o)
  );

  // ==========================================================================
  // Book top table and session walker
  // ==========================================================================

  logic             top_read;
  logic [InstW-1:0] top_read_index;
  top_t             top_read_data;
  logic             top_write;
  logic [InstW-1:0] top_write_index;
  top_t             top_write_data;

  crl_match_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (top_init_done),
      .read_i       (top_read),
      .read_index_i (top_read_index),
      .read_data_o  (top_read_data),
      .write_i      (top_write),
      .write_index_i(top_write_index),
      .write_data_i (top_write_data)
  );

  logic [SessionW-1:0] walk_session;
  logic                walk_one_instrument;
  logic [   InstW-1:0] walk_instrument;

  // A mass cancel is a barrier, so at most one context walks a session list
  always_comb begin
    walk_session        = '0;
    walk_one_instrument = 1'b0;
    walk_instrument     = '0;
    for (int index = 0; index < NumContexts; index++) begin
      if (ctx[index].valid && walks_session(ctx[index].msg.kind, ctx[index].msg.quantity[0])) begin
        walk_session        = ctx[index].msg.session;
        walk_one_instrument = ctx[index].msg.kind == BkMassInstrument;
        walk_instrument     = ctx[index].msg.instrument;
      end
    end
  end

  crl_match_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (walk_start),
      .session_i        (walk_session),
      .one_instrument_i (walk_one_instrument),
      .instrument_i     (walk_instrument),
      .head_read_o      (session_head_read_o),
      .head_index_o     (session_head_index_o),
      .head_valid_i     (session_head_valid_i),
      .head_i           (session_head_i),
      .head_instrument_i(session_head_instrument_i),
      .next_read_o      (session_next_read_o),
      .next_index_o     (session_next_index_o),
      .next_valid_i     (session_next_valid_i),
      .next_i           (session_next_i),
      .next_instrument_i(session_next_instrument_i),
      .slot_valid_o     (walk_slot_valid),
      .slot_o           (walk_slot),
      .pop_i            (walk_pop),
      .done_o           (walk_done)
  );

  // ==========================================================================
  // Pipeline requests, merged onto the RAM ports below
  // ==========================================================================

  logic                        pipe_dyn_read;
  logic            [InstW-1:0] pipe_dyn_read_index;
  logic                        pipe_dyn_write;
  crl_inst_dyn_t               pipe_dyn_write_data;
  logic                        pipe_ffs_valid;
  bits_t                       pipe_ffs_low_bits;
  bits_t                       pipe_ffs_high_bits;
  logic                        pipe_result_valid;
  crl_rob_result_t             pipe_result;

  // ==========================================================================
  // Snoops
  // ==========================================================================

  // Every op keeps its own copy of its instrument's dynamic row and top row
  // from its read to its write at c10. A write by an older op in between
  // replaces the copy, so the copy ends as the youngest value.
  logic                      snoop_last_q;
  logic          [InstW-1:0] snoop_last_index_q;
  crl_inst_dyn_t             snoop_last_dyn_q;
  top_t                      snoop_last_top_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_last_q       <= 1'b0;
      snoop_last_index_q <= '0;
      snoop_last_dyn_q   <= '0;
      snoop_last_top_q   <= '0;
    end else begin
      snoop_last_q       <= pipe_dyn_write;
      snoop_last_index_q <= op_q[10].instrument;
      snoop_last_dyn_q   <= pipe_dyn_write_data;
      snoop_last_top_q   <= top_write_data;
    end
  end

  function automatic op_t snoop(input op_t op, input logic capture);
    op_t out;
    out = op;
    if (capture) begin
      out.dyn = dyn_read_data_i;
      out.top = top_read_data;
      if (snoop_last_q && snoop_last_index_q == op.instrument) begin
        out.dyn = snoop_last_dyn_q;
        out.top = snoop_last_top_q;
      end
    end
    if (pipe_dyn_write && op_q[10].instrument == op.instrument) begin
      out.dyn = pipe_dyn_write_data;
      out.top = top_write_data;
    end
    return out;
  endfunction

  // A named op's links are read at c0, before the link writes of the ops
  // issued 4 and 8 cycles ahead of it (its c5 and c1), so its copies take
  // every write to its own slot until c8.
  function automatic op_t snoop_links(input op_t op);
    op_t out;
    out = op;
    if (is_named(op.kind) && op_q[9].valid) begin
      if (op_q[9].next_we && op_q[9].next_addr == op.slot) begin
        out.next_slot = op_q[9].next_data;
        out.next_hit  = 1'b1;
      end
      if (op_q[9].prev_we && op_q[9].prev_addr == op.slot) begin
        out.prev_slot = op_q[9].prev_data;
        out.prev_hit  = 1'b1;
      end
    end
    return out;
  endfunction

  // Search results land at c6 or c7 for a row read at c2, and at c8 or c9
  // for a named op's row
  function automatic op_t with_ffs(input op_t op, input int unsigned stage);
    op_t out;
    out = op;
    if ((stage == FfsRowDone && searches_row(op.kind)) ||
        (stage == FfsNamedDone && searches_late(op.kind))) begin
      out.low_found  = ffs_low_found_i;
      out.low_tick   = ffs_low_index_i;
      out.high_found = ffs_high_found_i;
      out.high_tick  = ffs_high_index_i;
    end
    return out;
  endfunction

  // ==========================================================================
  // Pick: op_q[0]
  // ==========================================================================

  op_t op0;

  always_comb begin
    op0            = '0;
    op0.valid      = sched_valid;
    op0.spec       = sched_spec;
    op0.follows    = sched_follows;
    op0.first      = sched_first;
    op0.ctx        = sched_ctx;
    op0.kind       = sched_kind;
    op0.chain      = searches_row(sched_kind);
    op0.instrument = sched_context.msg.instrument;
    op0.agg        = sched_context.agg;
    op0.slot       = (sched_kind == OpWalk) ? walk_slot : slot_of(sched_context.msg.order_id);
    op0.prog       = sched_context.prog;
    if (sched_follows) begin
      op0.side = op_q[3].side;
    end
  end

  // ==========================================================================
  // c1: instrument rows, first-op resolution
  // ==========================================================================

  op_t  op_c1;
  op_t  op_resolved;
  op_t  op_d2;
  ctx_t ctx1;

  assign ctx1 = ctx[op_q[1].ctx];
  assign op_c1 = snoop(op_q[1], op_q[1].kind != OpWalk);

  crl_match_resolve #(
      .Cfg(Cfg)
  ) u_resolve (
      .op_i (op_c1),
      .ctx_i(ctx1),
      .op_o (op_resolved)
  );

  // A speculative op issued 8 cycles after its predecessor sees the
  // predecessor's outcome in the context here, at the predecessor's c9.
  assign drop_late = op_q[1].valid && op_q[1].spec && !op_q[1].follows &&
                    (ctx1.done || ctx1.next_kind != op_q[1].kind);

  assign drop_younger = drop_close && op_q[1].valid && op_q[1].ctx == op_q[5].ctx;

  always_comb begin
    op_d2 = snoop_links(op_resolved);
    if (drop_late || drop_younger) begin
      op_d2.valid = 1'b0;
    end
  end

  // ==========================================================================
  // c2: named-order check, link data
  // ==========================================================================

  op_t        op_c2;
  op_t        op_d3;
  logic       named_ok;
  crl_order_t row2;

  // A sweep that empties the best bid has cancelled every bid, so its
  // follower moves on to the best ask.
  logic to_sells2;

  assign to_sells2 = op_q[2].follows && op_q[2].kind == OpSweep && op_q[6].side == SideBuy &&
                     !op_q[6].find && op_q[6].level.count == LevelCountW'(1) &&
                     op_q[6].top.bid_valid && op_q[6].tick == op_q[6].top.bid_tick;

  always_comb begin
    op_c2 = op_q[2];
    if (!op_q[2].next_hit) op_c2.next_slot = next_rdata_i;
    if (!op_q[2].prev_hit) op_c2.prev_slot = prev_rdata_i;
    if (to_sells2) op_c2.side = SideSell;
    op_c2 = snoop(snoop_links(op_c2), 1'b0);
  end

  crl_match_named #(
      .Cfg(Cfg)
  ) u_named (
      .op_i         (op_c2),
      .ctx_i        (ctx[op_q[2].ctx]),
      .order_rdata_i(order_rdata_i),
      .op_o         (op_d3),
      .named_ok_o   (named_ok),
      .row_o        (row2)
  );

  // ==========================================================================
  // c3: level tick of a follower
  // ==========================================================================

  // A speculative op issued 4 cycles after its predecessor reads its level
  // before the predecessor's outcome. It stays on the predecessor's tick
  // when the head order can leave the front of the queue without emptying
  // the level, and otherwise takes the next tick of the predecessor's search.
  op_t              pred7;
  ctx_t             ctx7;
  logic             keep_tick3;
  logic [TickW-1:0] next_tick7;
  logic [TickW-1:0] tick3;
  op_t              op_d4;

  assign pred7 = with_ffs(op_q[7], 7);
  assign ctx7 = ctx[op_q[7].ctx];
  assign next_tick7 = (pred7.side == SideSell || pred7.kind == OpSweep) ? pred7.low_tick :
                      pred7.high_tick;

  always_comb begin
    unique case (pred7.kind)
      OpFill, OpCross: keep_tick3 = (pred7.level.count > LevelCountW'(1)) || (pred7.level.hidden != '0);
      OpScan: begin
        if (pred7.agg.stp_mode != StpNone && pred7.agg.stp_group != '0) begin
          keep_tick3 = pred7.at_head ? (pred7.level.count > LevelCountW'(1)) : (ctx7.prog.count > 32'd1);
        end else begin
          keep_tick3 = 1'b0;
        end
      end
      default: keep_tick3 = !pred7.find && (pred7.level.count > LevelCountW'(1));
    endcase
  end

  always_comb begin
    tick3 = op_q[3].tick;
    if (op_q[3].follows) begin
      if (op_q[3].side != pred7.side) begin
        tick3 = pred7.top.ask_tick;
      end else begin
        tick3 = keep_tick3 ? pred7.tick : next_tick7;
      end
    end
  end

  always_comb begin
    op_d4      = snoop_links(snoop(op_q[3], op_q[3].kind == OpWalk));
    op_d4.tick = tick3;
  end

  // ==========================================================================
  // c4: bitmap row of the op's side, search
  // ==========================================================================

  op_t   op_d5;
  bits_t bits_q [5:9];
  bits_t bits5;

  always_comb begin
    op_d5 = snoop_links(snoop(op_q[4], 1'b0));
  end

  // ==========================================================================
  // c5: level entry, bypass, head slot, follower drop
  // ==========================================================================

  op_t        op_d6;
  ctx_t       ctx5;
  crl_level_t level5;
  logic       level_hit5;
  logic       bitmap_hit5;
  logic       level_start5;

  assign ctx5 = ctx[op_q[5].ctx];

  assign level_hit5 = op_q[9].valid && op_q[9].level_we &&
                      op_q[9].instrument == op_q[5].instrument && op_q[9].side == op_q[5].side &&
                      op_q[9].tick == op_q[5].tick;
  assign bitmap_hit5 = op_q[9].valid && op_q[9].bitmap_we &&
                       op_q[9].instrument == op_q[5].instrument && op_q[9].side == op_q[5].side;
  assign level5 = level_hit5 ? op_q[9].level : level_rdata_i;

  always_comb begin
    bits5 = is_named(op_q[5].kind) ? bitmap_read_data_i : bits_q[5];
    if (bitmap_hit5) begin
      bits5 = bits_q[9];
    end
  end

  assign level_start5 = op_q[5].chain ? ctx5.prog.flags[FlagLevelStart] : op_q[5].at_head;

  // The predecessor's outcome is in the context from its c9, which is here
  assign drop_close = op_q[5].valid && op_q[5].follows &&
                     (ctx5.done || ctx5.next_kind != op_q[5].kind ||
                      ctx5.prog.cursor_tick != op_q[5].tick ||
                      (op_q[5].kind == OpSweep && ctx5.prog.flags[FlagFind]) ||
                      (op_q[5].kind inside {OpSweep, OpCross} &&
                       ctx5.prog.flags[FlagSideSell] != (op_q[5].side == SideSell)));

  assign drop_close_count = drop_younger ? 2'd2 : 2'd1;

  always_comb begin
    op_d6        = snoop_links(snoop(op_q[5], 1'b0));
    op_d6.level  = level5;
    op_d6.exists = bits5[op_q[5].tick[TickBits-1:0]];
    if (searches_row(op_q[5].kind)) begin
      op_d6.at_head = (op_q[5].kind inside {OpFill, OpCross}) || level_start5;
      op_d6.slot    = op_d6.at_head ? level5.head : ctx5.prog.cursor_slot;
    end
    if (drop_close) begin
      op_d6.valid = 1'b0;
    end
  end

  // ==========================================================================
  // c6 and c7: head order read, named search
  // ==========================================================================

  op_t  op_d7;
  op_t  op_d8;
  logic reads_order6;

  assign reads_order6 = op_q[6].valid && !op_q[6].find &&
                        ((op_q[6].kind inside {OpFill, OpSweep, OpCross}) ||
                         (op_q[6].kind == OpScan &&
                          op_q[6].agg.stp_mode != StpNone && op_q[6].agg.stp_group != '0));

  always_comb begin
    op_d7 = snoop_links(snoop(with_ffs(op_q[6], 6), 1'b0));
    op_d7.upper_occupied = {bitmap_read_data_i[op_q[6].upper[TickBits-1:0]],
                            bits_q[6][op_q[6].upper[TickBits-1:0]]};
    op_d8 = snoop_links(snoop(with_ffs(op_q[7], 7), 1'b0));
  end

  // Rows read at c2 enter the search at c4, named rows and the two rows of a
  // scan step at c6
  logic  search_row4;
  logic  search_named6;
  bits_t step_bits6;

  assign search_row4 = op_q[4].valid && searches_row(op_q[4].kind);
  assign search_named6 = op_q[6].valid && searches_late(op_q[6].kind);
  assign pipe_ffs_valid = search_row4 || search_named6;
  assign step_bits6 = bits_q[6] | bitmap_read_data_i;

  always_comb begin
    if (search_named6 && op_q[6].kind == OpStep) begin
      pipe_ffs_low_bits  = step_bits6 & above(op_q[6].tick) & ~above(op_q[6].upper);
      pipe_ffs_high_bits = step_bits6 & below(op_q[6].upper) & ~below(op_q[6].tick);
    end else if (search_named6) begin
      pipe_ffs_low_bits  = bits_q[6] & above(op_q[6].tick);
      pipe_ffs_high_bits = bits_q[6] & below(op_q[6].tick);
    end else begin
      pipe_ffs_low_bits  = op_q[4].find ? bitmap_read_data_i :
                           bitmap_read_data_i & above(op_q[4].tick);
      pipe_ffs_high_bits = bitmap_read_data_i & below(op_q[4].tick);
    end

    // A sweep has cancelled every bid below its tick, but the row read at c2
    // can still hold the bit that the op 4 cycles ahead clears at c9.
    if (!search_named6 && op_q[4].kind == OpSweep) begin
      pipe_ffs_high_bits = '0;
    end
  end

  // ==========================================================================
  // c8: head order data, fill and self-trade arithmetic, writes, outcome
  // ==========================================================================

  ctx_t        ctx8;
  op_t         op_exec;
  op_t         op_d9;
  bits_t       bitmap_wdata8;
  logic        has_result8;
  crl_result_t result8;

  assign ctx8 = ctx[op_q[8].ctx];

  crl_match_exec #(
      .Cfg(Cfg)
  ) u_exec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .kind7_i       (op_q[7].kind),
      .op_i          (with_ffs(op_q[8], 8)),
      .ctx_i         (ctx8),
      .order_rdata_i (order_rdata_i),
      .next_rdata_i  (next_rdata_i),
      .bits_i        (bits_q[8]),
      .op_o          (op_exec),
      .bitmap_wdata_o(bitmap_wdata8),
      .update_prog_o (update_prog),
      .update_kind_o (update_kind),
      .update_done_o (update_done),
      .result_valid_o(has_result8),
      .result_o      (result8)
  );

  assign update_valid = (op_q[8].valid && op_q[8].kind != OpStep) || update_step;
  assign update_ctx   = update_step ? op_q[10].ctx : op_q[8].ctx;
  assign op_d9        = snoop(op_exec, 1'b0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_result_valid <= 1'b0;
      pipe_result       <= '0;
    end else begin
      pipe_result_valid <= op_q[8].valid && has_result8;
      if (has_result8) begin
        pipe_result.rob_index <= ctx8.msg.rob_index;
        pipe_result.result    <= result8;
      end
    end
  end

  // ==========================================================================
  // c9: writes, new best ticks
  // ==========================================================================

  op_t  op_d10;
  top_t top9;

  crl_match_best u_best (
      .op_i (with_ffs(op_q[9], 9)),
      .top_o(top9)
  );

  always_comb begin
    op_d10     = snoop(with_ffs(op_q[9], 9), 1'b0);
    op_d10.top = top9;
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    bits_q[5] <= bitmap_read_data_i;
    bits_q[6] <= bits5;
    bits_q[7] <= bits_q[6];
    bits_q[8] <= bits_q[7];
    bits_q[9] <= bitmap_wdata8;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage <= LastStage; stage++) begin
        op_q[stage] <= '0;
      end
    end else begin
      op_q[0]  <= op0;
      op_q[1]  <= snoop(op_q[0], 1'b0);
      op_q[2]  <= op_d2;
      op_q[3]  <= op_d3;
      op_q[4]  <= op_d4;
      op_q[5]  <= op_d5;
      op_q[6]  <= op_d6;
      op_q[7]  <= op_d7;
      op_q[8]  <= op_d8;
      op_q[9]  <= op_d9;
      op_q[10] <= op_d10;
      op_q[11] <= op_q[10];
    end
  end

  // ==========================================================================
  // Array requests
  // ==========================================================================

  logic named_read0;
  logic reads_bitmap2;
  logic reads_bitmap3;
  logic reads_level3;
  logic writes9;

  assign writes9 = op_q[9].valid;

  crl_match_ports #(
      .Cfg(Cfg)
  ) u_ports (
      .op0_i              (op_q[0]),
      .op2_i              (op_q[2]),
      .op3_i              (op_q[3]),
      .op4_i              (op_q[4]),
      .op6_i              (op_q[6]),
      .op9_i              (op_q[9]),
      .side2_i            (op_c2.side),
      .tick3_i            (tick3),
      .reads_order6_i     (reads_order6),
      .bitmap_wdata9_i    (bits_q[9]),
      .order_req_o        (order_req_o),
      .order_we_o         (order_we_o),
      .order_addr_o       (order_addr_o),
      .order_wdata_o      (order_wdata_o),
      .next_req_o         (next_req_o),
      .next_we_o          (next_we_o),
      .next_addr_o        (next_addr_o),
      .next_wdata_o       (next_wdata_o),
      .prev_req_o         (prev_req_o),
      .prev_we_o          (prev_we_o),
      .prev_addr_o        (prev_addr_o),
      .prev_wdata_o       (prev_wdata_o),
      .level_req_o        (level_req_o),
      .level_we_o         (level_we_o),
      .level_row_o        (level_row_o),
      .level_tick_o       (level_tick_o),
      .level_wdata_o      (level_wdata_o),
      .bitmap_read_o      (bitmap_read_o),
      .bitmap_read_row_o  (bitmap_read_row_o),
      .bitmap_write_o     (bitmap_write_o),
      .bitmap_write_row_o (bitmap_write_row_o),
      .bitmap_write_data_o(bitmap_write_data_o),
      .named_read0_o      (named_read0),
      .reads_bitmap2_o    (reads_bitmap2),
      .reads_bitmap3_o    (reads_bitmap3),
      .reads_level3_o     (reads_level3)
  );

  // Instrument rows: c0, or c2 for a walked order, and written at c10
  always_comb begin
    pipe_dyn_read       = op_q[0].valid && op_q[0].kind != OpWalk;
    pipe_dyn_read_index = op_q[0].instrument;
    if (op_q[2].valid && op_q[2].kind == OpWalk && named_ok) begin
      pipe_dyn_read       = 1'b1;
      pipe_dyn_read_index = row2.instrument;
    end
    top_read       = pipe_dyn_read;
    top_read_index = pipe_dyn_read_index;

    pipe_dyn_write      = op_q[10].valid && op_q[10].dyn_we;
    top_write           = op_q[10].valid && op_q[10].top_we;
    top_write_index     = op_q[10].instrument;
    top_write_data      = op_q[10].top;
    pipe_dyn_write_data = op_q[10].dyn;
    if (op_q[10].kind == OpDyn) begin
      unique case (ctx[op_q[10].ctx].msg.kind)
        BkState: pipe_dyn_write_data.state = ctx[op_q[10].ctx].msg.state;
        BkRefPrice: begin
          pipe_dyn_write_data.ref_valid = 1'b1;
          pipe_dyn_write_data.ref_tick  = ctx[op_q[10].ctx].msg.tick;
          pipe_dyn_write_data.ref_price = ctx[op_q[10].ctx].msg.price;
        end
        default: ;
      endcase
    end else begin
      pipe_dyn_write_data.book_changed = 1'b1;
      if (op_q[10].trade) begin
        pipe_dyn_write_data.last_price = (op_q[10].kind == OpCross) ?
                                         ctx[op_q[10].ctx].prog.auction.best_price :
                                         op_q[10].row.price;
      end
    end
  end

  // ==========================================================================
  // Auction scan steps
  // ==========================================================================

  logic            step_done;
  crl_rob_result_t step_result;

  crl_match_step #(
      .Cfg(Cfg)
  ) u_step (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctx_i        (ctx),
      .op3_i        (op_q[3]),
      .op5_i        (op_q[5]),
      .op6_i        (op_q[6]),
      .op8_i        (op_q[8]),
      .op10_i       (op_q[10]),
      .op11_i       (op_q[11]),
      .bid_row5_i   (bits_q[5]),
      .row_i        (bitmap_read_data_i),
      .level_i      (level_rdata_i),
      .update_o     (update_step),
      .update_prog_o(step_prog),
      .update_kind_o(step_kind),
      .scan_valid_o (scan_valid),
      .scan_ctx_o   (scan_ctx),
      .scan_o       (scan_auction),
      .busy_o       (scan_busy),
      .result_o     (step_result),
      .result_valid_o(step_done)
  );

  // The evaluator outside the core is not used
  logic unused_evaluator;
  assign unused_evaluator = ^{auction_valid_i, auction_ctx_i, ffs_low_valid_i, ffs_high_valid_i};
  assign auction_valid_o      = 1'b0;
  assign auction_totals_o     = 1'b0;
  assign auction_ctx_o        = '0;
  assign auction_ref_tick_o   = '0;
  assign auction_tick_valid_o = '0;
  assign auction_tick_o       = '0;
  assign auction_buy_qty_o    = '0;
  assign auction_sell_qty_o   = '0;

  // ==========================================================================
  // Ports
  // ==========================================================================

  always_comb begin
    dyn_read_o        = pipe_dyn_read;
    dyn_read_index_o  = pipe_dyn_read_index;
    dyn_write_o       = pipe_dyn_write;
    dyn_write_index_o = op_q[10].instrument;
    dyn_write_data_o  = pipe_dyn_write_data;

    ffs_low_valid_o   = pipe_ffs_valid;
    ffs_low_bits_o    = pipe_ffs_low_bits;
    ffs_high_valid_o  = pipe_ffs_valid;
    ffs_high_bits_o   = pipe_ffs_high_bits;

    // Records leave at c9, and a scan step's at c14, so they never meet
    result_valid_o    = pipe_result_valid || step_done;
    result_o          = step_done ? step_result : pipe_result;
  end

  always_comb begin
    events_o      = '0;
    events_o.fill = result_valid_o && (result_o.result.kind == ResFill);
  end

  // Fields of the wide structs that the stages here do not read
  logic unused_fields;
  assign unused_fields = ^{sched_context, ctx5, ctx7, pred7, row2, op_q[11]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Fixed offsets keep every single-ported array at one access per cycle
  a_order_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, reads_order6, writes9 && op_q[9].order_we}
  ));

  a_next_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, reads_order6, writes9 && op_q[9].next_we}
  ));

  a_prev_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, writes9 && op_q[9].prev_we}
  ));

  a_level_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reads_level3, writes9 && op_q[9].level_we}
  ));

  a_bitmap_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reads_bitmap2, reads_bitmap3, writes9 && op_q[9].bitmap_we}
  ));

  a_dyn_read_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(op_q[0].valid && op_q[0].kind != OpWalk && op_q[2].valid && op_q[2].kind == OpWalk));

  a_one_search_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(search_row4 && search_named6));

  a_follower_has_pred :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q[3].valid && op_q[3].follows |->
      op_q[7].valid && op_q[7].ctx == op_q[3].ctx && op_q[7].kind == op_q[3].kind);

  // A named row read at c0 misses the order writes at its c1 and c5
  a_named_read_no_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(op_q[9].valid && op_q[9].order_we &&
        ((op_q[1].valid && is_named(op_q[1].kind) && op_q[1].ctx == op_q[9].ctx &&
          op_q[1].slot == op_q[9].order_addr) ||
         (op_q[5].valid && is_named(op_q[5].kind) && op_q[5].ctx == op_q[9].ctx &&
          op_q[5].slot == op_q[9].order_addr))));

  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pipe_result_valid && step_done));



  a_fill_level_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q[8].valid && op_q[8].kind == OpFill |-> op_q[8].level.count != '0);
`endif

endmodule
