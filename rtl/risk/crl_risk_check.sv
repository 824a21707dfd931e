// ============================================================================
// crl_risk_check.sv
// Fixed-latency message checks of the front pipeline
// ============================================================================

module crl_risk_check #(
    parameter crl_pkg::crl_cfg_t Cfg = crl_pkg::CfgDefault
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  in_valid_i,
    input crl_pkg::crl_seq_msg_t in_msg_i,
    input logic                  accept_orders_i,

    // Session table
    output logic                          session_read_o,
    output logic [ crl_pkg::SessionW-1:0] session_index_o,
    input  logic [                   7:0] session_permissions_i,
    input  logic [   crl_pkg::GroupW-1:0] session_group_i,
    input  logic [crl_pkg::NotionalW-1:0] session_limit_i,

    // Instrument static table
    output logic                                           inst_read_o,
    output logic                      [crl_pkg::InstW-1:0] inst_index_o,
    input  crl_pkg::crl_inst_static_t                      inst_data_i,

    output logic                                       out_valid_o,
    output crl_pkg::crl_reason_e                       out_reason_o,
    output logic                 [ crl_pkg::TickW-1:0] out_tick_o,
    output logic                 [ crl_pkg::TickW-1:0] out_band_o,
    output logic                 [crl_pkg::GroupW-1:0] out_group_o,
    output logic                 [crl_pkg::PriceW-1:0] out_base_price_o,
    output logic                 [               15:0] out_tick_size_o
);

  import crl_pkg::*;

  localparam int unsigned Stages = 10;
  localparam int unsigned MulStart = 3;
  localparam int unsigned MulBack = MulStart + MulLatency;
  localparam int unsigned BackLatency = 3;
  localparam int unsigned MulEnd = MulBack + BackLatency;
  localparam int unsigned Checks = 3;
  localparam int unsigned TableLatency = 2;
  localparam logic [TickW-1:0] LastTick = TickW'(Cfg.NumTicks - 1);
  localparam logic [TickW-1:0] MaxBand = '1;

  typedef struct packed {
    // message class
    logic                 unknown;
    logic                 is_new;
    logic                 needs_range;
    logic                 needs_defined;
    logic                 needs_price;
    logic                 needs_lot;
    logic                 needs_aux;
    logic                 needs_notional;
    logic                 is_market;
    logic                 side;
    logic                 in_range;
    // fields
    logic [31:0]          price;
    logic [31:0]          quantity;
    logic [31:0]          aux;
    logic [31:0]          magnitude;
    // session and field checks
    logic                 field_bad;
    logic                 unsupported;
    logic                 permission_bad;
    logic [GroupW-1:0]    group;
    logic [NotionalW-1:0] limit;
    // instrument
    logic                 inst_bad;
    logic                 closed;
    logic                 negative;
    logic [31:0]          offset;
    logic [PriceW-1:0]    base_price;
    logic                 tick_one;
    logic                 lot_one;
    logic [15:0]          tick_size;
    logic [15:0]          lot_size;
    logic [31:0]          tick_recip;
    logic [31:0]          lot_recip;
    logic [15:0]          max_lots;
    logic [TickW-1:0]     band;
    // products
    logic                 notional_bad;
    logic [31:0]          ticks;
    logic [31:0]          lots;
    logic [31:0]          aux_lots;
  } check_t;

  // --------------------------------------------------------------------------
  // Stage 0: decode and table reads
  // --------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL  // overlapping body views, each reads its own fields
  crl_header_t             header;
  crl_body_new_t           new_body;
  crl_body_modify_t        modify_body;
  crl_body_ref_t           ref_body;
  crl_body_mass_t          mass_body;
  // verilator lint_on UNUSEDSIGNAL
  logic             [15:0] instrument;
  logic                    instrument_in_range;
  check_t                  decoded;

  assign header              = in_msg_i.frame.header;
  assign new_body            = crl_body_new_t'(in_msg_i.frame.body);
  assign modify_body         = crl_body_modify_t'(in_msg_i.frame.body);
  assign ref_body            = crl_body_ref_t'(in_msg_i.frame.body);
  assign mass_body           = crl_body_mass_t'(in_msg_i.frame.body);

  // Every body that names an instrument holds it in bits 15:0
  assign instrument          = mass_body.instrument;
  assign instrument_in_range = 32'(instrument) < Cfg.NumInstruments;

  always_comb begin
    decoded          = '0;
    decoded.in_range = instrument_in_range;
    decoded.side     = new_body.side;

    unique case (header.msg_type)
      MsgNewOrder: begin
        decoded.is_new = 1'b1;
        decoded.needs_range = 1'b1;
        decoded.needs_defined = 1'b1;
        decoded.is_market = new_body.ord_type == OrdMarket;
        decoded.needs_price = new_body.ord_type != OrdMarket;
        decoded.needs_lot = 1'b1;
        decoded.needs_aux = (new_body.ord_type == OrdIceberg) | (new_body.ord_type == OrdMinQty);
        decoded.needs_notional = new_body.ord_type != OrdMarket;
        decoded.price = new_body.price;
        decoded.quantity = new_body.quantity;
        decoded.aux = new_body.aux_qty;
      end
      MsgCancel, MsgTradingState, MsgIndicative, MsgAdminMassCancel: begin
        decoded.needs_range   = 1'b1;
        decoded.needs_defined = 1'b1;
      end
      MsgModify: begin
        decoded.needs_range   = 1'b1;
        decoded.needs_defined = 1'b1;
        decoded.needs_price   = 1'b1;
        decoded.needs_lot     = 1'b1;
        decoded.price         = modify_body.price;
        decoded.quantity      = modify_body.quantity;
      end
      MsgMassCancel: begin
        decoded.needs_range   = instrument != AllInstruments;
        decoded.needs_defined = instrument != AllInstruments;
      end
      MsgInstDefine: begin
        decoded.needs_range = 1'b1;
      end
      MsgRefPrice: begin
        decoded.needs_range   = 1'b1;
        decoded.needs_defined = 1'b1;
        decoded.needs_price   = 1'b1;
        decoded.price         = ref_body.price;
      end
      MsgSessionDefine, MsgGlobal, MsgSessionDown: begin
      end
      default: begin
        decoded.unknown = 1'b1;
      end
    endcase
  end

  assign session_read_o = in_valid_i;
  assign session_index_o = (32'(header.session) < Cfg.NumSessions) ? SessionW'(header.session) : '0;
  assign inst_read_o = in_valid_i;
  assign inst_index_o = instrument_in_range ? InstW'(instrument) : '0;

  // --------------------------------------------------------------------------
  // Check pipeline
  // --------------------------------------------------------------------------

  logic   [Stages:1] valid_q;
  check_t [Stages:1] stage_q;
  logic   [   127:0] body_q;
  logic   [     7:0] msg_type_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], in_valid_i};
    end
  end

  // Stage 1: field checks and session permissions
  // verilator lint_off UNUSEDSIGNAL  // overlapping body views, each reads its own fields
  crl_body_new_t     body_new;
  crl_body_inst_t    body_inst;
  crl_body_state_t   body_state;
  crl_body_session_t body_session;
  // verilator lint_on UNUSEDSIGNAL
  logic              new_field_bad;
  logic              new_unsupported;
  logic              new_permission_bad;
  check_t            checked;

  assign body_new = crl_body_new_t'(body_q);
  assign body_inst = crl_body_inst_t'(body_q);
  assign body_state = crl_body_state_t'(body_q);
  assign body_session = crl_body_session_t'(body_q);

  assign new_field_bad = (body_new.ord_type > OrdMinQty) | (body_new.tif > TifFok) |
      (body_new.stp_mode > StpDecrement) | (stage_q[1].quantity == '0) |
      (stage_q[1].needs_aux & ((stage_q[1].aux == '0) | (stage_q[1].aux > stage_q[1].quantity))) |
      (body_new.post_only & ((body_new.ord_type == OrdMarket) | (body_new.tif != TifDay)));

  assign new_unsupported = ((body_new.ord_type == OrdIceberg) & !Cfg.EnIceberg) |
      ((body_new.stp_mode != StpNone) & !Cfg.EnStp);

  assign new_permission_bad = !session_permissions_i[PermTrade] |
      ((body_new.ord_type == OrdMarket) & !session_permissions_i[PermMarket]) |
      ((body_new.ord_type == OrdIceberg) & !session_permissions_i[PermIceberg]) |
      ((body_new.tif == TifFok) & !session_permissions_i[PermFok]);

  always_comb begin
    checked           = stage_q[1];
    checked.group     = session_group_i;
    checked.limit     = session_limit_i;
    checked.magnitude = stage_q[1].price[31] ? -stage_q[1].price : stage_q[1].price;
    unique case (msg_type_q)
      MsgNewOrder: begin
        checked.field_bad      = new_field_bad;
        checked.unsupported    = new_unsupported;
        checked.permission_bad = new_permission_bad;
      end
      MsgModify: begin
        checked.field_bad = stage_q[1].quantity == '0;
      end
      MsgInstDefine: begin
        checked.field_bad = body_inst.enable &
            ((body_inst.tick_size == '0) | (body_inst.lot_size == '0));
      end
      MsgTradingState: begin
        checked.field_bad   = body_state.state > StateHalted;
        checked.unsupported = (body_state.state == StateCall) & !Cfg.EnAuction;
      end
      MsgSessionDefine: begin
        checked.field_bad = 32'(body_session.session) >= Cfg.NumSessions;
      end
      MsgIndicative: begin
        checked.unsupported = !Cfg.EnAuction;
      end
      default: begin
      end
    endcase
  end

  // Stage 2: instrument row

  // The row arrives late in the cycle, so the offset subtraction is split at
  // bit 16. Stage 2 forms the low half and both high halves, and stage 3
  // picks the high half by the borrow of the low one.
  localparam int unsigned LowBits = 16;
  localparam int unsigned HighBits = 33 - LowBits;

  check_t                located;
  logic   [        32:0] price_wide;
  logic   [        32:0] base_wide;
  logic   [   LowBits:0] low_difference;
  logic   [HighBits-1:0] high_difference;
  logic   [HighBits-1:0] high_borrowed;

  assign price_wide      = {stage_q[2].price[31], stage_q[2].price};
  assign base_wide       = {inst_data_i.base_price[31], inst_data_i.base_price};
  assign low_difference  = {1'b0, price_wide[LowBits-1:0]} - {1'b0, base_wide[LowBits-1:0]};
  assign high_difference = price_wide[32:LowBits] - base_wide[32:LowBits];
  assign high_borrowed   = price_wide[32:LowBits] + ~base_wide[32:LowBits];

  always_comb begin
    located = stage_q[2];
    located.inst_bad   = (stage_q[2].needs_range & !stage_q[2].in_range) |
        (stage_q[2].needs_defined & !inst_data_i.valid);
    located.closed = !accept_orders_i;
    {located.negative, located.offset} = {high_difference, low_difference[LowBits-1:0]};
    located.base_price = inst_data_i.base_price;
    located.tick_one = inst_data_i.tick_size == 16'd1;
    located.lot_one = inst_data_i.lot_size == 16'd1;
    located.tick_size = inst_data_i.tick_size;
    located.lot_size = inst_data_i.lot_size;
    located.tick_recip = inst_data_i.tick_recip;
    located.lot_recip = inst_data_i.lot_recip;
    located.max_lots = inst_data_i.max_lots;
    if (!Cfg.EnPriceBand) begin
      located.band = '0;
    end else if (inst_data_i.band_ticks > 16'(MaxBand)) begin
      located.band = MaxBand;
    end else begin
      located.band = TickW'(inst_data_i.band_ticks);
    end
  end

  // --------------------------------------------------------------------------
  // Reciprocal, notional and multiply-back products
  // --------------------------------------------------------------------------

  logic          tick_product_valid;
  logic          lot_product_valid;
  logic          aux_product_valid;
  logic          notional_product_valid;
  // verilator lint_off UNUSEDSIGNAL  // stage taps and products read in part
  check_t        start;
  check_t        back;
  logic   [63:0] tick_product;
  logic   [63:0] lot_product;
  logic   [63:0] aux_product;
  // verilator lint_on UNUSEDSIGNAL
  logic   [63:0] notional_product;
  check_t        divided;

  // Stage 3: offset joined
  logic                low_borrow_q;
  logic [HighBits-1:0] high_borrowed_q;

  always_ff @(posedge clk_i) begin
    low_borrow_q    <= low_difference[LowBits];
    high_borrowed_q <= high_borrowed;
  end

  always_comb begin
    start = stage_q[MulStart];
    if (low_borrow_q) begin
      {start.negative, start.offset[31:LowBits]} = high_borrowed_q;
    end
  end

  assign back = stage_q[MulBack];

  crl_mul32 u_tick_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[MulStart]),
      .a_i        (start.offset),
      .b_i        (start.tick_recip),
      .out_valid_o(tick_product_valid),
      .product_o  (tick_product)
  );

  crl_mul32 u_lot_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[MulStart]),
      .a_i        (start.quantity),
      .b_i        (start.lot_recip),
      .out_valid_o(lot_product_valid),
      .product_o  (lot_product)
  );

  crl_mul32 u_aux_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[MulStart]),
      .a_i        (start.aux),
      .b_i        (start.lot_recip),
      .out_valid_o(aux_product_valid),
      .product_o  (aux_product)
  );

  crl_mul32 u_notional_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (valid_q[MulStart]),
      .a_i        (start.magnitude),
      .b_i        (start.quantity),
      .out_valid_o(notional_product_valid),
      .product_o  (notional_product)
  );

  // A unit size has a reciprocal of 2^32, which does not fit, so the
  // dividend is taken as the quotient directly.
  always_comb begin
    divided = back;
    divided.ticks = back.tick_one ? back.offset : tick_product[63:32];
    divided.lots = back.lot_one ? back.quantity : lot_product[63:32];
    divided.aux_lots = back.lot_one ? back.aux : aux_product[63:32];
    divided.notional_bad = (notional_product[63:NotionalW] != '0) |
        (notional_product[NotionalW-1:0] > back.limit);
  end

  // --------------------------------------------------------------------------
  // Multiply-back checks
  // --------------------------------------------------------------------------

  // Sizes are 16 bits, so each multiply-back is a 32x16 product summed from
  // 16x8 slices in two stages, one fewer than crl_mul32 takes. The third
  // stage compares the sum with the dividend.
  logic [Checks-1:0][31:0]             back_quotient;
  logic [Checks-1:0][15:0]             back_size;
  logic [Checks-1:0][31:0]             back_dividend;
  logic [Checks-1:0][ 1:0][ 1:0][23:0] slice_q;
  logic [Checks-1:0][ 1:0][31:0]       partial_q;
  logic [Checks-1:0]                   exact_q;

  assign back_quotient = {divided.aux_lots, divided.lots, divided.ticks};
  assign back_size = {divided.lot_size, divided.lot_size, divided.tick_size};
  assign back_dividend = {
    stage_q[MulEnd-1].aux, stage_q[MulEnd-1].quantity, stage_q[MulEnd-1].offset
  };

  always_ff @(posedge clk_i) begin
    for (int check = 0; check < Checks; check++) begin
      for (int half = 0; half < 2; half++) begin
        for (int part = 0; part < 2; part++) begin
          slice_q[check][half][part] <=
              back_quotient[check][half*16+:16] * back_size[check][part*8+:8];
        end
        partial_q[check][half] <= 32'(slice_q[check][half][0]) + {slice_q[check][half][1], 8'd0};
      end
      exact_q[check] <= 48'(partial_q[check][0]) + {partial_q[check][1], 16'd0} ==
          48'(back_dividend[check]);
    end
  end

  // --------------------------------------------------------------------------
  // Stage registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    stage_q[1] <= decoded;
    body_q     <= in_msg_i.frame.body;
    msg_type_q <= header.msg_type;
    stage_q[2] <= checked;
    stage_q[3] <= located;
    for (int stage = 4; stage <= Stages; stage++) begin
      if (stage == MulStart + 1) begin
        stage_q[stage] <= start;
      end else if (stage == MulBack + 1) begin
        stage_q[stage] <= divided;
      end else begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reason
  // --------------------------------------------------------------------------

  // verilator lint_off UNUSEDSIGNAL  // stage tap read in part
  check_t      last;
  // verilator lint_on UNUSEDSIGNAL
  logic        off_tick;
  logic        beyond_ladder;
  logic        lot_bad;
  logic        aux_bad;
  logic        lots_over;
  crl_reason_e reason;

  assign last          = stage_q[MulEnd];
  assign off_tick      = !exact_q[0];
  assign beyond_ladder = last.ticks >= Cfg.NumTicks;
  assign lot_bad       = !exact_q[1];
  assign aux_bad       = !exact_q[2];
  assign lots_over     = last.lots > {16'd0, last.max_lots};

  // First failure wins, in the order of the new-order checks
  always_comb begin
    if (last.unknown) begin
      reason = RsnMalformed;
    end else if (last.inst_bad) begin
      reason = RsnBadInstrument;
    end else if (last.is_new && last.closed) begin
      reason = RsnMarketClosed;
    end else if (last.permission_bad) begin
      reason = RsnPermission;
    end else if (last.field_bad) begin
      reason = RsnBadField;
    end else if (last.unsupported) begin
      reason = RsnUnsupported;
    end else if (last.needs_price && last.negative) begin
      reason = RsnOutsideLadder;
    end else if (last.needs_price && off_tick) begin
      reason = RsnOffTick;
    end else if (last.needs_price && beyond_ladder) begin
      reason = RsnOutsideLadder;
    end else if (last.needs_lot && lot_bad) begin
      reason = RsnLotSize;
    end else if (last.needs_lot && lots_over) begin
      reason = RsnQtyLimit;
    end else if (last.needs_aux && aux_bad) begin
      reason = RsnLotSize;
    end else if (last.needs_notional && last.notional_bad) begin
      reason = RsnNotional;
    end else begin
      reason = RsnNone;
    end
  end

  assign out_valid_o  = valid_q[Stages];
  assign out_reason_o = reason;
  assign out_band_o   = last.band;
  assign out_group_o  = last.group;

  // Ladder geometry for the uncross price in the book
  assign out_base_price_o = last.base_price;
  assign out_tick_size_o  = last.tick_size;

  always_comb begin
    if (last.needs_price) begin
      out_tick_o = TickW'(last.ticks);
    end else if (last.is_market) begin
      out_tick_o = (last.side == SideBuy) ? LastTick : '0;
    end else begin
      out_tick_o = '0;
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic unused_inputs;  // sequencing fields and the feed channel pass by this unit
  assign unused_inputs = ^{in_msg_i.gseq, in_msg_i.rob_index, inst_data_i.channel};
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (MulEnd == Stages)
    else $fatal(1, "crl_risk_check: the multiply-back result must land in the last stage");
    assert (MulStart == 3)
    else $fatal(1, "crl_risk_check: the offset halves are joined in stage 3");
    assert (TableLatency == InstStaticLatency)
    else $fatal(1, "crl_risk_check: the instrument row is expected in stage %0d", TableLatency);
  end

  a_products_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      {tick_product_valid, lot_product_valid, aux_product_valid, notional_product_valid} ==
      {4{valid_q[MulBack]}});

  a_exact_tick :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && reason == RsnNone && last.needs_price |->
      64'(last.ticks) * 64'(last.tick_size) == 64'(last.offset));
`endif

endmodule
