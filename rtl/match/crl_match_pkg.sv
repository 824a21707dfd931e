// ============================================================================
// crl_match_pkg.sv
// Op kinds, op payload and message context
// ============================================================================

package crl_match_pkg;

  import crl_pkg::*;

  // --------------------------------------------------------------------------
  // Pipeline geometry
  // --------------------------------------------------------------------------

  localparam int unsigned NumContexts = 3;
  localparam int unsigned CtxW = 2;
  localparam int unsigned LastStage = 11;

  // --------------------------------------------------------------------------
  // Op kinds
  // --------------------------------------------------------------------------

  // OpHead resolves at c1 into one of fill, place, remainder, reject, scan or
  // scan end, from the trading state and the best opposite tick.
  typedef enum logic [3:0] {
    OpNone,
    OpHead,
    OpFill,
    OpPlace,
    OpRemainder,
    OpReject,
    OpNamed,
    OpWalk,
    OpSweep,
    OpScan,
    OpScanEnd,
    OpMassDone,
    OpDyn,
    OpAuction,
    OpStep,
    OpCross
  } op_kind_e;

  // Progress flags of a running message, kept in crl_ctx_t.flags
  localparam int unsigned FlagStpCancel = 0;
  localparam int unsigned FlagBlocked = 1;
  localparam int unsigned FlagLevelStart = 2;
  localparam int unsigned FlagSideSell = 3;
  localparam int unsigned FlagFind = 4;
  localparam int unsigned FlagScanStop = 5;
  localparam int unsigned FlagEvaluate = 6;
  localparam int unsigned FlagUncrossed = 7;

  // --------------------------------------------------------------------------
  // Aggressor attributes
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [OrderIdW-1:0] id;
    crl_side_e           side;
    logic                market;
    logic                immediate;
    logic                post_only;
    logic                modify;
    logic                prescan;
    logic                fok;
    logic [GroupW-1:0]   stp_group;
    crl_stp_e            stp_mode;
    logic [SessionW-1:0] session;
    logic [PriceW-1:0]   price;
    logic [QtyW-1:0]     peak;
    logic [QtyW-1:0]     needed;
    crl_tif_e            tif;
  } agg_t;

  // --------------------------------------------------------------------------
  // Book top row: best bid and best ask of one instrument
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic             bid_valid;
    logic [TickW-1:0] bid_tick;
    logic             ask_valid;
    logic [TickW-1:0] ask_tick;
  } top_t;

  // --------------------------------------------------------------------------
  // Message context
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic          valid;
    crl_book_msg_t msg;
    agg_t          agg;
    crl_ctx_t      prog;
    op_kind_e      next_kind;
    logic          known;
    logic          done;
    logic [1:0]    ops;
  } ctx_t;

  // Actions of a fill op against the head order
  localparam logic [1:0] ActFill = 2'd0;
  localparam logic [1:0] ActRemove = 2'd1;
  localparam logic [1:0] ActReduce = 2'd2;
  localparam logic [1:0] ActAggressor = 2'd3;

  typedef enum logic [1:0] {
    NamedCancel,
    NamedReduce,
    NamedMove
  } named_e;

  // --------------------------------------------------------------------------
  // Op payload
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic             valid;
    logic             spec;
    logic             follows;
    logic             first;
    logic [CtxW-1:0]  ctx;
    op_kind_e         kind;
    logic             chain;
    logic             bits_read;
    logic             from_head;
    logic             find;
    logic [InstW-1:0] instrument;
    crl_side_e        side;
    logic [TickW-1:0] tick;
    logic [SlotW-1:0] slot;
    logic             at_head;
    logic [TickW-1:0] upper;
    logic [      1:0] upper_occupied;
    logic [SlotW-1:0] prev_slot;
    logic [SlotW-1:0] next_slot;
    logic             prev_hit;
    logic             next_hit;
    logic             low_found;
    logic [TickW-1:0] low_tick;
    logic             high_found;
    logic [TickW-1:0] high_tick;
    crl_order_t       row;
    crl_level_t       level;
    crl_inst_dyn_t    dyn;
    top_t             top;
    agg_t             agg;
    named_e           named;
    logic [7:0]       reason;
    logic             reject_free;
    logic             exists;
    logic [1:0]       action;
    logic             stp_both;
    logic             own;
    logic             crossed;
    logic             emptied;
    crl_ctx_t         prog;
    logic             trade;
    logic             to_auction;
    logic             next_we;
    logic [SlotW-1:0] next_addr;
    logic [SlotW-1:0] next_data;
    logic             prev_we;
    logic [SlotW-1:0] prev_addr;
    logic [SlotW-1:0] prev_data;
    logic             order_we;
    logic [SlotW-1:0] order_addr;
    logic             level_we;
    logic             bitmap_we;
    logic             top_we;
    logic             dyn_we;
  } op_t;

  // --------------------------------------------------------------------------
  // Terms of the c9 sums
  // --------------------------------------------------------------------------

  // What the sums and the record at c9 need from c8 beyond the op itself,
  // whose row and level fields carry the write data by then
  typedef struct packed {
    logic [QtyW-1:0] visible;
    logic [QtyW-1:0] hidden;
    logic            taken;
    logic            refill;
    logic            done;
    logic            scan_reached;
    logic [QtyW-1:0] scan_save;
    logic [QtyW-1:0] scan_carry;
    logic [QtyW-1:0] scan_count;
    logic [QtyW-1:0] reduced;
  } sum_terms_t;

  // --------------------------------------------------------------------------
  // High parts of the level totals
  // --------------------------------------------------------------------------

  // The incremented and decremented high parts of both level totals, formed
  // at c7 for the carry selects of c8
  typedef struct packed {
    logic [LevelQtyW-QtyW-1:0] visible_up;
    logic [LevelQtyW-QtyW-1:0] visible_down;
    logic [LevelQtyW-QtyW-1:0] hidden_up;
    logic [LevelQtyW-QtyW-1:0] hidden_down;
  } level_highs_t;

  // --------------------------------------------------------------------------
  // Fill terms
  // --------------------------------------------------------------------------

  // Low words of the level totals less the quantity that a fill may take,
  // formed at c7 from the level entry and the progress, neither of which
  // depends on the row read at c6
  typedef struct packed {
    logic [QtyW+1:0] visible_partial;
    logic [QtyW+1:0] visible_remaining;
    logic [QtyW+1:0] hidden_remaining;
  } fill_terms_t;

  // --------------------------------------------------------------------------
  // Named-op quantities
  // --------------------------------------------------------------------------

  // New level totals and order quantities of a cancel, reduce or walk cancel,
  // formed at c7 from the row that the op carries since c2
  typedef struct packed {
    logic [LevelQtyW-1:0] level_visible;
    logic [LevelQtyW-1:0] level_hidden;
    logic [QtyW-1:0]      row_visible;
    logic [QtyW-1:0]      row_hidden;
    logic [QtyW-1:0]      reduced;
  } named_sums_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  // Width of a sum of three quantities with its sign
  typedef logic [QtyW+2:0] wide_qty_t;

  function automatic wide_qty_t wide(input logic [QtyW-1:0] quantity);
    return wide_qty_t'(quantity);
  endfunction

  typedef struct packed {
    wide_qty_t save;
    wide_qty_t carry;
  } carry_save_t;

  // One full-adder row. The carry vector is shifted up one place, and its
  // free low bit takes carry_in, which is the +1 of a subtract.
  function automatic carry_save_t add_row(input wide_qty_t a, input wide_qty_t b,
                                          input wide_qty_t c, input logic carry_in);
    carry_save_t row;
    row.save  = a ^ b ^ c;
    row.carry = (((a & b) | (a & c) | (b & c)) << 1) | wide_qty_t'(carry_in);
    return row;
  endfunction

  // A three-term sum is written as one adder row and one carry chain. Left
  // as a - b + c, synthesis shares a - b with other sums and puts two carry
  // chains in series.
  function automatic wide_qty_t add3(input wide_qty_t a, input wide_qty_t b, input wide_qty_t c,
                                     input logic carry_in);
    carry_save_t row;
    row = add_row(a, b, c, carry_in);
    return row.save + row.carry;
  endfunction

  function automatic logic crosses(input crl_side_e side, input logic [TickW-1:0] tick,
                                   input logic [TickW-1:0] limit);
    return (side == SideBuy) ? (tick <= limit) : (tick >= limit);
  endfunction

  // A mass cancel of a session's orders walks the session list; only the
  // admin mass cancel of a whole instrument sweeps the book.
  function automatic logic walks_session(input crl_book_kind_e kind, input logic all_sessions);
    return (kind == BkMassSession) || (kind == BkMassInstrument && !all_sessions);
  endfunction

endpackage
