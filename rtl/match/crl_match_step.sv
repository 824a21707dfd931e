// ============================================================================
// crl_match_step.sv
// Auction scan steps of the op pipeline
// ============================================================================

module crl_match_step #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input crl_match_pkg::ctx_t [crl_match_pkg::NumContexts-1:0] ctx_i,

    // Stage registers of the pipeline
    input crl_match_pkg::op_t op3_i,
    input crl_match_pkg::op_t op5_i,
    input crl_match_pkg::op_t op6_i,
    input crl_match_pkg::op_t op7_i,
    input crl_match_pkg::op_t op8_i,
    input crl_match_pkg::op_t op9_i,
    input crl_match_pkg::op_t op10_i,
    input crl_match_pkg::op_t op11_i,

    // Bid row at c5, ask row at c6, level entries
    input logic                [Cfg.NumTicks-1:0] bid_row5_i,
    input logic                [Cfg.NumTicks-1:0] row_i,
    input crl_pkg::crl_level_t                    level_i,

    // Outcome at c10
    output logic                    update_o,
    output crl_pkg::crl_ctx_t       update_prog_o,
    output crl_match_pkg::op_kind_e update_kind_o,

    // Step, level entries, running context and next ticks to the auction unit
    output logic                                      auction_step_valid_o,
    output logic                                      auction_totals_o,
    output logic                 [ crl_pkg::TickW-1:0] auction_low_tick_o,
    output logic                 [ crl_pkg::TickW-1:0] auction_high_tick_o,
    output logic                                      auction_ref_valid_o,
    output logic                 [ crl_pkg::TickW-1:0] auction_ref_tick_o,
    output logic                 [crl_pkg::PriceW-1:0] auction_base_price_o,
    output logic                 [               15:0] auction_tick_size_o,
    output logic                                      auction_entry_valid_o,
    output crl_pkg::crl_side_e                        auction_entry_side_o,
    output logic                                      auction_entry_occupied_o,
    output logic [crl_pkg::QtyW+crl_pkg::SlotW:0]     auction_entry_quantity_o,
    output crl_pkg::crl_auction_ctx_t                 auction_ctx_o,
    output logic                 [ crl_pkg::TickW-1:0] auction_next_low_o,
    output logic                 [ crl_pkg::TickW-1:0] auction_next_high_o,

    // Updated context from the auction unit at c15
    input logic                      auction_step_valid_i,
    input crl_pkg::crl_auction_ctx_t auction_ctx_i,

    // Sums at c15 and record at c14
    output logic                                       scan_valid_o,
    output logic              [crl_match_pkg::CtxW-1:0] scan_ctx_o,
    output crl_pkg::crl_auction_ctx_t                  scan_o,
    output logic                                       busy_o,
    output crl_pkg::crl_rob_result_t                   result_o,
    output logic                                       result_valid_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  localparam int unsigned TickBits = $clog2(Cfg.NumTicks);
  localparam int unsigned SumW = QtyW + SlotW + 1;

  typedef logic [CtxW-1:0] ctx_index_t;

  // Without auctions no op is a step, so the step logic folds away
  function automatic logic is_step(input logic valid, input op_kind_e kind);
    return Cfg.EnAuction && valid && kind == OpStep;
  endfunction

  // ==========================================================================
  // Level entries
  // ==========================================================================

  // Entries arrive at c5 and c6 for the low tick and at c8 and c11 for the
  // high tick, and only one of these stages holds a step at a time. They
  // leave for the auction unit from a register, one cycle later, because the
  // bit select of a bitmap row and the auction's sums do not fit one cycle.
  logic      entry;
  crl_side_e entry_side;
  logic      entry_occupied;

  always_comb begin
    entry          = 1'b0;
    entry_side     = SideBuy;
    entry_occupied = 1'b0;
    if (is_step(op5_i.valid, op5_i.kind)) begin
      entry          = 1'b1;
      entry_occupied = bid_row5_i[op5_i.tick[TickBits-1:0]];
    end
    if (is_step(op6_i.valid, op6_i.kind)) begin
      entry          = 1'b1;
      entry_side     = SideSell;
      entry_occupied = row_i[op6_i.tick[TickBits-1:0]];
    end
    if (is_step(op8_i.valid, op8_i.kind) && op8_i.tick != op8_i.upper) begin
      entry          = 1'b1;
      entry_occupied = op8_i.upper_occupied[0];
    end
    if (is_step(op11_i.valid, op11_i.kind) && op11_i.tick != op11_i.upper) begin
      entry          = 1'b1;
      entry_side     = SideSell;
      entry_occupied = op11_i.upper_occupied[1];
    end
  end

  if (Cfg.EnAuction) begin : gen_entry
    logic                 entry_q;
    crl_side_e            entry_side_q;
    logic                 entry_occupied_q;
    logic      [SumW-1:0] entry_quantity_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q <= 1'b0;
      end else begin
        entry_q <= entry;
      end
    end

    always_ff @(posedge clk_i) begin
      entry_side_q     <= entry_side;
      entry_occupied_q <= entry_occupied;
      entry_quantity_q <= SumW'(level_i.visible) + SumW'(level_i.hidden);
    end

    assign auction_entry_valid_o    = entry_q;
    assign auction_entry_side_o     = entry_side_q;
    assign auction_entry_occupied_o = entry_occupied_q;
    assign auction_entry_quantity_o = entry_quantity_q;
  end else begin : gen_no_entry
    assign auction_entry_valid_o    = 1'b0;
    assign auction_entry_side_o     = SideBuy;
    assign auction_entry_occupied_o = 1'b0;
    assign auction_entry_quantity_o = '0;

    logic unused_entry;
    assign unused_entry = ^{entry, entry_side, entry_occupied};
  end

  // ==========================================================================
  // Requests to the auction unit
  // ==========================================================================

  logic step_done;
  ctx_t ctx3;

  assign ctx3 = ctx_i[op3_i.ctx];

  always_comb begin
    auction_step_valid_o     = is_step(op3_i.valid, op3_i.kind);
    auction_totals_o         = !ctx3.prog.flags[FlagEvaluate];
    auction_low_tick_o       = op3_i.tick;
    auction_high_tick_o      = op3_i.upper;
    auction_ref_valid_o      = op3_i.dyn.ref_valid;
    auction_ref_tick_o       = op3_i.dyn.ref_tick;
    auction_base_price_o     = ctx3.msg.base_price;
    auction_tick_size_o      = ctx3.msg.tick_size;
    auction_next_low_o       = op10_i.low_tick;
    auction_next_high_o      = op10_i.high_tick;
  end

  assign step_done = auction_step_valid_i;

  // The running context leaves a register loaded at c7. In the pick cycle,
  // where c7 falls, a context's sums are written only by a new message into a
  // free context or by a step at c15. A context with an op at c7 is never
  // free, and the previous step of its scan wrote at least four cycles
  // earlier, because only the head runs steps and they issue 12 cycles apart.
  if (Cfg.EnAuction) begin : gen_ctx_out
    crl_auction_ctx_t auction_ctx_q;

    always_ff @(posedge clk_i) begin
      auction_ctx_q <= ctx_i[op7_i.ctx].prog.auction;
    end

    assign auction_ctx_o = auction_ctx_q;
  end else begin : gen_no_ctx_out
    assign auction_ctx_o = '0;
  end

  // ==========================================================================
  // Outcome at c10
  // ==========================================================================

  // The next step covers the next ticks of both walks. When they cross, the
  // totals pass starts the evaluation pass over the whole range, which the
  // first op left in count and scan_sum, and the evaluation pass ends in the
  // record op.
  ctx_t ctx10;

  assign ctx10    = ctx_i[op10_i.ctx];
  assign update_o = is_step(op10_i.valid, op10_i.kind);

  always_comb begin
    update_prog_o = ctx10.prog;
    update_kind_o = OpStep;
    if (op10_i.tick != op10_i.upper && op10_i.low_tick <= op10_i.high_tick) begin
      update_prog_o.cursor_tick = op10_i.low_tick;
      update_prog_o.limit_tick  = op10_i.high_tick;
    end else if (!ctx10.prog.flags[FlagEvaluate]) begin
      update_prog_o.flags[FlagEvaluate] = 1'b1;
      update_prog_o.cursor_tick         = ctx10.prog.count[TickW-1:0];
      update_prog_o.limit_tick          = ctx10.prog.scan_sum[TickW-1:0];
    end else begin
      update_kind_o = OpAuction;
    end
  end

  // ==========================================================================
  // Sums at c15 and record at c14
  // ==========================================================================

  logic       [15:12] tail_valid_q;
  ctx_index_t [15:12] tail_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_valid_q <= '0;
      tail_ctx_q   <= '0;
    end else begin
      tail_valid_q <= {tail_valid_q[14:12], is_step(op11_i.valid, op11_i.kind)};
      tail_ctx_q   <= {tail_ctx_q[14:12], op11_i.ctx};
    end
  end

  assign scan_valid_o = step_done;
  assign scan_ctx_o   = tail_ctx_q[15];
  assign scan_o       = auction_ctx_i;
  assign busy_o       = |tail_valid_q;

  ctx_t ctx14;

  assign ctx14 = ctx_i[tail_ctx_q[14]];

  // A step record carries no figures, because a scan may take any number of
  // steps and only the record op publishes the result
  always_comb begin
    result_o                   = '0;
    result_o.rob_index         = ctx14.msg.rob_index;
    result_o.result.kind       = ResStep;
    result_o.result.instrument = ctx14.msg.instrument;
  end

  assign result_valid_o = tail_valid_q[14];

  logic unused_fields;
  assign unused_fields = ^{ctx3, ctx10, ctx14, op3_i, op5_i, op6_i, op7_i, op8_i, op9_i, op10_i,
                           op11_i, level_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_step_tail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_done == tail_valid_q[15]);

  // A step loads its context at c7, so no step of the same context may still
  // be on its way to the c15 write
  logic step_behind;

  always_comb begin
    step_behind = (is_step(op8_i.valid, op8_i.kind) && op8_i.ctx == op7_i.ctx) ||
                  (is_step(op9_i.valid, op9_i.kind) && op9_i.ctx == op7_i.ctx) ||
                  (is_step(op10_i.valid, op10_i.kind) && op10_i.ctx == op7_i.ctx) ||
                  (is_step(op11_i.valid, op11_i.kind) && op11_i.ctx == op7_i.ctx);
    for (int stage = 12; stage <= 15; stage++) begin
      if (tail_valid_q[stage] && tail_ctx_q[stage] == op7_i.ctx) step_behind = 1'b1;
    end
  end

  a_steps_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_step(op7_i.valid, op7_i.kind) |-> !step_behind);

  a_context_out_at_c8 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_step(op8_i.valid, op8_i.kind) |-> auction_ctx_o == ctx_i[op8_i.ctx].prog.auction);

  a_step_head_walks_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_step(op3_i.valid, op3_i.kind) |-> op3_i.tick <= op3_i.upper);
`endif

endmodule
