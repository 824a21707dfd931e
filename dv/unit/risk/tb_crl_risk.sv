// ============================================================================
// tb_crl_risk.sv
// Front pipeline and instrument table against a check model
// ============================================================================

module tb_crl_risk #(
    parameter bit Features = 1'b1
);

  import crl_pkg::*;

  function automatic crl_cfg_t build_cfg();
    crl_cfg_t cfg = CfgSmall;
    cfg.EnAuction   = Features;
    cfg.EnIceberg   = Features;
    cfg.EnStp       = Features;
    cfg.EnPriceBand = Features;
    return cfg;
  endfunction

  localparam crl_cfg_t Cfg = build_cfg();
  localparam int unsigned WatchdogCycles = 300_000;
  localparam int unsigned SlotBase = 32'h0001_0000;

  typedef struct {
    crl_seq_msg_t   msg;
    crl_rob_entry_t rob;
    bit             is_book;
    crl_book_msg_t  book;
    bit             pool_empty;
    int             book_delay;
    // filled in by the reorder buffer model
    bit             written;
    bit             complete;
    int             done_at;
  } expect_t;

  typedef struct {
    bit          defined;
    logic [31:0] base;
    logic [15:0] tick;
    logic [15:0] lot;
    logic [15:0] band;
    logic [15:0] max_lots;
  } inst_t;

  typedef struct {
    logic [7:0]  permissions;
    logic [15:0] group;
    logic [47:0] limit;
  } session_t;

  // An order that holds a slot in the model of the book
  typedef struct {
    int id;
    int session;
  } held_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  string test_name = "random";
  int cycle = 0;
  int unsigned errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $fatal(1, "tb_crl_risk: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("tb_crl_risk: cycle %0d: %s", cycle, text);
  endfunction

  // --------------------------------------------------------------------------
  // Devices under test
  // --------------------------------------------------------------------------

  logic                            init_done;
  logic                            instrument_init_done;
  logic                            in_valid;
  logic                            in_ready;
  crl_seq_msg_t                    in_msg;
  logic                            inst_read;
  logic             [   InstW-1:0] inst_index;
  crl_inst_static_t                inst_data;
  logic                            inst_busy;
  logic                            alloc_valid;
  logic             [OrderIdW-1:0] alloc_id;
  logic                            alloc_pop;
  logic             [    RobW-1:0] rob_head;
  logic                            rob_valid;
  crl_rob_entry_t                  rob_entry;
  logic                            book_valid;
  logic                            book_ready;
  crl_book_msg_t                   book_msg;
  logic                            retire_valid;
  crl_retire_t                     retire;
  crl_events_t                     events;
  logic                            dyn_read;
  logic             [   InstW-1:0] dyn_read_index;
  crl_inst_dyn_t                   dyn_read_data;
  logic                            dyn_write;
  logic             [   InstW-1:0] dyn_write_index;
  crl_inst_dyn_t                   dyn_write_data;

  crl_risk #(
      .Cfg(Cfg)
  ) u_risk (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .init_done_o   (init_done),
      .in_valid_i    (in_valid),
      .in_ready_o    (in_ready),
      .in_msg_i      (in_msg),
      .inst_read_o   (inst_read),
      .inst_index_o  (inst_index),
      .inst_data_i   (inst_data),
      .inst_busy_i   (inst_busy),
      .alloc_valid_i (alloc_valid),
      .alloc_id_i    (alloc_id),
      .alloc_pop_o   (alloc_pop),
      .rob_head_i    (rob_head),
      .rob_valid_o   (rob_valid),
      .rob_entry_o   (rob_entry),
      .book_valid_o  (book_valid),
      .book_ready_i  (book_ready),
      .book_msg_o    (book_msg),
      .retire_valid_i(retire_valid),
      .retire_i      (retire),
      .events_o      (events)
  );

  crl_instrument #(
      .Cfg(Cfg)
  ) u_instrument (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_o      (instrument_init_done),
      .static_read_i    (inst_read),
      .static_index_i   (inst_index),
      .static_data_o    (inst_data),
      .busy_o           (inst_busy),
      .dyn_read_i       (dyn_read),
      .dyn_read_index_i (dyn_read_index),
      .dyn_read_data_o  (dyn_read_data),
      .dyn_write_i      (dyn_write),
      .dyn_write_index_i(dyn_write_index),
      .dyn_write_data_i (dyn_write_data),
      .retire_valid_i   (retire_valid),
      .retire_i         (retire)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  // verilator lint_off WIDTHEXPAND  // the model computes in int and longint
  // verilator lint_off WIDTHTRUNC  // and narrows its results on assignment

  inst_t    instruments             [int];
  session_t sessions                [int];
  bit       accept_orders = 1'b1;
  int       model_ids               [$];
  int       alloc_ids               [$];
  int       next_slot = 0;
  int       alloc_next = 0;
  bit       unlimited_slots = 1'b1;

  expect_t  expected                [$];
  int       released = 0;
  int       written = 0;
  int       retired = 0;
  int       books_seen = 0;
  bit       force_pool_empty = 1'b0;
  int       book_delay_min = 0;
  int       book_delay_max = 20;
  int       pool_empty_seen = 0;
  int       session_down_seen = 0;
  int       reasons_seen            [int];

  // Book outcomes, chosen in sequence order and retired as result beats
  held_t       held        [int][$];
  crl_result_t beat_plan   [int][$];
  int          rest_percent = 50;
  int          fill_percent = 30;
  int          cancel_percent = 50;
  int          book_not_empty_seen = 0;
  int          written_before_reset = 0;
  int          same_row_overlaps = 0;
  int          two_row_overlaps = 0;
  int          returns_before_definition = 0;

  function automatic bit feature(string name);
    case (name)
      "auction": return Cfg.EnAuction;
      "iceberg": return Cfg.EnIceberg;
      "stp": return Cfg.EnStp;
      default: return Cfg.EnPriceBand;
    endcase
  endfunction

  function automatic bit instrument_ok(int instrument);
    return instrument < Cfg.NumInstruments && instruments.exists(instrument) &&
        instruments[instrument].defined;
  endfunction

  // Negative offsets and ticks past the ladder are outside it, and an inexact
  // offset is off tick
  function automatic crl_reason_e price_check(int instrument, logic [31:0] price, output int tick);
    longint offset = longint'($signed(price)) - longint'($signed(instruments[instrument].base));
    tick = 0;
    if (offset < 0) return RsnOutsideLadder;
    if (offset % instruments[instrument].tick != 0) return RsnOffTick;
    tick = int'(offset / instruments[instrument].tick);
    if (offset / instruments[instrument].tick >= Cfg.NumTicks) return RsnOutsideLadder;
    return RsnNone;
  endfunction

  function automatic crl_reason_e lot_check(int instrument, logic [31:0] quantity, logic [31:0] aux,
                                            bit with_aux);
    longint lot = instruments[instrument].lot;
    if (longint'(quantity) % lot != 0) return RsnLotSize;
    if (longint'(quantity) / lot > instruments[instrument].max_lots) return RsnQtyLimit;
    if (with_aux && longint'(aux) % lot != 0) return RsnLotSize;
    return RsnNone;
  endfunction

  function automatic logic [TickW-1:0] band_of(int instrument);
    if (!Cfg.EnPriceBand) return '0;
    if (instruments[instrument].band > 16'((1 << TickW) - 1)) return '1;
    return TickW'(instruments[instrument].band);
  endfunction

  // Auction messages carry the ladder geometry for the uncross price
  function automatic void ladder_of(int instrument, ref crl_book_msg_t book);
    book.base_price = instruments[instrument].base;
    book.tick_size  = instruments[instrument].tick;
  endfunction

  function automatic int held_count(int instrument);
    return held.exists(instrument) ? held[instrument].size() : 0;
  endfunction

  function automatic int held_total();
    int total = 0;
    foreach (held[instrument]) total += held[instrument].size();
    return total;
  endfunction

  function automatic held_t take_held(int instrument);
    int    pick = $urandom_range(0, held[instrument].size() - 1);
    held_t order = held[instrument][pick];
    held[instrument].delete(pick);
    return order;
  endfunction

  function automatic crl_result_t plan_beat(crl_res_kind_e kind, int instrument, int order_id,
                                            crl_pool_op_e pool_op);
    crl_result_t result;
    result            = '0;
    result.kind       = kind;
    result.instrument = InstW'(instrument);
    result.order_id   = OrderIdW'(order_id);
    result.pool_op    = pool_op;
    return result;
  endfunction

  // Results of a book message. Only the instrument and the slot returns
  // matter to the front: a new order takes a slot and either rests or frees
  // it, fills free the slots of the resting orders that they fill in full,
  // and cancels free the slots of what they cancel.
  function automatic void plan_book(int index, crl_book_msg_t book, int session);
    crl_result_t beats    [$];
    crl_result_t beat;
    int          instrument = int'(book.instrument);
    held_t       order;
    if (!held.exists(instrument)) held[instrument] = {};

    case (book.kind)
      BkNew: begin
        while (held_count(instrument) != 0 && $urandom_range(0, 99) < fill_percent) begin
          order = take_held(instrument);
          beat = plan_beat(ResFill, instrument, book.order_id, PoolNone);
          beat.contra_id = OrderIdW'(order.id);
          beat.free_contra = 1'b1;
          beats.push_back(beat);
        end
        if ($urandom_range(0, 99) < rest_percent && held_total() < Cfg.NumOrders - 1) begin
          beats.push_back(plan_beat(ResPlace, instrument, book.order_id, PoolLink));
          held[instrument].push_back('{int'(book.order_id), session});
        end else begin
          beat = plan_beat(ResCancel, instrument, book.order_id, PoolFree);
          if (held_count(instrument) != 0 && $urandom_range(0, 99) < fill_percent) begin
            order = take_held(instrument);
            beat.kind = ResFill;
            beat.contra_id = OrderIdW'(order.id);
            beat.free_contra = 1'b1;
          end
          beats.push_back(beat);
        end
      end
      BkCancel, BkModify: begin
        beat = plan_beat(ResNone, instrument, book.order_id, PoolNone);
        if (held_count(instrument) != 0 && $urandom_range(0, 99) < cancel_percent) begin
          order = take_held(instrument);
          beat.kind = ResCancel;
          beat.order_id = OrderIdW'(order.id);
          beat.pool_op = PoolUnlinkFree;
          if (book.kind == BkModify && held_count(instrument) != 0 &&
              $urandom_range(0, 1) == 0) begin
            order = take_held(instrument);
            beat.kind = ResFill;
            beat.contra_id = OrderIdW'(order.id);
            beat.free_contra = 1'b1;
          end
        end
        beats.push_back(beat);
      end
      BkMassInstrument: begin
        while (held_count(instrument) != 0) begin
          order = held[instrument].pop_front();
          beats.push_back(plan_beat(ResCancel, instrument, order.id, PoolUnlinkFree));
        end
        beats.push_back(plan_beat(ResMassDone, instrument, 0, PoolNone));
      end
      BkMassSession: begin
        foreach (held[row]) begin
          for (int position = held[row].size() - 1; position >= 0; position--) begin
            if (held[row][position].session == session) begin
              beats.push_back(plan_beat(ResCancel, row, held[row][position].id, PoolUnlinkFree));
              held[row].delete(position);
            end
          end
        end
        beats.push_back(plan_beat(ResMassDone, 0, 0, PoolNone));
      end
      default: begin
        beats.push_back(plan_beat(ResState, instrument, 0, PoolNone));
      end
    endcase

    foreach (beats[position]) beats[position].flags.last = position == beats.size() - 1;
    beat_plan[index] = beats;
  endfunction

  function automatic void predict(ref expect_t entry);
    crl_frame_t        frame = entry.msg.frame;
    crl_body_new_t     order = crl_body_new_t'(frame.body);
    crl_body_modify_t  modify = crl_body_modify_t'(frame.body);
    crl_body_inst_t    define = crl_body_inst_t'(frame.body);
    crl_body_session_t session_body = crl_body_session_t'(frame.body);
    crl_body_state_t   state_body = crl_body_state_t'(frame.body);
    crl_body_ref_t     ref_body = crl_body_ref_t'(frame.body);
    crl_body_global_t  global_body = crl_body_global_t'(frame.body);
    int                instrument = int'(frame.body[15:0]);
    int                session = int'(frame.header.session);
    crl_reason_e       reason = RsnNone;
    bit                admin = 1'b0;
    int                tick = 0;
    session_t          owner;
    crl_book_msg_t     book;

    owner = sessions.exists(session) ? sessions[session] : '{0, 0, 0};
    book = '0;
    book.rob_index = entry.msg.rob_index;
    book.gseq = entry.msg.gseq;
    book.session = SessionW'(session);
    book.instrument = InstW'(instrument);
    book.timestamp = frame.timestamp;
    entry.is_book = 1'b1;

    case (frame.header.msg_type)
      MsgNewOrder: begin
        bit market = order.ord_type == OrdMarket;
        bit with_aux = order.ord_type == OrdIceberg || order.ord_type == OrdMinQty;
        if (!instrument_ok(instrument)) reason = RsnBadInstrument;
        else if (!accept_orders) reason = RsnMarketClosed;
        else if (!owner.permissions[PermTrade] ||
                 (market && !owner.permissions[PermMarket]) ||
                 (order.ord_type == OrdIceberg && !owner.permissions[PermIceberg]) ||
                 (order.tif == TifFok && !owner.permissions[PermFok]))
          reason = RsnPermission;
        else if (order.ord_type > OrdMinQty || order.tif > TifFok || order.stp_mode > StpDecrement ||
                 order.quantity == 0 ||
                 (with_aux && (order.aux_qty == 0 || order.aux_qty > order.quantity)) ||
                 (order.post_only && (market || order.tif != TifDay)))
          reason = RsnBadField;
        else if ((order.ord_type == OrdIceberg && !feature(
                "iceberg"
            )) || (order.stp_mode != StpNone && !feature(
                "stp"
            )))
          reason = RsnUnsupported;
        else begin
          if (!market) reason = price_check(instrument, order.price, tick);
          if (reason == RsnNone)
            reason = lot_check(instrument, order.quantity, order.aux_qty, with_aux);
          if (reason == RsnNone && !market) begin
            longint magnitude = longint'($signed(order.price));
            if (magnitude < 0) magnitude = -magnitude;
            if (magnitude * longint'(order.quantity) > longint'(owner.limit)) reason = RsnNotional;
          end
        end
        book.kind = BkNew;
        book.stp_mode = crl_stp_e'(order.stp_mode);
        book.side = crl_side_e'(order.side);
        book.ord_type = crl_ord_type_e'(order.ord_type);
        book.tif = (market && order.tif == TifDay) ? TifIoc : crl_tif_e'(order.tif);
        book.post_only = order.post_only;
        book.price = order.price;
        book.quantity = order.quantity;
        book.aux_qty = order.aux_qty;
        book.tick = market ? ((order.side == SideBuy) ? TickW'(Cfg.NumTicks - 1) : '0) :
            TickW'(tick);
        book.stp_group = owner.group;
        if (reason == RsnNone) begin
          book.band_ticks = band_of(instrument);
          if (force_pool_empty) begin
            reason = RsnPoolEmpty;
          end else begin
            if (unlimited_slots) model_ids.push_back(SlotBase + next_slot++);
            book.order_id = model_ids.pop_front();
          end
        end
      end
      MsgCancel, MsgModify: begin
        if (!instrument_ok(instrument)) reason = RsnBadInstrument;
        else if (frame.header.msg_type == MsgModify) begin
          if (modify.quantity == 0) reason = RsnBadField;
          else reason = price_check(instrument, modify.price, tick);
          if (reason == RsnNone) reason = lot_check(instrument, modify.quantity, 0, 1'b0);
        end
        book.kind = (frame.header.msg_type == MsgCancel) ? BkCancel : BkModify;
        book.order_id = modify.order_id;
        if (frame.header.msg_type == MsgModify) begin
          book.price = modify.price;
          book.quantity = modify.quantity;
          book.tick = TickW'(tick);
          book.stp_group = owner.group;
          if (reason == RsnNone) book.band_ticks = band_of(instrument);
        end
      end
      MsgMassCancel: begin
        book.barrier = 1'b1;
        book.aux_qty = (frame.header.session_seq == 0) ? RsnDisconnect : RsnMassCancel;
        if (instrument == 16'hFFFF) begin
          book.kind = BkMassSession;
          book.instrument = '0;
        end else begin
          book.kind = BkMassInstrument;
          if (!instrument_ok(instrument)) reason = RsnBadInstrument;
        end
      end
      MsgAdminMassCancel: begin
        book.kind = BkMassInstrument;
        book.barrier = 1'b1;
        book.aux_qty = RsnMassCancel;
        book.quantity = 1;
        if (!instrument_ok(instrument)) reason = RsnBadInstrument;
      end
      MsgTradingState: begin
        book.kind  = BkState;
        book.state = crl_trade_state_e'(state_body.state);
        if (!instrument_ok(instrument)) reason = RsnBadInstrument;
        else if (state_body.state > StateHalted) reason = RsnBadField;
        else if (state_body.state == StateCall && !feature("auction")) reason = RsnUnsupported;
        if (instrument_ok(instrument)) ladder_of(instrument, book);
      end
      MsgRefPrice: begin
        book.kind  = BkRefPrice;
        book.price = ref_body.price;
        if (!instrument_ok(instrument)) reason = RsnBadInstrument;
        else reason = price_check(instrument, ref_body.price, tick);
        book.tick = TickW'(tick);
      end
      MsgIndicative: begin
        book.kind = BkIndicative;
        if (!instrument_ok(instrument)) reason = RsnBadInstrument;
        else if (!feature("auction")) reason = RsnUnsupported;
        if (instrument_ok(instrument)) ladder_of(instrument, book);
      end
      MsgInstDefine: begin
        admin = 1'b1;
        if (instrument >= Cfg.NumInstruments) reason = RsnBadInstrument;
        else if (define.enable && (define.tick_size == 0 || define.lot_size == 0))
          reason = RsnBadField;
        else if (held_count(instrument) != 0) reason = RsnBookNotEmpty;
        else begin
          instruments[instrument] = '{
              define.enable,
              define.base_price,
              define.tick_size,
              define.lot_size,
              define.band_ticks,
              define.max_lots
          };
        end
      end
      MsgSessionDefine: begin
        admin = 1'b1;
        if (session_body.session >= Cfg.NumSessions) reason = RsnBadField;
        else begin
          sessions[int'(session_body.session)] = '{
              session_body.permissions,
              session_body.stp_group,
              session_body.notional_limit
          };
        end
      end
      MsgGlobal: begin
        admin = 1'b1;
        accept_orders = global_body.accept_orders;
      end
      MsgSessionDown: begin
        admin = 1'b1;
      end
      default: begin
        reason = RsnMalformed;
      end
    endcase


    entry.rob = '0;
    entry.rob.rob_index = entry.msg.rob_index;
    entry.rob.gseq = entry.msg.gseq;
    entry.rob.frame = frame;
    entry.book = book;
    entry.pool_empty = reason == RsnPoolEmpty;
    if (reason != RsnNone || admin) begin
      entry.is_book = 1'b0;
      entry.rob.complete = 1'b1;
      entry.rob.result.kind = (reason != RsnNone) ? ResReject : ResAdminAck;
      entry.rob.result.reason = reason;
      entry.rob.result.flags.last = 1'b1;
      entry.rob.result.order_session = SessionW'(session);
      if (frame.header.msg_type != MsgSessionDefine && frame.header.msg_type != MsgGlobal &&
          frame.header.msg_type != MsgSessionDown) begin
        entry.rob.result.instrument = InstW'(instrument);
      end
      if (frame.header.msg_type == MsgCancel || frame.header.msg_type == MsgModify) begin
        entry.rob.result.order_id = modify.order_id;
      end
      beat_plan[int'(entry.msg.gseq)-1] = '{entry.rob.result};
    end else begin
      plan_book(int'(entry.msg.gseq) - 1, book, session);
    end
    if (!reasons_seen.exists(reason)) reasons_seen[reason] = 0;
    reasons_seen[reason]++;
  endfunction

  // --------------------------------------------------------------------------
  // Message builders
  // --------------------------------------------------------------------------

  crl_frame_t pending      [$];
  int         pending_delay[$];

  function automatic crl_frame_t frame_of(crl_msg_type_e msg_type, int session, logic [127:0] body);
    crl_frame_t frame;
    frame.header.msg_type = msg_type;
    frame.header.flags = 8'($urandom_range(0, 255));
    frame.header.session = 16'(session);
    frame.header.session_seq = ($urandom_range(0, 9) == 0) ? '0 : $urandom();
    frame.timestamp = {$urandom(), $urandom()};
    frame.body = body;
    return frame;
  endfunction

  function automatic void send(crl_frame_t frame, int delay = -1);
    pending.push_back(frame);
    pending_delay.push_back(delay);
  endfunction

  function automatic void send_order(int session, int instrument, crl_side_e side,
                                     crl_ord_type_e ord_type, crl_tif_e tif, logic [31:0] price,
                                     logic [31:0] quantity, logic [31:0] aux = 0, bit post_only = 0,
                                     crl_stp_e stp = StpNone, int delay = -1);
    crl_body_new_t body;
    body = '0;
    body.instrument = 16'(instrument);
    body.side = side;
    body.ord_type = ord_type;
    body.tif = tif;
    body.post_only = post_only;
    body.stp_mode = stp;
    body.price = price;
    body.quantity = quantity;
    body.aux_qty = aux;
    send(frame_of(MsgNewOrder, session, body), delay);
  endfunction

  function automatic void define_instrument(int instrument, bit enable, int base, int tick, int lot,
                                            int band, int max_lots);
    crl_body_inst_t body;
    body = '0;
    body.instrument = 16'(instrument);
    body.enable = enable;
    body.channel = 8'(instrument);
    body.base_price = 32'(base);
    body.tick_size = 16'(tick);
    body.lot_size = 16'(lot);
    body.band_ticks = 16'(band);
    body.max_lots = 16'(max_lots);
    send(frame_of(MsgInstDefine, 0, body));
  endfunction

  function automatic void define_session(int session, logic [7:0] permissions, int group,
                                         logic [47:0] limit);
    crl_body_session_t body;
    body = '0;
    body.session = 16'(session);
    body.enable = 1'b1;
    body.permissions = permissions;
    body.stp_group = 16'(group);
    body.notional_limit = limit;
    send(frame_of(MsgSessionDefine, 0, body));
  endfunction

  function automatic void set_global(bit accept);
    crl_body_global_t body;
    body = '0;
    body.accept_orders = accept;
    send(frame_of(MsgGlobal, 0, body));
  endfunction

  function automatic void send_simple(crl_msg_type_e msg_type, int session, int instrument,
                                      logic [31:0] word1 = 0, logic [31:0] word2 = 0,
                                      logic [31:0] word3 = 0);
    logic [127:0] body;
    body = {word3, word2, word1, 16'd0, 16'(instrument)};
    send(frame_of(msg_type, session, body));
  endfunction

  function automatic void send_state(int instrument, int state);
    crl_body_state_t body;
    body = '0;
    body.instrument = 16'(instrument);
    body.state = 3'(state);
    send(frame_of(MsgTradingState, 0, body));
  endfunction

  // Instruments 0 to 4 get different grids, 5 stays undefined. The sessions
  // come first, so the first barrier after reset is one that starts no
  // divider and must not wait for one.
  function automatic void setup();
    define_session(0, 8'h0F, 0, 48'hFFFF_FFFF_FFFF);
    define_session(1, 8'h01, 7, 48'd100_000);
    define_session(2, 8'h0B, 9, 48'd5_000_000);
    define_session(3, 8'h07, 0, 48'd0);
    define_instrument(0, 1, 0, 1, 1, 10, 60000);
    define_instrument(1, 1, -1000, 5, 10, 20, 50);
    define_instrument(2, 1, 100000, 25, 100, 0, 1000);
    define_instrument(3, 1, 7, 3, 7, 3000, 9);
    define_instrument(4, 1, -2147483000, 65535, 3, 5, 65535);
    define_instrument(6, 0, 0, 0, 0, 0, 0);
  endfunction

  function automatic logic [31:0] random_price(int instrument);
    inst_t grid;
    int    pick = $urandom_range(0, 9);
    if (!instruments.exists(instrument) || !instruments[instrument].defined) return $urandom();
    grid = instruments[instrument];
    if (pick == 0) return $urandom();
    if (pick == 1) return grid.base - grid.tick * $urandom_range(1, 3);
    if (pick == 2) return grid.base + grid.tick * $urandom_range(0, 80) + $urandom_range(1, 2);
    if (pick == 3) return grid.base + grid.tick * (Cfg.NumTicks + int'($urandom_range(0, 4)) - 2);
    return grid.base + grid.tick * $urandom_range(0, Cfg.NumTicks - 1);
  endfunction

  function automatic logic [31:0] random_quantity(int instrument);
    int lot = 1;
    int pick = $urandom_range(0, 9);
    if (instruments.exists(instrument) && instruments[instrument].defined) begin
      lot = instruments[instrument].lot;
    end
    if (pick == 0) return $urandom_range(0, 3);
    if (pick == 1) return lot * $urandom_range(1, 100) + 1;
    if (pick == 2) return $urandom();
    return lot * $urandom_range(1, 60);
  endfunction

  function automatic void random_message();
    int pick = $urandom_range(0, 99);
    int instrument = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 40) : $urandom_range(0, 6);
    int session = $urandom_range(0, 5);
    if (pick < 55) begin
      crl_ord_type_e ord_type = crl_ord_type_e'(($urandom_range(
          0, 19
      ) == 0) ? $urandom_range(
          4, 7
      ) : $urandom_range(
          0, 3
      ));
      logic [31:0] quantity = random_quantity(instrument);
      logic [31:0] aux = ($urandom_range(
          0, 1
      )) ? quantity / ($urandom_range(
          1, 4
      )) : random_quantity(
          instrument
      );
      send_order(session, instrument, crl_side_e'($urandom_range(0, 1)), ord_type,
                 crl_tif_e'(($urandom_range(0, 9) == 0) ? 3 : $urandom_range(0, 2)), random_price(
                 instrument), quantity, aux, $urandom_range(0, 5) == 0, crl_stp_e'(($urandom_range(
                 0, 4) == 0) ? $urandom_range(1, 7) : 0));
    end else if (pick < 63) begin
      send_simple(MsgCancel, session, instrument, $urandom());
    end else if (pick < 73) begin
      send_simple(MsgModify, session, instrument, $urandom(), random_price(instrument),
                  random_quantity(instrument));
    end else if (pick < 77) begin
      send_simple(MsgMassCancel, session, ($urandom_range(0, 1)) ? 16'hFFFF : instrument);
    end else if (pick < 81) begin
      send_state(instrument, $urandom_range(0, 6));
    end else if (pick < 85) begin
      send_simple(MsgRefPrice, 0, instrument, random_price(instrument));
    end else if (pick < 87) begin
      send_simple(MsgIndicative, 0, instrument);
    end else if (pick < 89) begin
      send_simple(MsgAdminMassCancel, 0, ($urandom_range(0, 4) == 0) ? 16'hFFFF : instrument);
    end else if (pick < 91) begin
      define_instrument($urandom_range(0, 9), $urandom_range(0, 5) != 0, $urandom_range(0, 2000
                        ) - 1000, $urandom_range(0, 40), $urandom_range(0, 20), $urandom_range(
                        0, 3000), $urandom_range(1, 200));
    end else if (pick < 93) begin
      define_session($urandom_range(0, 20), 8'($urandom()), $urandom_range(0, 3),
                     48'($urandom_range(0, 2_000_000)));
    end else if (pick < 95) begin
      set_global($urandom_range(0, 3) != 0);
    end else if (pick < 96) begin
      send_simple(crl_msg_type_e'($urandom_range(0, 1) ? 8'h30 : 8'h05), session, instrument);
    end else begin
      send_order(session, 0, SideBuy, OrdLimit, TifDay, $urandom_range(0, 400), $urandom_range(1, 50
                 ));
    end
  endfunction

  // verilator lint_on WIDTHTRUNC
  // verilator lint_on WIDTHEXPAND

  // --------------------------------------------------------------------------
  // Sequencer, reorder buffer, allocator and dispatcher models
  // --------------------------------------------------------------------------

  int next_rob_index = 0;
  int book_ready_percent = 85;
  int retire_percent = 85;
  int credit_limit = Cfg.MaxInFlight;
  int beat_index = 0;

  always @(posedge clk) begin
    int index;
    if (rst_n) begin
      // Release: the sequencer model holds a message until it is taken
      if (in_valid && in_ready) begin
        released++;
      end

      // Reorder buffer writes, in sequence order
      if (rob_valid) begin
        index = int'(rob_entry.gseq) - 1;
        if (index != written) begin
          fail($sformatf("reorder buffer write of gseq %0d, expected %0d", index + 1, written + 1));
        end else begin
          if (rob_entry !== expected[index].rob) begin
            fail($sformatf(
                 "gseq %0d entry differs: type %0h got complete %0d kind %0d reason %0h, expected complete %0d kind %0d reason %0h",
                 index + 1,
                 rob_entry.frame.header.msg_type,
                 rob_entry.complete,
                 rob_entry.result.kind,
                 rob_entry.result.reason,
                 expected[index].rob.complete,
                 expected[index].rob.result.kind,
                 expected[index].rob.result.reason
                 ));
          end
          if (rob_entry.complete && rob_entry.result.reason == RsnPoolEmpty) begin
            pool_empty_seen++;
            if (retired != index)
              fail($sformatf("gseq %0d rejected for the pool away from the head", index + 1));
          end
          if (rob_entry.frame.header.msg_type == MsgInstDefine &&
              expected[index].rob.result.reason inside {RsnNone, RsnBookNotEmpty}) begin
            if (expected[index].rob.result.reason == RsnBookNotEmpty) book_not_empty_seen++;
            if (retired != index)
              fail($sformatf("gseq %0d definition left the front away from the head", index + 1));
          end
          if (rob_entry.frame.header.msg_type == MsgSessionDown && rob_entry.complete &&
              rob_entry.result.kind == ResAdminAck) begin
            session_down_seen++;
          end
          if (events.front_reject !== (rob_entry.complete && rob_entry.result.kind == ResReject)) begin
            fail($sformatf("gseq %0d reject event wrong", index + 1));
          end
          expected[index].written  = 1'b1;
          expected[index].complete = rob_entry.complete;
          expected[index].done_at  = rob_entry.complete ? cycle + $urandom_range(0, 3) : -1;
          written++;
        end
      end

      // Book messages
      if (book_valid && book_ready) begin
        index = int'(book_msg.gseq) - 1;
        if (index < 0 || index >= written || !expected[index].is_book) begin
          fail($sformatf("unexpected book message gseq %0d", index + 1));
        end else begin
          if (book_msg !== expected[index].book) begin
            fail($sformatf(
                 "gseq %0d book message differs: kind %0d tick %0d id %0h band %0d, expected kind %0d tick %0d id %0h band %0d",
                 index + 1,
                 book_msg.kind,
                 book_msg.tick,
                 book_msg.order_id,
                 book_msg.band_ticks,
                 expected[index].book.kind,
                 expected[index].book.tick,
                 expected[index].book.order_id,
                 expected[index].book.band_ticks
                 ));
          end
          expected[index].done_at = cycle + ((expected[index].book_delay >= 0) ?
              expected[index].book_delay : $urandom_range(book_delay_min, book_delay_max));
          books_seen++;
        end
      end

      // Slot taken in the cycle a slot of the same or another instrument
      // returns, and returns while a definition waits in the front
      if (retire_valid && written < int'(expected.size()) &&
          (retire.result.pool_op inside {PoolFree, PoolUnlinkFree} ||
           retire.result.free_contra)) begin
        if (alloc_pop) begin
          if (int'(retire.result.instrument) == int'(expected[written].book.instrument))
            same_row_overlaps++;
          else two_row_overlaps++;
        end
        if (expected[written].msg.frame.header.msg_type == MsgInstDefine &&
            expected[written].rob.result.reason inside {RsnNone, RsnBookNotEmpty}) begin
          returns_before_definition++;
        end
      end

      // Allocator: pops in sequence order
      if (alloc_pop) begin
        if (alloc_ids.size() == 0) fail("pop from an empty allocator");
        else void'(alloc_ids.pop_front());
      end
      if (unlimited_slots && alloc_ids.size() < 4) begin
        alloc_ids.push_back(SlotBase + alloc_next);
        alloc_next++;
      end

      // Retire the head once it is done, one result beat per cycle at most
      retire_valid <= 1'b0;
      if (retired < written && expected[retired].done_at >= 0 &&
          expected[retired].done_at <= cycle && $urandom_range(0, 99) < retire_percent) begin
        crl_result_t beat;
        bit          first_beat;
        bit          last_beat;
        beat       = beat_plan[retired][beat_index];
        first_beat = beat_index == 0;
        last_beat  = beat_index == beat_plan[retired].size() - 1;
        retire_valid <= 1'b1;
        retire <= {32'd0, expected[retired].msg.gseq, expected[retired].msg.frame, beat, first_beat,
                   last_beat};
        if (last_beat) begin
          beat_plan.delete(retired);
          retired++;
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end
    end

    book_ready <= $urandom_range(0, 99) < book_ready_percent;
    alloc_valid <= alloc_ids.size() != 0;
    alloc_id <= (alloc_ids.size() != 0) ? OrderIdW'(alloc_ids[0]) : '0;
    rob_head <= RobW'((retired < int'(expected.size())) ? int'(expected[retired].msg.rob_index) :
                      next_rob_index);
  end

  // --------------------------------------------------------------------------
  // Config barrier hold
  // --------------------------------------------------------------------------

  // A config barrier holds the next release until it has retired, and an
  // instrument definition also until both reciprocals are written, one
  // divider step per quotient bit. A release held past these bounds means
  // that the front has stopped, so the run ends there.
  localparam int unsigned HoldCycles = 4;
  localparam int unsigned DivideCycles = 32;

  bit              holding = 1'b0;
  bit              hold_retired = 1'b0;
  bit              hold_divides = 1'b0;
  longint unsigned hold_gseq = 0;
  int              hold_retire_cycle = 0;
  int              hold_limit = 0;

  always @(posedge clk) begin
    crl_msg_type_e msg_type;
    if (rst_n) begin
      msg_type = crl_msg_type_e'(in_msg.frame.header.msg_type);
      if (in_valid && in_ready) begin
        if (holding && !hold_retired) begin
          fail($sformatf("gseq %0d released before the barrier gseq %0d retired", in_msg.gseq,
                         hold_gseq));
        end
        holding      = msg_type inside {MsgInstDefine, MsgSessionDefine, MsgGlobal};
        hold_retired = 1'b0;
        hold_divides = msg_type == MsgInstDefine;
        hold_gseq    = in_msg.gseq;
      end else if (holding && hold_retired && in_valid && cycle > hold_limit) begin
        $fatal(1, "tb_crl_risk: cycle %0d: gseq %0d held %0d cycles after barrier gseq %0d retired",
               cycle, in_msg.gseq, cycle - hold_retire_cycle, hold_gseq);
      end

      if (holding && !hold_retired && retire_valid && retire.gseq == hold_gseq) begin
        hold_retired      = 1'b1;
        hold_retire_cycle = cycle;
        hold_limit        = cycle + HoldCycles + (hold_divides ? DivideCycles : 0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Release driver
  // --------------------------------------------------------------------------

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    void'($urandom(seed));

    in_valid = 1'b0;
    in_msg = '0;
    book_ready = 1'b1;
    retire_valid = 1'b0;
    retire = '0;
    rob_head = '0;
    alloc_valid = 1'b0;
    alloc_id = '0;
    dyn_read = 1'b0;
    dyn_read_index = '0;
    dyn_write = 1'b0;
    dyn_write_index = '0;
    dyn_write_data = '0;

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done && instrument_init_done);
    @(negedge clk);

    setup();
    case (test_name)
      "pool": begin
        unlimited_slots = 1'b0;
        alloc_ids.delete();
        book_delay_min = 40;
        book_delay_max = 60;
        feed_all();
        // Two slots for four orders: the last two wait for the head, then fail
        alloc_ids.push_back(SlotBase + 11);
        alloc_ids.push_back(SlotBase + 12);
        model_ids.push_back(SlotBase + 11);
        model_ids.push_back(SlotBase + 12);
        send_order(0, 0, SideBuy, OrdLimit, TifDay, 20, 5);
        send_order(0, 0, SideSell, OrdLimit, TifDay, 21, 5);
        feed_all();
        force_pool_empty = 1'b1;
        send_order(0, 0, SideBuy, OrdLimit, TifDay, 22, 5);
        send_order(0, 0, SideBuy, OrdLimit, TifIoc, 23, 5);
        feed_all();
        force_pool_empty = 1'b0;
        send_simple(MsgCancel, 0, 0, 32'h1234);
        feed_all();
        drain();
        if (pool_empty_seen != 2)
          fail($sformatf("%0d pool-empty rejects, expected 2", pool_empty_seen));
        // A slot that returns while the order waits behind an older message
        model_ids.push_back(SlotBase + 21);
        send_simple(MsgCancel, 0, 0, 32'h99);
        send_order(0, 0, SideBuy, OrdLimit, TifDay, 24, 5);
        feed_all();
        repeat (20) @(negedge clk);
        alloc_ids.push_back(SlotBase + 21);
        drain();
        // A slot that returns just after the order has become the head
        model_ids.push_back(SlotBase + 31);
        send_simple(MsgCancel, 0, 0, 32'h77);
        send_order(0, 0, SideSell, OrdLimit, TifDay, 25, 5);
        feed_all();
        while (retired < int'(expected.size()) - 1) @(negedge clk);
        repeat (5) @(negedge clk);
        alloc_ids.push_back(SlotBase + 31);
        drain();
      end
      "barrier": begin
        // Each definition must be seen by the message right behind it
        feed_all();
        drain();
        book_delay_min = 0;
        book_delay_max = 2;
        send_order(0, 5, SideBuy, OrdLimit, TifDay, 10, 1);
        define_instrument(5, 1, 0, 2, 1, 0, 100);
        send_order(0, 5, SideBuy, OrdLimit, TifDay, 10, 1);
        send_order(0, 5, SideBuy, OrdLimit, TifDay, 11, 1);
        define_session(4, 8'h00, 0, 0);
        send_order(4, 0, SideBuy, OrdLimit, TifDay, 10, 1);
        define_session(4, 8'h01, 3, 48'd1000);
        send_order(4, 0, SideBuy, OrdLimit, TifDay, 10, 1);
        send_order(4, 0, SideBuy, OrdLimit, TifDay, 10, 101);
        set_global(1'b0);
        send_order(0, 0, SideBuy, OrdLimit, TifDay, 10, 1);
        set_global(1'b1);
        send_order(0, 0, SideBuy, OrdLimit, TifDay, 10, 1);
        define_instrument(5, 0, 0, 2, 1, 0, 100);
        send_order(0, 5, SideBuy, OrdLimit, TifDay, 10, 1);
        feed_all();
        drain();
      end
      "dyn_reset": test_dyn_reset();
      "session_down": test_session_down();
      default: begin
        for (int index = 0; index < 3000; index++) begin
          random_message();
          if (index % 50 == 0) begin
            feed_all();
          end
        end
        feed_all();
        drain();
        directed_reasons();
        feed_all();
        drain();
        directed_definitions();
        reset_mid_traffic();
      end
    endcase

    check_reasons();
    if (errors == 0) begin
      $display("tb_crl_risk: %s, %0d messages, %0d book messages", test_name,
               written_before_reset + written, books_seen);
      $display("tb_crl_risk: %0d definitions rejected for held slots, %0d and %0d slots taken %s",
               book_not_empty_seen, same_row_overlaps, two_row_overlaps,
               "as one of the same and of another instrument returned");
      $display("TEST PASSED");
    end else begin
      $error("tb_crl_risk: %0d errors", errors);
    end
    $finish;
  end

  // Every queued frame is released, predicted in sequence order
  task automatic feed_all();
    while (pending.size() != 0) begin
      expect_t entry;
      crl_frame_t frame;
      int delay;
      frame = pending.pop_front();
      delay = pending_delay.pop_front();
      while (released - retired >= credit_limit) @(negedge clk);
      entry.msg.gseq = 64'(expected.size() + 1);
      entry.msg.rob_index = RobW'(next_rob_index);
      entry.msg.frame = frame;
      entry.book_delay = delay;
      entry.written = 1'b0;
      entry.done_at = -1;
      next_rob_index = (next_rob_index + 1) % Cfg.MaxInFlight;
      predict(entry);
      expected.push_back(entry);
      // Inputs change at the falling edge. in_ready depends on state only, so
      // its value there is the one the next rising edge sees.
      in_valid = 1'b1;
      in_msg   = entry.msg;
      forever begin
        bit taken = in_ready;
        @(negedge clk);
        if (taken) break;
      end
      in_valid = 1'b0;
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
  endtask

  task automatic drain();
    int limit;
    limit = cycle + 20000;
    while (retired < int'(expected.size()) && cycle < limit) @(negedge clk);
    if (retired < int'(expected.size())) fail("messages stuck in the front");
    repeat (4) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Dynamic table
  // --------------------------------------------------------------------------

  function automatic crl_inst_dyn_t trading_row(int instrument, int serial);
    crl_inst_dyn_t row;
    row              = '0;
    row.state        = StateContinuous;
    row.ref_valid    = 1'b1;
    row.ref_tick     = TickW'(instrument + serial);
    row.ref_price    = PriceW'(1000 * instrument + serial);
    row.last_price   = PriceW'(2000 * instrument + serial);
    row.book_changed = 1'b1;
    return row;
  endfunction

  task automatic book_write(int instrument, crl_inst_dyn_t row);
    dyn_write       = 1'b1;
    dyn_write_index = InstW'(instrument);
    dyn_write_data  = row;
    @(negedge clk);
    dyn_write = 1'b0;
  endtask

  task automatic book_read(int instrument, output crl_inst_dyn_t row);
    dyn_read       = 1'b1;
    dyn_read_index = InstW'(instrument);
    @(negedge clk);
    dyn_read = 1'b0;
    row      = dyn_read_data;
  endtask

  task automatic expect_row(int instrument, crl_inst_dyn_t wanted);
    crl_inst_dyn_t row;
    book_read(instrument, row);
    if (row !== wanted) begin
      fail($sformatf("dynamic row %0d is %0h, expected %0h", instrument, row, wanted));
    end
  endtask

  // A redefinition returns the instrument to closed with no reference price.
  // The book writes another instrument in the cycle the definition retires
  // and in the next one, so the reset must wait for a free write port.
  task automatic test_dyn_reset();
    crl_inst_dyn_t row;
    feed_all();
    drain();

    // Trading rows written by the book
    book_write(1, trading_row(1, 0));
    book_write(2, trading_row(2, 0));
    expect_row(1, trading_row(1, 0));
    expect_row(2, trading_row(2, 0));

    // Redefinition of instrument 1 against book writes to instrument 2
    define_instrument(1, 1, -1000, 5, 10, 20, 50);
    feed_all();
    while (!(retire_valid && retire.frame.header.msg_type == MsgInstDefine)) @(negedge clk);
    dyn_write       = 1'b1;
    dyn_write_index = InstW'(2);
    dyn_write_data  = trading_row(2, 1);
    @(negedge clk);
    dyn_write_data = trading_row(2, 2);
    @(negedge clk);
    dyn_write = 1'b0;
    drain();
    while (inst_busy) @(negedge clk);

    // Defined row reset, the other row keeps the last book write
    book_read(1, row);
    if (row.state !== StateClosed || row.ref_valid !== 1'b0) begin
      fail($sformatf(
           "redefined instrument 1 has state %0d and reference valid %0b", row.state, row.ref_valid
           ));
    end
    expect_row(2, trading_row(2, 2));
  endtask

  // A session-down without cancel-on-disconnect is acknowledged in the front
  // and never reaches the book
  task automatic test_session_down();
    int sent_downs = 0;
    feed_all();
    drain();

    // Alone, then between orders of its own session
    send_simple(MsgSessionDown, 1, 0);
    send_order(1, 0, SideBuy, OrdLimit, TifDay, 30, 5);
    send_simple(MsgSessionDown, 1, 0);
    send_order(1, 0, SideSell, OrdLimit, TifDay, 31, 5);
    send_simple(MsgSessionDown, 2, 0);
    sent_downs += 3;
    feed_all();
    drain();

    // Back to back, while the book is slow
    book_delay_min = 30;
    book_delay_max = 50;
    for (int index = 0; index < 8; index++) begin
      send_order(index % 4, 0, SideBuy, OrdLimit, TifDay, 40 + index, 5);
      send_simple(MsgSessionDown, index % 4, 0);
      send_simple(MsgSessionDown, 5, 0);
      sent_downs += 2;
    end
    feed_all();
    drain();

    // Mixed into random traffic
    book_delay_min = 0;
    book_delay_max = 20;
    for (int index = 0; index < 600; index++) begin
      if ($urandom_range(0, 9) == 0) begin
        send_simple(MsgSessionDown, $urandom_range(0, 5), 0);
        sent_downs++;
      end else begin
        random_message();
      end
      if (index % 40 == 0) feed_all();
    end
    feed_all();
    drain();

    if (session_down_seen != sent_downs) begin
      fail($sformatf(
           "%0d session-down acknowledgements, expected %0d", session_down_seen, sent_downs));
    end
  endtask

  // One directed case per front reason
  task automatic directed_reasons();
    set_global(1'b1);
    define_instrument(1, 1, -1000, 5, 10, 20, 50);
    define_session(0, 8'h0F, 0, 48'hFFFF_FFFF_FFFF);
    define_session(1, 8'h01, 7, 48'd100_000);
    send_order(0, 9, SideBuy, OrdLimit, TifDay, 0, 10);  // bad instrument
    send_order(1, 1, SideBuy, OrdMarket, TifIoc, 0, 10);  // permission
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -990, 0);  // bad field
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -997, 10);  // off tick
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -1005, 10);  // outside
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -1000 + 5 * Cfg.NumTicks, 10);  // outside
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -990, 15);  // lot size
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -990, 510);  // quantity limit
    send_order(0, 1, SideBuy, OrdIceberg, TifDay, -990, 100, 15);  // lot size of aux
    send_order(1, 1, SideBuy, OrdLimit, TifDay, -1000 + 5 * 60, 500);  // notional
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -990, 10, 0, 0, StpDecrement);  // unsupported
    send_state(1, int'(StateCall));
    send_simple(MsgIndicative, 0, 1);
    send_simple(MsgRefPrice, 0, 1, -1001);
    send_simple(crl_msg_type_e'(8'h05), 0, 1);
    set_global(1'b0);
    send_order(0, 1, SideBuy, OrdLimit, TifDay, -990, 10);  // market closed
    set_global(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // Definitions against orders that hold slots
  // --------------------------------------------------------------------------

  // Empties the book of an instrument in the model and defines it again
  task automatic fresh_instrument(int instrument, int base, int tick, int lot, int band,
                                  int max_lots);
    feed_all();
    drain();
    if (instrument_ok(instrument)) send_simple(MsgAdminMassCancel, 0, instrument);
    define_instrument(instrument, 1, base, tick, lot, band, max_lots);
    feed_all();
    drain();
    if (held_count(instrument) != 0 || !instrument_ok(instrument)) begin
      fail($sformatf("instrument %0d not empty and defined in the model", instrument));
    end
  endtask

  int definitions_from = 0;

  // Counts the definitions since the last call, as the model decided them
  task automatic expect_definitions(string label, int accepted, int rejected);
    int accepted_seen = 0;
    int rejected_seen = 0;
    feed_all();
    drain();
    foreach (expected[index]) begin
      if (expected[index].msg.frame.header.msg_type == MsgInstDefine &&
          index >= definitions_from) begin
        if (expected[index].rob.result.kind == ResAdminAck) accepted_seen++;
        if (expected[index].rob.result.reason == RsnBookNotEmpty) rejected_seen++;
      end
    end
    if (accepted_seen != accepted || rejected_seen != rejected) begin
      fail($sformatf("%s: %0d definitions passed and %0d rejected in the model, %0d and %0d wanted",
                     label, accepted_seen, rejected_seen, accepted, rejected));
    end
    definitions_from = expected.size();
  endtask

  task automatic directed_definitions();
    int order_id;
    int returns_from;
    set_global(1'b1);
    define_session(0, 8'h0F, 0, 48'hFFFF_FFFF_FFFF);
    fresh_instrument(0, 0, 1, 1, 10, 60000);
    fresh_instrument(1, -1000, 5, 10, 20, 50);
    fresh_instrument(3, 7, 3, 7, 3000, 9);
    fresh_instrument(4, -2147483000, 65535, 3, 5, 65535);
    definitions_from = expected.size();
    book_delay_min = 0;
    book_delay_max = 2;
    fill_percent   = 0;
    cancel_percent = 100;

    // Without orders, then with two resting, then as each is cancelled
    rest_percent = 100;
    define_instrument(3, 1, 7, 3, 7, 3000, 9);
    send_order(0, 3, SideBuy, OrdLimit, TifDay, 37, 7);
    send_order(0, 3, SideSell, OrdLimit, TifDay, 67, 14);
    define_instrument(3, 1, 7, 3, 7, 3000, 9);
    define_instrument(3, 0, 0, 0, 0, 0, 0);
    send_simple(MsgCancel, 0, 3, 32'h11);
    define_instrument(3, 1, 7, 3, 7, 3000, 9);
    send_simple(MsgCancel, 0, 3, 32'h12);
    define_instrument(3, 0, 0, 0, 0, 0, 0);
    define_instrument(3, 1, 7, 3, 7, 3000, 9);
    expect_definitions("resting orders", 3, 3);

    // Orders that free their own slots, one instrument and then two
    rest_percent   = 0;
    retire_percent = 100;
    book_delay_max = 1;
    for (int index = 0; index < 60; index++) begin
      send_order(0, 0, crl_side_e'(index % 2), OrdLimit, TifIoc, 10 + index % 50, 5);
    end
    define_instrument(0, 1, 0, 1, 1, 10, 60000);
    expect_definitions("one instrument", 1, 0);
    rest_percent = 20;
    for (int index = 0; index < 80; index++) begin
      if (index % 2 == 0) send_order(0, 0, SideBuy, OrdLimit, TifIoc, 10 + index % 50, 5);
      else send_order(0, 1, SideSell, OrdLimit, TifDay, -1000 + 5 * (index % 50), 10);
    end
    rest_percent = 0;
    define_instrument(0, 1, 0, 1, 1, 10, 60000);
    define_instrument(1, 1, -1000, 5, 10, 20, 50);
    feed_all();
    expect_definitions("two instruments", 1 + (held_count(1) == 0), held_count(1) != 0);
    if (same_row_overlaps == 0) fail("no slot taken in the cycle one of its own row returned");
    if (two_row_overlaps == 0) fail("no slot taken in the cycle one of another row returned");
    fresh_instrument(1, -1000, 5, 10, 20, 50);
    definitions_from = expected.size();

    // The last returns still in flight when the definition arrives
    rest_percent   = 100;
    retire_percent = 85;
    for (int index = 0; index < 4; index++) begin
      send_order(0, 4, SideBuy, OrdLimit, TifDay, -2147483000 + 65535 * index, 3);
    end
    feed_all();
    drain();
    book_delay_min = 8;
    book_delay_max = 12;
    returns_from   = returns_before_definition;
    send_simple(MsgAdminMassCancel, 0, 4);
    define_instrument(4, 1, -2147483000, 65535, 3, 5, 65535);
    expect_definitions("mass cancel in flight", 1, 0);
    if (returns_before_definition - returns_from != 4) begin
      fail("definition not waiting while the four slots returned");
    end
    for (int index = 0; index < 3; index++) begin
      send_order(0, 4, SideSell, OrdLimit, TifDay, -2147483000 + 65535 * index, 6);
    end
    feed_all();
    drain();
    book_delay_min = 0;
    book_delay_max = 0;
    returns_from   = returns_before_definition;
    for (int index = 0; index < 2; index++) begin
      order_id = 32'h40 + index;
      send_simple(MsgCancel, 0, 4, order_id, 0, 0);
    end
    define_instrument(4, 1, -2147483000, 65535, 3, 5, 65535);
    send_simple(MsgCancel, 0, 4, 32'h42);
    define_instrument(4, 0, 0, 0, 0, 0, 0);
    expect_definitions("cancels in flight", 1, 1);
    if (returns_before_definition == returns_from) begin
      fail("no slot returned while a definition waited");
    end

    rest_percent   = 50;
    fill_percent   = 30;
    cancel_percent = 50;
    book_delay_min = 0;
    book_delay_max = 20;
  endtask

  // The count tables keep their rows through a reset, so only the walk
  // empties them
  task automatic reset_mid_traffic();
    fresh_instrument(0, 0, 1, 1, 10, 60000);
    fresh_instrument(2, 100000, 25, 100, 0, 1000);
    rest_percent   = 100;
    book_delay_min = 20;
    book_delay_max = 60;
    for (int index = 0; index < 24; index++) begin
      if (index % 2 == 0) send_order(0, 0, SideBuy, OrdLimit, TifDay, 10 + index, 5);
      else send_order(0, 2, SideSell, OrdLimit, TifDay, 100000 + 25 * index, 100);
    end
    feed_all();
    repeat (6) @(negedge clk);
    if (held_count(0) == 0 || held_count(2) == 0) fail("no orders rest before the reset");

    // Reset with messages in flight and one offered
    in_valid = 1'b1;
    in_msg.frame.header.msg_type = MsgNewOrder;
    rst_n = 1'b0;
    clear_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_valid = 1'b0;

    // Offered from the first cycle after the reset, accepted after the walk
    rest_percent = 100;
    book_delay_min = 0;
    book_delay_max = 20;
    definitions_from = 0;
    define_instrument(0, 1, 0, 1, 1, 10, 60000);
    define_instrument(2, 1, 100000, 25, 100, 0, 1000);
    feed_all();
    if (!init_done) fail("message accepted during the walk");
    while (!instrument_init_done) @(negedge clk);
    setup();
    send_order(0, 0, SideBuy, OrdLimit, TifDay, 10, 5);
    define_instrument(0, 1, 0, 1, 1, 10, 60000);
    define_instrument(2, 1, 100000, 25, 100, 0, 1000);
    expect_definitions("after reset", 9, 1);
    rest_percent   = 50;
  endtask

  function automatic void clear_model();
    expected.delete();
    beat_plan.delete();
    held.delete();
    pending.delete();
    pending_delay.delete();
    instruments.delete();
    sessions.delete();
    model_ids.delete();
    alloc_ids.delete();
    written_before_reset += written;
    accept_orders  = 1'b1;
    alloc_next     = next_slot;
    released       = 0;
    written        = 0;
    retired        = 0;
    beat_index     = 0;
    next_rob_index = 0;
    holding        = 1'b0;
    hold_retired   = 1'b0;
    retire_valid   = 1'b0;
  endfunction

  // Nothing is taken while the front is in reset or walking
  always @(posedge clk) begin
    if (!init_done && in_ready) fail("release taken before the walk ended");
  end

  task automatic check_reasons();
    crl_reason_e wanted[$];
    if (test_name != "random") return;
    wanted = '{
        RsnBadInstrument,
        RsnOffTick,
        RsnOutsideLadder,
        RsnLotSize,
        RsnQtyLimit,
        RsnNotional,
        RsnPermission,
        RsnBadField,
        RsnMarketClosed,
        RsnMalformed
    };
    if (!Features) wanted.push_back(RsnUnsupported);
    wanted.push_back(RsnBookNotEmpty);
    foreach (wanted[index]) begin
      if (!reasons_seen.exists(int'(wanted[index]))) begin
        fail($sformatf("reason %0h never produced", wanted[index]));
      end
    end
  endtask

endmodule
