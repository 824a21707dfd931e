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

  typedef logic [Cfg.NumTicks-1:0] bits_t;
  typedef logic [CtxW-1:0] ctx_index_t;

  function automatic bits_t tick_bit(input logic [TickW-1:0] tick);
    return bits_t'(1) << tick;
  endfunction

  function automatic bits_t above(input logic [TickW-1:0] tick);
    return ~((tick_bit(tick) << 1) - bits_t'(1));
  endfunction

  function automatic bits_t below(input logic [TickW-1:0] tick);
    return tick_bit(tick) - bits_t'(1);
  endfunction

  localparam logic [OrderIdW-1:0] SlotMask = OrderIdW'((64'd1 << IdSlotBits) - 64'd1);

  function automatic logic [SlotW-1:0] slot_of(input logic [OrderIdW-1:0] id);
    return SlotW'(id & SlotMask);
  endfunction

  function automatic logic slot_in_range(input logic [SlotW-1:0] slot);
    return 32'(slot) < Cfg.NumOrders;
  endfunction

  // ==========================================================================
  // Slot counter and start-up
  // ==========================================================================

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

  op_t                                    op_q             [1:LastStage];
  logic       [    LastStage:1]           stage_valid;
  logic       [    LastStage:1][CtxW-1:0] stage_ctx;
  ctx_t       [NumContexts-1:0]           ctx;

  logic                                   sched_valid;
  ctx_index_t                             sched_ctx;
  op_kind_e                               sched_kind;
  logic                                   sched_first;
  logic                                   sched_spec;
  ctx_t                                   sched_context;

  logic                                   update_valid;
  crl_ctx_t                               update_prog;
  op_kind_e                               update_kind;
  logic                                   update_done;
  logic                                   drop;

  logic                                   walk_slot_valid;
  logic       [      SlotW-1:0]           walk_slot;
  logic                                   walk_pop;
  logic                                   walk_done;
  logic                                   walk_start;

  logic                                   auction_start;
  ctx_index_t                             auction_ctx;
  logic                                   auction_finish;
  logic                                   auction_park;
  crl_ctx_t                               auction_prog;
  logic                                   auction_active_q;

  always_comb begin
    for (int stage = 1; stage <= LastStage; stage++) begin
      stage_valid[stage] = op_q[stage].valid;
      stage_ctx[stage]   = op_q[stage].ctx;
    end
  end

  crl_match_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (top_init_done),
      .slot_i           (phase_q == 2'd0),
      .issue_valid_i    (issue_valid_i),
      .issue_ready_o    (issue_ready_o),
      .issue_i          (issue_i),
      .rob_head_i       (rob_head_i),
      .result_stall_i   (result_stall_i),
      .stage_valid_i    (stage_valid),
      .stage_ctx_i      (stage_ctx),
      .stage4_kind_i    (op_q[4].kind),
      .update_valid_i   (update_valid),
      .update_ctx_i     (op_q[7].ctx),
      .update_prog_i    (update_prog),
      .update_kind_i    (update_kind),
      .update_done_i    (update_done),
      .update_auction_i (op_q[7].to_auction),
      .drop_valid_i     (drop),
      .drop_ctx_i       (op_q[3].ctx),
      .walk_slot_valid_i(walk_slot_valid),
      .walk_done_i      (walk_done),
      .walk_pop_o       (walk_pop),
      .walk_start_o     (walk_start),
      .auction_start_o  (auction_start),
      .auction_ctx_o    (auction_ctx),
      .auction_finish_i (auction_finish),
      .auction_park_i   (auction_park),
      .auction_prog_i   (auction_prog),
      .op_valid_o       (sched_valid),
      .op_ctx_o         (sched_ctx),
      .op_kind_o        (sched_kind),
      .op_first_o       (sched_first),
      .op_spec_o        (sched_spec),
      .op_context_o     (sched_context),
      .ctx_o            (ctx),
      .finish_valid_o   (finish_valid_o),
      .finish_o         (finish_o),
      .book_idle_o      (book_idle_o)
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
  logic             top_write_any;
  logic [InstW-1:0] top_write_index_any;
  top_t             top_write_data_any;

  crl_match_top #(
      .Cfg(Cfg)
  ) u_top (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (top_init_done),
      .read_i       (top_read),
      .read_index_i (top_read_index),
      .read_data_o  (top_read_data),
      .write_i      (top_write_any),
      .write_index_i(top_write_index_any),
      .write_data_i (top_write_data_any)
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

  logic                pipe_session_head_read;
  logic [SessionW-1:0] pipe_session_head_index;
  logic                pipe_session_next_read;
  logic [   SlotW-1:0] pipe_session_next_index;

  crl_match_walk #(
      .Cfg(Cfg)
  ) u_walk (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (walk_start),
      .session_i        (walk_session),
      .one_instrument_i (walk_one_instrument),
      .instrument_i     (walk_instrument),
      .head_read_o      (pipe_session_head_read),
      .head_index_o     (pipe_session_head_index),
      .head_valid_i     (session_head_valid_i),
      .head_i           (session_head_i),
      .head_instrument_i(session_head_instrument_i),
      .next_read_o      (pipe_session_next_read),
      .next_index_o     (pipe_session_next_index),
      .next_valid_i     (session_next_valid_i),
      .next_i           (session_next_i),
      .next_instrument_i(session_next_instrument_i),
      .slot_valid_o     (walk_slot_valid),
      .slot_o           (walk_slot),
      .pop_i            (walk_pop),
      .done_o           (walk_done)
  );

  assign session_head_read_o  = pipe_session_head_read;
  assign session_head_index_o = pipe_session_head_index;
  assign session_next_read_o  = pipe_session_next_read;
  assign session_next_index_o = pipe_session_next_index;

  // ==========================================================================
  // Pipeline requests, merged onto the RAM ports below
  // ==========================================================================

  logic                        pipe_dyn_read;
  logic            [InstW-1:0] pipe_dyn_read_index;
  logic                        pipe_dyn_write;
  crl_inst_dyn_t               pipe_dyn_write_data;
  logic                        pipe_order_req;
  logic                        pipe_order_we;
  logic            [SlotW-1:0] pipe_order_addr;
  crl_order_t                  pipe_order_wdata;
  logic                        pipe_next_req;
  logic                        pipe_next_we;
  logic            [SlotW-1:0] pipe_next_addr;
  logic                        pipe_prev_req;
  logic                        pipe_prev_we;
  logic            [SlotW-1:0] pipe_prev_addr;
  logic                        pipe_level_req;
  logic                        pipe_level_we;
  logic            [  InstW:0] pipe_level_row;
  logic            [TickW-1:0] pipe_level_tick;
  crl_level_t                  pipe_level_wdata;
  logic                        pipe_bitmap_read;
  logic            [  InstW:0] pipe_bitmap_read_row;
  logic                        pipe_bitmap_write;
  logic            [  InstW:0] pipe_bitmap_write_row;
  bits_t                       pipe_bitmap_write_data;
  logic                        pipe_ffs_valid;
  bits_t                       pipe_ffs_low_bits;
  bits_t                       pipe_ffs_high_bits;
  logic                        pipe_result_valid;
  crl_rob_result_t             pipe_result;

  // ==========================================================================
  // c0: issue, instrument rows
  // ==========================================================================

  op_t                         op0;

  always_comb begin
    op0            = '0;
    op0.valid      = sched_valid;
    op0.spec       = sched_spec;
    op0.first      = sched_first;
    op0.ctx        = sched_ctx;
    op0.kind       = sched_kind;
    op0.chain      = sched_kind inside {OpFill, OpSweep, OpScan};
    op0.instrument = sched_context.msg.instrument;
    op0.agg        = sched_context.agg;
    op0.slot       = (sched_kind == OpWalk) ? walk_slot : slot_of(sched_context.msg.order_id);
    op0.prog       = sched_context.prog;
  end

  // ==========================================================================
  // Write snoop of the instrument rows
  // ==========================================================================

  // Every op keeps its own copy of its instrument's dynamic row and top row
  // from its read to its write at c8. A write by an older op in between
  // replaces the copy, so the copy ends as the youngest value.
  logic                      snoop_now;
  logic                      snoop_last_q;
  logic          [InstW-1:0] snoop_last_index_q;
  crl_inst_dyn_t             snoop_last_dyn_q;
  top_t                      snoop_last_top_q;

  assign snoop_now = pipe_dyn_write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_last_q       <= 1'b0;
      snoop_last_index_q <= '0;
      snoop_last_dyn_q   <= '0;
      snoop_last_top_q   <= '0;
    end else begin
      snoop_last_q       <= snoop_now;
      snoop_last_index_q <= op_q[8].instrument;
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
    if (snoop_now && op_q[8].instrument == op.instrument) begin
      out.dyn = pipe_dyn_write_data;
      out.top = top_write_data;
    end
    return out;
  endfunction

  // ==========================================================================
  // c1: named order read
  // ==========================================================================

  op_t op_d2;

  always_comb begin
    op_d2 = snoop(op_q[1], op_q[1].kind != OpWalk);
  end

  // ==========================================================================
  // c2: named-order check and op resolution
  // ==========================================================================

  op_t        op_resolved;
  op_t        op_d3;
  logic       named_ok;
  crl_order_t row2;

  crl_match_resolve #(
      .Cfg(Cfg)
  ) u_resolve (
      .op_i         (op_q[2]),
      .ctx_i        (ctx[op_q[2].ctx]),
      .order_rdata_i(order_rdata_i),
      .op_o         (op_resolved),
      .named_ok_o   (named_ok),
      .row_o        (row2)
  );

  always_comb begin
    op_d3 = snoop(op_resolved, 1'b0);
  end

  // ==========================================================================
  // c3: level and bitmap reads, speculative drop, link data
  // ==========================================================================

  op_t                  op_d4;
  logic                 pred_at_c7;
  logic     [TickW-1:0] tick3;
  logic                 reads_level3;
  crl_ctx_t             chain_prog3;

  assign pred_at_c7 = op_q[7].valid && op_q[7].ctx == op_q[3].ctx;
  assign chain_prog3 = pred_at_c7 ? update_prog : ctx[op_q[3].ctx].prog;
  assign tick3 = op_q[3].chain ? chain_prog3.cursor_tick : op_q[3].tick;
  assign drop        = op_q[3].valid && op_q[3].spec && pred_at_c7 &&
                       (update_done || update_kind != op_q[3].kind ||
                        (op_q[3].kind == OpSweep && update_prog.flags[FlagFind]));

  assign reads_level3 = op_q[3].valid && !drop &&
                        (op_q[3].kind inside {OpFill, OpPlace, OpScan, OpNamed, OpWalk, OpSweep});

  always_comb begin
    op_d4      = snoop(op_q[3], op_q[3].kind == OpWalk);
    op_d4.tick = tick3;
    if (drop) begin
      op_d4.valid = 1'b0;
    end
    if (op_q[3].chain && op_q[3].kind == OpSweep) begin
      op_d4.side = chain_prog3.flags[FlagSideSell] ? SideSell : SideBuy;
      op_d4.find = chain_prog3.flags[FlagFind];
    end

    // Links of a named order, with the pending writes of the op four cycles ahead
    op_d4.next_slot = next_rdata_i;
    op_d4.prev_slot = prev_rdata_i;
    if (op_q[7].valid && op_q[7].next_we && op_q[7].next_addr == op_q[3].slot) begin
      op_d4.next_slot = op_q[7].next_data;
    end
    if (op_q[7].valid && op_q[7].prev_we && op_q[7].prev_addr == op_q[3].slot) begin
      op_d4.prev_slot = op_q[7].prev_data;
    end
  end

  // ==========================================================================
  // c4: level and bitmap data, head order read, find-first-set
  // ==========================================================================

  op_t   op_d5;
  bits_t bits5_d;
  bits_t bits5_q;
  bits_t bits6_q;
  logic  reads_order4;
  logic  level_start4;
  ctx_t  ctx4;

  assign ctx4 = ctx[op_q[4].ctx];
  assign level_start4 = op_q[4].chain ? ctx4.prog.flags[FlagLevelStart] : op_q[4].at_head;
  assign bits5_d = bitmap_read_data_i;

  assign reads_order4 = op_q[4].valid && !op_q[4].find &&
                        ((op_q[4].kind == OpFill) || (op_q[4].kind == OpSweep) ||
                         (op_q[4].kind == OpScan && Cfg.EnStp &&
                          op_q[4].agg.stp_mode != StpNone && op_q[4].agg.stp_group != '0));

  always_comb begin
    op_d5        = snoop(op_q[4], 1'b0);
    op_d5.level  = level_rdata_i;
    op_d5.exists = bits5_d[op_q[4].tick[TickBits-1:0]];
    if (op_q[4].kind inside {OpFill, OpScan, OpSweep}) begin
      op_d5.at_head = (op_q[4].kind == OpFill) || level_start4;
      op_d5.slot    = op_d5.at_head ? level_rdata_i.head : ctx4.prog.cursor_slot;
    end
  end

  assign pipe_ffs_valid     = op_q[4].valid &&
                              (op_q[4].kind inside {OpFill, OpNamed, OpWalk, OpSweep, OpScan});
  assign pipe_ffs_low_bits = op_q[4].find ? bits5_d : bits5_d & above(op_q[4].tick);
  assign pipe_ffs_high_bits = bits5_d & below(op_q[4].tick);

  always_ff @(posedge clk_i) begin
    bits5_q <= bits5_d;
    bits6_q <= bits5_q;
  end

  // ==========================================================================
  // c5: head order data, next link read, fill and step decisions
  // ==========================================================================

  op_t                   op_d6;
  crl_order_t            row5;
  ctx_t                  ctx5;
  logic       [QtyW-1:0] leaves5;
  logic                  stp_hit5;
  logic       [     1:0] action5;

  assign row5    = order_rdata_i;
  assign ctx5    = ctx[op_q[5].ctx];
  assign leaves5 = row5.visible + row5.hidden;
  if (Cfg.EnStp) begin : gen_stp
    assign stp_hit5 = (op_q[5].agg.stp_mode != StpNone) && (op_q[5].agg.stp_group != '0) &&
                      (row5.stp_group == op_q[5].agg.stp_group);
  end else begin : gen_no_stp
    assign stp_hit5 = 1'b0;
  end

  always_comb begin
    action5 = ActFill;
    if (stp_hit5) begin
      unique case (op_q[5].agg.stp_mode)
        StpCancelAggressor: action5 = ActAggressor;
        StpDecrement: action5 = (ctx5.prog.remaining >= leaves5) ? ActRemove : ActReduce;
        default: action5 = ActRemove;
      endcase
    end
  end

  always_comb begin
    op_d6 = snoop(op_q[5], 1'b0);
    if (op_q[5].kind inside {OpFill, OpSweep, OpScan}) begin
      op_d6.row = row5;
    end
    op_d6.action   = action5;
    op_d6.stp_both = stp_hit5 && op_q[5].agg.stp_mode == StpCancelBoth;
    unique case (action5)
      ActFill:   op_d6.fill_qty = min_qty(ctx5.prog.remaining, row5.visible);
      ActRemove: op_d6.fill_qty = row5.visible;
      default:   op_d6.fill_qty = '0;
    endcase
    op_d6.own = (op_q[5].kind == OpSweep) ? (ctx5.msg.quantity[0] ||
                                             row5.session == ctx5.msg.session) :
                (row5.stp_group == op_q[5].agg.stp_group);
  end

  // ==========================================================================
  // c6: writes of orders, levels and bitmaps; the result record
  // ==========================================================================

  op_t                     op6;
  op_t                     op_written;
  op_t                     op_d7;
  logic                    order_write6;
  logic        [SlotW-1:0] order_addr6;
  logic                    level_write6;
  logic                    bitmap_write6;
  logic                    has_result6;
  crl_result_t             result6;

  assign op6 = op_q[6];

  crl_match_write #(
      .Cfg(Cfg)
  ) u_write (
      .op_i          (op6),
      .ctx_i         (ctx[op6.ctx]),
      .next_i        (next_rdata_i),
      .bits_i        (bits6_q),
      .op_o          (op_written),
      .order_write_o (order_write6),
      .order_addr_o  (order_addr6),
      .order_wdata_o (pipe_order_wdata),
      .level_write_o (level_write6),
      .level_wdata_o (pipe_level_wdata),
      .bitmap_write_o(bitmap_write6),
      .bitmap_wdata_o(pipe_bitmap_write_data),
      .result_valid_o(has_result6),
      .result_o      (result6)
  );

  always_comb begin
    op_d7 = snoop(op_written, 1'b0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_result_valid <= 1'b0;
      pipe_result       <= '0;
    end else begin
      pipe_result_valid <= has_result6;
      if (has_result6) begin
        pipe_result.rob_index <= ctx[op6.ctx].msg.rob_index;
        pipe_result.result    <= result6;
      end
    end
  end


  // ==========================================================================
  // c7: link writes, find-first-set result, outcome
  // ==========================================================================

  op_t              op7;
  top_t             top7;
  logic             low_found7;
  logic [TickW-1:0] low_tick7;
  logic             high_found7;
  logic [TickW-1:0] high_tick7;

  assign op7 = op_q[7];

  if (FfsLatency == 2) begin : gen_ffs_early
    logic             low_found_q;
    logic [TickW-1:0] low_tick_q;
    logic             high_found_q;
    logic [TickW-1:0] high_tick_q;

    always_ff @(posedge clk_i) begin
      low_found_q  <= ffs_low_found_i;
      low_tick_q   <= ffs_low_index_i;
      high_found_q <= ffs_high_found_i;
      high_tick_q  <= ffs_high_index_i;
    end

    assign low_found7  = low_found_q;
    assign low_tick7   = low_tick_q;
    assign high_found7 = high_found_q;
    assign high_tick7  = high_tick_q;
  end else begin : gen_ffs_late
    assign low_found7  = ffs_low_found_i;
    assign low_tick7   = ffs_low_index_i;
    assign high_found7 = ffs_high_found_i;
    assign high_tick7  = ffs_high_index_i;
  end

  crl_match_outcome #(
      .Cfg(Cfg)
  ) u_outcome (
      .op_i         (op7),
      .ctx_i        (ctx[op7.ctx]),
      .low_found_i  (low_found7),
      .low_tick_i   (low_tick7),
      .high_found_i (high_found7),
      .high_tick_i  (high_tick7),
      .top_o        (top7),
      .update_prog_o(update_prog),
      .update_kind_o(update_kind),
      .update_done_o(update_done)
  );

  assign update_valid = op7.valid;


  // ==========================================================================
  // Stage registers
  // ==========================================================================

  op_t op_d8;

  always_comb begin
    op_d8     = snoop(op_q[7], 1'b0);
    op_d8.top = top7;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= LastStage; stage++) begin
        op_q[stage] <= '0;
      end
    end else begin
      op_q[1] <= op0;
      op_q[2] <= op_d2;
      op_q[3] <= op_d3;
      op_q[4] <= op_d4;
      op_q[5] <= op_d5;
      op_q[6] <= op_d6;
      op_q[7] <= op_d7;
      op_q[8] <= op_d8;
      op_q[9] <= op_q[8];
    end
  end

  // ==========================================================================
  // RAM requests of the pipeline
  // ==========================================================================

  logic named_read1;

  assign named_read1 = op_q[1].valid && slot_in_range(
      op_q[1].slot
  ) && (op_q[1].kind inside {OpNamed, OpWalk} || op_q[1].agg.modify);

  always_comb begin
    // Instrument rows: c0, or c2 for a walked order
    pipe_dyn_read       = 1'b0;
    pipe_dyn_read_index = op0.instrument;
    top_read            = 1'b0;
    top_read_index      = op0.instrument;
    if (op0.valid && op0.kind != OpWalk) begin
      pipe_dyn_read = 1'b1;
      top_read      = 1'b1;
    end
    if (op_q[2].valid && op_q[2].kind == OpWalk && named_ok) begin
      pipe_dyn_read       = 1'b1;
      pipe_dyn_read_index = row2.instrument;
      top_read            = 1'b1;
      top_read_index      = row2.instrument;
    end

    pipe_dyn_write      = op_q[8].valid && op_q[8].dyn_we;
    top_write           = op_q[8].valid && op_q[8].top_we;
    top_write_index     = op_q[8].instrument;
    top_write_data      = op_q[8].top;
    pipe_dyn_write_data = op_q[8].dyn;
    if (op_q[8].kind == OpDyn) begin
      unique case (ctx[op_q[8].ctx].msg.kind)
        BkState: pipe_dyn_write_data.state = ctx[op_q[8].ctx].msg.state;
        BkRefPrice: begin
          pipe_dyn_write_data.ref_valid = 1'b1;
          pipe_dyn_write_data.ref_tick  = ctx[op_q[8].ctx].msg.tick;
          pipe_dyn_write_data.ref_price = ctx[op_q[8].ctx].msg.price;
        end
        default: ;
      endcase
    end else begin
      pipe_dyn_write_data.book_changed = 1'b1;
      if (op_q[8].trade) begin
        pipe_dyn_write_data.last_price = op_q[8].row.price;
      end
    end

    // Order data: c1 named, c4 head or cursor, c6 write
    pipe_order_req  = 1'b0;
    pipe_order_we   = 1'b0;
    pipe_order_addr = op_q[1].slot;
    if (named_read1) begin
      pipe_order_req = 1'b1;
    end
    if (reads_order4) begin
      pipe_order_req  = 1'b1;
      pipe_order_addr = op_d5.slot;
    end
    if (order_write6) begin
      pipe_order_req  = 1'b1;
      pipe_order_we   = 1'b1;
      pipe_order_addr = order_addr6;
    end

    // Links: c2 named reads, c5 next of the head, c7 writes
    pipe_next_req  = 1'b0;
    pipe_next_we   = 1'b0;
    pipe_next_addr = op_q[2].slot;
    pipe_prev_req  = 1'b0;
    pipe_prev_we   = 1'b0;
    pipe_prev_addr = op_q[2].slot;
    if (op_q[2].valid && (op_q[2].kind inside {OpNamed, OpWalk}) && slot_in_range(
            op_q[2].slot
        )) begin
      pipe_next_req = 1'b1;
      pipe_prev_req = 1'b1;
    end
    if (op_q[5].valid && (op_q[5].kind inside {OpFill, OpSweep, OpScan}) && !op_q[5].find) begin
      pipe_next_req  = 1'b1;
      pipe_next_addr = op_q[5].slot;
    end
    if (op7.valid && op7.next_we) begin
      pipe_next_req  = 1'b1;
      pipe_next_we   = 1'b1;
      pipe_next_addr = op7.next_addr;
    end
    if (op7.valid && op7.prev_we) begin
      pipe_prev_req  = 1'b1;
      pipe_prev_we   = 1'b1;
      pipe_prev_addr = op7.prev_addr;
    end

    // Level entries and bitmap rows: c3 reads, c6 writes
    pipe_level_req        = reads_level3 && !(op_q[3].kind == OpSweep && op_d4.find);
    pipe_level_we         = 1'b0;
    pipe_level_row        = {op_q[3].instrument, op_d4.side};
    pipe_level_tick       = tick3;
    pipe_bitmap_read      = reads_level3;
    pipe_bitmap_read_row  = {op_q[3].instrument, op_d4.side};
    pipe_bitmap_write     = bitmap_write6;
    pipe_bitmap_write_row = {op6.instrument, op6.side};
    if (level_write6) begin
      pipe_level_req  = 1'b1;
      pipe_level_we   = 1'b1;
      pipe_level_row  = {op6.instrument, op6.side};
      pipe_level_tick = op6.tick;
    end
  end

  // ==========================================================================
  // Auction engine
  // ==========================================================================

  logic                        aux_dyn_read;
  logic            [InstW-1:0] aux_dyn_read_index;
  logic                        aux_dyn_write;
  crl_inst_dyn_t               aux_dyn_write_data;
  logic                        aux_order_req;
  logic                        aux_order_we;
  logic            [SlotW-1:0] aux_order_addr;
  crl_order_t                  aux_order_wdata;
  logic                        aux_next_req;
  logic                        aux_next_we;
  logic            [SlotW-1:0] aux_next_addr;
  logic            [SlotW-1:0] aux_next_wdata;
  logic                        aux_prev_req;
  logic                        aux_prev_we;
  logic            [SlotW-1:0] aux_prev_addr;
  logic            [SlotW-1:0] aux_prev_wdata;
  logic                        aux_level_req;
  logic                        aux_level_we;
  logic            [  InstW:0] aux_level_row;
  logic            [TickW-1:0] aux_level_tick;
  crl_level_t                  aux_level_wdata;
  logic                        aux_bitmap_read;
  logic            [  InstW:0] aux_bitmap_read_row;
  logic                        aux_bitmap_write;
  logic            [  InstW:0] aux_bitmap_write_row;
  bits_t                       aux_bitmap_write_data;
  logic                        aux_ffs_valid;
  logic                        aux_ffs_highest;
  bits_t                       aux_ffs_bits;
  logic                        aux_result_valid;
  crl_rob_result_t             aux_result;
  logic                        aux_top_write;
  top_t                        aux_top_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      auction_active_q <= 1'b0;
    end else if (auction_start) begin
      auction_active_q <= 1'b1;
    end else if (auction_finish) begin
      auction_active_q <= 1'b0;
    end
  end

  if (Cfg.EnAuction) begin : gen_auction
    crl_match_auction #(
        .Cfg(Cfg)
    ) u_auction (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .start_i             (auction_start),
        .msg_i               (ctx[auction_ctx].msg),
        .ctx_i               (ctx[auction_ctx].prog),
        .rob_head_i          (rob_head_i),
        .result_stall_i      (result_stall_i),
        .finish_o            (auction_finish),
        .park_o              (auction_park),
        .ctx_o               (auction_prog),
        .result_valid_o      (aux_result_valid),
        .result_o            (aux_result),
        .dyn_read_o          (aux_dyn_read),
        .dyn_read_index_o    (aux_dyn_read_index),
        .dyn_read_data_i     (dyn_read_data_i),
        .dyn_write_o         (aux_dyn_write),
        .dyn_write_data_o    (aux_dyn_write_data),
        .top_write_o         (aux_top_write),
        .top_data_o          (aux_top_data),
        .order_req_o         (aux_order_req),
        .order_we_o          (aux_order_we),
        .order_addr_o        (aux_order_addr),
        .order_wdata_o       (aux_order_wdata),
        .order_rdata_i       (order_rdata_i),
        .next_req_o          (aux_next_req),
        .next_we_o           (aux_next_we),
        .next_addr_o         (aux_next_addr),
        .next_wdata_o        (aux_next_wdata),
        .next_rdata_i        (next_rdata_i),
        .prev_req_o          (aux_prev_req),
        .prev_we_o           (aux_prev_we),
        .prev_addr_o         (aux_prev_addr),
        .prev_wdata_o        (aux_prev_wdata),
        .level_req_o         (aux_level_req),
        .level_we_o          (aux_level_we),
        .level_row_o         (aux_level_row),
        .level_tick_o        (aux_level_tick),
        .level_wdata_o       (aux_level_wdata),
        .level_rdata_i       (level_rdata_i),
        .bitmap_read_o       (aux_bitmap_read),
        .bitmap_read_row_o   (aux_bitmap_read_row),
        .bitmap_read_data_i  (bitmap_read_data_i),
        .bitmap_write_o      (aux_bitmap_write),
        .bitmap_write_row_o  (aux_bitmap_write_row),
        .bitmap_write_data_o (aux_bitmap_write_data),
        .ffs_valid_o         (aux_ffs_valid),
        .ffs_highest_o       (aux_ffs_highest),
        .ffs_bits_o          (aux_ffs_bits),
        .ffs_valid_i         (ffs_low_valid_i | ffs_high_valid_i),
        .ffs_found_i         (ffs_high_valid_i ? ffs_high_found_i : ffs_low_found_i),
        .ffs_index_i         (ffs_high_valid_i ? ffs_high_index_i : ffs_low_index_i),
        .auction_valid_o     (auction_valid_o),
        .auction_totals_o    (auction_totals_o),
        .auction_ctx_o       (auction_ctx_o),
        .auction_ref_tick_o  (auction_ref_tick_o),
        .auction_tick_valid_o(auction_tick_valid_o),
        .auction_tick_o      (auction_tick_o),
        .auction_buy_qty_o   (auction_buy_qty_o),
        .auction_sell_qty_o  (auction_sell_qty_o),
        .auction_valid_i     (auction_valid_i),
        .auction_ctx_i       (auction_ctx_i)
    );
  end else begin : gen_no_auction
    logic unused_auction_inputs;
    assign unused_auction_inputs = ^{auction_valid_i, auction_ctx_i, ffs_low_valid_i,
                                     ffs_high_valid_i};
    assign auction_finish = 1'b0;
    assign auction_park = 1'b0;
    assign auction_prog = '0;
    assign aux_result_valid = 1'b0;
    assign aux_result = '0;
    assign aux_dyn_read = 1'b0;
    assign aux_dyn_read_index = '0;
    assign aux_dyn_write = 1'b0;
    assign aux_dyn_write_data = '0;
    assign aux_top_write = 1'b0;
    assign aux_top_data = '0;
    assign aux_order_req = 1'b0;
    assign aux_order_we = 1'b0;
    assign aux_order_addr = '0;
    assign aux_order_wdata = '0;
    assign aux_next_req = 1'b0;
    assign aux_next_we = 1'b0;
    assign aux_next_addr = '0;
    assign aux_next_wdata = '0;
    assign aux_prev_req = 1'b0;
    assign aux_prev_we = 1'b0;
    assign aux_prev_addr = '0;
    assign aux_prev_wdata = '0;
    assign aux_level_req = 1'b0;
    assign aux_level_we = 1'b0;
    assign aux_level_row = '0;
    assign aux_level_tick = '0;
    assign aux_level_wdata = '0;
    assign aux_bitmap_read = 1'b0;
    assign aux_bitmap_read_row = '0;
    assign aux_bitmap_write = 1'b0;
    assign aux_bitmap_write_row = '0;
    assign aux_bitmap_write_data = '0;
    assign aux_ffs_valid = 1'b0;
    assign aux_ffs_highest = 1'b0;
    assign aux_ffs_bits = '0;
    assign auction_valid_o = 1'b0;
    assign auction_totals_o = 1'b0;
    assign auction_ctx_o = '0;
    assign auction_ref_tick_o = '0;
    assign auction_tick_valid_o = '0;
    assign auction_tick_o = '0;
    assign auction_buy_qty_o = '0;
    assign auction_sell_qty_o = '0;
  end

  // ==========================================================================
  // Port merge
  // ==========================================================================

  // The pipeline is empty while the auction engine runs, so the two never
  // drive a port in the same cycle.
  always_comb begin
    dyn_read_o          = pipe_dyn_read | aux_dyn_read;
    dyn_read_index_o    = auction_active_q ? aux_dyn_read_index : pipe_dyn_read_index;
    dyn_write_o         = pipe_dyn_write | aux_dyn_write;
    dyn_write_index_o   = auction_active_q ? ctx[auction_ctx].msg.instrument : op_q[8].instrument;
    dyn_write_data_o    = auction_active_q ? aux_dyn_write_data : pipe_dyn_write_data;

    order_req_o         = pipe_order_req | aux_order_req;
    order_we_o          = auction_active_q ? aux_order_we : pipe_order_we;
    order_addr_o        = auction_active_q ? aux_order_addr : pipe_order_addr;
    order_wdata_o       = auction_active_q ? aux_order_wdata : pipe_order_wdata;

    next_req_o          = pipe_next_req | aux_next_req;
    next_we_o           = auction_active_q ? aux_next_we : pipe_next_we;
    next_addr_o         = auction_active_q ? aux_next_addr : pipe_next_addr;
    next_wdata_o        = auction_active_q ? aux_next_wdata : op7.next_data;
    prev_req_o          = pipe_prev_req | aux_prev_req;
    prev_we_o           = auction_active_q ? aux_prev_we : pipe_prev_we;
    prev_addr_o         = auction_active_q ? aux_prev_addr : pipe_prev_addr;
    prev_wdata_o        = auction_active_q ? aux_prev_wdata : op7.prev_data;

    level_req_o         = pipe_level_req | aux_level_req;
    level_we_o          = auction_active_q ? aux_level_we : pipe_level_we;
    level_row_o         = auction_active_q ? aux_level_row : pipe_level_row;
    level_tick_o        = auction_active_q ? aux_level_tick : pipe_level_tick;
    level_wdata_o       = auction_active_q ? aux_level_wdata : pipe_level_wdata;

    bitmap_read_o       = pipe_bitmap_read | aux_bitmap_read;
    bitmap_read_row_o   = auction_active_q ? aux_bitmap_read_row : pipe_bitmap_read_row;
    bitmap_write_o      = pipe_bitmap_write | aux_bitmap_write;
    bitmap_write_row_o  = auction_active_q ? aux_bitmap_write_row : pipe_bitmap_write_row;
    bitmap_write_data_o = auction_active_q ? aux_bitmap_write_data : pipe_bitmap_write_data;

    ffs_low_valid_o     = pipe_ffs_valid | (aux_ffs_valid & ~aux_ffs_highest);
    ffs_low_bits_o      = auction_active_q ? aux_ffs_bits : pipe_ffs_low_bits;
    ffs_high_valid_o    = pipe_ffs_valid | (aux_ffs_valid & aux_ffs_highest);
    ffs_high_bits_o     = auction_active_q ? aux_ffs_bits : pipe_ffs_high_bits;

    result_valid_o      = pipe_result_valid | aux_result_valid;
    result_o            = auction_active_q ? aux_result : pipe_result;
  end

  // Auction writes of the top row come from the engine
  assign top_write_any = top_write | aux_top_write;
  assign top_write_index_any = auction_active_q ? ctx[auction_ctx].msg.instrument : top_write_index;
  assign top_write_data_any = auction_active_q ? aux_top_data : top_write_data;

  always_comb begin
    events_o      = '0;
    events_o.fill = result_valid_o && (result_o.result.kind == ResFill);
  end

  // Fields of the wide structs that the stages here do not read
  logic unused_fields;
  assign unused_fields = ^{sched_context, row2, chain_prog3, ctx4, ctx5};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Fixed offsets keep every single-ported RAM at one access per cycle
  a_order_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read1, reads_order4, order_write6}
  ));

  a_next_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {
        op_q[2].valid && (op_q[2].kind inside {OpNamed, OpWalk}),
        op_q[5].valid && (op_q[5].kind inside {OpFill, OpSweep, OpScan}),
        op7.valid && op7.next_we
      }
  ));

  a_prev_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {op_q[2].valid && (op_q[2].kind inside {OpNamed, OpWalk}), op7.valid && op7.prev_we}
  ));

  a_level_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({reads_level3, level_write6}));

  a_bitmap_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({reads_level3, bitmap_write6}));

  a_dyn_read_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(op0.valid && op0.kind != OpWalk && op_q[2].valid && op_q[2].kind == OpWalk));

  a_no_pipe_during_auction :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      auction_active_q |-> !(|stage_valid) && !op0.valid);

  a_spec_has_pred :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q[3].valid && op_q[3].spec |-> pred_at_c7);

  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pipe_result_valid && aux_result_valid));

  a_fill_level_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op6.valid && op6.kind == OpFill |-> op6.level.count != '0);
`endif

endmodule
