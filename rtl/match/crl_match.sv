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

    // Auction unit
    output logic                                                       auction_step_valid_o,
    output logic                                                       auction_totals_o,
    output logic                      [            crl_pkg::TickW-1:0] auction_low_tick_o,
    output logic                      [            crl_pkg::TickW-1:0] auction_high_tick_o,
    output logic                                                       auction_ref_valid_o,
    output logic                      [            crl_pkg::TickW-1:0] auction_ref_tick_o,
    output logic                      [           crl_pkg::PriceW-1:0] auction_base_price_o,
    output logic                      [                          15:0] auction_tick_size_o,
    output logic                                                       auction_entry_valid_o,
    output crl_pkg::crl_side_e                                         auction_entry_side_o,
    output logic                                                       auction_entry_occupied_o,
    output logic                      [crl_pkg::QtyW+crl_pkg::SlotW:0] auction_entry_quantity_o,
    output crl_pkg::crl_auction_ctx_t                                  auction_ctx_o,
    output logic                      [            crl_pkg::TickW-1:0] auction_next_low_o,
    output logic                      [            crl_pkg::TickW-1:0] auction_next_high_o,
    input  logic                                                       auction_step_valid_i,
    input  crl_pkg::crl_auction_ctx_t                                  auction_ctx_i,

    output crl_pkg::crl_events_t events_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  typedef logic [CtxW-1:0] ctx_index_t;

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

  op_t        [    LastStage:0]           op_q;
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
  logic                                   sums_valid;
  crl_ctx_t                               sums_prog;
  logic                                   drop_valid;
  logic       [                1:0]       drop_count;
  logic                                   drop_late;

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
  logic                                   step_done;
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
      .early_i           (phase_q == 2'd2),
      .slot_i            (phase_q == 2'd3),
      .issue_valid_i     (issue_valid_i),
      .issue_ready_o     (issue_ready_o),
      .issue_i           (issue_i),
      .rob_head_i        (rob_head_i),
      .result_stall_i    (result_stall_i),
      .stage_valid_i     (stage_valid),
      .stage_ctx_i       (stage_ctx),
      .stage2_kind_i     (op_q[2].kind),
      .stage3_kind_i     (op_q[3].kind),
      .stage6_kind_i     (op_q[6].kind),
      .stage7_kind_i     (op_q[7].kind),
      .update_valid_i    (update_valid),
      .update_ctx_i      (update_ctx),
      .update_prog_i     (update_step ? step_prog : update_prog),
      .update_kind_i     (update_step ? step_kind : update_kind),
      .update_done_i     (update_done && !update_step),
      .sums_valid_i      (sums_valid),
      .sums_ctx_i        (op_q[9].ctx),
      .sums_prog_i       (sums_prog),
      .drop_valid_i      (drop_valid),
      .drop_ctx_i        (op_q[5].ctx),
      .drop_count_i      (drop_count),
      .drop_late_valid_i (drop_late),
      .drop_late_ctx_i   (op_q[1].ctx),
      .walk_slot_valid_i (walk_slot_valid),
      .walk_done_i       (walk_done),
      .walk_pop_o        (walk_pop),
      .walk_start_o      (walk_start),
      .scan_valid_i      (scan_valid),
      .scan_ctx_i        (scan_ctx),
      .scan_auction_i    (scan_auction),
      .scan_busy_i       (scan_busy || step_done),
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
  // Op stages
  // ==========================================================================

  logic                               pipe_ffs_valid;
  logic                               pipe_result_valid;
  crl_rob_result_t                    pipe_result;
  op_t             [    LastStage:0]  op_next;
  logic            [Cfg.NumTicks-1:0] bid_row5;
  logic            [Cfg.NumTicks-1:0] bitmap_wdata9;
  logic                               reads_order6;
  logic                               search_low3;
  logic                               search_high3;
  logic                               dyn_write;
  crl_inst_dyn_t                      dyn_write_data;

  crl_match_pipe #(
      .Cfg(Cfg)
  ) u_pipe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .pick_valid_i       (sched_valid),
      .pick_ctx_i         (sched_ctx),
      .pick_kind_i        (sched_kind),
      .pick_first_i       (sched_first),
      .pick_spec_i        (sched_spec),
      .pick_follows_i     (sched_follows),
      .pick_context_i     (sched_context),
      .walk_slot_i        (walk_slot),
      .ctx_i              (ctx),
      .dyn_read_data_i    (dyn_read_data_i),
      .top_read_data_i    (top_read_data),
      .dyn_write_i        (dyn_write),
      .dyn_write_data_i   (dyn_write_data),
      .top_write_data_i   (top_write_data),
      .order_rdata_i      (order_rdata_i),
      .next_rdata_i       (next_rdata_i),
      .prev_rdata_i       (prev_rdata_i),
      .level_rdata_i      (level_rdata_i),
      .bitmap_read_data_i (bitmap_read_data_i),
      .ffs_valid_o        (pipe_ffs_valid),
      .ffs_low_bits_o     (ffs_low_bits_o),
      .ffs_high_bits_o    (ffs_high_bits_o),
      .ffs_low_found_i    (ffs_low_found_i),
      .ffs_low_index_i    (ffs_low_index_i),
      .ffs_high_found_i   (ffs_high_found_i),
      .ffs_high_index_i   (ffs_high_index_i),
      .op_o               (op_q),
      .op_next_o          (op_next),
      .bid_row5_o         (bid_row5),
      .bitmap_wdata9_o    (bitmap_wdata9),
      .reads_order6_o     (reads_order6),
      .search_low3_o      (search_low3),
      .search_high3_o     (search_high3),
      .drop_valid_o       (drop_valid),
      .drop_count_o       (drop_count),
      .drop_late_o        (drop_late),
      .update_prog_o      (update_prog),
      .update_kind_o      (update_kind),
      .update_done_o      (update_done),
      .sums_valid_o       (sums_valid),
      .sums_prog_o        (sums_prog),
      .result_valid_o     (pipe_result_valid),
      .result_o           (pipe_result)
  );

  assign update_valid = (op_q[8].valid && op_q[8].kind != OpStep) || update_step;
  assign update_ctx   = update_step ? op_q[10].ctx : op_q[8].ctx;

  // ==========================================================================
  // Array and instrument row requests
  // ==========================================================================

  crl_match_ports #(
      .Cfg(Cfg)
  ) u_ports (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .op0_i              (op_next[0]),
      .op2_i              (op_next[2]),
      .op3_i              (op_next[3]),
      .op4_i              (op_next[4]),
      .op6_i              (op_next[6]),
      .op9_i              (op_next[9]),
      .op10_i             (op_next[10]),
      .reads_order6_i     (reads_order6),
      .bitmap_wdata9_i    (bitmap_wdata9),
      .search_low3_i      (search_low3),
      .search_high3_i     (search_high3),
      .ffs_low_index_i    (ffs_low_index_i),
      .ffs_high_index_i   (ffs_high_index_i),
      .ctx_i              (ctx),
      .dyn_read_o         (dyn_read_o),
      .dyn_read_index_o   (dyn_read_index_o),
      .dyn_write_o        (dyn_write),
      .dyn_write_index_o  (dyn_write_index_o),
      .dyn_write_data_o   (dyn_write_data),
      .top_read_o         (top_read),
      .top_read_index_o   (top_read_index),
      .top_write_o        (top_write),
      .top_write_index_o  (top_write_index),
      .top_write_data_o   (top_write_data),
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
      .bitmap_write_data_o(bitmap_write_data_o)
  );

  // ==========================================================================
  // Auction scan steps
  // ==========================================================================

  logic            step_ready;
  crl_rob_result_t step_ready_result;
  crl_rob_result_t step_result;

  crl_match_step #(
      .Cfg(Cfg)
  ) u_step (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .ctx_i                   (ctx),
      .op3_i                   (op_q[3]),
      .op5_i                   (op_q[5]),
      .op6_i                   (op_q[6]),
      .op7_i                   (op_q[7]),
      .op8_i                   (op_q[8]),
      .op9_i                   (op_q[9]),
      .op10_i                  (op_q[10]),
      .op11_i                  (op_q[11]),
      .bid_row5_i              (bid_row5),
      .row_i                   (bitmap_read_data_i),
      .level_i                 (level_rdata_i),
      .update_o                (update_step),
      .update_prog_o           (step_prog),
      .update_kind_o           (step_kind),
      .auction_step_valid_o    (auction_step_valid_o),
      .auction_totals_o        (auction_totals_o),
      .auction_low_tick_o      (auction_low_tick_o),
      .auction_high_tick_o     (auction_high_tick_o),
      .auction_ref_valid_o     (auction_ref_valid_o),
      .auction_ref_tick_o      (auction_ref_tick_o),
      .auction_base_price_o    (auction_base_price_o),
      .auction_tick_size_o     (auction_tick_size_o),
      .auction_entry_valid_o   (auction_entry_valid_o),
      .auction_entry_side_o    (auction_entry_side_o),
      .auction_entry_occupied_o(auction_entry_occupied_o),
      .auction_entry_quantity_o(auction_entry_quantity_o),
      .auction_ctx_o           (auction_ctx_o),
      .auction_next_low_o      (auction_next_low_o),
      .auction_next_high_o     (auction_next_high_o),
      .auction_step_valid_i    (auction_step_valid_i),
      .auction_ctx_i           (auction_ctx_i),
      .scan_valid_o            (scan_valid),
      .scan_ctx_o              (scan_ctx),
      .scan_o                  (scan_auction),
      .busy_o                  (scan_busy),
      .result_o                (step_ready_result),
      .result_valid_o          (step_ready)
  );

  // A scan step's record is ready at c14, which has the residue of the c10
  // records of other ops, so it waits one cycle and leaves at c15
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_done <= 1'b0;
    end else begin
      step_done <= step_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    step_result <= step_ready_result;
  end
  // Only the stages that own a port phase load the request registers
  logic unused_op_next;
  assign unused_op_next = ^{op_next[1], op_next[5], op_next[7], op_next[8], op_next[11]};

  // The search units answer at a fixed latency, so their valid flags are not read
  logic unused_ffs_valid;
  assign unused_ffs_valid = ^{ffs_low_valid_i, ffs_high_valid_i};

  // ==========================================================================
  // Ports
  // ==========================================================================

  always_comb begin
    dyn_write_o      = dyn_write;
    dyn_write_data_o = dyn_write_data;
    ffs_low_valid_o  = pipe_ffs_valid;
    ffs_high_valid_o = pipe_ffs_valid;

    // Records leave at c10, and a scan step's at c15, so they never meet
    result_valid_o   = pipe_result_valid || step_done;
    result_o         = step_done ? step_result : pipe_result;
  end

  always_comb begin
    events_o      = '0;
    events_o.fill = result_valid_o && (result_o.result.kind inside {ResFill, ResAuctionFill});
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_result :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pipe_result_valid && step_done));
`endif

endmodule
