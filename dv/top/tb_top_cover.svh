// ============================================================================
// tb_top_cover.svh
// Test plan cover points and their directed tests
// ============================================================================

// Included at module scope of tb_top. The points sample the journal as the
// scoreboard reads it back, the ports of the engine, and three probes inside
// the sequencer and the journal writer.

// ----------------------------------------------------------------------------
// Outcome codes
// ----------------------------------------------------------------------------

// The outcome of a message is its reject reason or one of these codes, which
// lie above every reason code
localparam logic [7:0] OutFill = 8'hF0;
localparam logic [7:0] OutPartialRest = 8'hF1;
localparam logic [7:0] OutPartialCancel = 8'hF2;
localparam logic [7:0] OutRest = 8'hF3;
localparam logic [7:0] OutCancel = 8'hF4;
localparam logic [7:0] OutReduce = 8'hF5;
localparam logic [7:0] OutDone = 8'hF6;
localparam logic [7:0] OutDoneEmpty = 8'hF7;
localparam logic [7:0] OutAccepted = 8'hF8;
localparam logic [7:0] OutRedefined = 8'hF9;

typedef enum int {
  EvFokExactReserve,
  EvFokOneShort,
  EvSweepWindowEdge,
  EvHaltBetweenInFlight,
  EvPoolEmptyReject,
  EvIndicative,
  EvUncrossGap,
  EvUncrossReference,
  EvRingFull,
  EvWriteError,
  EvReadError,
  EvAwStall,
  EvWStall,
  EvArStall,
  EvBDelay,
  EvRDelay,
  EvFeedBackpressure,
  EvResetMidTraffic,
  EvApbFirstCycle,
  EvPortFirstCycle
} cover_event_e;

typedef enum int {
  SeqTie,
  SeqLate,
  SeqIdleBound
} cover_seq_e;

typedef enum int {
  StpOnAggressorIceberg,
  StpOnRestingIceberg,
  StpInSweep
} cover_stp_place_e;

// ----------------------------------------------------------------------------
// Covergroups
// ----------------------------------------------------------------------------

logic         [15:0] cover_kind_outcome;
logic         [ 1:0] cover_tif;
logic         [ 2:0] cover_ord_type;
logic         [ 2:0] cover_stp_mode;
cover_stp_place_e    cover_stp_place;
logic         [ 5:0] cover_transition;
logic         [ 7:0] cover_msg_kind;
logic         [ 2:0] cover_state;
cover_event_e        cover_event;
cover_seq_e          cover_seq;
int                  cover_skew;
int                  cover_port;

covergroup cg_message_outcome;
  kind_outcome: coverpoint cover_kind_outcome {
    bins new_fill = {{MsgNewOrder, OutFill}};
    bins new_partial_rest = {{MsgNewOrder, OutPartialRest}};
    bins new_partial_cancel = {{MsgNewOrder, OutPartialCancel}};
    bins new_rest = {{MsgNewOrder, OutRest}};
    bins new_cancel = {{MsgNewOrder, OutCancel}};
    bins new_self_trade_reduce = {{MsgNewOrder, OutReduce}};
    bins new_bad_instrument = {{MsgNewOrder, RsnBadInstrument}};
    bins new_off_tick = {{MsgNewOrder, RsnOffTick}};
    bins new_outside_ladder = {{MsgNewOrder, RsnOutsideLadder}};
    bins new_lot_size = {{MsgNewOrder, RsnLotSize}};
    bins new_qty_limit = {{MsgNewOrder, RsnQtyLimit}};
    bins new_notional = {{MsgNewOrder, RsnNotional}};
    bins new_permission = {{MsgNewOrder, RsnPermission}};
    bins new_bad_field = {{MsgNewOrder, RsnBadField}};
    bins new_pool_empty = {{MsgNewOrder, RsnPoolEmpty}};
    bins new_market_closed = {{MsgNewOrder, RsnMarketClosed}};
    bins new_state_forbids = {{MsgNewOrder, RsnStateForbids}};
    bins new_price_band = {{MsgNewOrder, RsnPriceBand}};
    bins new_fok_unfilled = {{MsgNewOrder, RsnFokUnfilled}};
    bins new_post_only_cross = {{MsgNewOrder, RsnPostOnlyCross}};
    bins new_min_qty_unmet = {{MsgNewOrder, RsnMinQtyUnmet}};
    bins new_unsupported = {{MsgNewOrder, RsnUnsupported}};
    bins cancel_done = {{MsgCancel, OutCancel}};
    bins cancel_unknown_order = {{MsgCancel, RsnUnknownOrder}};
    bins cancel_bad_instrument = {{MsgCancel, RsnBadInstrument}};
    bins modify_reduce = {{MsgModify, OutReduce}};
    bins modify_rest = {{MsgModify, OutRest}};
    bins modify_fill = {{MsgModify, OutFill}};
    bins modify_partial_rest = {{MsgModify, OutPartialRest}};
    bins modify_unknown_order = {{MsgModify, RsnUnknownOrder}};
    bins modify_bad_instrument = {{MsgModify, RsnBadInstrument}};
    bins modify_bad_field = {{MsgModify, RsnBadField}};
    bins modify_off_tick = {{MsgModify, RsnOffTick}};
    bins modify_outside_ladder = {{MsgModify, RsnOutsideLadder}};
    bins modify_lot_size = {{MsgModify, RsnLotSize}};
    bins modify_qty_limit = {{MsgModify, RsnQtyLimit}};
    bins modify_state_forbids = {{MsgModify, RsnStateForbids}};
    bins modify_price_band = {{MsgModify, RsnPriceBand}};
    bins modify_post_only_cross = {{MsgModify, RsnPostOnlyCross}};
    bins mass_done = {{MsgMassCancel, OutDone}};
    bins mass_done_empty = {{MsgMassCancel, OutDoneEmpty}};
    bins mass_bad_instrument = {{MsgMassCancel, RsnBadInstrument}};
    bins session_down = {{MsgSessionDown, OutAccepted}};
    bins inst_define = {{MsgInstDefine, OutAccepted}};
    bins inst_define_bad_instrument = {{MsgInstDefine, RsnBadInstrument}};
    bins inst_define_bad_field = {{MsgInstDefine, RsnBadField}};
    bins inst_define_book_not_empty = {{MsgInstDefine, RsnBookNotEmpty}};
    bins inst_redefine = {{MsgInstDefine, OutRedefined}};
    bins state_change = {{MsgTradingState, OutAccepted}};
    bins state_bad_field = {{MsgTradingState, RsnBadField}};
    bins state_unsupported = {{MsgTradingState, RsnUnsupported}};
    bins session_define = {{MsgSessionDefine, OutAccepted}};
    bins session_define_bad_field = {{MsgSessionDefine, RsnBadField}};
    bins ref_price = {{MsgRefPrice, OutAccepted}};
    bins indicative = {{MsgIndicative, OutAccepted}};
    bins indicative_unsupported = {{MsgIndicative, RsnUnsupported}};
    bins global = {{MsgGlobal, OutAccepted}};
    bins admin_mass_done = {{MsgAdminMassCancel, OutDone}};
    bins admin_mass_bad_instrument = {{MsgAdminMassCancel, RsnBadInstrument}};
  }
