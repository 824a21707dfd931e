// ============================================================================
// crl_engine.sv
// Corella-ME matching engine top level
// ============================================================================

module crl_engine #(
  parameter crl_pkg::crl_cfg_t Cfg        = crl_pkg::CfgDefault,
  parameter type               axis_req_t = crl_pkg::crl_axis_req_t,
  parameter type               axis_rsp_t = crl_pkg::crl_axis_rsp_t,
  parameter type               axi_req_t  = crl_pkg::crl_axi_req_t,
  parameter type               axi_rsp_t  = crl_pkg::crl_axi_rsp_t,
  parameter type               apb_req_t  = crl_pkg::crl_apb_req_t,
  parameter type               apb_rsp_t  = crl_pkg::crl_apb_rsp_t
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic [63:0]                  time_i,

  // Gateway ports
  input  axis_req_t [Cfg.NumPorts-1:0] gw_rx_req_i,
  output axis_rsp_t [Cfg.NumPorts-1:0] gw_rx_rsp_o,
  output axis_req_t [Cfg.NumPorts-1:0] gw_tx_req_o,
  input  axis_rsp_t [Cfg.NumPorts-1:0] gw_tx_rsp_i,

  // Market data feed
  output axis_req_t                    feed_req_o,
  input  axis_rsp_t                    feed_rsp_i,

  // Journal ring
  output axi_req_t                     axi_req_o,
  input  axi_rsp_t                     axi_rsp_i,

  // Control
  input  apb_req_t                     apb_req_i,
  output apb_rsp_t                     apb_rsp_o,
  output logic                         irq_o
);

  import crl_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumPorts;

  // --------------------------------------------------------------------------
  // Initialization walk
  // --------------------------------------------------------------------------

  logic        replay_active;
  logic [63:0] replay_seq;
  logic ingress_init_done;
  logic risk_init_done;
  logic instrument_init_done;
  logic pool_init_done;
  logic ladder_init_done;
  logic report_init_done;
  logic control_init_done;
  logic ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ingress_init_done & risk_init_done & instrument_init_done &
                 pool_init_done & ladder_init_done & report_init_done &
                 control_init_done;
    end
  end

  // --------------------------------------------------------------------------
  // Nets between units
  // --------------------------------------------------------------------------

  crl_settings_t settings;

  crl_events_t ingress_events;
  crl_events_t sequencer_events;
  crl_events_t risk_events;
  crl_events_t match_events;
  crl_events_t journal_events;
  crl_events_t report_events;
  crl_events_t events;

  // Ingress to sequencer
  logic            [NumPorts-1:0] port_valid;
  logic            [NumPorts-1:0] port_ready;
  crl_port_entry_t [NumPorts-1:0] port_entry;
  logic            [NumPorts-1:0] port_idle;

  // Ingress rejects
  logic             reject_valid;
  logic             reject_ready;
  crl_port_report_t reject;

  // Cancel-on-disconnect
  logic                cod_valid;
  logic                cod_ready;
  logic [SessionW-1:0] cod_session;
  logic [   PortW-1:0] cod_port;

  // Control port
  logic       ctl_valid;
  logic       ctl_ready;
  crl_frame_t ctl_frame;

  // Sequencer release
  logic         release_valid;
  logic         release_ready;
  crl_seq_msg_t release_msg;

  // Replay injection
  logic         replay_valid;
  logic         replay_ready;
  crl_seq_msg_t replay_msg;
  logic         suppress;
  logic         replay_divergence;

  // Instrument static table
  logic             inst_read;
  logic [InstW-1:0] inst_index;
  crl_inst_static_t inst_data;
  logic             inst_busy;

  // Slot allocator
  logic                alloc_valid;
  logic [OrderIdW-1:0] alloc_id;
  logic                alloc_pop;

  // Reorder buffer
  logic            rob_valid;
  crl_rob_entry_t  rob_entry;
  logic [RobW-1:0] rob_head;
  logic            retire_msg;

  // Dispatch
  logic          book_valid;
  logic          book_ready;
  crl_book_msg_t book_msg;
  logic          issue_valid;
  logic          issue_ready;
  crl_issue_t    issue;
  logic          finish_valid;
  crl_finish_t   finish;
  logic          book_idle;

  // Results
  logic            result_valid;
  crl_rob_result_t result;
  logic            result_stall;

  // Retire stream
  logic        retire_valid;
  logic        retire_ready;
  crl_retire_t retire;
  logic        report_retire_valid;
  logic        report_retire_ready;
  logic        pool_retire_valid;
  logic        pool_retire_ready;
  logic        retire_fire;
  logic        retire_stall;

  // Journal status
  logic [31:0] write_ptr;
  logic [31:0] commit_ptr;
  logic [31:0] commit_units;
  logic        journal_stopped;

  // Failed ports
  logic [NumPorts-1:0] port_failed;
  logic [NumPorts-1:0] port_fail_clear;

  // Instrument dynamic state
  logic             dyn_read;
  logic [InstW-1:0] dyn_read_index;
  crl_inst_dyn_t    dyn_read_data;
  logic             dyn_write;
  logic [InstW-1:0] dyn_write_index;
  crl_inst_dyn_t    dyn_write_data;

  // Order pool
  logic             order_req;
  logic             order_we;
  logic [SlotW-1:0] order_addr;
  crl_order_t       order_wdata;
  crl_order_t       order_rdata;
  logic             next_req;
  logic             next_we;
  logic [SlotW-1:0] next_addr;
  logic [SlotW-1:0] next_wdata;
  logic [SlotW-1:0] next_rdata;
  logic             prev_req;
  logic             prev_we;
  logic [SlotW-1:0] prev_addr;
  logic [SlotW-1:0] prev_wdata;
  logic [SlotW-1:0] prev_rdata;
  logic                session_head_read;
  logic [SessionW-1:0] session_head_index;
  logic                session_head_valid;
  logic [SlotW-1:0]    session_head;
  logic [InstW-1:0]    session_head_instrument;
  logic                session_next_read;
  logic [SlotW-1:0]    session_next_index;
  logic                session_next_valid;
  logic [SlotW-1:0]    session_next;
  logic [InstW-1:0]    session_next_instrument;

  // Ladder
  logic                    level_req;
  logic                    level_we;
  logic [InstW:0]          level_row;
  logic [TickW-1:0]        level_tick;
  crl_level_t              level_wdata;
  crl_level_t              level_rdata;
  logic                    bitmap_read;
  logic [InstW:0]          bitmap_read_row;
  logic [Cfg.NumTicks-1:0] bitmap_read_data;
  logic                    bitmap_write;
  logic [InstW:0]          bitmap_write_row;
  logic [Cfg.NumTicks-1:0] bitmap_write_data;
  logic                    ffs_low_request;
  logic [Cfg.NumTicks-1:0] ffs_low_bits;
  logic                    ffs_low_valid;
  logic                    ffs_low_found;
  logic [TickW-1:0]        ffs_low_index;
  logic                    ffs_high_request;
  logic [Cfg.NumTicks-1:0] ffs_high_bits;
  logic                    ffs_high_valid;
  logic                    ffs_high_found;
  logic [TickW-1:0]        ffs_high_index;

  // Auction unit
  logic                    auction_request;
  logic                    auction_totals;
  logic [TickW-1:0]        auction_low_tick;
  logic [TickW-1:0]        auction_high_tick;
  logic                    auction_ref_valid;
  logic [TickW-1:0]        auction_ref_tick;
  logic [PriceW-1:0]       auction_base_price;
  logic [15:0]             auction_tick_size;
  logic                    auction_entry_valid;
  crl_side_e               auction_entry_side;
  logic                    auction_entry_occupied;
  logic [QtyW+SlotW:0]     auction_entry_quantity;
  crl_auction_ctx_t        auction_ctx_out;
  logic [TickW-1:0]        auction_next_low;
  logic [TickW-1:0]        auction_next_high;
  logic                    auction_valid;
  crl_auction_ctx_t        auction_ctx_in;

  // Retire goes to the formatter and the pool, each of which may stall it;
  // the listeners below take a beat once both have.
  crl_fork #(
    .NumOut(2)
  ) u_retire_fork (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (retire_valid),
    .in_ready_o (retire_ready),
    .out_valid_o({report_retire_valid, pool_retire_valid}),
    .out_ready_i({report_retire_ready, pool_retire_ready})
  );

  assign retire_fire = retire_valid & retire_ready;
  assign retire_stall = retire_valid & ~retire_ready;

  assign events = ingress_events | sequencer_events | risk_events |
                  match_events | journal_events | report_events;

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------

  crl_ingress #(
    .Cfg       (Cfg),
    .axis_req_t(axis_req_t),
    .axis_rsp_t(axis_rsp_t)
  ) u_ingress (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .time_i        (time_i),
    .ready_i       (ready_q),
    .init_done_o   (ingress_init_done),
    .settings_i    (settings),
    .rx_req_i      (gw_rx_req_i),
    .rx_rsp_o      (gw_rx_rsp_o),
    .port_valid_o  (port_valid),
    .port_ready_i  (port_ready),
    .port_entry_o  (port_entry),
    .reject_valid_o(reject_valid),
    .reject_ready_i(reject_ready),
    .reject_o      (reject),
    .cod_valid_i   (cod_valid),
    .cod_ready_o   (cod_ready),
    .cod_session_i (cod_session),
    .cod_port_i    (cod_port),
    .port_idle_o   (port_idle),
    .retire_valid_i(retire_valid),
    .retire_stall_i(retire_stall),
    .retire_i      (retire),
    .events_o      (ingress_events)
  );

  // --------------------------------------------------------------------------
  // Fair sequencer
  // --------------------------------------------------------------------------

  crl_sequencer #(
    .Cfg(Cfg)
  ) u_sequencer (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .time_i         (time_i),
    .settings_i     (settings),
    .port_valid_i   (port_valid),
    .port_ready_o   (port_ready),
    .port_entry_i   (port_entry),
    .ctl_valid_i    (ctl_valid),
    .ctl_ready_o    (ctl_ready),
    .ctl_frame_i    (ctl_frame),
    .replay_valid_i (replay_valid),
    .replay_ready_o (replay_ready),
    .replay_msg_i   (replay_msg),
    .retire_msg_i   (retire_msg),
    .stop_i         (journal_stopped),
    .release_valid_o(release_valid),
    .release_ready_i(release_ready),
    .release_o      (release_msg),
    .events_o       (sequencer_events)
  );

  // --------------------------------------------------------------------------
  // Front pipeline
  // --------------------------------------------------------------------------

  crl_risk #(
    .Cfg(Cfg)
  ) u_risk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .init_done_o   (risk_init_done),
    .in_valid_i    (release_valid),
    .in_ready_o    (release_ready),
    .in_msg_i      (release_msg),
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
    .retire_valid_i(retire_fire),
    .retire_i      (retire),
    .events_o      (risk_events)
  );

  crl_instrument #(
    .Cfg(Cfg)
  ) u_instrument (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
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
    .retire_valid_i   (retire_fire),
    .retire_i         (retire)
  );

  // --------------------------------------------------------------------------
  // Dispatcher
  // --------------------------------------------------------------------------

  crl_dispatch #(
    .Cfg(Cfg)
  ) u_dispatch (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .in_valid_i    (book_valid),
    .in_ready_o    (book_ready),
    .in_msg_i      (book_msg),
    .rob_head_i    (rob_head),
    .book_idle_i   (book_idle),
    .issue_valid_o (issue_valid),
    .issue_ready_i (issue_ready),
    .issue_o       (issue),
    .finish_valid_i(finish_valid),
    .finish_i      (finish)
  );

  // --------------------------------------------------------------------------
  // Book pipeline
  // --------------------------------------------------------------------------

  crl_match #(
    .Cfg(Cfg)
  ) u_match (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .issue_valid_i            (issue_valid),
    .issue_ready_o            (issue_ready),
    .issue_i                  (issue),
    .finish_valid_o           (finish_valid),
    .finish_o                 (finish),
    .book_idle_o              (book_idle),
    .rob_head_i               (rob_head),
    .result_valid_o           (result_valid),
    .result_o                 (result),
    .result_stall_i           (result_stall),
    .dyn_read_o               (dyn_read),
    .dyn_read_index_o         (dyn_read_index),
    .dyn_read_data_i          (dyn_read_data),
    .dyn_write_o              (dyn_write),
    .dyn_write_index_o        (dyn_write_index),
    .dyn_write_data_o         (dyn_write_data),
    .order_req_o              (order_req),
    .order_we_o               (order_we),
    .order_addr_o             (order_addr),
    .order_wdata_o            (order_wdata),
    .order_rdata_i            (order_rdata),
    .next_req_o               (next_req),
    .next_we_o                (next_we),
    .next_addr_o              (next_addr),
    .next_wdata_o             (next_wdata),
    .next_rdata_i             (next_rdata),
    .prev_req_o               (prev_req),
    .prev_we_o                (prev_we),
    .prev_addr_o              (prev_addr),
    .prev_wdata_o             (prev_wdata),
    .prev_rdata_i             (prev_rdata),
    .session_head_read_o      (session_head_read),
    .session_head_index_o     (session_head_index),
    .session_head_valid_i     (session_head_valid),
    .session_head_i           (session_head),
    .session_head_instrument_i(session_head_instrument),
    .session_next_read_o      (session_next_read),
    .session_next_index_o     (session_next_index),
    .session_next_valid_i     (session_next_valid),
    .session_next_i           (session_next),
    .session_next_instrument_i(session_next_instrument),
    .level_req_o              (level_req),
    .level_we_o               (level_we),
    .level_row_o              (level_row),
    .level_tick_o             (level_tick),
    .level_wdata_o            (level_wdata),
    .level_rdata_i            (level_rdata),
    .bitmap_read_o            (bitmap_read),
    .bitmap_read_row_o        (bitmap_read_row),
    .bitmap_read_data_i       (bitmap_read_data),
    .bitmap_write_o           (bitmap_write),
    .bitmap_write_row_o       (bitmap_write_row),
    .bitmap_write_data_o      (bitmap_write_data),
    .ffs_low_valid_o          (ffs_low_request),
    .ffs_low_bits_o           (ffs_low_bits),
    .ffs_low_valid_i          (ffs_low_valid),
    .ffs_low_found_i          (ffs_low_found),
    .ffs_low_index_i          (ffs_low_index),
    .ffs_high_valid_o         (ffs_high_request),
    .ffs_high_bits_o          (ffs_high_bits),
    .ffs_high_valid_i         (ffs_high_valid),
    .ffs_high_found_i         (ffs_high_found),
    .ffs_high_index_i         (ffs_high_index),
    .auction_step_valid_o     (auction_request),
    .auction_totals_o         (auction_totals),
    .auction_low_tick_o       (auction_low_tick),
    .auction_high_tick_o      (auction_high_tick),
    .auction_ref_valid_o      (auction_ref_valid),
    .auction_ref_tick_o       (auction_ref_tick),
    .auction_base_price_o     (auction_base_price),
    .auction_tick_size_o      (auction_tick_size),
    .auction_entry_valid_o    (auction_entry_valid),
    .auction_entry_side_o     (auction_entry_side),
    .auction_entry_occupied_o (auction_entry_occupied),
    .auction_entry_quantity_o (auction_entry_quantity),
    .auction_ctx_o            (auction_ctx_out),
    .auction_next_low_o       (auction_next_low),
    .auction_next_high_o      (auction_next_high),
    .auction_step_valid_i     (auction_valid),
    .auction_ctx_i            (auction_ctx_in),
    .events_o                 (match_events)
  );

  crl_order_pool #(
    .Cfg(Cfg)
  ) u_order_pool (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .init_done_o         (pool_init_done),
    .alloc_valid_o       (alloc_valid),
    .alloc_id_o          (alloc_id),
    .alloc_pop_i         (alloc_pop),
    .order_req_i         (order_req),
    .order_we_i          (order_we),
    .order_addr_i        (order_addr),
    .order_wdata_i       (order_wdata),
    .order_rdata_o       (order_rdata),
    .next_req_i          (next_req),
    .next_we_i           (next_we),
    .next_addr_i         (next_addr),
    .next_wdata_i        (next_wdata),
    .next_rdata_o        (next_rdata),
    .prev_req_i          (prev_req),
    .prev_we_i           (prev_we),
    .prev_addr_i         (prev_addr),
    .prev_wdata_i        (prev_wdata),
    .prev_rdata_o        (prev_rdata),
    .session_head_read_i (session_head_read),
    .session_head_index_i(session_head_index),
    .session_head_valid_o(session_head_valid),
    .session_head_o      (session_head),
    .session_head_instrument_o(session_head_instrument),
    .session_next_read_i (session_next_read),
    .session_next_index_i(session_next_index),
    .session_next_valid_o(session_next_valid),
    .session_next_o      (session_next),
    .session_next_instrument_o(session_next_instrument),
    .retire_valid_i      (pool_retire_valid),
    .retire_ready_o      (pool_retire_ready),
    .retire_i            (retire)
  );

  crl_ladder #(
    .Cfg(Cfg)
  ) u_ladder (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .init_done_o        (ladder_init_done),
    .level_req_i        (level_req),
    .level_we_i         (level_we),
    .level_row_i        (level_row),
    .level_tick_i       (level_tick),
    .level_wdata_i      (level_wdata),
    .level_rdata_o      (level_rdata),
    .bitmap_read_i      (bitmap_read),
    .bitmap_read_row_i  (bitmap_read_row),
    .bitmap_read_data_o (bitmap_read_data),
    .bitmap_write_i     (bitmap_write),
    .bitmap_write_row_i (bitmap_write_row),
    .bitmap_write_data_i(bitmap_write_data),
    .ffs_low_valid_i    (ffs_low_request),
    .ffs_low_bits_i     (ffs_low_bits),
    .ffs_low_valid_o    (ffs_low_valid),
    .ffs_low_found_o    (ffs_low_found),
    .ffs_low_index_o    (ffs_low_index),
    .ffs_high_valid_i   (ffs_high_request),
    .ffs_high_bits_i    (ffs_high_bits),
    .ffs_high_valid_o   (ffs_high_valid),
    .ffs_high_found_o   (ffs_high_found),
    .ffs_high_index_o   (ffs_high_index)
  );

  crl_auction #(
    .Cfg(Cfg)
  ) u_auction (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .step_valid_i    (auction_request),
    .totals_i        (auction_totals),
    .low_tick_i      (auction_low_tick),
    .high_tick_i     (auction_high_tick),
    .ref_valid_i     (auction_ref_valid),
    .ref_tick_i      (auction_ref_tick),
    .base_price_i    (auction_base_price),
    .tick_size_i     (auction_tick_size),
    .entry_valid_i   (auction_entry_valid),
    .entry_side_i    (auction_entry_side),
    .entry_occupied_i(auction_entry_occupied),
    .entry_quantity_i(auction_entry_quantity),
    .ctx_i           (auction_ctx_out),
    .next_low_i      (auction_next_low),
    .next_high_i     (auction_next_high),
    .step_valid_o    (auction_valid),
    .ctx_o           (auction_ctx_in)
  );

  // --------------------------------------------------------------------------
  // Reorder buffer and journal
  // --------------------------------------------------------------------------

  crl_journal #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_journal (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .time_i             (time_i),
    .ready_i            (ready_q),
    .settings_i         (settings),
    .replay_active_o    (replay_active),
    .replay_seq_o       (replay_seq),
    .rob_valid_i        (rob_valid),
    .rob_entry_i        (rob_entry),
    .result_valid_i     (result_valid),
    .result_i           (result),
    .result_stall_o     (result_stall),
    .rob_head_o         (rob_head),
    .retire_msg_o       (retire_msg),
    .retire_valid_o     (retire_valid),
    .retire_ready_i     (retire_ready),
    .retire_o           (retire),
    .axi_req_o          (axi_req_o),
    .axi_rsp_i          (axi_rsp_i),
    .write_ptr_o        (write_ptr),
    .commit_ptr_o       (commit_ptr),
    .commit_units_o     (commit_units),
    .stopped_o          (journal_stopped),
    .replay_valid_o     (replay_valid),
    .replay_ready_i     (replay_ready),
    .replay_msg_o       (replay_msg),
    .suppress_o         (suppress),
    .replay_divergence_o(replay_divergence),
    .events_o           (journal_events)
  );

  // --------------------------------------------------------------------------
  // Report and feed formatter
  // --------------------------------------------------------------------------

  crl_report #(
    .Cfg       (Cfg),
    .axis_req_t(axis_req_t),
    .axis_rsp_t(axis_rsp_t)
  ) u_report (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ready_i          (ready_q),
    .init_done_o      (report_init_done),
    .settings_i       (settings),
    .retire_valid_i   (report_retire_valid),
    .retire_ready_o   (report_retire_ready),
    .retire_i         (retire),
    .reject_valid_i   (reject_valid),
    .reject_ready_o   (reject_ready),
    .reject_i         (reject),
    .commit_units_i   (commit_units),
    .suppress_i       (suppress),
    .tx_req_o         (gw_tx_req_o),
    .tx_rsp_i         (gw_tx_rsp_i),
    .feed_req_o       (feed_req_o),
    .feed_rsp_i       (feed_rsp_i),
    .port_failed_o    (port_failed),
    .port_fail_clear_i(port_fail_clear),
    .events_o         (report_events)
  );

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------

  crl_control #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_control (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .time_i             (time_i),
    .init_done_o        (control_init_done),
    .ready_i            (ready_q),
    .apb_req_i          (apb_req_i),
    .apb_rsp_o          (apb_rsp_o),
    .settings_o         (settings),
    .ctl_valid_o        (ctl_valid),
    .ctl_ready_i        (ctl_ready),
    .ctl_frame_o        (ctl_frame),
    .port_failed_i      (port_failed),
    .port_idle_i        (port_idle),
    .port_fail_clear_o  (port_fail_clear),
    .cod_valid_o        (cod_valid),
    .cod_ready_i        (cod_ready),
    .cod_session_o      (cod_session),
    .cod_port_o         (cod_port),
    .retire_valid_i     (retire_fire),
    .retire_i           (retire),
    .write_ptr_i        (write_ptr),
    .commit_ptr_i       (commit_ptr),
    .journal_stopped_i  (journal_stopped),
    .replay_divergence_i(replay_divergence),
    .replay_active_i    (replay_active),
    .replay_seq_i       (replay_seq),
    .events_i           (events),
    .irq_o              (irq_o)
  );

endmodule
