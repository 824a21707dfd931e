// ============================================================================
// crl_match_pipe.sv
// Op stages c0 to c11 with their snoops
// ============================================================================

module crl_match_pipe #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Picked op and the contexts
    input logic                                                     pick_valid_i,
    input logic                    [       crl_match_pkg::CtxW-1:0] pick_ctx_i,
    input crl_match_pkg::op_kind_e                                  pick_kind_i,
    input logic                                                     pick_first_i,
    input logic                                                     pick_spec_i,
    input logic                                                     pick_follows_i,
    input crl_match_pkg::ctx_t                                      pick_context_i,
    input logic                    [            crl_pkg::SlotW-1:0] walk_slot_i,
    input crl_match_pkg::ctx_t     [crl_match_pkg::NumContexts-1:0] ctx_i,

    // Instrument rows as read for c1 and as written at c10
    input crl_pkg::crl_inst_dyn_t dyn_read_data_i,
    input crl_match_pkg::top_t    top_read_data_i,
    input logic                   dyn_write_i,
    input crl_pkg::crl_inst_dyn_t dyn_write_data_i,
    input crl_match_pkg::top_t    top_write_data_i,

    // Array read data
    input crl_pkg::crl_order_t                      order_rdata_i,
    input logic                [crl_pkg::SlotW-1:0] next_rdata_i,
    input logic                [crl_pkg::SlotW-1:0] prev_rdata_i,
    input crl_pkg::crl_level_t                      level_rdata_i,
    input logic                [  Cfg.NumTicks-1:0] bitmap_read_data_i,

    // Find-first-set requests at c4 or c6 and results
    output logic                      ffs_valid_o,
    output logic [  Cfg.NumTicks-1:0] ffs_low_bits_o,
    output logic [  Cfg.NumTicks-1:0] ffs_high_bits_o,
    input  logic                      ffs_low_found_i,
    input  logic [crl_pkg::TickW-1:0] ffs_low_index_i,
    input  logic                      ffs_high_found_i,
    input  logic [crl_pkg::TickW-1:0] ffs_high_index_i,

    // Stage registers, the values entering them, and the choices that the
    // array requests of the next cycle need
    output crl_match_pkg::op_t [crl_match_pkg::LastStage:0] op_o,
    output crl_match_pkg::op_t [crl_match_pkg::LastStage:0] op_next_o,
    output logic               [          Cfg.NumTicks-1:0] bid_row5_o,
    output logic               [          Cfg.NumTicks-1:0] bitmap_wdata9_o,
    output logic                                            reads_order6_o,
    output logic                                            search_low3_o,
    output logic                                            search_high3_o,

    // Follower drops
    output logic       drop_valid_o,
    output logic [1:0] drop_count_o,
    output logic       drop_late_o,

    // Outcome at c8, progress sums at c9 and result record at c10
    output crl_pkg::crl_ctx_t        update_prog_o,
    output crl_match_pkg::op_kind_e  update_kind_o,
    output logic                     update_done_o,
    output logic                     sums_valid_o,
    output crl_pkg::crl_ctx_t        sums_prog_o,
    output logic                     result_valid_o,
    output crl_pkg::crl_rob_result_t result_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  localparam int unsigned IdSlotBits = id_slot_w(Cfg);
  localparam int unsigned TickBits = $clog2(Cfg.NumTicks);
  localparam int unsigned FfsLatency = ffs_latency(Cfg.NumTicks);
  localparam int unsigned FfsRowDone = 4 + FfsLatency;
  localparam int unsigned FfsNamedDone = 6 + FfsLatency;

  typedef logic [Cfg.NumTicks-1:0] bits_t;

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

  function automatic logic searches_row(input op_kind_e kind);
    return kind inside {OpFill, OpSweep, OpScan, OpCross};
  endfunction

  function automatic logic is_named(input op_kind_e kind);
    return kind inside {OpNamed, OpWalk};
  endfunction

  function automatic logic searches_late(input op_kind_e kind);
    return kind inside {OpNamed, OpWalk, OpStep};
  endfunction

  op_t  op_q         [0:LastStage];
  logic drop_close;
  logic drop_late;
  logic drop_younger;
  logic to_sells1;
  op_t  op_d7;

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
      snoop_last_q       <= dyn_write_i;
      snoop_last_index_q <= op_q[10].instrument;
      snoop_last_dyn_q   <= dyn_write_data_i;
      snoop_last_top_q   <= top_write_data_i;
    end
  end

  function automatic op_t snoop(input op_t op, input logic capture);
    op_t out;
    out = op;
    if (capture) begin
      out.dyn = dyn_read_data_i;
      out.top = top_read_data_i;
      if (snoop_last_q && snoop_last_index_q == op.instrument) begin
        out.dyn = snoop_last_dyn_q;
        out.top = snoop_last_top_q;
      end
    end
    if (dyn_write_i && op_q[10].instrument == op.instrument) begin
      out.dyn = dyn_write_data_i;
      out.top = top_write_data_i;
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
    op0.valid      = pick_valid_i;
    op0.spec       = pick_spec_i;
    op0.follows    = pick_follows_i;
    op0.first      = pick_first_i;
    op0.ctx        = pick_ctx_i;
    op0.kind       = pick_kind_i;
    op0.chain      = searches_row(pick_kind_i);
    op0.instrument = pick_context_i.msg.instrument;
    op0.agg        = pick_context_i.agg;
    op0.slot       = (pick_kind_i == OpWalk) ? walk_slot_i : slot_of(pick_context_i.msg.order_id);
    op0.prog       = pick_context_i.prog;
    if (pick_follows_i) begin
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

  assign ctx1 = ctx_i[op_q[1].ctx];

  // The instrument rows arrive late in c1, so the snoop chooses among the
  // registered values first and the read data enters the last mux.
  logic          write_hit1;
  logic          last_hit1;
  logic          use_read1;
  crl_inst_dyn_t dyn_held1;
  top_t          top_held1;

  assign write_hit1 = dyn_write_i && op_q[10].instrument == op_q[1].instrument;
  assign last_hit1  = snoop_last_q && snoop_last_index_q == op_q[1].instrument;
  assign use_read1  = op_q[1].kind != OpWalk && !write_hit1 && !last_hit1;

  always_comb begin
    dyn_held1 = op_q[1].dyn;
    top_held1 = op_q[1].top;
    if (write_hit1) begin
      dyn_held1 = dyn_write_data_i;
      top_held1 = top_write_data_i;
    end else if (op_q[1].kind != OpWalk && last_hit1) begin
      dyn_held1 = snoop_last_dyn_q;
      top_held1 = snoop_last_top_q;
    end
  end

  always_comb begin
    op_c1     = op_q[1];
    op_c1.dyn = use_read1 ? dyn_read_data_i : dyn_held1;
    op_c1.top = use_read1 ? top_read_data_i : top_held1;
  end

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

  // Every op that may read its bitmap row at c2 requests it, whatever the
  // resolution, so that the request does not wait for the instrument row.
  // The link snoop likewise takes the kind before resolution, which never
  // makes or changes a named op.
  op_t op_links1;

  assign op_links1 = snoop_links(op_q[1]);

  always_comb begin
    op_d2           = op_resolved;
    op_d2.next_slot = op_links1.next_slot;
    op_d2.next_hit  = op_links1.next_hit;
    op_d2.prev_slot = op_links1.prev_slot;
    op_d2.prev_hit  = op_links1.prev_hit;
    op_d2.bits_read = op_q[1].kind inside {OpHead, OpFill, OpPlace, OpScan, OpSweep, OpStep,
                                           OpCross};
    if (to_sells1) begin
      op_d2.side = SideSell;
    end
    if (drop_late || drop_younger) begin
      op_d2.valid = 1'b0;
    end
  end

  // ==========================================================================
  // c2: named-order check, link data
  // ==========================================================================

  op_t        op_c2;
  op_t        op_named;
  op_t        op_d3;
  logic       named_ok;
  crl_order_t row2;

  always_comb begin
    op_c2 = op_q[2];
    if (!op_q[2].next_hit) op_c2.next_slot = next_rdata_i;
    if (!op_q[2].prev_hit) op_c2.prev_slot = prev_rdata_i;
    op_c2 = snoop(snoop_links(op_c2), 1'b0);
  end

  crl_match_named #(
      .Cfg(Cfg)
  ) u_named (
      .op_i         (op_c2),
      .ctx_i        (ctx_i[op_q[2].ctx]),
      .order_rdata_i(order_rdata_i),
      .op_o         (op_named),
      .named_ok_o   (named_ok),
      .row_o        (row2)
  );

  // The level tick of a follower issued 4 cycles after its predecessor is
  // chosen here, a cycle ahead of its read. The predecessor is at c6, and its
  // search result is in by now at 512 ticks or fewer.
  op_t              pred6;
  logic [TickW-1:0] follow_tick;
  logic             follow_search;
  logic             follow_low;

  assign pred6 = op_d7;

  crl_match_follow u_follow (
      .op_i      (op_named),
      .pred_i    (pred6),
      .pred_ctx_i(ctx_i[op_q[6].ctx]),
      .tick_o    (follow_tick),
      .search_o  (follow_search),
      .low_o     (follow_low)
  );

  logic search_low3;
  logic search_high3;

  always_comb begin
    op_d3        = op_named;
    search_low3  = 1'b0;
    search_high3 = 1'b0;
    if (FfsRowDone <= 6 || !follow_search) begin
      op_d3.tick = follow_tick;
    end else begin
      search_low3  = follow_low;
      search_high3 = !follow_low;
    end
  end

  // ==========================================================================
  // c3: search result of a follower at 2,048 ticks
  // ==========================================================================

  logic             search_low_q;
  logic             search_high_q;
  logic [TickW-1:0] tick3;
  op_t              op_d4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_low_q  <= 1'b0;
      search_high_q <= 1'b0;
    end else begin
      search_low_q  <= search_low3;
      search_high_q <= search_high3;
    end
  end

  assign tick3 = ({TickW{!(search_low_q || search_high_q)}} & op_q[3].tick) |
                 ({TickW{search_low_q}} & ffs_low_index_i) |
                 ({TickW{search_high_q}} & ffs_high_index_i);

  always_comb begin
    op_d4      = snoop_links(snoop(op_q[3], 1'b0));
    op_d4.tick = tick3;
  end

  // ==========================================================================
  // c4: bitmap row of the op's side, search
  // ==========================================================================

  op_t   op_d5;
  bits_t bits_q [5:9];
  bits_t bits5;

  // A walk cancel reads its instrument rows at c3 with the instrument of its
  // order row, and they arrive here
  always_comb begin
    op_d5 = snoop_links(snoop(op_q[4], op_q[4].kind == OpWalk));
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

  assign ctx5 = ctx_i[op_q[5].ctx];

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

  // A sweep that empties the best bid has cancelled every bid, so its
  // follower, at c1 now, moves on to the best ask
  assign to_sells1 = op_q[1].follows && op_q[1].kind == OpSweep && op_d6.side == SideBuy &&
                     !op_d6.find && op_d6.level.count == LevelCountW'(1) &&
                     op_d6.top.bid_valid && op_d6.tick == op_d6.top.bid_tick;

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

  op_t  op_d8;
  logic reads_order6;

  // Computed for the op entering c6, because the request is registered
  assign reads_order6 = op_d6.valid && !op_d6.find &&
                        ((op_d6.kind inside {OpFill, OpSweep, OpCross}) ||
                         (op_d6.kind == OpScan &&
                          op_d6.agg.stp_mode != StpNone && op_d6.agg.stp_group != '0));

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
  assign ffs_valid_o = search_row4 || search_named6;
  assign step_bits6 = bits_q[6] | bitmap_read_data_i;

  always_comb begin
    if (search_named6 && op_q[6].kind == OpStep) begin
      ffs_low_bits_o  = step_bits6 & above(op_q[6].tick) & ~above(op_q[6].upper);
      ffs_high_bits_o = step_bits6 & below(op_q[6].upper) & ~below(op_q[6].tick);
    end else if (search_named6) begin
      ffs_low_bits_o  = bits_q[6] & above(op_q[6].tick);
      ffs_high_bits_o = bits_q[6] & below(op_q[6].tick);
    end else begin
      ffs_low_bits_o  = op_q[4].find ? bitmap_read_data_i :
                           bitmap_read_data_i & above(op_q[4].tick);
      ffs_high_bits_o = bitmap_read_data_i & below(op_q[4].tick);
    end

    // A sweep has cancelled every bid below its tick, but the row read at c2
    // can still hold the bit that the op 4 cycles ahead clears at c9.
    if (!search_named6 && op_q[4].kind == OpSweep) begin
      ffs_high_bits_o = '0;
    end
  end

  // ==========================================================================
  // c8: head order data, book write data, outcome
  // ==========================================================================

  ctx_t       ctx8;
  op_t        op_exec;
  op_t        op_d9;
  bits_t      bitmap_wdata8;
  sum_terms_t terms8;
  logic       used_up8;
  logic       cross_spent8;

  assign ctx8 = ctx_i[op_q[8].ctx];

  crl_match_exec #(
      .Cfg(Cfg)
  ) u_exec (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ctx5_i        (ctx5),
      .op6_i         (op_q[6]),
      .ctx6_i        (ctx_i[op_q[6].ctx]),
      .op7_i         (op_q[7]),
      .ctx7_i        (ctx_i[op_q[7].ctx]),
      .op_i          (with_ffs(op_q[8], 8)),
      .ctx_i         (ctx8),
      .order_rdata_i (order_rdata_i),
      .next_rdata_i  (next_rdata_i),
      .bits_i        (bits_q[8]),
      .op_o          (op_exec),
      .bitmap_wdata_o(bitmap_wdata8),
      .update_prog_o (update_prog_o),
      .update_kind_o (update_kind_o),
      .update_done_o (update_done_o),
      .terms_o       (terms8),
      .used_up_o     (used_up8),
      .cross_spent_o (cross_spent8)
  );

  assign op_d9 = snoop(op_exec, 1'b0);

  // ==========================================================================
  // c9: progress sums and result record
  // ==========================================================================

  ctx_t        ctx9;
  logic        has_result9;
  crl_result_t result9;

  assign ctx9 = ctx_i[op_q[9].ctx];

  crl_match_account #(
      .Cfg(Cfg)
  ) u_account (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .terms8_i      (terms8),
      .used_up8_i    (used_up8),
      .cross_spent8_i(cross_spent8),
      .outcome8_i    (update_prog_o),
      .op9_i         (op_q[9]),
      .ctx9_i        (ctx9),
      .sums_valid_o   (sums_valid_o),
      .sums_prog_o    (sums_prog_o),
      .result_valid_o (has_result9),
      .result_o       (result9)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_o <= 1'b0;
      result_o       <= '0;
    end else begin
      result_valid_o <= op_q[9].valid && has_result9;
      if (has_result9) begin
        result_o.rob_index <= ctx9.msg.rob_index;
        result_o.result    <= result9;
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
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int stage = 0; stage <= LastStage; stage++) begin
      op_o[stage] = op_q[stage];
    end
  end

  always_comb begin
    op_next_o[0]  = op0;
    op_next_o[1]  = snoop(op_q[0], 1'b0);
    op_next_o[2]  = op_d2;
    op_next_o[3]  = op_d3;
    op_next_o[4]  = op_d4;
    op_next_o[5]  = op_d5;
    op_next_o[6]  = op_d6;
    op_next_o[7]  = op_d7;
    op_next_o[8]  = op_d8;
    op_next_o[9]  = op_d9;
    op_next_o[10] = op_d10;
    op_next_o[11] = op_q[10];
  end

  assign bid_row5_o      = bits_q[5];
  assign bitmap_wdata9_o = bitmap_wdata8;
  assign reads_order6_o  = reads_order6;
  assign search_low3_o   = search_low3;
  assign search_high3_o  = search_high3;
  assign drop_valid_o        = drop_close;
  assign drop_count_o        = drop_younger ? 2'd2 : 2'd1;
  assign drop_late_o         = drop_late && !drop_younger;

  // Fields of the wide structs that the stages here do not read
  logic unused_fields;
  assign unused_fields = ^{pick_context_i, ctx5, row2, named_ok, op_links1};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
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

  a_fill_level_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_q[8].valid && op_q[8].kind == OpFill |-> op_q[8].level.count != '0);
`endif

endmodule