endgroup

covergroup cg_ingress_reject;
  reason: coverpoint cover_kind_outcome[7:0] {
    bins malformed = {RsnMalformed};
    bins session_disabled = {RsnSessionDisabled};
    bins wrong_port = {RsnWrongPort};
    bins sequence_gap = {RsnSeqGap};
    bins throttled = {RsnThrottled};
    bins time_backwards = {RsnTimeBackwards};
    bins future_timestamp = {RsnFutureTimestamp};
  }
endgroup

covergroup cg_order_type;
  tif: coverpoint cover_tif {
    bins day = {TifDay};
    bins ioc = {TifIoc};
    bins fok = {TifFok};
  }
  ord_type: coverpoint cover_ord_type {
    bins limit = {OrdLimit};
    bins market = {OrdMarket};
    bins iceberg = {OrdIceberg};
    bins min_qty = {OrdMinQty};
  }
  tif_x_type: cross tif, ord_type;
endgroup

covergroup cg_self_trade;
  mode: coverpoint cover_stp_mode {
    bins cancel_resting = {StpCancelResting};
    bins cancel_aggressor = {StpCancelAggressor};
    bins cancel_both = {StpCancelBoth};
    bins decrement = {StpDecrement};
  }
  place: coverpoint cover_stp_place {
    bins aggressor_iceberg = {StpOnAggressorIceberg};
    bins resting_iceberg = {StpOnRestingIceberg};
    bins in_sweep = {StpInSweep};
  }
  mode_x_place: cross mode, place;
endgroup

covergroup cg_trading_state;
  transition: coverpoint cover_transition {
    bins closed_pre_open = {{StateClosed, StatePreOpen}};
    bins closed_call = {{StateClosed, StateCall}};
    bins closed_continuous = {{StateClosed, StateContinuous}};
    bins closed_halted = {{StateClosed, StateHalted}};
    bins pre_open_closed = {{StatePreOpen, StateClosed}};
    bins pre_open_call = {{StatePreOpen, StateCall}};
    bins pre_open_continuous = {{StatePreOpen, StateContinuous}};
    bins pre_open_halted = {{StatePreOpen, StateHalted}};
    bins call_closed = {{StateCall, StateClosed}};
    bins call_pre_open = {{StateCall, StatePreOpen}};
    bins call_continuous = {{StateCall, StateContinuous}};
    bins call_halted = {{StateCall, StateHalted}};
    bins continuous_closed = {{StateContinuous, StateClosed}};
    bins continuous_pre_open = {{StateContinuous, StatePreOpen}};
    bins continuous_call = {{StateContinuous, StateCall}};
    bins continuous_halted = {{StateContinuous, StateHalted}};
    bins halted_closed = {{StateHalted, StateClosed}};
    bins halted_pre_open = {{StateHalted, StatePreOpen}};
    bins halted_call = {{StateHalted, StateCall}};
    bins halted_continuous = {{StateHalted, StateContinuous}};
  }
endgroup

covergroup cg_state_message;
  kind: coverpoint cover_msg_kind {
    bins new_order = {MsgNewOrder};
    bins cancel = {MsgCancel};
    bins modify = {MsgModify};
    bins mass_cancel = {MsgMassCancel};
  }
  state: coverpoint cover_state {
    bins closed = {StateClosed};
    bins pre_open = {StatePreOpen};
    bins call = {StateCall};
    bins continuous = {StateContinuous};
    bins halted = {StateHalted};
  }
  kind_x_state: cross kind, state;
endgroup

covergroup cg_event;
  event_kind: coverpoint cover_event {
    bins fok_exact_reserve = {EvFokExactReserve};
    bins fok_one_short = {EvFokOneShort};
    bins sweep_window_edge = {EvSweepWindowEdge};
    bins halt_between_in_flight = {EvHaltBetweenInFlight};
    bins pool_empty_reject = {EvPoolEmptyReject};
    bins indicative = {EvIndicative};
    bins uncross_gap = {EvUncrossGap};
    bins uncross_reference = {EvUncrossReference};
    bins ring_full = {EvRingFull};
    bins write_error = {EvWriteError};
    bins read_error = {EvReadError};
    bins aw_stall = {EvAwStall};
    bins w_stall = {EvWStall};
    bins ar_stall = {EvArStall};
    bins b_delay = {EvBDelay};
    bins r_delay = {EvRDelay};
    bins feed_backpressure = {EvFeedBackpressure};
    bins reset_mid_traffic = {EvResetMidTraffic};
    bins apb_first_cycle = {EvApbFirstCycle};
    bins port_first_cycle = {EvPortFirstCycle};
  }
