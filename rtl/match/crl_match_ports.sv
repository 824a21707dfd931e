// ============================================================================
// crl_match_ports.sv
// Book array and instrument row requests at fixed op offsets
// ============================================================================

module crl_match_ports #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage registers and the c2 and c3 choices of the pipeline
    input crl_match_pkg::op_t                                   op0_i,
    input crl_match_pkg::op_t                                   op2_i,
    input crl_match_pkg::op_t                                   op3_i,
    input crl_match_pkg::op_t                                   op4_i,
    input crl_match_pkg::op_t                                   op6_i,
    input crl_match_pkg::op_t                                   op9_i,
    input crl_match_pkg::op_t                                   op10_i,
    input crl_pkg::crl_side_e                                   side2_i,
    input logic                [            crl_pkg::TickW-1:0] tick3_i,
    input logic                                                 reads_order6_i,
    input logic                [              Cfg.NumTicks-1:0] bitmap_wdata9_i,
    input logic                                                 named_ok2_i,
    input logic                [            crl_pkg::InstW-1:0] named_instrument2_i,
    input crl_match_pkg::ctx_t [crl_match_pkg::NumContexts-1:0] ctx_i,

    // Instrument dynamic rows and book top rows
    output logic                                        dyn_read_o,
    output logic                   [crl_pkg::InstW-1:0] dyn_read_index_o,
    output logic                                        dyn_write_o,
    output logic                   [crl_pkg::InstW-1:0] dyn_write_index_o,
    output crl_pkg::crl_inst_dyn_t                      dyn_write_data_o,
    output logic                                        top_read_o,
    output logic                   [crl_pkg::InstW-1:0] top_read_index_o,
    output logic                                        top_write_o,
    output logic                   [crl_pkg::InstW-1:0] top_write_index_o,
    output crl_match_pkg::top_t                         top_write_data_o,

    // Order data
    output logic                                     order_req_o,
    output logic                                     order_we_o,
    output logic                [crl_pkg::SlotW-1:0] order_addr_o,
    output crl_pkg::crl_order_t                      order_wdata_o,

    // Level next and prev links
    output logic                      next_req_o,
    output logic                      next_we_o,
    output logic [crl_pkg::SlotW-1:0] next_addr_o,
    output logic [crl_pkg::SlotW-1:0] next_wdata_o,
    output logic                      prev_req_o,
    output logic                      prev_we_o,
    output logic [crl_pkg::SlotW-1:0] prev_addr_o,
    output logic [crl_pkg::SlotW-1:0] prev_wdata_o,

    // Level entries
    output logic                                     level_req_o,
    output logic                                     level_we_o,
    output logic                [  crl_pkg::InstW:0] level_row_o,
    output logic                [crl_pkg::TickW-1:0] level_tick_o,
    output crl_pkg::crl_level_t                      level_wdata_o,

    // Occupancy bitmap rows
    output logic                    bitmap_read_o,
    output logic [crl_pkg::InstW:0] bitmap_read_row_o,
    output logic                    bitmap_write_o,
    output logic [crl_pkg::InstW:0] bitmap_write_row_o,
    output logic [Cfg.NumTicks-1:0] bitmap_write_data_o
);

  import crl_pkg::*;
  import crl_match_pkg::*;

  logic named_read0;
  logic reads_bitmap2;
  logic reads_bitmap3;
  logic reads_level3;
  logic step_read4;
  logic step_read6;
  logic step_read9;

  assign named_read0 = op0_i.valid && op0_i.kind inside {OpNamed, OpWalk} &&
                       32'(op0_i.slot) < Cfg.NumOrders;
  assign reads_bitmap2 = op2_i.valid &&
                         (op2_i.kind inside {OpFill, OpPlace, OpScan, OpSweep, OpStep, OpCross});
  assign reads_bitmap3 = op3_i.valid && op3_i.kind inside {OpNamed, OpWalk};
  assign reads_level3 = op3_i.valid && !op3_i.find &&
                        (op3_i.kind inside {OpFill, OpPlace, OpScan, OpNamed, OpWalk, OpSweep,
                                            OpStep, OpCross});

  // A scan step reads the bid and ask entries of its low tick at c3 and c4
  // and of its high tick at c6 and c9, and the ask row at c4
  assign step_read4 = op4_i.valid && op4_i.kind == OpStep;
  assign step_read6 = op6_i.valid && op6_i.kind == OpStep && op6_i.tick != op6_i.upper;
  assign step_read9 = op9_i.valid && op9_i.kind == OpStep && op9_i.tick != op9_i.upper;

  always_comb begin
    // Order data: c0 named, c6 head or cursor, c9 write
    order_req_o   = named_read0 || reads_order6_i || (op9_i.valid && op9_i.order_we);
    order_we_o    = op9_i.valid && op9_i.order_we;
    order_addr_o  = op0_i.slot;
    order_wdata_o = op9_i.row;
    if (reads_order6_i) begin
      order_addr_o = op6_i.slot;
    end
    if (order_we_o) begin
      order_addr_o = op9_i.order_addr;
    end

    // Links: c0 named, c6 next of the head, c9 writes
    next_req_o   = named_read0 || reads_order6_i || (op9_i.valid && op9_i.next_we);
    next_we_o    = op9_i.valid && op9_i.next_we;
    next_addr_o  = op0_i.slot;
    next_wdata_o = op9_i.next_data;
    if (reads_order6_i) begin
      next_addr_o = op6_i.slot;
    end
    if (next_we_o) begin
      next_addr_o = op9_i.next_addr;
    end
    prev_req_o   = named_read0 || (op9_i.valid && op9_i.prev_we);
    prev_we_o    = op9_i.valid && op9_i.prev_we;
    prev_addr_o  = prev_we_o ? op9_i.prev_addr : op0_i.slot;
    prev_wdata_o = op9_i.prev_data;

    // Level entries: c3 read, c9 write, and the reads of a scan step
    level_we_o    = op9_i.valid && op9_i.level_we;
    level_req_o   = reads_level3 || level_we_o || step_read4 || step_read6 || step_read9;
    level_row_o   = {op3_i.instrument, op3_i.side};
    level_tick_o  = tick3_i;
    level_wdata_o = op9_i.level;
    if (step_read4) begin
      level_row_o  = {op4_i.instrument, SideSell};
      level_tick_o = op4_i.tick;
    end
    if (step_read6) begin
      level_row_o  = {op6_i.instrument, SideBuy};
      level_tick_o = op6_i.upper;
    end
    if (step_read9) begin
      level_row_o  = {op9_i.instrument, SideSell};
      level_tick_o = op9_i.upper;
    end
    if (level_we_o) begin
      level_row_o  = {op9_i.instrument, op9_i.side};
      level_tick_o = op9_i.tick;
    end

    // Bitmap rows: c2 read, c3 named read, c4 ask row of a scan step, c9 write
    bitmap_read_o       = reads_bitmap2 || reads_bitmap3 || step_read4;
    bitmap_read_row_o   = reads_bitmap3 ? {op3_i.instrument, op3_i.side} :
                          step_read4    ? {op4_i.instrument, SideSell} :
                                          {op2_i.instrument, side2_i};
    bitmap_write_o      = op9_i.valid && op9_i.bitmap_we;
    bitmap_write_row_o  = {op9_i.instrument, op9_i.side};
    bitmap_write_data_o = bitmap_wdata9_i;
  end

  // Instrument rows: c0, or c2 for a walked order, and written at c10
  always_comb begin
    dyn_read_o       = op0_i.valid && op0_i.kind != OpWalk;
    dyn_read_index_o = op0_i.instrument;
    if (op2_i.valid && op2_i.kind == OpWalk && named_ok2_i) begin
      dyn_read_o       = 1'b1;
      dyn_read_index_o = named_instrument2_i;
    end
    top_read_o       = dyn_read_o;
    top_read_index_o = dyn_read_index_o;

    dyn_write_o       = op10_i.valid && op10_i.dyn_we;
    dyn_write_index_o = op10_i.instrument;
    top_write_o       = op10_i.valid && op10_i.top_we;
    top_write_index_o = op10_i.instrument;
    top_write_data_o  = op10_i.top;
    dyn_write_data_o  = op10_i.dyn;
    if (op10_i.kind == OpDyn) begin
      unique case (ctx_i[op10_i.ctx].msg.kind)
        BkState: dyn_write_data_o.state = ctx_i[op10_i.ctx].msg.state;
        BkRefPrice: begin
          dyn_write_data_o.ref_valid = 1'b1;
          dyn_write_data_o.ref_tick  = ctx_i[op10_i.ctx].msg.tick;
          dyn_write_data_o.ref_price = ctx_i[op10_i.ctx].msg.price;
        end
        default: ;
      endcase
    end else begin
      dyn_write_data_o.book_changed = 1'b1;
      if (op10_i.trade) begin
        dyn_write_data_o.last_price = (op10_i.kind == OpCross) ?
                                      ctx_i[op10_i.ctx].prog.auction.best_price :
                                      op10_i.row.price;
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{op0_i, op2_i, op3_i, op4_i, op6_i, op9_i, op10_i, ctx_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic writes9;

  assign writes9 = op9_i.valid;

  // Fixed offsets keep every single-ported array at one access per cycle
  a_order_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, reads_order6_i, writes9 && op9_i.order_we}
  ));

  a_next_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, reads_order6_i, writes9 && op9_i.next_we}
  ));

  a_prev_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, writes9 && op9_i.prev_we}
  ));

  a_level_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reads_level3, step_read4, step_read6, step_read9, writes9 && op9_i.level_we}
  ));

  a_bitmap_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reads_bitmap2, reads_bitmap3, step_read4, writes9 && op9_i.bitmap_we}
  ));

  a_dyn_read_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(op0_i.valid && op0_i.kind != OpWalk && op2_i.valid && op2_i.kind == OpWalk));
`endif

endmodule
