// ============================================================================
// crl_risk.sv
// Front pipeline validation, risk and slot allocation
// ============================================================================

module crl_risk #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,

    // Released messages
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  crl_pkg::crl_seq_msg_t in_msg_i,

    // Instrument static table
    output logic                                           inst_read_o,
    output logic                      [crl_pkg::InstW-1:0] inst_index_o,
    input  crl_pkg::crl_inst_static_t                      inst_data_i,
    input  logic                                           inst_busy_i,

    // Slot allocator
    input  logic                         alloc_valid_i,
    input  logic [crl_pkg::OrderIdW-1:0] alloc_id_i,
    output logic                         alloc_pop_o,

    // Reorder buffer head
    input logic [crl_pkg::RobW-1:0] rob_head_i,

    // Reorder buffer entry for every message
    output logic                    rob_valid_o,
    output crl_pkg::crl_rob_entry_t rob_entry_o,

    // Book messages to the dispatcher
    output logic                   book_valid_o,
    input  logic                   book_ready_i,
    output crl_pkg::crl_book_msg_t book_msg_o,

    // Retire stream
    input logic                 retire_valid_i,
    input crl_pkg::crl_retire_t retire_i,

    output crl_pkg::crl_events_t events_o
);

  import crl_pkg::*;

  // Messages accepted and not yet written out. The check pipeline cannot
  // stall, so this bounds what can queue up behind a pool-empty wait.
  localparam int unsigned FrontDepth = 16;

  // Cycles a new order waits at the reorder buffer head before it is
  // rejected for an empty pool. Slots returned by the last retires reach the
  // allocator within this bound, so the outcome does not depend on timing.
  localparam int unsigned PoolSettleCycles = 16;
  localparam int unsigned SettleBits = $clog2(PoolSettleCycles + 1);

  localparam int unsigned BarrierTagBits = 16;

  typedef struct packed {
    crl_reason_e       reason;
    logic [TickW-1:0]  tick;
    logic [TickW-1:0]  band;
    logic [GroupW-1:0] group;
    logic [PriceW-1:0] base_price;
    logic [15:0]       tick_size;
  } verdict_t;

  function automatic logic is_config(logic [7:0] msg_type);
    return (msg_type == MsgInstDefine) | (msg_type == MsgSessionDefine) | (msg_type == MsgGlobal);
  endfunction

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  // RAM rows survive a reset, so the walk clears the session table and both
  // count tables, which are no deeper than the longer of the two.
  localparam int unsigned WalkRows = (Cfg.NumSessions > Cfg.NumInstruments) ?
      Cfg.NumSessions : Cfg.NumInstruments;
  localparam int unsigned WalkBits = clog2_min1(WalkRows);

  typedef logic [WalkBits-1:0] walk_row_t;

  localparam walk_row_t LastWalkRow = walk_row_t'(WalkRows - 1);

  logic      walking_q;
  walk_row_t walk_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q  <= 1'b1;
      walk_row_q <= '0;
    end else if (walking_q) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (walk_row_q == LastWalkRow) begin
        walking_q <= 1'b0;
      end
    end
  end

  assign init_done_o = ~walking_q;

  // --------------------------------------------------------------------------
  // Session table and global settings
  // --------------------------------------------------------------------------

  logic                             session_read;
  logic             [ SessionW-1:0] session_index;
  logic             [          7:0] session_permissions;
  logic             [   GroupW-1:0] session_group;
  logic             [NotionalW-1:0] session_limit;
  logic                             accept_orders_q;
  // verilator lint_off UNUSEDSIGNAL  // one flag of the global body
  crl_body_global_t                 retired_global;
  // verilator lint_on UNUSEDSIGNAL

  crl_risk_session #(
      .Cfg(Cfg)
  ) u_session (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_i          (walking_q),
      .walk_row_i      (SessionW'(walk_row_q)),
      .read_i          (session_read),
      .index_i         (session_index),
      .permissions_o   (session_permissions),
      .stp_group_o     (session_group),
      .notional_limit_o(session_limit),
      .retire_valid_i  (retire_valid_i),
      .retire_i        (retire_i)
  );

  assign retired_global = crl_body_global_t'(retire_i.frame.body);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_orders_q <= 1'b1;
    end else if (retire_valid_i && retire_i.last &&
                 retire_i.frame.header.msg_type == MsgGlobal &&
                 retire_i.result.kind == ResAdminAck) begin
      accept_orders_q <= retired_global.accept_orders;
    end
  end

  // --------------------------------------------------------------------------
  // Config barrier hold
  // --------------------------------------------------------------------------

  // Younger messages read the tables that a config barrier changes at retire,
  // so nothing more is accepted until it has retired and the instrument
  // reciprocals are written. busy rises the cycle after the retire beat,
  // which is when retired_q is first seen.
  logic                      accept;
  logic                      hold_q;
  logic                      retired_q;
  logic [BarrierTagBits-1:0] barrier_tag_q;
  logic                      queue_ready;

  assign accept     = in_valid_i & in_ready_o;
  assign in_ready_o = init_done_o & ~hold_q & queue_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      retired_q     <= 1'b0;
      barrier_tag_q <= '0;
    end else begin
      if (accept && is_config(in_msg_i.frame.header.msg_type)) begin
        hold_q        <= 1'b1;
        barrier_tag_q <= in_msg_i.gseq[BarrierTagBits-1:0];
      end else if (hold_q && retired_q && !inst_busy_i) begin
        hold_q    <= 1'b0;
        retired_q <= 1'b0;
      end else if (hold_q && retire_valid_i && retire_i.last &&
                   retire_i.gseq[BarrierTagBits-1:0] == barrier_tag_q) begin
        retired_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  logic        check_valid;
  verdict_t    check_verdict;
  crl_reason_e check_reason;

  crl_risk_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .in_valid_i           (accept),
      .in_msg_i             (in_msg_i),
      .accept_orders_i      (accept_orders_q),
      .session_read_o       (session_read),
      .session_index_o      (session_index),
      .session_permissions_i(session_permissions),
      .session_group_i      (session_group),
      .session_limit_i      (session_limit),
      .inst_read_o          (inst_read_o),
      .inst_index_o         (inst_index_o),
      .inst_data_i          (inst_data_i),
      .out_valid_o          (check_valid),
      .out_reason_o         (check_reason),
      .out_tick_o           (check_verdict.tick),
      .out_band_o           (check_verdict.band),
      .out_group_o          (check_verdict.group),
      .out_base_price_o     (check_verdict.base_price),
      .out_tick_size_o      (check_verdict.tick_size)
  );

  assign check_verdict.reason = check_reason;

  // --------------------------------------------------------------------------
  // Message and verdict queues
  // --------------------------------------------------------------------------

  localparam int unsigned CountBits = $clog2(FrontDepth + 1);

  logic         [CountBits-1:0] message_count;
  logic         [CountBits-1:0] verdict_count;
  logic                         head_valid;
  logic                         verdict_valid;
  logic                         verdict_ready;
  logic                         advance;
  crl_seq_msg_t                 head;
  verdict_t                     verdict;

  crl_fifo #(
      .T    (crl_seq_msg_t),
      .Depth(FrontDepth)
  ) u_message_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept),
      .in_ready_o (queue_ready),
      .in_data_i  (in_msg_i),
      .out_valid_o(head_valid),
      .out_ready_i(advance),
      .out_data_o (head),
      .count_o    (message_count)
  );

  crl_fifo #(
      .T    (verdict_t),
      .Depth(FrontDepth)
  ) u_verdict_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (check_valid),
      .in_ready_o (verdict_ready),
      .in_data_i  (check_verdict),
      .out_valid_o(verdict_valid),
      .out_ready_i(advance),
      .out_data_o (verdict),
      .count_o    (verdict_count)
  );

  // --------------------------------------------------------------------------
  // Slot allocation and pool-empty wait
  // --------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL  // overlapping body views, each reads its own fields
  crl_header_t                       header;
  crl_body_new_t                     new_body;
  crl_body_modify_t                  modify_body;
  crl_body_state_t                   state_body;
  crl_body_mass_t                    mass_body;
  crl_body_ref_t                     ref_body;
  // verilator lint_on UNUSEDSIGNAL
  logic             [           7:0] msg_type;
  logic                              passed;
  logic                              needs_slot;
  logic                              checks_book;
  logic                              at_head;
  logic                              output_free;
  logic                              pool_empty;
  logic                              count_ready;
  logic                              count_held;
  logic                              book_not_empty;
  logic             [SettleBits-1:0] settle_q;

  assign header = head.frame.header;
  assign msg_type = header.msg_type;
  assign new_body = crl_body_new_t'(head.frame.body);
  assign modify_body = crl_body_modify_t'(head.frame.body);
  assign state_body = crl_body_state_t'(head.frame.body);
  assign mass_body = crl_body_mass_t'(head.frame.body);
  assign ref_body = crl_body_ref_t'(head.frame.body);

  assign passed = verdict.reason == RsnNone;
  assign needs_slot = passed & (msg_type == MsgNewOrder);
  assign checks_book = passed & (msg_type == MsgInstDefine);
  assign at_head = rob_head_i == head.rob_index;
  assign output_free = ~book_valid_o | book_ready_i;
  assign pool_empty  = needs_slot & ~alloc_valid_i & at_head &
      (settle_q == SettleBits'(PoolSettleCycles));
  assign book_not_empty = checks_book & count_held;

  assign advance = verdict_valid & output_free & (~needs_slot | alloc_valid_i | pool_empty) &
      (~checks_book | count_ready);
  assign alloc_pop_o = advance & needs_slot & alloc_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (advance || !verdict_valid || !needs_slot || alloc_valid_i || !at_head) begin
      settle_q <= '0;
    end else if (settle_q != SettleBits'(PoolSettleCycles)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Orders held per instrument
  // --------------------------------------------------------------------------

  // A definition that passed its checks waits at the reorder buffer head
  // until the count tables have settled on every older retire beat.
  crl_risk_count #(
      .Cfg(Cfg)
  ) u_count (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .walk_i            (walking_q),
      .walk_row_i        (SessionW'(walk_row_q)),
      .take_i            (alloc_pop_o),
      .take_instrument_i (InstW'(new_body.instrument)),
      .retire_valid_i    (retire_valid_i),
      .retire_i          (retire_i),
      .probe_i           (verdict_valid & checks_book & at_head),
      .probe_instrument_i(InstW'(mass_body.instrument)),
      .probe_ready_o     (count_ready),
      .probe_held_o      (count_held)
  );

  // --------------------------------------------------------------------------
  // Book message
  // --------------------------------------------------------------------------

  crl_book_msg_t book;
  logic          is_book;

  always_comb begin
    book            = '0;
    book.rob_index  = head.rob_index;
    book.gseq       = head.gseq;
    book.session    = SessionW'(header.session);
    book.instrument = InstW'(mass_body.instrument);
    book.tick       = verdict.tick;
    book.timestamp  = head.frame.timestamp;
    book.kind       = BkNew;
    is_book         = 1'b1;

    unique case (msg_type)
      MsgNewOrder: begin
        book.kind       = BkNew;
        book.stp_mode   = crl_stp_e'(new_body.stp_mode);
        book.side       = crl_side_e'(new_body.side);
        book.ord_type   = crl_ord_type_e'(new_body.ord_type);
        book.tif        = crl_tif_e'(new_body.tif);
        book.post_only  = new_body.post_only;
        book.price      = new_body.price;
        book.quantity   = new_body.quantity;
        book.aux_qty    = new_body.aux_qty;
        book.order_id   = alloc_id_i;
        book.stp_group  = verdict.group;
        book.band_ticks = verdict.band;
        // A market order with day time in force is taken as immediate or cancel
        if (new_body.ord_type == OrdMarket && new_body.tif == TifDay) begin
          book.tif = TifIoc;
        end
      end
      MsgCancel: begin
        book.kind     = BkCancel;
        book.order_id = modify_body.order_id;
      end
      MsgModify: begin
        book.kind       = BkModify;
        book.order_id   = modify_body.order_id;
        book.stp_group  = verdict.group;
        book.band_ticks = verdict.band;
        book.price      = modify_body.price;
        book.quantity   = modify_body.quantity;
      end
      MsgMassCancel: begin
        book.barrier = 1'b1;
        book.aux_qty = QtyW'((header.session_seq == '0) ? RsnDisconnect : RsnMassCancel);
        if (mass_body.instrument == AllInstruments) begin
          book.kind       = BkMassSession;
          book.instrument = '0;
        end else begin
          book.kind = BkMassInstrument;
        end
      end
      MsgAdminMassCancel: begin
        book.kind     = BkMassInstrument;
        book.barrier  = 1'b1;
        book.aux_qty  = QtyW'(RsnMassCancel);
        book.quantity = QtyW'(1);
      end
      MsgTradingState: begin
        book.kind       = BkState;
        book.state      = crl_trade_state_e'(state_body.state);
        book.base_price = verdict.base_price;
        book.tick_size  = verdict.tick_size;
      end
      MsgRefPrice: begin
        book.kind  = BkRefPrice;
        book.price = ref_body.price;
      end
      MsgIndicative: begin
        book.kind       = BkIndicative;
        book.base_price = verdict.base_price;
        book.tick_size  = verdict.tick_size;
      end
      default: begin
        is_book = 1'b0;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Front result
  // --------------------------------------------------------------------------

  crl_result_t result;
  logic        reject;

  assign reject = ~passed | pool_empty | book_not_empty;

  always_comb begin
    result        = '0;
    result.kind   = reject ? ResReject : ResAdminAck;
    result.reason = verdict.reason;
    if (pool_empty) begin
      result.reason = RsnPoolEmpty;
    end else if (book_not_empty) begin
      result.reason = RsnBookNotEmpty;
    end
    result.flags.last    = 1'b1;
    result.order_session = SessionW'(header.session);
    result.state         = StateClosed;
    result.pool_op       = PoolNone;
    if (msg_type != MsgSessionDefine && msg_type != MsgGlobal && msg_type != MsgSessionDown) begin
      result.instrument = InstW'(mass_body.instrument);
    end
    if (msg_type == MsgCancel || msg_type == MsgModify) begin
      result.order_id = modify_body.order_id;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  logic complete;
  logic front_reject_q;

  assign complete = reject | ~is_book;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rob_valid_o    <= 1'b0;
      book_valid_o   <= 1'b0;
      front_reject_q <= 1'b0;
    end else begin
      rob_valid_o    <= advance;
      front_reject_q <= advance & reject;
      if (output_free) begin
        book_valid_o <= advance & ~complete;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance) begin
      rob_entry_o.rob_index <= head.rob_index;
      rob_entry_o.gseq      <= head.gseq;
      rob_entry_o.frame     <= head.frame;
      rob_entry_o.complete  <= complete;
      rob_entry_o.result    <= complete ? result : '0;
      book_msg_o            <= book;
    end
  end

  always_comb begin
    events_o              = '0;
    events_o.front_reject = front_reject_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_queues_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_valid |-> head_valid);

  a_verdict_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_count <= message_count);

  a_verdict_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid |-> verdict_ready);

  a_book_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      book_valid_o && !book_ready_i |=> book_valid_o && $stable(
      book_msg_o
  ));

  a_pop_with_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_pop_o |-> alloc_valid_i);

  a_pool_empty_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pool_empty |-> at_head);

  a_define_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && checks_book |-> at_head && count_ready);

  a_define_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      advance && checks_book |=> !(verdict_valid && checks_book));

  a_no_traffic_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walking_q |-> !in_ready_o && !advance);

  logic             seen_q;
  logic [GseqW-1:0] last_gseq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q      <= 1'b0;
      last_gseq_q <= '0;
    end else if (rob_valid_o) begin
      seen_q      <= 1'b1;
      last_gseq_q <= rob_entry_o.gseq;
    end
  end

  a_rob_in_sequence :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_valid_o && seen_q |-> rob_entry_o.gseq == last_gseq_q + 1'b1);

  a_config_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !in_ready_o);
`endif

endmodule