endgroup

covergroup cg_sequencer;
  seq_event: coverpoint cover_seq {
    bins tie = {SeqTie};
    bins late = {SeqLate};
    bins idle_bound = {SeqIdleBound};
  }
  skew: coverpoint cover_skew {
    bins zero = {0};
    bins maximum = {10_000};
  }
  event_x_skew: cross seq_event, skew;
endgroup

covergroup cg_report_backpressure;
  port: coverpoint cover_port {bins port[] = {[0 : NumPorts - 1]};}
endgroup

cg_message_outcome     cover_message_outcome = new;
cg_ingress_reject      cover_ingress_reject = new;
cg_order_type          cover_order_type = new;
cg_self_trade          cover_self_trade = new;
cg_trading_state       cover_trading_state = new;
cg_state_message       cover_state_message = new;
cg_event               cover_events = new;
cg_sequencer           cover_sequencer = new;
cg_report_backpressure cover_report_backpressure = new;

function automatic void cover_hit(cover_event_e kind);
  cover_event = kind;
  cover_events.sample();
endfunction

// ----------------------------------------------------------------------------
// Journal messages
// ----------------------------------------------------------------------------

localparam int unsigned CoverSkewMax = 10_000;

typedef struct {
  bit          valid;
  int          best;
  longint      volume;
  bit          gap;
  bit          reference;
} cover_uncross_t;

logic                   release_valid_probe;
logic                   release_ready_probe;
int unsigned            cover_index;
crl_trade_state_e       cover_states       [Cfg.NumInstruments];
bit                     cover_defined      [Cfg.NumInstruments];
longint unsigned        cover_release      [longint unsigned];
cover_uncross_t         cover_auction      [Cfg.NumInstruments];
int                     cover_last_gseq    [Cfg.NumInstruments];
longint unsigned        cover_last_commit  [Cfg.NumInstruments];
longint                 cover_halt_gseq    [Cfg.NumInstruments];
longint unsigned        cover_halt_commit  [Cfg.NumInstruments];
bit                     cover_halt_pending [Cfg.NumInstruments];
logic            [63:0] cover_previous_stamp;
int                     cover_previous_port;

function automatic logic [3:0] result_kind(crl_jrn_result_t result);
  return result.tag[3:0];
endfunction

function automatic bit resting_flags(crl_jrn_result_t result);
  crl_res_flags_t flags;
  flags = crl_res_flags_t'(result.flags);
  return flags.was_resting;
endfunction

function automatic bit refill_flag(crl_jrn_result_t result);
  crl_res_flags_t flags;
  flags = crl_res_flags_t'(result.flags);
  return flags.refill;
endfunction

function automatic crl_trade_state_e state_of(tb_jrn_msg_t message);
  crl_body_state_t body;
  body = crl_body_state_t'(message.frame.body);
  return crl_trade_state_e'(body.state);
endfunction

function automatic bit front_reason(logic [7:0] reason);
  return reason >= 8'h10 && reason <= 8'h1B;
endfunction

function automatic int tick_of(int instrument, int price);
  tb_inst_def_t definition;
  definition = scoreboard.model.inst_def[instrument];
  if (definition.tick_size == 0) return -1;
  return (price - definition.base_price) / int'(definition.tick_size);
endfunction

function automatic bit is_iceberg(logic [31:0] order_id);
  int slot;
  slot = int'(order_id & ((32'd1 << id_slot_w(Cfg)) - 1));
  return slot < int'(Cfg.NumOrders) && scoreboard.model.orders[slot].peak != 0;
endfunction

// A cancelled aggressor leaves the resting order that stopped it at the head
// of the best level, where the model still holds it
function automatic bit resting_head_iceberg(int instrument, bit side);
  int best;
  int slots[$];
  best = scoreboard.model.best_tick(instrument, side);
  if (best < 0) return 1'b0;
  scoreboard.model.level_orders(instrument, side, best, slots);
  return slots.size() != 0 && scoreboard.model.orders[slots[0]].peak != 0;
endfunction

function automatic int skew_now();
  return int'(u_dut.u_engine.u_sequencer.settings_i.skew_ns);
endfunction

function automatic void cover_sequencer_event(cover_seq_e kind);
  cover_seq  = kind;
  cover_skew = skew_now();
  cover_sequencer.sample();
endfunction

