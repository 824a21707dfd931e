// ============================================================================
// crl_tb_pkg.sv
// Top-level testbench classes and shared state
// ============================================================================

package crl_tb_pkg;

  import crl_pkg::*;

  // --------------------------------------------------------------------------
  // Shared state
  // --------------------------------------------------------------------------

  longint unsigned cycle;
  int unsigned error_count;
  int unsigned error_limit = 40;
  bit verbose;

  function automatic void tb_error(string text);
    error_count++;
    $display("ERROR [%0d] %s", cycle, text);
    $fflush();
    if (error_count >= error_limit) $fatal(1, "too many errors");
  endfunction

  // --------------------------------------------------------------------------
  // Random generator
  // --------------------------------------------------------------------------

  // xorshift64* so that traffic content does not depend on how many other
  // processes draw from $urandom
  class crl_tb_rng;
    bit [63:0] state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 64'h1;
    endfunction

    function bit [31:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return 32'((state * 64'h2545_F491_4F6C_DD1D) >> 32);
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int range(int low, int high);
      return low + int'(below(32'(high - low + 1)));
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Frame helpers
  // --------------------------------------------------------------------------

  function automatic crl_frame_t make_header(crl_msg_type_e msg_type, int session,
                                             int unsigned seq);
    crl_frame_t frame;
    frame                    = '0;
    frame.header.msg_type    = msg_type;
    frame.header.session     = 16'(session);
    frame.header.session_seq = seq;
    return frame;
  endfunction

  function automatic crl_frame_t make_new_order(
      int session, int unsigned seq, int instrument, bit side, crl_ord_type_e ord_type,
      crl_tif_e tif, int price, int unsigned quantity, int unsigned aux = 0, bit post_only = 0,
      crl_stp_e stp_mode = StpNone);
    crl_frame_t    frame;
    crl_body_new_t body;
    frame           = make_header(MsgNewOrder, session, seq);
    body            = '0;
    body.instrument = 16'(instrument);
    body.side       = side;
    body.ord_type   = ord_type;
    body.tif        = tif;
    body.post_only  = post_only;
    body.stp_mode   = stp_mode;
    body.price      = price;
    body.quantity   = quantity;
    body.aux_qty    = aux;
    frame.body      = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_cancel(int session, int unsigned seq, int instrument,
                                             int unsigned order_id);
    crl_frame_t       frame;
    crl_body_cancel_t body;
    frame           = make_header(MsgCancel, session, seq);
    body            = '0;
    body.instrument = 16'(instrument);
    body.order_id   = order_id;
    frame.body      = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_modify(int session, int unsigned seq, int instrument,
                                             int unsigned order_id, int price,
                                             int unsigned quantity);
    crl_frame_t       frame;
    crl_body_modify_t body;
    frame           = make_header(MsgModify, session, seq);
    body            = '0;
    body.instrument = 16'(instrument);
    body.order_id   = order_id;
    body.price      = price;
    body.quantity   = quantity;
    frame.body      = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_mass_cancel(int session, int unsigned seq, int instrument);
    crl_frame_t     frame;
    crl_body_mass_t body;
    frame           = make_header(MsgMassCancel, session, seq);
    body            = '0;
    body.instrument = 16'(instrument);
    frame.body      = body;
    return frame;
  endfunction

  // --------------------------------------------------------------------------
  // Testbench configuration of instruments and sessions
  // --------------------------------------------------------------------------

  typedef struct {
    bit          defined;
    int unsigned channel;
    int          base_price;
    int unsigned tick_size;
    int unsigned lot_size;
    int unsigned band_ticks;
    int unsigned max_lots;
  } tb_inst_def_t;

  typedef struct {
    bit              defined;
    bit              enable;
    int unsigned     port;
    int unsigned     permissions;
    longint unsigned notional_limit;
    int unsigned     stp_group;
    int unsigned     throttle_rate;
    int unsigned     throttle_burst;
    bit              cancel_on_disconnect;
  } tb_session_def_t;

  function automatic crl_frame_t make_inst_define(int instrument, tb_inst_def_t def);
    crl_frame_t     frame;
    crl_body_inst_t body;
    frame           = make_header(MsgInstDefine, 0, 0);
    body            = '0;
    body.instrument = 16'(instrument);
    body.channel    = 8'(def.channel);
    body.enable     = def.defined;
    body.base_price = def.base_price;
    body.tick_size  = 16'(def.tick_size);
    body.lot_size   = 16'(def.lot_size);
    body.band_ticks = 16'(def.band_ticks);
    body.max_lots   = 16'(def.max_lots);
    frame.body      = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_session_define(int session, tb_session_def_t def);
    crl_frame_t        frame;
    crl_body_session_t body;
    frame                     = make_header(MsgSessionDefine, 0, 0);
    body                      = '0;
    body.session              = 16'(session);
    body.port                 = 6'(def.port);
    body.enable               = def.enable;
    body.cancel_on_disconnect = def.cancel_on_disconnect;
    body.permissions          = 8'(def.permissions);
    body.stp_group            = 16'(def.stp_group);
    body.throttle_burst       = 16'(def.throttle_burst);
    body.throttle_rate        = 16'(def.throttle_rate);
    body.notional_limit       = 48'(def.notional_limit);
    frame.body                = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_state(int instrument, crl_trade_state_e state);
    crl_frame_t      frame;
    crl_body_state_t body;
    frame           = make_header(MsgTradingState, 0, 0);
    body            = '0;
    body.instrument = 16'(instrument);
    body.state      = state;
    frame.body      = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_ref_price(int instrument, int price);
    crl_frame_t    frame;
    crl_body_ref_t body;
    frame           = make_header(MsgRefPrice, 0, 0);
    body            = '0;
    body.instrument = 16'(instrument);
    body.price      = price;
    frame.body      = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_global(bit accept_orders);
    crl_frame_t       frame;
    crl_body_global_t body;
    frame              = make_header(MsgGlobal, 0, 0);
    body               = '0;
    body.accept_orders = accept_orders;
    frame.body         = body;
    return frame;
  endfunction

  function automatic crl_frame_t make_admin_mass(int instrument);
    crl_frame_t     frame;
    crl_body_mass_t body;
    frame           = make_header(MsgAdminMassCancel, 0, 0);
    body            = '0;
    body.instrument = 16'(instrument);
    frame.body      = body;
    return frame;
  endfunction

  // --------------------------------------------------------------------------
  // Release rank
  // --------------------------------------------------------------------------

  // Rotating tie priority of a port at a timestamp; lower rank wins
  function automatic int unsigned release_rank(int unsigned num_ports, int unsigned port,
                                               logic [63:0] timestamp);
    int unsigned inputs;
    int unsigned base;
    inputs = num_ports + 1;
    base   = int'(timestamp[PortW-1:0]) % inputs;
    return (port + inputs - base) % inputs;
  endfunction

  // --------------------------------------------------------------------------
  // Observed and expected items
  // --------------------------------------------------------------------------

  typedef struct {
    crl_report_t     report;
    longint unsigned cycle;
  } tb_obs_report_t;

  // Feed event as the wire carries it, up to four beats; beats past the
  // event's length read as zero
  typedef struct packed {
    logic [63:0] imbalance;
    logic [31:0] second_value;
    logic [31:0] first_value;
    logic [31:0] order_id;
    logic [31:0] time_offset;
    logic [31:0] channel_seq;
    logic [15:0] instrument;
    logic [7:0]  flags;
    logic [7:0]  event_type;
  } tb_feed_t;

  // Bits of the feed flags byte
  localparam int unsigned FeedBitSide    = 0;
  localparam int unsigned FeedBitSold    = 1;
  localparam int unsigned FeedBitUncross = 2;

  // Beats of each event type, 0 for a type the interface does not define
  function automatic int unsigned feed_event_beats(logic [7:0] event_type);
    case (event_type)
      FeedState, FeedTime:                    return 2;
      FeedIndicative:                         return 4;
      FeedAdd, FeedExecute, FeedExecReplenish,
      FeedDelete, FeedReduce, FeedUncross:    return 3;
      default:                                return 0;
    endcase
  endfunction

  typedef struct {
    tb_feed_t        feed;
    int unsigned     beats;
    int unsigned     tdest;
    logic [63:0]     full_time;
    longint unsigned cycle;
  } tb_obs_feed_t;

  typedef struct {
    crl_report_t     report;
    bit              check_order_id;
    bit              check_price;
    bit              check_quantity;
    bit              check_leaves;
    longint unsigned gseq;
    int unsigned     result_index;
    longint unsigned serial;
    longint unsigned commit_cycle;
  } tb_exp_report_t;

  typedef struct {
    tb_feed_t        feed;
    int unsigned     tdest;
    logic [63:0]     timestamp;
    longint unsigned gseq;
    longint unsigned commit_cycle;
  } tb_exp_feed_t;

  // One sequenced message as read back from the ring
  typedef struct {
    longint unsigned gseq;
    crl_frame_t      frame;
    crl_jrn_result_t results[$];
    longint unsigned commit_cycle[$];
  } tb_jrn_msg_t;

  // Frame handed to a gateway port with what ingress must do with it
  typedef enum int {
    ExpSequenced,
    ExpRejected,
    ExpSilent
  } tb_expect_e;

  typedef struct {
    crl_frame_t      frame;
    int unsigned     port;
    tb_expect_e      expectation;
    crl_reason_e     reason;
    longint unsigned accept_cycle;
  } tb_sent_t;

  // Frame handed to a gateway link
  typedef struct {
    crl_frame_t  frame;
    tb_expect_e  expectation;
    crl_reason_e reason;
    bit          stamp;
    int          offset;
    int          delay;
    int          tlast_beat;
    int          beats;
  } tb_item_t;

  // Engine report as sent, placed in sequence order by its expected twin
  typedef struct {
    crl_report_t     report;
    longint unsigned gseq;
    longint unsigned serial;
  } tb_sent_report_t;

  // Quantities of one order as its own reports give them
  typedef struct {
    bit     known;
    int     session;
    longint original;
    longint filled;
    longint cancelled;
    longint leaves;
    longint modify_gseq;
  } tb_ledger_t;

  // --------------------------------------------------------------------------
  // Backdoor to the engine's books
  // --------------------------------------------------------------------------

  localparam int unsigned MaxTicks = 2048;

  // Implemented by a module that can name the engine's RAM arrays
  virtual class crl_tb_engine_view;
    pure virtual function crl_order_t order_row(int slot);
    pure virtual function int unsigned level_next(int slot);
    pure virtual function crl_level_t level_entry(int address);
    pure virtual function logic [MaxTicks-1:0] bitmap_row(int row);
    pure virtual function crl_inst_dyn_t instrument_state(int instrument);
  endclass

  crl_tb_engine_view engine_view;

  typedef class crl_tb_scoreboard;

  `include "crl_tb_model.svh"
  `include "crl_tb_book.svh"
  `include "crl_tb_scoreboard.svh"

  // --------------------------------------------------------------------------
  // Environment shared with the bus models
  // --------------------------------------------------------------------------

  localparam int unsigned MaxPorts = 32;

  localparam longint unsigned RingBase = 64'h0000_0001_0000_0000;
  localparam longint unsigned TimeStart = 64'd1_000_000_000_000;

  crl_tb_scoreboard scoreboard;
  event tick;
  logic [63:0] now_ns;
  bit reset_request = 1'b1;
  bit early_access;
  longint unsigned reset_release_cycle;
  longint unsigned time_start_ns = TimeStart;
  bit time_restart;

  // Gateway links
  tb_item_t port_queue[MaxPorts][$];
  bit port_busy[MaxPorts];
  int unsigned port_gap_percent[MaxPorts];
  int unsigned port_ready_percent[MaxPorts];
  int unsigned port_slow_interval[MaxPorts];
  int unsigned port_heartbeat_interval[MaxPorts];
  int port_heartbeat_offset[MaxPorts];
  longint unsigned port_accept_cycle[MaxPorts];
  longint unsigned port_rx_transfers[MaxPorts];
  longint unsigned port_reports[MaxPorts];
  longint unsigned port_report_cycle[MaxPorts];
  longint unsigned accept_log[$];

  // Cycle of the latest sequencer release, probed for the latency figure only
  longint unsigned release_cycle;

  // Feed receiver
  int unsigned feed_ready_percent = 80;
  longint unsigned feed_event_cycle[$];
  longint unsigned feed_beat_cycle[$];

  // Host memory
  int unsigned mem_aw_ready_percent = 70;
  int unsigned mem_w_ready_percent = 70;
  int unsigned mem_b_ready_percent = 70;
  int unsigned mem_b_delay_max = 20;
  longint unsigned mem_ring_base = RingBase;
  longint unsigned mem_error_bursts[$];
  bit mem_error_always;
  longint unsigned mem_bursts;
  longint unsigned mem_errors_sent;
  longint unsigned mem_okays_sent;

  // APB requests, served in order by the APB driver
  typedef struct {
    bit          write;
    logic [15:0] address;
    logic [31:0] data;
    bit          expect_error;
  } tb_apb_request_t;

  tb_apb_request_t apb_requests[$];
  logic [31:0] apb_responses[longint unsigned];
  longint unsigned apb_issued;
  longint unsigned apb_served;

  function automatic tb_item_t make_item(crl_frame_t frame, tb_expect_e expectation,
                                         crl_reason_e reason, int offset, int delay);
    tb_item_t item;
    item.frame       = frame;
    item.expectation = expectation;
    item.reason      = reason;
    item.stamp       = 1'b1;
    item.offset      = offset;
    item.delay       = delay;
    item.tlast_beat  = BeatsPerFrame - 1;
    item.beats       = BeatsPerFrame;
    return item;
  endfunction

endpackage
