// ============================================================================
// crl_match_ports.sv
// Book array and instrument row requests at fixed op offsets
// ============================================================================

module crl_match_ports #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    // Values entering the stage registers, the follower's search select and
    // the search results
    input crl_match_pkg::op_t                                   op0_i,
    input crl_match_pkg::op_t                                   op2_i,
    input crl_match_pkg::op_t                                   op3_i,
    input crl_match_pkg::op_t                                   op4_i,
    input crl_match_pkg::op_t                                   op6_i,
    input crl_match_pkg::op_t                                   op9_i,
    input crl_match_pkg::op_t                                   op10_i,
    input logic                                                 reads_order6_i,
    input logic                [              Cfg.NumTicks-1:0] bitmap_wdata9_i,
    input logic                                                 search_low3_i,
    input logic                                                 search_high3_i,
    input logic                [            crl_pkg::TickW-1:0] ffs_low_index_i,
    input logic                [            crl_pkg::TickW-1:0] ffs_high_index_i,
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

  // Every op input is the op that enters that stage at the next edge. The
  // logic below forms the requests of the next cycle, and each port is
  // driven straight from a flop, because the address and data nets of the
  // banked arrays fan out over the whole macro field.

  // ==========================================================================
  // Book arrays
  // ==========================================================================

  logic named_read0;
  logic reads_bitmap2;
  logic reads_bitmap3;
  logic reads_level3;
  logic step_read4;
  logic step_read6;
  logic step_read9;

  assign named_read0 = op0_i.valid && op0_i.kind inside {OpNamed, OpWalk} &&
                       32'(op0_i.slot) < Cfg.NumOrders;
  assign reads_bitmap2 = op2_i.valid && op2_i.bits_read;
  assign reads_bitmap3 = op3_i.valid && op3_i.kind inside {OpNamed, OpWalk};
  assign reads_level3 = op3_i.valid && !op3_i.find &&
                        (op3_i.kind inside {OpFill, OpPlace, OpScan, OpNamed, OpWalk, OpSweep,
                                            OpStep, OpCross});

  // A scan step reads the bid and ask entries of its low tick at c3 and c4
  // and of its high tick at c6 and c9, and the ask row at c4
  assign step_read4 = op4_i.valid && op4_i.kind == OpStep;
  assign step_read6 = op6_i.valid && op6_i.kind == OpStep && op6_i.tick != op6_i.upper;
  assign step_read9 = op9_i.valid && op9_i.kind == OpStep && op9_i.tick != op9_i.upper;

  logic                    order_req;
  logic                    order_we;
  logic [       SlotW-1:0] order_addr;
  logic                    next_req;
  logic                    next_we;
  logic [       SlotW-1:0] next_addr;
  logic                    prev_req;
  logic                    prev_we;
  logic [       SlotW-1:0] prev_addr;
  logic                    level_req;
  logic                    level_we;
  logic [         InstW:0] level_row;
  logic [       TickW-1:0] level_tick;
  logic                    bitmap_read;
  logic [         InstW:0] bitmap_read_row;
  logic                    bitmap_write;
  logic [         InstW:0] bitmap_write_row;

  always_comb begin
    // Order data: c0 named, c6 head or cursor, c9 write
    order_req  = named_read0 || reads_order6_i || (op9_i.valid && op9_i.order_we);
    order_we   = op9_i.valid && op9_i.order_we;
    order_addr = op0_i.slot;
    if (reads_order6_i) begin
      order_addr = op6_i.slot;
    end
    if (order_we) begin
      order_addr = op9_i.order_addr;
    end

    // Links: c0 named, c6 next of the head, c9 writes
    next_req  = named_read0 || reads_order6_i || (op9_i.valid && op9_i.next_we);
    next_we   = op9_i.valid && op9_i.next_we;
    next_addr = op0_i.slot;
    if (reads_order6_i) begin
      next_addr = op6_i.slot;
    end
    if (next_we) begin
      next_addr = op9_i.next_addr;
    end
    prev_req  = named_read0 || (op9_i.valid && op9_i.prev_we);
    prev_we   = op9_i.valid && op9_i.prev_we;
    prev_addr = prev_we ? op9_i.prev_addr : op0_i.slot;

    // Level entries: c3 read, c9 write, and the reads of a scan step
    level_we   = op9_i.valid && op9_i.level_we;
    level_req  = reads_level3 || level_we || step_read4 || step_read6 || step_read9;
    level_row  = {op3_i.instrument, op3_i.side};
    level_tick = op3_i.tick;
    if (step_read4) begin
      level_row  = {op4_i.instrument, SideSell};
      level_tick = op4_i.tick;
    end
    if (step_read6) begin
      level_row  = {op6_i.instrument, SideBuy};
      level_tick = op6_i.upper;
    end
    if (step_read9) begin
      level_row  = {op9_i.instrument, SideSell};
      level_tick = op9_i.upper;
    end
    if (level_we) begin
      level_row  = {op9_i.instrument, op9_i.side};
      level_tick = op9_i.tick;
    end

    // Bitmap rows: c2 read, c3 named read, c4 ask row of a scan step, c9 write
    bitmap_read      = reads_bitmap2 || reads_bitmap3 || step_read4;
    bitmap_read_row  = reads_bitmap3 ? {op3_i.instrument, op3_i.side} :
                       step_read4    ? {op4_i.instrument, SideSell} :
                                       {op2_i.instrument, op2_i.side};
    bitmap_write     = op9_i.valid && op9_i.bitmap_we;
    bitmap_write_row = {op9_i.instrument, op9_i.side};
  end

  // The follower's level tick at 2,048 ticks comes from the predecessor's
  // search, registered only one cycle before the read. It is taken through
  // one AND-OR level with selects that were registered a cycle ahead.
  logic             search_low_q;
  logic             search_high_q;
  logic [TickW-1:0] level_tick_q;
  logic [  InstW:0] bitmap_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_req_o    <= 1'b0;
      order_we_o     <= 1'b0;
      next_req_o     <= 1'b0;
      next_we_o      <= 1'b0;
      prev_req_o     <= 1'b0;
      prev_we_o      <= 1'b0;
      level_req_o    <= 1'b0;
      level_we_o     <= 1'b0;
      bitmap_read_o  <= 1'b0;
      bitmap_write_o <= 1'b0;
      search_low_q   <= 1'b0;
      search_high_q  <= 1'b0;
    end else begin
      order_req_o    <= order_req;
      order_we_o     <= order_we;
      next_req_o     <= next_req;
      next_we_o      <= next_we;
      prev_req_o     <= prev_req;
      prev_we_o      <= prev_we;
      level_req_o    <= level_req;
      level_we_o     <= level_we;
      bitmap_read_o  <= bitmap_read;
      bitmap_write_o <= bitmap_write;
      search_low_q   <= search_low3_i && reads_level3;
      search_high_q  <= search_high3_i && reads_level3;
    end
  end

  always_ff @(posedge clk_i) begin
    order_addr_o        <= order_addr;
    order_wdata_o       <= op9_i.row;
    next_addr_o         <= next_addr;
    next_wdata_o        <= op9_i.next_data;
    prev_addr_o         <= prev_addr;
    prev_wdata_o        <= op9_i.prev_data;
    level_row_o         <= level_row;
    level_tick_q        <= level_tick;
    level_wdata_o       <= op9_i.level;
    bitmap_row_q        <= bitmap_write ? bitmap_write_row : bitmap_read_row;
    bitmap_write_data_o <= bitmap_wdata9_i;
  end

  // A read and a write of the bitmap never share a cycle, so one register
  // drives both row ports and the ladder's read or write choice folds away.
  assign bitmap_read_row_o  = bitmap_row_q;
  assign bitmap_write_row_o = bitmap_row_q;

  assign level_tick_o = ({TickW{!(search_low_q || search_high_q)}} & level_tick_q) |
                        ({TickW{search_low_q}} & ffs_low_index_i) |
                        ({TickW{search_high_q}} & ffs_high_index_i);

  // ==========================================================================
  // Instrument rows
  // ==========================================================================

  // Read at c0, or at c3 for a walk cancel that passed its check at c2, and
  // written at c10
  logic                   dyn_read;
  logic       [InstW-1:0] dyn_read_index;
  crl_inst_dyn_t          dyn_write_data;

  always_comb begin
    dyn_read       = op0_i.valid && op0_i.kind != OpWalk;
    dyn_read_index = op0_i.instrument;
    if (op3_i.valid && op3_i.kind == OpWalk) begin
      dyn_read       = 1'b1;
      dyn_read_index = op3_i.instrument;
    end

    dyn_write_data = op10_i.dyn;
    if (op10_i.kind == OpDyn) begin
      unique case (ctx_i[op10_i.ctx].msg.kind)
        BkState: dyn_write_data.state = ctx_i[op10_i.ctx].msg.state;
        BkRefPrice: begin
          dyn_write_data.ref_valid = 1'b1;
          dyn_write_data.ref_tick  = ctx_i[op10_i.ctx].msg.tick;
          dyn_write_data.ref_price = ctx_i[op10_i.ctx].msg.price;
        end
        default: ;
      endcase
    end else begin
      dyn_write_data.book_changed = 1'b1;
      if (op10_i.trade) begin
        dyn_write_data.last_price = (op10_i.kind == OpCross) ?
                                    ctx_i[op10_i.ctx].prog.auction.best_price :
                                    op10_i.row.price;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dyn_read_o  <= 1'b0;
      dyn_write_o <= 1'b0;
      top_write_o <= 1'b0;
    end else begin
      dyn_read_o  <= dyn_read;
      dyn_write_o <= op10_i.valid && op10_i.dyn_we;
      top_write_o <= op10_i.valid && op10_i.top_we;
    end
  end

  always_ff @(posedge clk_i) begin
    dyn_read_index_o  <= dyn_read_index;
    dyn_write_index_o <= op10_i.instrument;
    dyn_write_data_o  <= dyn_write_data;
    top_write_index_o <= op10_i.instrument;
    top_write_data_o  <= op10_i.top;
  end

  assign top_read_o       = dyn_read_o;
  assign top_read_index_o = dyn_read_index_o;

  logic unused_fields;
  assign unused_fields = ^{op0_i, op2_i, op3_i, op4_i, op6_i, op9_i, op10_i, ctx_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Fixed offsets keep every single-ported array at one access per cycle
  a_order_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, reads_order6_i, op9_i.valid && op9_i.order_we}
  ));

  a_next_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, reads_order6_i, op9_i.valid && op9_i.next_we}
  ));

  a_prev_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {named_read0, op9_i.valid && op9_i.prev_we}
  ));

  a_level_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reads_level3, step_read4, step_read6, step_read9, level_we}
  ));

  a_bitmap_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {reads_bitmap2, reads_bitmap3, step_read4, bitmap_write}
  ));

  a_dyn_read_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(op0_i.valid && op0_i.kind != OpWalk && op3_i.valid && op3_i.kind == OpWalk));

  // The level port's tick, from the selects registered here, is the tick
  // that the pipeline's own copy of the op carries into c4
  logic own_level_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_level_read_q <= 1'b0;
    end else begin
      own_level_read_q <= reads_level3 && !level_we && !step_read4 && !step_read6 && !step_read9;
    end
  end

  a_level_tick_c3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      own_level_read_q |-> level_req_o && !level_we_o && level_tick_o == op4_i.tick &&
                           level_row_o == {op4_i.instrument, op4_i.side});
`endif

endmodule