// Uncross price, volume and how the price was chosen, on the model's book as
// it stands, with every tick that trades volume a candidate
function automatic cover_uncross_t uncross_shape(int instrument);
  cover_uncross_t shape;
  longint         buy_at     [];
  longint         sell_at    [];
  longint         buy_above  [];
  longint         imbalance;
  longint         sell_below;
  int             reference;
  int             slots      [$];
  int             ties;
  buy_at    = new[Cfg.NumTicks];
  sell_at   = new[Cfg.NumTicks];
  buy_above = new[Cfg.NumTicks + 1];
  for (int position = 0; position < int'(Cfg.NumTicks); position++) begin
    scoreboard.model.level_orders(instrument, SideBuy, position, slots);
    foreach (slots[i]) buy_at[position] += scoreboard.model.leaves(slots[i]);
    scoreboard.model.level_orders(instrument, SideSell, position, slots);
    foreach (slots[i]) sell_at[position] += scoreboard.model.leaves(slots[i]);
  end
  for (int position = int'(Cfg.NumTicks) - 1; position >= 0; position--)
    buy_above[position] = buy_above[position+1] + buy_at[position];
  reference    = scoreboard.model.ref_valid[instrument] ? scoreboard.model.ref_tick[instrument] : 0;
  shape        = '{default: 0};
  shape.best   = -1;
  ties         = 0;
  imbalance    = 0;
  sell_below   = 0;
  for (int position = 0; position < int'(Cfg.NumTicks); position++) begin
    longint volume;
    longint difference;
    sell_below += sell_at[position];
    volume     = (buy_above[position] < sell_below) ? buy_above[position] : sell_below;
    difference = (buy_above[position] > sell_below) ? buy_above[position] - sell_below :
                                                  sell_below - buy_above[position];
    if (volume == 0) continue;
    if (shape.best < 0 || volume > shape.volume ||
        (volume == shape.volume && difference < imbalance)) begin
      shape.best   = position;
      shape.volume = volume;
      imbalance    = difference;
      ties         = 1;
    end else if (volume == shape.volume && difference == imbalance) begin
      ties++;
      if ((position > reference ? position - reference : reference - position) <
          (shape.best > reference ? shape.best - reference : reference - shape.best))
        shape.best = position;
    end
  end
  shape.valid     = 1'b1;
  shape.gap       = shape.best >= 0 && buy_at[shape.best] == 0 && sell_at[shape.best] == 0;
  shape.reference = ties > 1;
  return shape;
endfunction

function automatic logic [7:0] message_outcome(tb_jrn_msg_t message);
  int fills;
  int places;
  int aggressor_cancels;
  int reductions;
  int done;
  fills             = 0;
  places            = 0;
  aggressor_cancels = 0;
  reductions        = 0;
  done              = -1;
  // Pre-scan steps can come ahead of the reject of an FOK or minimum quantity
  if (!(message.frame.header.msg_type inside {MsgMassCancel, MsgSessionDown, MsgAdminMassCancel}))
    foreach (message.results[i])
      if (result_kind(message.results[i]) == ResReject) return message.results[i].reason;
  if (message.results.size() != 0 && result_kind(message.results[0]) == ResReject)
    return message.results[0].reason;
  foreach (message.results[i]) begin
    crl_res_flags_t flags;
    flags = crl_res_flags_t'(message.results[i].flags);
    case (result_kind(message.results[i]))
      ResFill:     fills++;
      ResPlace:    places++;
      ResCancel:   if (!flags.was_resting) aggressor_cancels++;
      ResReduce:   reductions++;
      ResMassDone: done = int'(message.results[i].quantity);
      default:     ;
    endcase
  end
  case (message.frame.header.msg_type)
    MsgNewOrder, MsgModify: begin
      if (fills != 0 && places != 0) return OutPartialRest;
      if (fills != 0 && aggressor_cancels != 0) return OutPartialCancel;
      if (fills != 0) return OutFill;
      if (places != 0) return OutRest;
      if (aggressor_cancels != 0) return OutCancel;
      if (reductions != 0) return OutReduce;
      return OutAccepted;
    end
    MsgCancel: return OutCancel;
    default: begin
      if (done > 0) return OutDone;
      if (done == 0) return OutDoneEmpty;
      return OutAccepted;
    end
  endcase
endfunction

function automatic void cover_self_trade_of(tb_jrn_msg_t message);
  crl_body_new_t body;
  bit            filled_before;
  body          = crl_body_new_t'(message.frame.body);
  filled_before = 1'b0;
  if (body.stp_mode == StpNone) return;
  cover_stp_mode = body.stp_mode;
  foreach (message.results[i]) begin
    crl_jrn_result_t result;
    result = message.results[i];
    if (result_kind(result) == ResFill) filled_before = 1'b1;
    if (result.reason != RsnSelfTrade) continue;
    if (body.ord_type == OrdIceberg) begin
      cover_stp_place = StpOnAggressorIceberg;
      cover_self_trade.sample();
    end
    if (resting_flags(result) ? is_iceberg(result.order_id) :
                                resting_head_iceberg(int'(body.instrument), !body.side)) begin
      cover_stp_place = StpOnRestingIceberg;
      cover_self_trade.sample();
    end
    if (filled_before) begin
      cover_stp_place = StpInSweep;
      cover_self_trade.sample();
    end
  end
endfunction

function automatic void cover_new_order(tb_jrn_msg_t message, logic [7:0] outcome);
  crl_body_new_t body;
  int            instrument;
  int            fill_ticks [$];
  bit            refilled;
  longint        counted;
  body       = crl_body_new_t'(message.frame.body);
  instrument = int'(body.instrument);
  if (!front_reason(outcome)) begin
    cover_tif      = body.tif;
    cover_ord_type = body.ord_type;
    cover_order_type.sample();
  end
  if (outcome == RsnPoolEmpty) cover_hit(EvPoolEmptyReject);
  if (instrument >= int'(Cfg.NumInstruments) || front_reason(outcome)) return;

  refilled = 1'b0;
  counted  = -1;
  foreach (message.results[i]) begin
    crl_jrn_result_t result;
    result = message.results[i];
    if (result_kind(result) == ResFill) begin
      int position;
      position = tick_of(instrument, int'(result.price));
      if (fill_ticks.size() == 0 || fill_ticks[$] != position) fill_ticks.push_back(position);
      if (refill_flag(result)) refilled = 1'b1;
    end
    if (result_kind(result) == ResStep) counted = longint'(result.quantity);
  end

  // FOK across several levels with reserve, and one lot short of it
  if (body.tif == TifFok) begin
    if (outcome == OutFill && fill_ticks.size() > 1 && refilled) cover_hit(EvFokExactReserve);
    if (outcome == RsnFokUnfilled &&
        counted + longint'(scoreboard.model.inst_def[instrument].lot_size) ==
        longint'(body.quantity))
      cover_hit(EvFokOneShort);
  end

  // Sweep whose last fill is at the ladder edge and leaves a remainder
  if (fill_ticks.size() > 1 && (outcome == OutPartialRest || outcome == OutPartialCancel) &&
      (fill_ticks[$] == 0 || fill_ticks[$] == int'(Cfg.NumTicks) - 1))
    cover_hit(EvSweepWindowEdge);

  cover_self_trade_of(message);
endfunction

function automatic void cover_auction_of(tb_jrn_msg_t message, int instrument);
  foreach (message.results[i]) begin
    crl_jrn_result_t result;
    result = message.results[i];
    if (result_kind(result) == ResIndicative && result.quantity != 0) cover_hit(EvIndicative);
    if (result_kind(result) == ResUncross && result.quantity != 0 &&
        cover_auction[instrument].valid &&
        cover_auction[instrument].best == tick_of(instrument, int'(result.price)) &&
        cover_auction[instrument].volume == {result.order_id, result.quantity}) begin
      if (cover_auction[instrument].gap) cover_hit(EvUncrossGap);
      if (cover_auction[instrument].reference) cover_hit(EvUncrossReference);
    end
  end
endfunction

function automatic void cover_sequenced(tb_jrn_msg_t message);
  crl_seq_flags_t flags;
  int             port;
  flags = crl_seq_flags_t'(message.frame.header.flags);
  port  = int'(flags.port);
  if (flags.replayed) return;
  if (flags.late) cover_sequencer_event(SeqLate);
  if (port < int'(NumPorts) && cover_previous_port >= 0 && port != cover_previous_port &&
      message.frame.timestamp == cover_previous_stamp)
    cover_sequencer_event(SeqTie);
  cover_previous_stamp = message.frame.timestamp;
  cover_previous_port  = (port < int'(NumPorts)) ? port : -1;
endfunction

// Halt on an instrument released while the message before it was in flight,
// and the message after it released while the halt was in flight
function automatic void cover_halt_split(tb_jrn_msg_t message, int instrument, bit is_halt);
  longint unsigned released;
  released = cover_release.exists(message.gseq) ? cover_release[message.gseq] : 0;
  if (cover_halt_pending[instrument] && !is_halt) begin
    if (released != 0 && released < cover_halt_commit[instrument])
      cover_hit(EvHaltBetweenInFlight);
    cover_halt_pending[instrument] = 1'b0;
  end
  if (is_halt) begin
    cover_halt_pending[instrument] = released != 0 && cover_last_gseq[instrument] >= 0 &&
        released < cover_last_commit[instrument];
    cover_halt_commit[instrument] = message.commit_cycle[message.commit_cycle.size()-1];
  end
  cover_last_gseq[instrument]   = int'(message.gseq);
  cover_last_commit[instrument] = message.commit_cycle[message.commit_cycle.size()-1];
endfunction

function automatic void cover_reset_state();
  foreach (cover_states[i]) begin
    cover_states[i]       = StateClosed;
    cover_defined[i]      = 1'b0;
    cover_auction[i]      = '{default: 0};
    cover_last_gseq[i]    = -1;
    cover_halt_pending[i] = 1'b0;
  end
  cover_previous_port = -1;
endfunction

function automatic void cover_message(tb_jrn_msg_t message);
  logic [ 7:0] kind;
  logic [ 7:0] outcome;
  int          instrument;
  bit          on_instrument;
  kind          = message.frame.header.msg_type;
  outcome       = message_outcome(message);
  instrument    = int'(message.frame.body[15:0]);
  on_instrument = instrument < int'(Cfg.NumInstruments) &&
      kind inside {MsgNewOrder, MsgCancel, MsgModify, MsgMassCancel, MsgTradingState,
                   MsgIndicative, MsgAdminMassCancel, MsgRefPrice};

  // A definition accepted for an instrument that is already defined
  if (kind == MsgInstDefine && outcome == OutAccepted &&
      instrument < int'(Cfg.NumInstruments)) begin
    crl_body_inst_t body;
    body = crl_body_inst_t'(message.frame.body);
    if (cover_defined[instrument]) outcome = OutRedefined;
    cover_defined[instrument] = body.enable;
  end

  cover_kind_outcome = {kind, outcome};
  cover_message_outcome.sample();
  cover_sequenced(message);
  if (kind == MsgNewOrder) cover_new_order(message, outcome);

  if (on_instrument && kind inside {MsgNewOrder, MsgCancel, MsgModify, MsgMassCancel}) begin
    cover_msg_kind = kind;
    cover_state    = cover_states[instrument];
    cover_state_message.sample();
  end
  if (on_instrument) begin
    cover_auction_of(message, instrument);
    cover_halt_split(message, instrument,
                     kind == MsgTradingState && outcome == OutAccepted &&
                     state_of(message) == StateHalted);
  end

  // Trading state as the model holds it after the message
  if (kind == MsgTradingState && outcome == OutAccepted && on_instrument) begin
    crl_trade_state_e next;
    next = state_of(message);
    if (next != cover_states[instrument]) begin
      cover_transition = {cover_states[instrument], next};
      cover_trading_state.sample();
    end
    cover_states[instrument] = next;
  end

  // The uncross shape is taken on the book before the change of state, so
  // it is kept up to date after every message on an instrument in call
  if (Cfg.EnAuction) begin
    if (on_instrument && cover_states[instrument] == StateCall)
      cover_auction[instrument] = uncross_shape(instrument);
    else if (kind inside {MsgMassCancel, MsgSessionDown, MsgSessionDefine})
      foreach (cover_states[i])
        if (cover_states[i] == StateCall) cover_auction[i] = uncross_shape(i);
  end
endfunction

initial cover_reset_state();

assign release_valid_probe = u_dut.u_engine.release_valid;
assign release_ready_probe = u_dut.u_engine.release_ready;

always @(posedge clk) begin
  if (release_valid_probe && release_ready_probe)
    cover_release[u_dut.u_engine.release_msg.gseq] = cycle;
  if (scoreboard != null) begin
    if (scoreboard.journal_log.size() < cover_index) begin
      cover_index = 0;
      cover_reset_state();
      cover_release.delete();
    end
    while (cover_index < scoreboard.journal_log.size()) begin
      cover_message(scoreboard.journal_log[cover_index]);
      cover_index++;
    end
  end
end

// ----------------------------------------------------------------------------
// Ports and probes
// ----------------------------------------------------------------------------

// Ingress rejects are seen as reject reports with an ingress reason
logic [NumPorts-1:0] cover_tx_first;
logic [NumPorts-1:0] cover_tx_stalled;
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    cover_tx_first <= '1;
  end else begin
    for (int port = 0; port < int'(NumPorts); port++) begin
      if (tx_req[port].tvalid && tx_rsp[port].tready) begin
        cover_tx_first[port] <= tx_req[port].tlast;
        if (cover_tx_first[port] && tx_req[port].tdata[7:0] == RptRejected &&
            tx_req[port].tdata[15:8] inside {[RsnMalformed : RsnFutureTimestamp]}) begin
          cover_kind_outcome = {8'h00, tx_req[port].tdata[15:8]};
          cover_ingress_reject.sample();
        end
      end
    end
  end
end

// Backpressure on each report port, sampled once per port and stall
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    cover_tx_stalled <= '0;
  end else begin
    for (int port = 0; port < int'(NumPorts); port++) begin
      cover_tx_stalled[port] <= tx_req[port].tvalid && !tx_rsp[port].tready;
      if (tx_req[port].tvalid && !tx_rsp[port].tready && !cover_tx_stalled[port]) begin
        cover_port = port;
        cover_report_backpressure.sample();
      end
    end
  end
end

// Idle-link bound: a release while a port with an empty queue holds a
// watermark taken from time minus skew
logic [NumPorts-1:0] cover_idle_sourced;
for (genvar port = 0; port < NumPorts; port++) begin : g_cover_idle
  assign cover_idle_sourced[port] =
      !u_dut.u_engine.u_sequencer.gen_port[port].u_port.head_valid_o &&
      u_dut.u_engine.u_sequencer.gen_port[port].u_port.latest_q <
      u_dut.u_engine.u_sequencer.gen_port[port].u_port.idle_bound_i;
end

logic cover_ring_full;
assign cover_ring_full = u_dut.u_engine.u_journal.u_writer.item_valid_i &&
    !u_dut.u_engine.u_journal.u_writer.room_q;

logic [6:0] cover_stall_q;
logic       cover_rst_q;
int         cover_b_outstanding;
int         cover_r_outstanding;

// Each stall and delay is sampled when it starts
always @(posedge clk) begin
  logic [6:0] stall;
  cover_rst_q <= rst_n;
  if (rst_n) begin
    stall = {
      axi_req.r_ready && !axi_rsp.r_valid && cover_r_outstanding > 1,
      axi_req.b_ready && !axi_rsp.b_valid && cover_b_outstanding > 3,
      feed_req.tvalid && !feed_rsp.tready,
      axi_req.ar_valid && !axi_rsp.ar_ready,
      axi_req.w_valid && !axi_rsp.w_ready,
      axi_req.aw_valid && !axi_rsp.aw_ready,
      cover_ring_full
    };
    if (stall[0] && !cover_stall_q[0]) cover_hit(EvRingFull);
    if (stall[1] && !cover_stall_q[1]) cover_hit(EvAwStall);
    if (stall[2] && !cover_stall_q[2]) cover_hit(EvWStall);
    if (stall[3] && !cover_stall_q[3]) cover_hit(EvArStall);
    if (stall[4] && !cover_stall_q[4]) cover_hit(EvFeedBackpressure);
    if (stall[5] && !cover_stall_q[5]) cover_hit(EvBDelay);
    if (stall[6] && !cover_stall_q[6]) cover_hit(EvRDelay);
    cover_stall_q <= stall;
    if (axi_rsp.b_valid && axi_req.b_ready && axi_rsp.b_resp != AxiRespOkay)
      cover_hit(EvWriteError);
    if (axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_resp != AxiRespOkay)
      cover_hit(EvReadError);
    if (release_valid_probe && release_ready_probe && (cover_idle_sourced != '0))
      cover_sequencer_event(SeqIdleBound);

    // First cycle after reset
    if (!cover_rst_q) begin
      if (apb_req.psel) cover_hit(EvApbFirstCycle);
      for (int port = 0; port < int'(NumPorts); port++)
        if (rx_req[port].tvalid) begin
          cover_hit(EvPortFirstCycle);
          break;
        end
    end
  end else begin
    cover_stall_q <= '0;
  end
end

// Bursts waiting for their response
always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    cover_b_outstanding <= 0;
    cover_r_outstanding <= 0;
  end else begin
    cover_b_outstanding <= cover_b_outstanding +
        int'(axi_req.w_valid && axi_rsp.w_ready && axi_req.w_last) -
        int'(axi_rsp.b_valid && axi_req.b_ready);
    cover_r_outstanding <= cover_r_outstanding + int'(axi_req.ar_valid && axi_rsp.ar_ready) -
        int'(axi_rsp.r_valid && axi_req.r_ready && axi_rsp.r_last);
  end
end

// Reset while frames, reports, feed events or journal writes are moving
longint unsigned cover_busy_cycle;
always @(posedge clk) begin
  bit busy;
  busy = feed_req.tvalid || axi_req.aw_valid || axi_req.w_valid;
  for (int port = 0; port < int'(NumPorts); port++)
    busy |= rx_req[port].tvalid || tx_req[port].tvalid;
  if (rst_n && busy) cover_busy_cycle = cycle;
end

always @(negedge rst_n) begin
  if (cycle > 2 && cover_busy_cycle + 4 >= cycle) cover_hit(EvResetMidTraffic);
end

// ----------------------------------------------------------------------------
// Directed tests
// ----------------------------------------------------------------------------

// Every trading state entered from every other, on a path through all twenty
// changes, with each kind of instrument message sent in each state
task automatic cover_test_states(crl_tb_env env);
  crl_trade_state_e path[$] = '{
      StateClosed, StatePreOpen, StateClosed, StateCall, StateClosed, StateContinuous,
      StatePreOpen, StateCall, StatePreOpen, StateContinuous, StateCall, StateContinuous,
      StateHalted, StateClosed, StateHalted, StatePreOpen, StateHalted, StateCall,
      StateHalted, StateContinuous
  };
  int     instrument;
  longint resting;
  int     quantity;
  env.configure();
  instrument = env.on_build(3);
  env.submit(1, env.limit(instrument, SideSell, env.mid_tick + 4, 200));
  env.drain();
  resting  = env.need_resting(1, instrument, env.mid_tick + 4);
  quantity = 200;
  foreach (path[step]) begin
    env.admin(make_state(instrument, path[step]));
    env.drain();
    quantity -= 2;
    env.submit(0, env.limit(instrument, SideBuy, env.mid_tick - 4 - step % 4, 1));
    env.submit(1, make_modify(0, 0, instrument, 32'(resting),
                              env.price_at(instrument, env.mid_tick + 4), 32'(quantity)));
    env.submit(0, make_cancel(0, 0, instrument, 32'(resting)));
    env.submit(7, make_mass_cancel(0, 0, instrument));
    env.drain();
  end
endtask

// Ties, late frames and releases on the idle-link bound at the smallest and
// largest skew window. Heartbeats are off, so an empty port's watermark is
// time minus the skew.
task automatic cover_test_skew(crl_tb_env env);
  int skew;
  int first;
  int second;
  for (int pass = 0; pass < 2; pass++) begin
    skew = (pass == 0) ? 0 : int'(CoverSkewMax);
    if (pass != 0) env.apply_reset();
    env.quiet_links();
    env.configure(skew);
    first  = env.session_on_port(0);
    second = env.session_on_port(1);
    for (int i = 0; i < 8; i++) begin
      logic [63:0] stamp;
      stamp = now_ns + 64'd3000 + 64'(i * 40);
      env.submit_at(first, env.limit(env.on_build(3), SideBuy, 2 + i, 1), stamp);
      env.submit_at(second, env.limit(env.on_build(4), SideBuy, 2 + i, 1), stamp);
    end
    env.drain();

    // A stamp below time minus the skew is raised to the bound
    env.wait_cycles((skew + 8000) / 2);
    env.submit_at(first, env.limit(env.on_build(3), SideBuy, 12, 1),
                  now_ns - 64'(skew) - 64'd500);
    env.drain();
  end
endtask

// Each prevention mode with an iceberg aggressor, an iceberg resting order
// and after a fill of the same aggressor. Sessions 2 and 3 share a group.
task automatic cover_test_self_trade(crl_tb_env env);
  crl_stp_e modes[4] = '{StpCancelResting, StpCancelAggressor, StpCancelBoth, StpDecrement};
  int instrument;
  env.configure();
  instrument = env.on_build(5);
  foreach (modes[m]) begin
    env.submit(3, env.limit(instrument, SideSell, 20, 10));
    env.drain();
    env.submit(2, make_new_order(0, 0, instrument, SideBuy, OrdIceberg, TifDay,
                                 env.price_at(instrument, 20), 40, 10, 0, modes[m]));
    env.drain();
    cover_clear_book(env, instrument);

    env.submit(3, make_new_order(0, 0, instrument, SideSell, OrdIceberg, TifDay,
                                 env.price_at(instrument, 20), 40, 10));
    env.drain();
    env.submit(2, env.limit(instrument, SideBuy, 20, 20, TifDay, modes[m]));
    env.drain();
    cover_clear_book(env, instrument);

    env.submit(0, env.limit(instrument, SideSell, 20, 10));
    env.submit(3, env.limit(instrument, SideSell, 21, 10));
    env.submit(1, env.limit(instrument, SideSell, 22, 10));
    env.drain();
    env.submit(2, env.limit(instrument, SideBuy, 22, 40, TifIoc, modes[m]));
    env.drain();
    cover_clear_book(env, instrument);
  end
endtask

// Modify checks against a resting order, and the admin checks
task automatic cover_test_rejects(crl_tb_env env);
  crl_frame_t      frame;
  tb_inst_def_t    definition;
  tb_session_def_t session;
  longint          id;
  longint          post_only_id;
  int              instrument;
  int              price;
  env.configure();
  instrument = env.on_build(4);
  price      = env.price_at(instrument, 20);
  env.submit(1, env.limit(instrument, SideSell, 20, 5));
  env.submit(7, make_new_order(0, 0, instrument, SideBuy, OrdLimit, TifDay,
                               env.price_at(instrument, 10), 5, 0, 1));
  env.drain();
  id           = env.need_resting(1, instrument, 20);
  post_only_id = env.need_resting(7, instrument, 10);
  env.submit(1, make_modify(0, 0, instrument, 32'(id), price + 2, 5));
  env.submit(1, make_modify(0, 0, instrument, 32'(id), env.price_at(instrument, 0) - 5, 5));
  env.submit(1, make_modify(0, 0, instrument, 32'(id),
                            env.price_at(instrument, int'(Cfg.NumTicks)), 5));
  env.submit(1, make_modify(0, 0, int'(Cfg.NumInstruments), 32'(id), price, 5));
  env.submit(0, make_modify(0, 0, instrument, 32'(id), price, 4));
  env.submit(7, make_modify(0, 0, instrument, 32'(post_only_id), price, 5));
  env.submit(1, make_cancel(0, 0, int'(Cfg.NumInstruments), 32'(id)));
  env.submit(1, make_mass_cancel(0, 0, int'(Cfg.NumInstruments)));
  env.drain();

  // Lots of 10 and at most 50 lots on instrument 1, a band of 4 ticks on 2
  if (!env.single_instrument()) begin
    env.submit(1, env.limit(1, SideSell, 20, 10));
    env.submit(1, env.limit(2, SideSell, env.mid_tick + 2, 5));
    env.drain();
    id = env.need_resting(1, 1, 20);
    env.submit(1, make_modify(0, 0, 1, 32'(id), env.price_at(1, 20), 15));
    env.submit(1, make_modify(0, 0, 1, 32'(id), env.price_at(1, 20), 510));
    id = env.need_resting(1, 2, env.mid_tick + 2);
    env.submit(1, make_modify(0, 0, 2, 32'(id), env.price_at(2, env.mid_tick + 10), 5));
    env.drain();
  end

  // Admin checks
  definition           = env.inst_table[0];
  definition.tick_size = 0;
  env.admin(make_inst_define(int'(Cfg.NumInstruments), env.inst_table[0]));
  env.admin(make_inst_define(int'(Cfg.NumInstruments) - 1, definition));
  env.admin(make_state(instrument, crl_trade_state_e'(5)));
  session = env.session_table[0];
  env.admin(make_session_define(int'(Cfg.NumSessions), session));
  frame = make_header(MsgAdminMassCancel, 0, 0);
  frame.body[15:0] = AllInstruments;
  env.admin(frame);
  frame.body[15:0] = 16'(instrument);
  env.admin(frame);
  env.drain();
endtask

// Every order type with every time in force, each against a fresh ask
// level so that some of it fills
task automatic cover_test_order_types(crl_tb_env env);
  crl_ord_type_e types[4] = '{OrdLimit, OrdMarket, OrdIceberg, OrdMinQty};
  crl_tif_e      tifs [3] = '{TifDay, TifIoc, TifFok};
  int            instrument;
  env.configure();
  instrument = env.on_build(6);
  foreach (types[t]) begin
    foreach (tifs[f]) begin
      int aux;
      env.submit(1, env.limit(instrument, SideSell, 20, 30));
      env.drain();
      aux = (types[t] inside {OrdIceberg, OrdMinQty}) ? 10 : 0;
      env.submit(0, make_new_order(0, 0, instrument, SideBuy, types[t], tifs[f],
                                   (types[t] == OrdMarket) ? 0 : env.price_at(instrument, 20),
                                   20, 32'(aux)));
      env.drain();
      cover_clear_book(env, instrument);
    end
  end
endtask

// Reports on every port while each receiver takes half the beats offered
task automatic cover_test_ports(crl_tb_env env);
  env.configure();
  env.backpressure(50, 10, 70, 20);
  for (int port = 0; port < int'(NumPorts); port++) begin
    int session;
    session = env.session_on_port(port);
    if (session < 0) continue;
    for (int i = 0; i < 8; i++)
      env.submit(session, env.limit(env.on_build(3 + port % 4), SideBuy, 2 + i, 1));
  end
  env.drain();
endtask

task automatic cover_clear_book(crl_tb_env env, int instrument);
  for (int session = 0; session < 4; session++)
    env.submit(session, make_mass_cancel(0, 0, instrument));
  env.drain();
endtask

// Directed tests of the environment that its own dispatch does not list,
// because they also run at builds with fewer than 8 instruments
function automatic bit added_test(string name);
  return name inside {"top_redefine_emptied", "top_redefine_new_ladder", "top_min_auction"} ||
      (name.len() > 18 && name.substr(0, 17) == "top_redefine_busy_");
endfunction

function automatic bit cover_test(string name);
  return name inside {"top_cover_states", "top_cover_skew", "top_cover_self_trade",
                      "top_cover_rejects", "top_cover_order_types", "top_cover_ports"} ||
      added_test(name);
endfunction

// Same start and end as crl_tb_env.run, with the tests of this file and the
// added tests between
task automatic cover_run(crl_tb_env env, string name, int unsigned seed);
  env.seed               = seed;
  env.rng                = new(longint'(seed));
  env.skew_ns            = 2000;
  env.offset_max_ns      = 400;
  env.link_delay_max     = 40;
  env.heartbeat_interval = 40;
  env.port_timeout       = 1_000_000;
  env.build_tables();
  env.randomize_links();
  for (int port = 0; port < int'(NumPorts); port++) begin
    port_heartbeat_interval[port] = env.heartbeat_interval;
    port_heartbeat_offset[port]   = 0;
    port_slow_interval[port]      = 0;
  end
  env.backpressure(80, 10, 70, 20);
  fork
    env.host_pointer_loop();
  join_none
  env.apply_reset();
  case (name)
    "top_cover_states":     cover_test_states(env);
    "top_cover_skew":       cover_test_skew(env);
    "top_cover_self_trade": cover_test_self_trade(env);
    "top_cover_rejects":    cover_test_rejects(env);
    "top_cover_order_types": cover_test_order_types(env);
    "top_cover_ports":      cover_test_ports(env);
    "top_redefine_emptied": env.test_redefine_emptied();
    "top_redefine_new_ladder": env.test_redefine_new_ladder();
    "top_min_auction":      env.test_min_auction();
    default:
      if (added_test(name)) env.test_redefine_busy(name.substr(18, name.len() - 1));
      else $fatal(1, "unknown test %s", name);
  endcase
  env.drain(200_000, "the end of the test");
  scoreboard.finish();
endtask
