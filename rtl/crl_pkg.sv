// ============================================================================
// crl_pkg.sv
// Configuration, message formats and inter-unit structs
// ============================================================================

package crl_pkg;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    int unsigned NumPorts;
    int unsigned NumSessions;
    int unsigned NumInstruments;
    int unsigned NumTicks;
    int unsigned NumOrders;
    int unsigned MaxInFlight;
    bit          EnAuction;
    bit          EnIceberg;
    bit          EnStp;
    bit          EnPriceBand;
  } crl_cfg_t;

  localparam crl_cfg_t CfgDefault = '{
    NumPorts:       16,
    NumSessions:    1024,
    NumInstruments: 256,
    NumTicks:       512,
    NumOrders:      65536,
    MaxInFlight:    16,
    EnAuction:      1'b1,
    EnIceberg:      1'b1,
    EnStp:          1'b1,
    EnPriceBand:    1'b1
  };

  localparam crl_cfg_t CfgLean = '{
    NumPorts:       16,
    NumSessions:    1024,
    NumInstruments: 256,
    NumTicks:       512,
    NumOrders:      65536,
    MaxInFlight:    16,
    EnAuction:      1'b0,
    EnIceberg:      1'b0,
    EnStp:          1'b0,
    EnPriceBand:    1'b0
  };

  localparam crl_cfg_t CfgSmall = '{
    NumPorts:       2,
    NumSessions:    16,
    NumInstruments: 8,
    NumTicks:       64,
    NumOrders:      1024,
    MaxInFlight:    16,
    EnAuction:      1'b1,
    EnIceberg:      1'b1,
    EnStp:          1'b1,
    EnPriceBand:    1'b1
  };

  localparam crl_cfg_t CfgLarge = '{
    NumPorts:       32,
    NumSessions:    4096,
    NumInstruments: 1024,
    NumTicks:       2048,
    NumOrders:      262144,
    MaxInFlight:    32,
    EnAuction:      1'b1,
    EnIceberg:      1'b1,
    EnStp:          1'b1,
    EnPriceBand:    1'b1
  };

  localparam crl_cfg_t CfgMin = '{
    NumPorts:       2,
    NumSessions:    16,
    NumInstruments: 1,
    NumTicks:       64,
    NumOrders:      1024,
    MaxInFlight:    1,
    EnAuction:      1'b1,
    EnIceberg:      1'b1,
    EnStp:          1'b1,
    EnPriceBand:    1'b1
  };

  localparam crl_cfg_t CfgMin2 = '{
    NumPorts:       2,
    NumSessions:    16,
    NumInstruments: 1,
    NumTicks:       64,
    NumOrders:      1024,
    MaxInFlight:    2,
    EnAuction:      1'b1,
    EnIceberg:      1'b1,
    EnStp:          1'b1,
    EnPriceBand:    1'b1
  };

  // --------------------------------------------------------------------------
  // Fixed field widths
  // --------------------------------------------------------------------------

  // Inter-unit structs carry the widest value of every tested range; units
  // size their own storage from Cfg with the functions below.
  localparam int unsigned PortW     = 6;   // NumPorts gateway ports plus control
  localparam int unsigned SessionW  = 12;
  localparam int unsigned InstW     = 10;
  localparam int unsigned TickW     = 11;
  localparam int unsigned SlotW     = 18;
  localparam int unsigned RobW      = 5;
  localparam int unsigned GseqW     = 64;
  localparam int unsigned TimeW     = 64;
  localparam int unsigned PriceW    = 32;
  localparam int unsigned QtyW      = 32;
  localparam int unsigned OrderIdW  = 32;
  localparam int unsigned ChannelW  = 8;
  localparam int unsigned GroupW    = 16;
  localparam int unsigned NotionalW = 48;
  localparam int unsigned FrameW    = 256;
  localparam int unsigned BeatW     = 64;
  localparam int unsigned BeatsPerFrame = FrameW / BeatW;

  localparam int unsigned MulLatency = 4;
  localparam int unsigned InstStaticLatency = 2;
  localparam int unsigned OpSlotCycles = 4;

  // Field value that selects every instrument of a session
  localparam logic [15:0] AllInstruments = 16'hFFFF;

  // --------------------------------------------------------------------------
  // Derived widths
  // --------------------------------------------------------------------------

  function automatic int unsigned clog2_min1(int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned port_idx_w(crl_cfg_t cfg);
    return clog2_min1(cfg.NumPorts + 1);
  endfunction

  function automatic int unsigned session_w(crl_cfg_t cfg);
    return clog2_min1(cfg.NumSessions);
  endfunction

  function automatic int unsigned inst_w(crl_cfg_t cfg);
    return clog2_min1(cfg.NumInstruments);
  endfunction

  function automatic int unsigned tick_w(crl_cfg_t cfg);
    return clog2_min1(cfg.NumTicks);
  endfunction

  function automatic int unsigned slot_w(crl_cfg_t cfg);
    return clog2_min1(cfg.NumOrders);
  endfunction

  // Slot field inside the 32-bit exchange order ID
  function automatic int unsigned id_slot_w(crl_cfg_t cfg);
    return (cfg.NumOrders > 131072) ? 18 : 17;
  endfunction

  function automatic int unsigned id_gen_w(crl_cfg_t cfg);
    return OrderIdW - id_slot_w(cfg);
  endfunction

  // Level counts and quantity totals hold every order of the pool on one
  // level at the largest quantity, so none of them can wrap
  localparam int unsigned LevelCountW = SlotW + 1;
  localparam int unsigned LevelQtyW   = QtyW + SlotW + 1;

  // Quantity of every order of the pool together
  function automatic int unsigned pool_qty_w(crl_cfg_t cfg);
    return QtyW + slot_w(cfg);
  endfunction

  function automatic int unsigned rob_w(crl_cfg_t cfg);
    return clog2_min1(cfg.MaxInFlight);
  endfunction

  function automatic int unsigned ffs_latency(int unsigned width);
    return (width <= 512) ? 2 : 3;
  endfunction

  // Length of the initialization walk after reset
  function automatic int unsigned init_walk_cycles(crl_cfg_t cfg);
    int unsigned cycles;
    cycles = 2 * cfg.NumInstruments;
    if (cfg.NumSessions > cycles) cycles = cfg.NumSessions;
    if (cfg.NumOrders > cycles) cycles = cfg.NumOrders;
    return cycles;
  endfunction

  // --------------------------------------------------------------------------
  // Enumerations
  // --------------------------------------------------------------------------

  typedef enum logic [7:0] {
    MsgNone            = 8'h00,
    MsgNewOrder        = 8'h01,
    MsgCancel          = 8'h02,
    MsgModify          = 8'h03,
    MsgMassCancel      = 8'h04,
    MsgHeartbeat       = 8'h05,
    MsgSessionDown     = 8'h06,
    MsgInstDefine      = 8'h10,
    MsgTradingState    = 8'h11,
    MsgSessionDefine   = 8'h12,
    MsgRefPrice        = 8'h13,
    MsgIndicative      = 8'h14,
    MsgGlobal          = 8'h15,
    MsgAdminMassCancel = 8'h16
  } crl_msg_type_e;

  typedef enum logic {
    SideBuy  = 1'b0,
    SideSell = 1'b1
  } crl_side_e;

  typedef enum logic [2:0] {
    OrdLimit    = 3'd0,
    OrdMarket   = 3'd1,
    OrdIceberg  = 3'd2,
    OrdMinQty   = 3'd3
  } crl_ord_type_e;

  typedef enum logic [1:0] {
    TifDay = 2'd0,
    TifIoc = 2'd1,
    TifFok = 2'd2
  } crl_tif_e;

  typedef enum logic [2:0] {
    StpNone            = 3'd0,
    StpCancelResting   = 3'd1,
    StpCancelAggressor = 3'd2,
    StpCancelBoth      = 3'd3,
    StpDecrement       = 3'd4
  } crl_stp_e;

  typedef enum logic [2:0] {
    StateClosed     = 3'd0,
    StatePreOpen    = 3'd1,
    StateCall       = 3'd2,
    StateContinuous = 3'd3,
    StateHalted     = 3'd4
  } crl_trade_state_e;

  // Reject and cancel reasons, shared by reports and result records
  typedef enum logic [7:0] {
    RsnNone            = 8'h00,
    // ingress
    RsnMalformed       = 8'h01,
    RsnUnknownSession  = 8'h02,
    RsnSessionDisabled = 8'h03,
    RsnWrongPort       = 8'h04,
    RsnSeqGap          = 8'h05,
    RsnThrottled       = 8'h06,
    RsnTimeBackwards   = 8'h07,
    RsnFutureTimestamp = 8'h08,
    // front pipeline
    RsnBadInstrument   = 8'h10,
    RsnOffTick         = 8'h11,
    RsnOutsideLadder   = 8'h12,
    RsnLotSize         = 8'h13,
    RsnQtyLimit        = 8'h14,
    RsnNotional        = 8'h15,
    RsnPermission      = 8'h16,
    RsnUnsupported     = 8'h17,
    RsnBadField        = 8'h18,
    RsnPoolEmpty       = 8'h19,
    RsnMarketClosed    = 8'h1A,
    RsnBookNotEmpty    = 8'h1B,
    // book
    RsnStateForbids    = 8'h20,
    RsnPriceBand       = 8'h21,
    RsnFokUnfilled     = 8'h22,
    RsnPostOnlyCross   = 8'h23,
    RsnMinQtyUnmet     = 8'h24,
    RsnUnknownOrder    = 8'h25,
    RsnNoLiquidity     = 8'h29,
    // cancel causes
    RsnRequested       = 8'h40,
    RsnIocRemainder    = 8'h41,
    RsnMarketRemainder = 8'h42,
    RsnSelfTrade       = 8'h43,
    RsnMassCancel      = 8'h44,
    RsnDisconnect      = 8'h45,
    RsnBandRemainder   = 8'h46
  } crl_reason_e;

  // Book-level kind of a sequenced message
  typedef enum logic [3:0] {
    BkNew            = 4'd0,
    BkCancel         = 4'd1,
    BkModify         = 4'd2,
    BkMassSession    = 4'd3,
    BkMassInstrument = 4'd4,
    BkState          = 4'd5,
    BkRefPrice       = 4'd6,
    BkIndicative     = 4'd7
  } crl_book_kind_e;

  // Result of one op
  typedef enum logic [3:0] {
    ResNone       = 4'd0,
    ResPlace      = 4'd1,
    ResFill       = 4'd2,
    ResCancel     = 4'd3,
    ResReduce     = 4'd4,
    ResUnlink     = 4'd5,
    ResReject     = 4'd6,
    ResState      = 4'd7,
    ResIndicative = 4'd8,
    ResAuctionFill = 4'd9,
    ResMassDone   = 4'd10,
    ResAdminAck   = 4'd11,
    ResStep       = 4'd12,
    ResUncross    = 4'd13
  } crl_res_kind_e;

  // Order pool bookkeeping done at retire
  typedef enum logic [1:0] {
    PoolNone       = 2'd0,
    PoolLink       = 2'd1,
    PoolUnlinkFree = 2'd2,
    PoolFree       = 2'd3
  } crl_pool_op_e;

  typedef enum logic [7:0] {
    RptAccepted     = 8'h81,
    RptFill         = 8'h82,
    RptCancelled    = 8'h83,
    RptModified     = 8'h84,
    RptRejected     = 8'h85,
    RptMassDone     = 8'h86
  } crl_report_type_e;

  // Liquidity flag of a fill report, in its reason byte
  localparam logic [7:0] LiqPassive   = 8'h01;
  localparam logic [7:0] LiqAggressor = 8'h02;
  localparam logic [7:0] LiqAuction   = 8'h03;

  typedef enum logic [7:0] {
    FeedAdd          = 8'h01,
    FeedExecute      = 8'h02,
    FeedExecReplenish = 8'h03,
    FeedDelete       = 8'h04,
    FeedReduce       = 8'h05,
    FeedState        = 8'h06,
    FeedIndicative   = 8'h07,
    FeedUncross      = 8'h08,
    FeedTime         = 8'h09
  } crl_feed_type_e;

  // --------------------------------------------------------------------------
  // Frames
  // --------------------------------------------------------------------------

  // Beat 0 of every 32-byte frame; beat k carries bits [64k +: 64]
  typedef struct packed {
    logic [31:0] session_seq;
    logic [15:0] session;
    logic [7:0]  flags;
    logic [7:0]  msg_type;
  } crl_header_t;

  typedef struct packed {
    logic [127:0] body;
    logic [63:0]  timestamp;
    crl_header_t  header;
  } crl_frame_t;

  // Flags byte of a sequenced input record; gateway frames send it as zero
  typedef struct packed {
    logic       late;
    logic       replayed;
    logic [5:0] port;
  } crl_seq_flags_t;

  typedef struct packed {
    logic [31:0] aux_qty;
    logic [31:0] quantity;
    logic [31:0] price;
    logic [5:0]  reserved;
    logic [2:0]  stp_mode;
    logic        post_only;
    logic [1:0]  tif;
    logic [2:0]  ord_type;
    logic        side;
    logic [15:0] instrument;
  } crl_body_new_t;

  typedef struct packed {
    logic [63:0] reserved_high;
    logic [31:0] order_id;
    logic [15:0] reserved;
    logic [15:0] instrument;
  } crl_body_cancel_t;

  typedef struct packed {
    logic [31:0] quantity;
    logic [31:0] price;
    logic [31:0] order_id;
    logic [15:0] reserved;
    logic [15:0] instrument;
  } crl_body_modify_t;

  typedef struct packed {
    logic [111:0] reserved;
    logic [15:0]  instrument;
  } crl_body_mass_t;

  typedef struct packed {
    logic [15:0] max_lots;
    logic [15:0] band_ticks;
    logic [15:0] lot_size;
    logic [15:0] tick_size;
    logic [31:0] base_price;
    logic [6:0]  reserved;
    logic        enable;
    logic [7:0]  channel;
    logic [15:0] instrument;
  } crl_body_inst_t;

  typedef struct packed {
    logic [108:0] reserved;
    logic [2:0]   state;
    logic [15:0]  instrument;
  } crl_body_state_t;

  // Permission bits of a session definition
  localparam int unsigned PermTrade   = 0;
  localparam int unsigned PermMarket  = 1;
  localparam int unsigned PermIceberg = 2;
  localparam int unsigned PermFok     = 3;

  typedef struct packed {
    logic [47:0] notional_limit;
    logic [15:0] throttle_rate;
    logic [15:0] throttle_burst;
    logic [15:0] stp_group;
    logic [7:0]  permissions;
    logic        cancel_on_disconnect;
    logic        enable;
    logic [5:0]  port;
    logic [15:0] session;
  } crl_body_session_t;

  typedef struct packed {
    logic [63:0] reserved_high;
    logic [31:0] price;
    logic [15:0] reserved;
    logic [15:0] instrument;
  } crl_body_ref_t;

  typedef struct packed {
    logic [126:0] reserved;
    logic         accept_orders;
  } crl_body_global_t;

  // --------------------------------------------------------------------------
  // Reports and feed events
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [31:0] leaves;
    logic [31:0] quantity;
    logic [31:0] price;
    logic [31:0] order_id;
  } crl_report_body_t;

  typedef struct packed {
    crl_report_body_t body;
    logic [63:0]      timestamp;
    logic [31:0]      session_seq;
    logic [15:0]      session;
    logic [7:0]       reason;
    logic [7:0]       report_type;
  } crl_report_t;

  // Feed flags byte
  localparam int unsigned FeedFlagSide      = 0;
  localparam int unsigned FeedFlagAggressor = 1;
  localparam int unsigned FeedFlagUncross   = 2;

  // Whole feed event as up to four beats; beats past the event's length are
  // not sent. Bits [127:96] hold the order ID, or the state or price of an
  // event without an order.
  typedef struct packed {
    logic [63:0] imbalance;
    logic [31:0] aux;
    logic [31:0] value;
    logic [31:0] order_id;
    logic [31:0] time_offset;
    logic [31:0] channel_seq;
    logic [15:0] instrument;
    logic [7:0]  flags;
    logic [7:0]  event_type;
  } crl_feed_t;

  localparam int unsigned FeedBeatW = 2;

  // Index of the last beat of each event type
  function automatic logic [FeedBeatW-1:0] feed_last_beat(logic [7:0] event_type);
    case (event_type)
      FeedState, FeedTime: return FeedBeatW'(1);
      FeedIndicative:      return FeedBeatW'(3);
      default:             return FeedBeatW'(2);
    endcase
  endfunction

  // Feed queue entry: one event and, when its channel needs one first, the
  // FeedTime event that goes ahead of it
  typedef struct packed {
    logic                 time_event;
    logic [31:0]          time_seq;
    logic [31:0]          time_high;
    logic [FeedBeatW-1:0] last_beat;
    logic [ChannelW-1:0]  channel;
    crl_feed_t            feed;
  } crl_feed_entry_t;

  // --------------------------------------------------------------------------
  // Journal records
  // --------------------------------------------------------------------------

  // First byte of every 16-byte unit of the ring tells its record kind:
  // a message type (input record, two units), JrnResultTag | kind (result
  // record, one unit) or JrnHeaderTag (ring header, two units).
  localparam logic [7:0] JrnResultTag = 8'h80;
  localparam logic [7:0] JrnHeaderTag = 8'hFF;

  typedef struct packed {
    logic [31:0] quantity;
    logic [31:0] price;
    logic [31:0] order_id;
    logic [7:0]  reserved;
    logic [7:0]  flags;
    logic [7:0]  reason;
    logic [7:0]  tag;
  } crl_jrn_result_t;

  typedef struct packed {
    logic [63:0] timestamp;
    logic [63:0] gseq;
    logic [63:0] reserved;
    logic [55:0] record_count;
    logic [7:0]  tag;
  } crl_jrn_header_t;

  // --------------------------------------------------------------------------
  // Inter-unit structs
  // --------------------------------------------------------------------------

  // Ingress to sequencer, one stream per port
  typedef struct packed {
    logic       heartbeat;
    crl_frame_t frame;
  } crl_port_entry_t;

  // Ingress reject report to the formatter
  typedef struct packed {
    logic [PortW-1:0] port;
    crl_report_t      report;
  } crl_port_report_t;

  // Released message; frame.timestamp is the effective timestamp and
  // frame.header.flags holds crl_seq_flags_t
  typedef struct packed {
    logic [GseqW-1:0] gseq;
    logic [RobW-1:0]  rob_index;
    crl_frame_t       frame;
  } crl_seq_msg_t;

  // Decoded book message, front pipeline to dispatcher
  typedef struct packed {
    logic [RobW-1:0]     rob_index;
    logic [GseqW-1:0]    gseq;
    crl_book_kind_e      kind;
    logic                barrier;
    logic [InstW-1:0]    instrument;
    logic [SessionW-1:0] session;
    logic [GroupW-1:0]   stp_group;
    crl_stp_e            stp_mode;
    crl_side_e           side;
    crl_ord_type_e       ord_type;
    crl_tif_e            tif;
    logic                post_only;
    logic [PriceW-1:0]   price;
    logic [TickW-1:0]    tick;
    logic [QtyW-1:0]     quantity;
    logic [QtyW-1:0]     aux_qty;
    logic [OrderIdW-1:0] order_id;
    logic [TickW-1:0]    band_ticks;
    logic [PriceW-1:0]   base_price;
    logic [15:0]         tick_size;
    crl_trade_state_e    state;
    logic [63:0]         timestamp;
  } crl_book_msg_t;

  // Running state of the crossed-range scan. Both passes walk in from the
  // two ends of the range, and every sum is QtyW + SlotW + 1 bits wide.
  typedef struct packed {
    logic [QtyW+SlotW:0] buy_total;
    logic [QtyW+SlotW:0] sell_total;
    logic [QtyW+SlotW:0] buy_below;
    logic [QtyW+SlotW:0] sell_below;
    logic [QtyW+SlotW:0] buy_above;
    logic [QtyW+SlotW:0] sell_above;
    logic                found;
    logic [TickW-1:0]    best_tick;
    logic [PriceW-1:0]   best_price;
    logic [QtyW+SlotW:0] best_volume;
    logic [QtyW+SlotW:0] best_imbalance;
  } crl_auction_ctx_t;

  // Attributes that a modify keeps from the order it moves
  typedef struct packed {
    crl_side_e         side;
    logic              post_only;
    logic [GroupW-1:0] stp_group;
    crl_stp_e          stp_mode;
    logic [QtyW-1:0]   peak;
    crl_tif_e          tif;
  } crl_kept_t;

  // Progress of a multi-op message, parked in the dispatcher window
  typedef struct packed {
    logic [3:0]          phase;
    logic [QtyW-1:0]     remaining;
    logic [QtyW-1:0]     filled;
    logic [QtyW-1:0]     count;
    logic [QtyW-1:0]     scan_sum;
    logic [TickW-1:0]    cursor_tick;
    logic [SlotW-1:0]    cursor_slot;
    logic [TickW-1:0]    limit_tick;
    logic [7:0]          flags;
    crl_kept_t           kept;
    crl_auction_ctx_t    auction;
  } crl_ctx_t;

  typedef struct packed {
    crl_book_msg_t msg;
    crl_ctx_t      ctx;
    logic          resume;
  } crl_issue_t;

  // Message completion or park, matching core to dispatcher
  typedef struct packed {
    logic [RobW-1:0] rob_index;
    logic            park;
    crl_ctx_t        ctx;
  } crl_finish_t;

  // Flags of a result
  typedef struct packed {
    logic last;
    logic was_resting;
    logic refill;
    logic side;
    logic aggressor_done;
    logic stp_contra;
    logic [1:0] reserved;
  } crl_res_flags_t;

  // Result of one op, also what retire carries to the formatter and pool
  typedef struct packed {
    crl_res_kind_e       kind;
    logic [7:0]          reason;
    crl_res_flags_t      flags;
    logic [InstW-1:0]    instrument;
    logic [OrderIdW-1:0] order_id;
    logic [SessionW-1:0] order_session;
    logic [OrderIdW-1:0] contra_id;
    logic [SessionW-1:0] contra_session;
    logic [PriceW-1:0]   price;
    logic [QtyW-1:0]     quantity;
    logic [QtyW-1:0]     leaves;
    logic [QtyW-1:0]     contra_leaves;
    logic [QtyW-1:0]     display;
    crl_trade_state_e    state;
    crl_pool_op_e        pool_op;
    logic                free_contra;
  } crl_result_t;

  // Front pipeline write of a reorder buffer entry: the input record,
  // and a result when the message completes in the front
  typedef struct packed {
    logic [RobW-1:0] rob_index;
    logic [GseqW-1:0] gseq;
    crl_frame_t      frame;
    logic            complete;
    crl_result_t     result;
  } crl_rob_entry_t;

  typedef struct packed {
    logic [RobW-1:0] rob_index;
    crl_result_t     result;
  } crl_rob_result_t;

  // Retire stream beat: one result with its message's input record;
  // journal_units counts the 16-byte ring units up to and including the
  // beat's result record
  typedef struct packed {
    logic [31:0]      journal_units;
    logic [GseqW-1:0] gseq;
    crl_frame_t       frame;
    crl_result_t      result;
    logic             first;
    logic             last;
  } crl_retire_t;

  // --------------------------------------------------------------------------
  // Storage rows shared between units
  // --------------------------------------------------------------------------

  // Static instrument definition with the reciprocals used by the front
  typedef struct packed {
    logic        valid;
    logic [7:0]  channel;
    logic [31:0] base_price;
    logic [15:0] tick_size;
    logic [15:0] lot_size;
    logic [15:0] band_ticks;
    logic [15:0] max_lots;
    logic [31:0] tick_recip;
    logic [31:0] lot_recip;
  } crl_inst_static_t;

  // Dynamic instrument state, read and written by the book pipeline
  typedef struct packed {
    crl_trade_state_e  state;
    logic              ref_valid;
    logic [TickW-1:0]  ref_tick;
    logic [PriceW-1:0] ref_price;
    logic [PriceW-1:0] last_price;
    logic              book_changed;
  } crl_inst_dyn_t;

  // Order pool row
  typedef struct packed {
    logic                in_use;
    logic [15:0]         generation;
    logic [InstW-1:0]    instrument;
    crl_side_e           side;
    logic [TickW-1:0]    tick;
    logic [PriceW-1:0]   price;
    logic [QtyW-1:0]     visible;
    logic [QtyW-1:0]     hidden;
    logic [QtyW-1:0]     peak;
    logic [SessionW-1:0] session;
    logic [GroupW-1:0]   stp_group;
    crl_stp_e            stp_mode;
    logic                post_only;
    crl_tif_e            tif;
    logic [31:0]         session_seq;
  } crl_order_t;

  // Price level entry
  typedef struct packed {
    logic [SlotW-1:0]       head;
    logic [SlotW-1:0]       tail;
    logic [LevelCountW-1:0] count;
    logic [LevelQtyW-1:0]   visible;
    logic [LevelQtyW-1:0]   hidden;
  } crl_level_t;

  // --------------------------------------------------------------------------
  // Bus structs
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic        tvalid;
    logic [63:0] tdata;
    logic [7:0]  tkeep;
    logic        tlast;
    logic [7:0]  tdest;
  } crl_axis_req_t;

  typedef struct packed {
    logic tready;
  } crl_axis_rsp_t;

  localparam int unsigned AxiIdW   = 4;
  localparam int unsigned AxiAddrW = 64;
  localparam int unsigned AxiDataW = 128;

  typedef struct packed {
    logic [AxiIdW-1:0]   id;
    logic [AxiAddrW-1:0] addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
    logic [3:0]          cache;
    logic [2:0]          prot;
  } crl_axi_addr_t;

  typedef struct packed {
    logic                  aw_valid;
    crl_axi_addr_t         aw;
    logic                  w_valid;
    logic [AxiDataW-1:0]   w_data;
    logic [AxiDataW/8-1:0] w_strb;
    logic                  w_last;
    logic                  b_ready;
    logic                  ar_valid;
    crl_axi_addr_t         ar;
    logic                  r_ready;
  } crl_axi_req_t;

  typedef struct packed {
    logic                aw_ready;
    logic                w_ready;
    logic                b_valid;
    logic [AxiIdW-1:0]   b_id;
    logic [1:0]          b_resp;
    logic                ar_ready;
    logic                r_valid;
    logic [AxiIdW-1:0]   r_id;
    logic [AxiDataW-1:0] r_data;
    logic [1:0]          r_resp;
    logic                r_last;
  } crl_axi_rsp_t;

  localparam logic [1:0] AxiRespOkay  = 2'b00;
  localparam logic [1:0] AxiRespSlvErr = 2'b10;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [15:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } crl_apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } crl_apb_rsp_t;

  // --------------------------------------------------------------------------
  // Control settings and events
  // --------------------------------------------------------------------------

  // Register values that control drives into the units
  typedef struct packed {
    logic [13:0] skew_ns;
    logic [31:0] future_bound_ns;
    logic [31:0] idle_bound_ns;
    logic [63:0] ring_base;
    logic [31:0] ring_size;
    logic [31:0] host_read_ptr;
    logic [7:0]  retry_limit;
    logic        retry_resume;
    logic        durable;
    logic        replay_mode;
    logic        replay_outputs;
    logic        replay_start;
    logic [31:0] replay_begin;
    logic [31:0] replay_end;
    logic [31:0] port_timeout;
    logic [31:0] indicative_interval;
  } crl_settings_t;

  // One-cycle event pulses into the counters
  typedef struct packed {
    logic ingress_accept;
    logic ingress_reject;
    logic ingress_duplicate;
    logic ingress_throttled;
    logic heartbeat;
    logic late_frame;
    logic release_msg;
    logic front_reject;
    logic fill;
    logic retire_msg;
    logic report_drop;
    logic feed_event;
    logic journal_retry;
    logic replay_mismatch;
    logic [PortW-1:0] ingress_port;
    logic [7:0]       ingress_reason;
  } crl_events_t;

  // Interrupt causes
  typedef struct packed {
    logic replay_divergence;
    logic port_failed;
    logic journal_stopped;
    logic init_done;
  } crl_irq_t;

  // --------------------------------------------------------------------------
  // Register map (byte addresses)
  // --------------------------------------------------------------------------

  localparam logic [15:0] RegId            = 16'h0000;
  localparam logic [15:0] RegStatus        = 16'h0004;
  localparam logic [15:0] RegIrqStatus     = 16'h0008;
  localparam logic [15:0] RegIrqEnable     = 16'h000C;
  localparam logic [15:0] RegSkew          = 16'h0010;
  localparam logic [15:0] RegFutureBound   = 16'h0014;
  localparam logic [15:0] RegIdleBound     = 16'h0018;
  localparam logic [15:0] RegPortTimeout   = 16'h001C;
  localparam logic [15:0] RegRingBaseLow   = 16'h0020;
  localparam logic [15:0] RegRingBaseHigh  = 16'h0024;
  localparam logic [15:0] RegRingSize      = 16'h0028;
  localparam logic [15:0] RegHostReadPtr   = 16'h002C;
  localparam logic [15:0] RegWritePtr      = 16'h0030;
  localparam logic [15:0] RegCommitPtr     = 16'h0034;
  localparam logic [15:0] RegJournalCtrl   = 16'h0038;
  localparam logic [15:0] RegReplayCtrl    = 16'h003C;
  localparam logic [15:0] RegReplayBegin   = 16'h0040;
  localparam logic [15:0] RegReplayEnd     = 16'h0044;
  localparam logic [15:0] RegIndicative    = 16'h0048;
  localparam logic [15:0] RegPortFailed    = 16'h004C;
  localparam logic [15:0] RegCodRequest    = 16'h0050;
  localparam logic [15:0] RegReplaySeqLow  = 16'h0054;  // sequence number where replay stopped
  localparam logic [15:0] RegReplaySeqHigh = 16'h0058;
  localparam logic [15:0] RegMailboxCtrl   = 16'h0060;
  localparam logic [15:0] RegMailboxData   = 16'h0080;  // eight words
  localparam logic [15:0] RegCounterBase   = 16'h0100;  // low, high pairs
  localparam logic [15:0] RegReasonBase    = 16'h0200;  // ingress rejects by reason
  localparam logic [15:0] RegPortCountBase = 16'h0400;  // accepted and rejected per port

  localparam logic [31:0] DeviceId = 32'hC0E1_0001;

endpackage
